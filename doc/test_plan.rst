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
must reach.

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
host copies       for each host and line of a shared extent, the state (I,
                  S or E) and data granted by the DRS of an RD S or RD E,
                  cleared by the host's BIRSP or by its own next request to
                  the line
BIs               one entry per open BIREQ of each host, keyed by line and
                  by BI id
dirty data        the data of each dirty BIRSP, kept as a write of the line
                  until media receives it or a later write replaces it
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

The top-level builds are listed in ``dv/tests/configs``. Every build except
``stock`` uses EXTENT_SHIFT 14 and MEDIA_EXTENTS 16, so that the zeroing after
reset takes a few thousand cycles.

=========== =================================================================
Build       Parameters
=========== =================================================================
default     4 hosts, 8 media ports, every feature parameter at its default
minimal     FEATURE_SF, FEATURE_DC, FEATURE_SCRUB and FEATURE_QOS_REG at 0
h8m3        8 hosts, 3 media ports
h2m16       2 hosts, 16 media ports
range_min   1 host, 1 media port, 64 tracker entries, a 4K snoop filter and
            1 decoder, the low end of every range
range_max   8 hosts, 16 media ports, 2,048 tracker entries, a 128K snoop
            filter and 8 decoders, the high end of every range
home2048    4 hosts on 1 media port, so one home holds 2,048 tracker entries
stock       every parameter at its default, with 256 MB extents
=========== =================================================================

A size that cannot work is refused at elaboration. ``make lint`` elaborates one
build for each rule, listed in ``lint/rejected_builds``, and expects both
Verilator and slang to stop with the message of that rule.
sf4k        a 4K-entry snoop filter, 32 sets per home, so 17 lines 32 lines
            apart fill a set
sf128k      a 128K-entry snoop filter
=========== =================================================================

In the default build a port holds 4,096 lines against 512 sets of 16 ways,
so no snoop-filter eviction can happen there, and the eviction tests run on
sf4k.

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
default_build     the ``stock`` build while its reset zeroing runs: build
                  registers, every extent SANITIZING and refused by
                  ADD_EXTENT, decoder commits and refusals at the 256 MB extent
                  size, denied reads and writes, decode misses and their error
                  records, and the first zero writes on every media port (one
                  extent per home, each line once, zero data, every strobe,
                  no poison)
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

Top-level tests of QoS, RAS and the APB port
--------------------------------------------

These tests take their expected values from the QoS, error-record and
register sections of the interface specification. The model checks every
response and register read as in the other tests, and the QoS registers are
part of its register map. Each measurement prints a ``MEASURE`` line with the
figure beside its requirement.

==================== ============================================================
Test                 What it checks
==================== ============================================================
qos_isolation        every host's region on media port 0; hosts 1 to 3 read at
                     20% of port rate, first with host 0 idle and then with host
                     0 flooding reads at full port rate and no regulator limit;
                     each light host's 99th-percentile latency, from the cycle
                     the read is queued at the host to its DRS, within 1.5 times
                     its value alone (default and minimal builds)
qos_regulation       each host regulated to 5%, 20%, 50% or 90% of a line per
                     cycle with a request always waiting; REQ transfers in every
                     10,000-cycle window that starts in a 22,000-cycle record,
                     one window per cycle, within 3% of the programmed rate
qos_level            every load level 0 to 3 on NDR and DRS from the home
                     thresholds of either occupancy, from the regulator (k
                     requests at rate 0 leave k - 1 credits owed), and the larger
                     of the two, and level 0 when idle with reset settings
qos_weights          four hosts flooding reads at media port 0, which takes an
                     AR on half the cycles, with the tracker quotas beyond four
                     entries per host shared by weight so that every host keeps
                     reads queued at dispatch; each host's share of the reads
                     within 5% of w(h) / (sum of w) for weights 1, 2, 4, 8 and
                     0, 3, 1, 15 and equal weights
qos_drs_hold         host 0 returns no response credit for the whole run while
                     it floods reads over every home; every other host completes
                     reads in every 1,000-cycle interval
qos_drs_forward      host 0 returns no response credit and reads lines of a
                     shared extent right behind host 1's full writes while host
                     1 streams reads of its own region at the same home; host
                     1's own reads must complete in every 1,000-cycle interval;
                     on the minimal build the lines are not tracked, so the
                     reads are forwarded
