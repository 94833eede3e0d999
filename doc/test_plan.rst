Lena-PMC test plan
==================

Lena-PMC is verified at two levels. The hardest units have testbenches of
their own, and the whole block runs in one top-level testbench with a host
model per host port, an AXI4 memory model per media port and an APB master.
Every top-level run feeds the transfers at the ports to a transaction-level
reference model, which checks every response. The tests are directed or
random on fixed seeds, start from random initial state and run with
assertions on. ``make test`` builds and runs all of them, and a test passes
when the simulator exits 0 and prints ``TEST PASSED``.

This plan lists the tests, what each one checks and the cover points they
must reach. It also lists the snoop-filter tests that are to be written when
that unit is built.

Reference model and scoreboard
------------------------------

The reference model (``lpc_ref_pkg::lpc_ref_model``) is written from the
interface specification without reference to the RTL. The testbench
monitors call it in the cycle in which each transfer happens at the ports.

================= ==========================================================
Model state       Source
================= ==========================================================
decoders          APB writes of the decoder registers, with the commit checks
                  evaluated by the model and the result taken when
                  ``DEC_STATUS`` is read with ``BUSY`` low
extent table      mailbox commands, evaluated by the model when the doorbell
                  is written and applied when ``MB_STATUS`` is read with
                  ``BUSY`` low
sanitize progress zero writes seen on the media ports, one set of lines per
                  extent
memory            one history per media line: the value before the first
                  outstanding write and the value after each media write
tags              one entry per outstanding request of each host
================= ==========================================================

Decode uses the plain ``/`` and ``%`` operators on the offset, so the
modulo-3 interleaves are checked against an implementation that shares
nothing with the RTL. A request is classified when it is sent as allowed,
denied (decode miss, reserved opcode, firewall) or either. Either is used
only where the specification leaves the outcome free: a request in flight
while a mailbox command on its extent runs, or while a decoder command of its
host runs. A read that the model has seen reach media, or a write seen on
the W channel, has passed the firewall and must then be served normally.

The model checks the data of a read against the serial order of its line.
The order of the writes to one line is the order of their W transfers at
the media port, and each W must match an outstanding request write of that
line (data under the byte mask, and the mask), the oldest one of its host.
A read sent at cycle s and answered at cycle c may return the line after
any prefix of that order that contains every write of its own host sent
before s and every write of another host answered before s, and no write of
its own host sent after s. It may also return the data of a full write that
has not yet reached media, which is forwarding. With one host on a line this
is exact. With several hosts it accepts every value that a serial order of
the racing writes allows.

============================== =============================================
Check                          Error printed
============================== =============================================
exactly one response per tag   response with no request outstanding, or a
                               tag still outstanding at the end of the test
response channel               a read answered on NDR or a write on DRS
denied read                    DRS must carry poison and zero data
denied write                   NDR must carry poison, and no W may match it
allowed write                  W before the NDR, poison only after a write
                               error at media
read data and poison           the value must be one that the serial order
                               allows, poison only from a poisoned or
                               failing media line
media write                    every W matches a request or is a zero write
                               of an extent that is being sanitized
media read                     no AR to an extent that is FREE
duplicate tag                  the second request gets no response
register reads                 reset values, read-write contents, reserved
                               bits, PSLVERR of unmapped addresses
mailbox return codes           the code must be one that the checks in the
                               specification's order allow
GET_EXTENT result              the state must be reachable, RELEASING never
                               after SANITIZING, FREE only after every line
                               of the extent was zeroed
ADD_EXTENT                     OK only after every line of every extent in
                               the range was zeroed since its release or the
                               last reset
decoder status                 the status must name a check that fails, or
                               be OK when none fails
============================== =============================================

Each mismatch is printed at once as one line with host, tag, HPA, expected
and seen values, and ``final_check`` returns the error count. The test
fails when it is not zero.

After a reset the model treats every extent as SANITIZING and keeps the
media contents. An extent given out again by ADD_EXTENT reads as zero, and
the model checks independently that the device wrote zeros to every line
of it first.

Configurations
--------------

The top-level builds are listed in ``dv/tests/configs``. Every build uses
EXTENT_SHIFT 14 and MEDIA_EXTENTS 16, so that the zeroing after reset
takes a few thousand cycles.

=========== =================================================================
Build       Parameters
=========== =================================================================
default     4 hosts, 8 media ports, every feature parameter at its default
minimal     FEATURE_SF, FEATURE_DC, FEATURE_SCRUB and FEATURE_QOS_REG at 0
h1m1        1 host, 1 media port, 64 tracker entries
h8m3        8 hosts, 3 media ports
h2m16       2 hosts, 16 media ports
=========== =================================================================

Top-level tests of the data path
--------------------------------

================= ============================================================
Test              What it checks
================= ============================================================
private_read      reads with every meta value, blocking and with many tags in
                  flight, from every host
private_write     full and partial writes of every mask shape, merging,
                  writebacks of lines taken exclusive
forwarding        reads right behind full writes, write-read-write-read on one
                  line, reads behind partial writes