qos_forward_copy     host 0 returns no response credit and reads 160 lines
                     right behind host 1's full writes, a few of them written
                     again behind the read, while host 2 reads its own region
                     at the same home; host 2's reads and host 1's writes
                     complete in every 1,000-cycle interval, and after host 0
                     returns its credits the model checks every read; on the
                     minimal build the reads are forwarded, each through a copy
                     into a read-buffer slot of host 0 while it has room
qos_edges            rate 0 stops the host once its credits are spent, a rate of
                     one line per cycle runs it as fast as no regulator, a rate
                     written above one line reads back as one line, a burst of
                     one and of eight after an idle time, rate changes under
                     traffic within the credit bound of the specification,
                     tracker and read-buffer quotas lowered and raised under
                     traffic, seen as the reads outstanding at media
qos_reset            reset in mid-traffic with every regulator, quota and weight
                     changed; REG_RATE written in the first cycle after reset,
                     a request sent with each host's first credit, one credit
                     only for a host at rate 0, and every QoS register at its
                     reset value
ras_record_loss      poisoned reads and failing writes at full rate over every
                     media port, R and B errors in the same cycles, nothing
                     popped until the end; the records read out plus
                     ``ERR_DROPS`` equal the poisoned responses
ras_scrub_rate       the interval between scrub reads at every port against a
                     programmed 37 cycles, reads in line order, then one pass at
                     the shortest interval reading every line of every port once
                     and wrapping to line 0 with SCRUB_WRAP and SCRUB_PASSES
ras_scrub_corner     poison on a line that the scrub reads while host 0 reads it
                     and then writes it partially and reads it again: both host
                     reads poisoned, the partial write without poison, one scrub
                     record, and after a full write a clean read and no record
                     on the next pass
ras_poison_host      media poison, SLVERR and DECERR on host reads: poisoned DRS
                     with the line's data, one media record with every field
ras_poison_scrub     the same three kinds found by the scrub: one scrub record
                     each, no host response, the poison kept in media
ras_poison_sanitize  a poisoned line of a released extent: no media read and no
                     record while it is zeroed, no corrected count, and the next
                     owner reads zeros without poison
ras_poison_partial   a partial write to a poisoned line: NDR without poison and
                     no record, the merged line read back with poison, cleared
                     by a full write
ras_poison_deny      denied reads and writes: zero data and poison, one
                     ERR_DENIED record from the home, no media access
ras_ce               corrected-error counts from host reads and scrub reads, the
                     record, CE_CROSSED and CE_THRESHOLD at the crossing and
                     never again until a clear, thresholds written at or below
                     the count, threshold 0, CE_CLEAR, CORRECTED equal to
                     CE_COUNT, other ports untouched
apb_reset            reset in the setup and in the access cycle of a write, a
                     read and a doorbell, with the requester abandoning the
                     transfer or holding it through the reset; PREADY low in
                     reset and in the first cycle after it, a held transfer and
                     a transfer started in the first cycle after reset completing
                     from the third cycle against the reset values, registers at
                     their reset values and a working mailbox afterwards
apb_irq              for each of the six interrupt sources, its status with the enable
                     clear, the other enables set, its own enable, a clear
                     without its byte strobe, a clear while records wait for
                     ``ERR_NONEMPTY``, and its clear, reading the irq line
==================== ============================================================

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
              table, duplicate tags, response arbitration, BIREQ routing, and
              REQ credits of regulated hosts against their rates
home          home slice with an AXI model: budgets, one op per cycle,
              ordering, firewall and responses; the configuration ``sf``
              adds shared extents with RD NC, S and E, a BI responder that
              answers clean after up to 200 cycles, two snoop-filter sets
              with 30 lines each so that ways are evicted while BIs are out,
              the added latency of a conflict-free shared read, and directed
              dirty and poisoned BI answers, including the eviction of a way
              whose line a host holds modified
tracker       hazard chains and release points against a reference order of
              each line, with background and configuration ops; forwards
              made only while the reading host has read-buffer room, and a
              read without room served from media after the write with the
              next write on the line behind it
media         media dispatch and data buffers: AXI ID allocation, reordered
              responses, reads in flight, forwarding through a copy into a
              read-buffer slot, AR shares by weight, the home level on every
              response, and a host whose DRS room is held low for a whole
              phase, with other hosts' writes forwarded to it, while the other
              hosts' reads keep completing and the held host stays within its
              read-buffer quota