same_line_hosts   several hosts writing and reading the same lines through
                  different HPAs
same_line_race    two requests to one line at every small gap and media
                  latency
deny              decode misses, unowned and unallocated extents and opcode 3
                  beside allowed traffic, with their error records
dup_tag           a second request with an outstanding tag is dropped and the
                  first completes once
media_poison      RUSER poison, SLVERR and DECERR reads, write errors, a
                  partial write keeping poison and a full write clearing it,
                  corrected reads counted per port
axi_backpressure  random traffic with every AXI channel and the host credits
                  stalled at random
interleave3_top   3-way interleave at the top of the HPA space and of the
                  media ports, with the AW address of each line
reads_in_flight   reads in flight at one slow media port up to the read
                  buffer size
home_stall        one stalled home and a host's requests to the other homes
reset_traffic     reset in mid-traffic and accesses in the first cycles after
                  it, a second reset during the zeroing
random            random traffic with random media and host settings
perf_read         read throughput of 4 hosts at 8 ways and 256 B, printed as
                  a measurement against 3.6 lines per cycle
perf_mix          the same with a 2:1 read-to-write mix, against 3.2
latency           uncontended read latency, REQ to AR and R to DRS, against 8
                  and 5 cycles
================= ============================================================

Top-level tests of the configuration path
-----------------------------------------

These tests drive the APB port with the configuration tasks of the
testbench and check the results themselves, besides the model.

================= ============================================================
Test              What it checks
================= ============================================================
cfg_regs          reset value of every register of the map, every decoder
                  register, read-only registers ignoring writes, writable
                  bits of read-write registers, write-only registers reading
                  zero, write-one-to-clear of IRQ_STATUS and the irq line,
                  byte strobes, PSLVERR and zero data at every hole of the
                  map, and reset of written registers
cfg_decoder       each commit check (alignment of base, size and DPA base;
                  size zero, not a multiple of ways times the extent size and
                  past the end of the port; way and granularity codes; target
                  at NUM_MEDIA; a repeated port; HPA overlap; per-port DPA
                  overlap, also with the ports in swapped positions), the
                  cases that must be accepted beside them, read-only fields
                  of a committed decoder, every row of the CONTROL table,
                  traffic through 3-, 6- and 12-way decoders up to the last
                  line of the window, reset of every decoder, and PSLVERR on a
                  CONTROL write during a long uncommit
cfg_mailbox       NOP, unknown commands, UNSUPPORTED in the minimal build,
                  every BAD_ARGUMENT and BAD_INDEX case including 32-bit
                  wrap, BAD_STATE for ADD and RELEASE with nothing changed,
                  the order of the checks, shared ADD, MB_RESULT kept on a
                  refused GET, arguments copied at the doorbell, PSLVERR on a
                  doorbell before READY and while busy, MB_DONE and irq
cfg_release       reads at media when RELEASE_EXTENT completes are served with
                  their data, requests after it are denied, the extent stays
                  RELEASING while reads drain, then becomes FREE
cfg_sanitize      SANITIZE_BUSY, SANITIZE_DONE, states up to FREE, a
                  poisoned line cleared by its zero write, and a new owner
                  that reads zeros only
cfg_reset_stale   reset while the extent is ALLOCATED, RELEASING or half way
                  through SANITIZING, with the media keeping the old data:
                  ADD right after READY returns BAD_STATE, the extent is
                  SANITIZING, and after zeroing the new owner reads zeros
cfg_uncommit      DEC_ST_SHARED_BUSY while a shared extent in the decoder's
                  range is ALLOCATED, RELEASING or SANITIZING, decoding kept
                  after the refusal, OK once every such extent is FREE, and OK
                  over private extents
cfg_errors        order of one producer's records, 32 kept and the rest
                  counted at a full FIFO, poison on two ports in one cycle
                  with both records kept, the fields of a firewall record,
                  ERR_NONEMPTY and ERR_DROP, and reset of the records
cfg_bg_progress   an extent on a port that four hosts flood with reads and
                  writes becomes FREE within 34 cycles per line plus 3,000
                  cycles, while the home keeps serving the hosts
================= ============================================================

Unit tests
----------

============= =================================================================
Testbench     What it checks
============= =================================================================
common        FIFO, round-robin arbiter, RAM wrappers, credit counters and
              reset synchronizer against models, with resets in mid-traffic
addr_decode   forward and reverse decode against a model for every way count
              and granularity, and the commit checks
host_side     host ports, decoders and crossbars together: credits, tag
              table, duplicate tags, response arbitration, BIREQ routing
home          home slice with an AXI model: budgets, one op per cycle,
              ordering, firewall and responses; the configuration ``sf``
              adds shared extents with RD NC, S and E, a BI responder that
              answers clean after up to 200 cycles, two snoop-filter sets
              with 30 lines each so that ways are evicted while BIs are out,
              the added latency of a conflict-free shared read, and directed
              dirty and poisoned BI answers, including the eviction of a way
              whose line a host holds modified