qos           regulator against a model of the specification's bucket in
              every cycle (allow and level), regulated rate over sliding
              10,000-cycle windows at 5%, 20%, 50% and 90%, rates of zero and
              of a full line, burst of one, a burst after an idle time,
              random settings under traffic, reset under traffic; home level
              against the threshold rule for every level value; tracker
              quota flags against the entries held, with quotas lowered
              below use; QoS register reset values, strobes, the rate clamp,
              holes and reset
config        registers, mailbox, capacity, sanitize and RAS with home
              models, see below
ras           media-side error-record queue of one home: R and B errors in
              the same cycles until it overflows, records and drops against a
              model of the four-record queue of the specification
============= =================================================================

The configuration testbench (``tb_config``) also runs these RAS cases, on its
default, minimal and wide builds. Expected values come from the register
specification, not from the design.

================= ============================================================
Case              What it checks
================= ============================================================
drop_counting     media-side losses of every home in one cycle each add one
                  to ``ERR_DROPS``, and with every producer logging in four
                  cycles while every home loses records, the records read back
                  plus the growth of ``ERR_DROPS`` equal the records logged
thresholds        per port: no record below the threshold, one
                  ``ERR_CORRECTED`` record, ``CE_CROSSED`` and
                  ``CE_THRESHOLD`` at it, none past it, clears, threshold 0,
                  a clear meeting a corrected read, saturation at 0xFFFF
scrub             reset values, reads exactly ``SCRUB_INTERVAL`` cycles apart
                  at every home with ready homes, the minimum of 2, stop and
                  resume at ``SCRUB_PROGRESS``, one full pass from a restart
                  under random backpressure with every line read once and
                  ``SCRUB_WRAP`` set, scrub reads and zero writes in turn
irq_sources       each ``IRQ_STATUS`` source alone: set, masked, enabled,
                  cleared by its own bit only and only with its strobe
apb_reset         an access phase held over a reset (``apb_pready`` low in
                  reset, high in the first cycle after), a setup phase in the
                  first cycle after reset, a write cut by reset at the
                  requester leaves the reset value
================= ============================================================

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

Shared lines and back-invalidate
--------------------------------

The model tracks the lines of shared extents in a build with FEATURE_SF set.
It does not see stores in a host cache, so it takes a host's modified data
into a line's serial order when the host answers a BI dirty. Media must then
receive that data, or a later write of the same line must replace it (a
full write, or a partial write merged over it, which reaches media as a full
line). A read may return dirty data that media has not received yet.

============================== =============================================
Check                          Error printed
============================== =============================================
BIREQ                          the HPA maps through a decoder of the host,
                               the extent is shared, the id names the
                               line's home, and no BI of the host is open
                               for the line or with the id
single writer                  an RD E is granted only while every other
                               host is I, an RD S only while no other host
                               holds E, and S copies hold the same data
read of an owned line          a read sent after another host was granted E
                               is answered only after that host's BIRSP
new value of a line            every copy still held when media receives a
                               write, dirty data or a zero write already
                               holds the new value
fill used once                 a read whose line got a BIREQ while it was
                               outstanding grants no copy
writeback                      a writeback that a BIRSP of its host crossed
                               is never written, and a writeback of the
                               exclusive owner with no BI is written
dirty data at media            WUSER equals the BIRSP's poison, and a read
                               may carry poison from poisoned dirty data
open BIs                       every BIREQ is answered by the end of the
                               test
============================== =============================================

The host model answers every BIREQ after a random delay (0 to 8 cycles
unless the test sets it), dirty with the writeback's data when a writeback
of the line has not completed, dirty with the line when it holds it M, and
clean otherwise. It drops the line on answering, marks a fill outstanding on
the line as used once, and returns every credit. A test can hold the answers
of a host, poison its dirty answers, or send BIRSPs with ids of its own
choice.

Snoop-filter tests
------------------

=========================== ======= ===========================================
Test                        Build   Stimulus and expected outcome
=========================== ======= ===========================================
sf_read_dirty_other         default g holds X modified and h reads X with each
                                    meta: h gets g's data, g is invalidated and
                                    media holds the data after
sf_write_after_holders      default every other host holds X S with slow BI
                                    answers, and h writes, partially writes or
                                    reads E: every holder gets a BIREQ and
                                    answers before h's response
sf_crossing_writeback       default g writes X back while h writes X, up to 4
                                    cycles apart in either order, with g's REQ
                                    channel held in odd rounds and a read right
                                    behind: the stale writeback completes with
                                    an NDR and no media write, and X ends with
                                    h's data (first review 1, 7 and 9)