tracker       hazard chains and release points against a reference order of
              each line, with background and configuration ops
media         media dispatch and data buffers: AXI ID allocation, reordered
              responses, reads in flight, forwarding
config        registers, mailbox, capacity, sanitize and RAS with home
              models
============= =================================================================

Cover points
------------

Each cover point names the test meant to reach it, in the default build
unless another build is named. The coverage run reads them from the
coverage data once every unit runs at the top level.

==================================================== ===========================
Cover point                                          Test
==================================================== ===========================
interleave of 1, 2, 3, 4, 6, 8, 12 and 16 ways       cfg_decoder, random (h2m16),
                                                     addr_decode unit
3-way interleave at the top of a decoder range       interleave3_top, cfg_decoder
every granularity from 256 B to 16 KB                addr_decode unit, random
every decoder status code                            cfg_decoder, cfg_uncommit
every mailbox return code                            cfg_mailbox, also minimal
every extent state read by GET_EXTENT                cfg_release, cfg_sanitize
extent released with reads in flight                 cfg_release
reset while ALLOCATED, RELEASING and SANITIZING      cfg_reset_stale
ADD while SANITIZING after reset                     cfg_reset_stale
uncommit refused and then accepted                   cfg_uncommit
two error records in one cycle                       cfg_errors
record dropped at a full FIFO                        cfg_errors
background op behind saturating host traffic         cfg_bg_progress
read forwarded from a full write                     forwarding
read racing writes of another host on one line       same_line_race
duplicate tag                                        dup_tag
media poison, SLVERR, DECERR and write error         media_poison
every AXI channel stalled                            axi_backpressure
64 reads in flight at one port                       reads_in_flight
access in the first cycle after reset                reset_traffic
==================================================== ===========================

Design review findings
----------------------

The review findings that concern the configuration path are covered at the
top level as follows. The design review document keeps the full table.

============================ ===================================================
Finding                      Test
============================ ===================================================
first review, 10             cfg_decoder (repeated port, per-port DPA overlap)
first review, 12             cfg_bg_progress
first review, 15             cfg_errors
second review, 1             cfg_reset_stale
second review, 3             cfg_uncommit
============================ ===================================================

Snoop-filter tests to be written
--------------------------------

The snoop filter and the back-invalidate engine are not built yet. The model
has no shared-line state yet and fails any test in which a BIREQ appears.
When the unit lands, the model gets the sharer set and the BI rules of the
specification, and these tests are added. The host model answers every BI
after a random delay, clean or dirty as its cache state requires.

=================================== ===========================================
Case                                Stimulus and expected outcome
=================================== ===========================================
read by a non-owner                 g holds X exclusive and h reads X: g gets a
                                    BIREQ, h's DRS carries g's dirty data when g
                                    held X modified, and media holds it after
exclusive read and write            h reads X with meta E or writes X while
                                    others hold it: every other holder gets a
                                    BIREQ before h's response
crossing writeback                  g holds X modified and sends a writeback
                                    while h's write to X sends g a BI: g answers
                                    dirty with the writeback's data, the
                                    writeback completes with an NDR and no media
                                    write, and h's data stays in media
writeback after an eviction BI      an eviction of X sends a BI to g while g's
                                    writeback to X is in flight: the writeback
                                    is stale and g's dirty data is written once
read behind a write waiting on a BI g's write to X waits on a BI to k, and h's
                                    read with meta E behind it is not forwarded
                                    until the BI phase is over
read served from dirty BI data      (second review, 2) h reads X held modified
                                    by g, g answers dirty and the home writes
                                    the data to media. A read of X by a third
                                    host right behind h must return g's data,
                                    so it may not be released before the B of
                                    that write. The test holds B on X's port
                                    and checks the third read's AR comes after
                                    the B and its data is g's
eviction against an older write     (second review, 4) fill one snoop-filter
                                    set so that a new line evicts V while an
                                    older write to V is still waiting for its
                                    B under another AXI ID. The eviction's
                                    write of V may not reach media before that
                                    write's B, and a read of V afterwards
                                    returns the data of the later of the two
eviction with every way busy        every way of a set is waiting on a BI when
                                    a new line arrives: the request is parked,
                                    wakes when a way stops being busy, and
                                    completes
sanitize of a shared extent         a shared extent with an exclusive or
                                    modified copy in a host is released: the
                                    zero writes BI every holder, dirty data is
                                    dropped, and a new owner reads zeros
fill used once                      a fill whose line gets a BI while the read
                                    is outstanding is not cached, and the next
                                    read of the host goes to the device
uncommit with cached shared lines   a host holding lines of a shared extent
                                    cannot uncommit the decoder until the
                                    extent is FREE, and the sanitize BIs reach
                                    the host at the same HPA
conflict-free shared read latency   a shared read with no other holder adds at
                                    most 2 cycles to the private read latency
BIRSP credits without the filter    in a build with FEATURE_SF 0, no BIREQ is
                                    sent and BIRSP credits are returned
=================================== ===========================================