sf_read_behind_bi_write     default g's write waits on a held BI to k, and h's
                                    RD E or RD S behind it is not served before
                                    k answers, then gets g's data (first review
                                    3)
sf_dirty_read_release       default h reads X held modified by g, with every
                                    B of X's port held, and i reads X right
                                    behind: no AR of X leaves between the write
                                    of the dirty data and its B, and both reads
                                    get g's data (second review 2)
sf_pipe_dirty_read_release  default the same with h's RD S and i's RD E sent
                                    in one cycle
sf_birsp_dirty_poison       default g answers dirty with poison: a read of X
                                    is poisoned, media keeps the poison until a
                                    full write, and a partial write merges over
                                    it
sf_p2_events                default three hosts read one line in one cycle,
                                    and a fourth host writes it and reads it
                                    with meta E a cycle or two later
sf_birsp_same_cycle         default, the BIRSP of an RD E arrives 0 to 15
                            sf4k    cycles after its BIREQ while two reads of
                                    the same set pass the pipeline
sf_birsp_unexpected         default BIRSPs with ids that no BI expects, a
                                    second answer to an answered BI and an id
                                    naming a home outside the build: each is
                                    dropped with an ``ERR_BI_UNEXPECTED``
                                    record (the last may have none), every
                                    credit returns, and the filter still works
sf_release_in_flight        default the extent is released while host 0 holds
                                    lines S, E and M and host 1 has 16 reads at
                                    slow media: the reads complete, a writeback
                                    sent after the release is denied, the
                                    sanitize invalidates every copy and a new
                                    owner reads zeros
sf_sanitize_dirty           default three hosts hold 28 lines, 12 modified,
                                    when the extent is released: every holder
                                    gets a BIREQ at its own HPA, a holder's
                                    decoder cannot be uncommitted before the
                                    extent is FREE, and a new owner reads zeros
                                    (first review 6)
sf_eviction_hazard          sf4k    a read of a new line of a full set, and
                                    writes and RD E of every line of the set a
                                    few cycles later (models M1)
sf_victim_lost_write        sf4k    one host writes a line of a full set twice
                                    with the first B held, and a new line needs
                                    a way: the line ends with the second write
                                    (second review 4)
sf_victim_read_overtaken    sf4k    a read of a line has its AR out when a new
                                    line needs a way, and a write of the line
                                    is sent after that AR: the read returns the
                                    older value (models M2)
sf_victim_second_bi         sf4k    an RD E waits behind a slow read of a line
                                    when a new line needs a way (models M2)
sf_eviction_writeback       sf4k    every line of a full set is written back
                                    while new lines take ways, and later
                                    writes of every line win (first review 8)
sf_evict_all_busy           sf4k    every line of a full set has an RD E
                                    waiting on a held BI, in a BI slot or
                                    queued for one, when six new lines of the
                                    set arrive, more than there are eviction
                                    entries: none is served before the BI
                                    answers, and all are served after (models
                                    M3, victim-rule review V1, V2, V4 and V7)
sf_sanitize_evict           sf4k    the extent is released while reads of new
                                    lines of a full set are evicting its lines
                                    (victim-rule review V3)
sf_reset_evict              sf4k    a reset while evictions and BIs are in
                                    flight, then the same traffic again
                                    (victim-rule review V5)
sf_evict_dirty              sf4k    evictions of 16 modified lines write each
                                    line's own data (first review 4)
sf_random                   default, three or more hosts share 24 lines (20
                            h8m3,   per set on sf4k, so evictions are
                            sf4k,   frequent) with reads of every meta, full
                            sf128k  and partial writes, stores, full and
                                    partial writebacks, silent drops, random
                                    BI delays, small BIREQ credits, media
                                    reordering and backpressure, then reads
                                    every line back
sf_no_filter                minimal no BIREQ is sent and stray BIRSPs are
                                    dropped with their credits returned
latency                     default a read of a shared line that no host holds
                                    adds at most 2 cycles to the private read
                                    (first review 11)
=========================== ======= ===========================================

The counterexamples of the protocol models in ``dv/tests/cases`` are run as
``sf_dirty_read_release``, ``sf_pipe_dirty_read_release``,
``sf_eviction_hazard``, ``sf_p2_events``, ``sf_victim_lost_write``,
``sf_victim_read_overtaken``, ``sf_victim_second_bi`` and
``sf_evict_all_busy``. The eviction tests take the set of a line from the
low bits of its port-local line number, as the microarchitecture document
gives it.
