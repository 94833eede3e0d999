Lena-PMC test plan
==================

Lena-PMC is tested at two levels. The hardest units have testbenches of
their own, and the whole block runs in one top-level testbench with a host
model per host port, an AXI4 memory model per media port and an APB master.
Every top-level run feeds the transfers at the ports to a transaction-level
reference model, which checks every response. The tests are directed or
random on fixed seeds, start from random initial state and run with
assertions on. ``make test`` builds and runs all of them, and a test passes
when the simulator exits 0 and prints ``TEST PASSED``.

A test sets the latency, backpressure and reordering of each memory model,
marks lines that return poison or errors, and can hold the R beat of chosen
lines, with the later R beats of the same ID behind it, until it lets them
go. The hold keeps a read between its AR and its R for as long as a test
needs, which a fixed latency cannot do exactly.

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
                  with or without poison, cleared by the host's BIRSP or by
                  its own next request to the line
BIs               one entry per open BIREQ of each host, keyed by line and
                  by BI id
dirty data        the data of each dirty BIRSP, kept as a write of the line
                  until media receives it or a later write replaces it
================= ==========================================================

Decode uses the plain ``/`` and ``%`` operators on the offset, so the
modulo-3 interleaves are checked against an implementation that shares
nothing with the RTL. A request is classified when it is sent as allowed,
denied (decode miss, reserved opcode, firewall) or either. Either is used
only where the specification leaves the outcome free, that is for a request
in flight while a mailbox command on its extent runs. A read that the model
has seen reach media, or a write seen on the W channel, has passed the
firewall and must then be served normally.

A decoder commit or uncommit that may be carried out opens a race window for
its host, from the CONTROL write to the first DEC_STATUS read of that decoder
that returns BUSY 0. The model gives a request of the host two decodes, one
with the decoder state before the command and one with the state after it,
when it is sent inside the window or is still without a response at the
CONTROL write. Both decodes are entered in their lines, and equal ones count
once. A request answered before the write keeps the old decode and one sent
in or after the BUSY read takes the new one. The model then takes the decode
that the device used from what it sees. A write matched on the W channel of a
line takes that line's decode. A write answered with no media write takes a
decode miss or denial when the NDR carries poison. A read takes the first
decode whose checks its DRS passes, and a DRS that passes none is an error.
Every later check of the request follows the decode taken. A command refused
with a status other than ``DEC_ST_OK`` withdraws the new decodes, and a
request already answered with one of them is an error. A lock, an action
that is refused at once and a command that the checks must refuse change no
decode and open no window. While a write is still between its decodes, a
read of the same host on one of its lines is not bounded by it and may
return its data. A read that may reach two lines, and a racing write that
has not reached media, are not marked by a BIREQ until their decode is
known, and the host's copies of every line they may reach count as given up
from their send.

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

A tag is outstanding from the cycle of its REQ to the cycle in which the
valid of its response is high. The monitor reports the REQs and BIRSPs of a
cycle first, then the media transfers, then for each host its NDR, DRS and
BIREQ. The model holds a REQ whose tag is outstanding. When a response of
that tag is reported in the same cycle, the model opens the held REQ as a new
request right there, ahead of the BIREQs of the cycle, so that a shared read
that reuses a tag meets a BIREQ of its cycle as a read with a free tag does.
A writeback opened this way whose host held the line exclusive at the start
of the cycle, and gave it up to a BIRSP of the same cycle, is marked as
answered through that BI, as it would be if the REQ had been opened first. A
REQ still held at the end of the cycle (``cycle_end``) is a duplicate, it is
dropped, and its ``ERR_TAG_DUPLICATE`` record (host port, host, tag and HPA)
is added to the records that the tests match.

Each mismatch is printed at once as one line with host, tag, HPA, expected
and seen values, and ``final_check`` returns the error count. The test
fails when it is not zero.

After a reset the model treats every extent as SANITIZING and keeps the
media contents. An extent given out again by ADD_EXTENT reads as zero, and
the model checks independently that the device wrote zeros to every line
of it first.

Port rule monitors
------------------

Beside the model, tb_top runs monitors (dv/tb/lpc_port_monitors.svh) that
check timing rules of the Credits, Media ports and Reset sections in every
top-level test and after every reset. They number the cycles after a reset
as the specification does, cycle 1 starting at the first rising edge that
samples ``rst_n`` high, and they call ``tb_fail`` with the rule and both
cycle numbers.

======================== ==========================================================
Rule                     Check
======================== ==========================================================
initial credits          no REQ or BIRSP credit before cycle
                         ``NUM_MEDIA x MEDIA_EXTENTS`` + 2 (cycle 3 without
                         ``FEATURE_DC``), then every host's REQ credit high for
                         ``REQ_CREDITS`` cycles and its BIRSP credit for 4 cycles
                         from that cycle. A host whose regulator was enabled
                         since the reset must get its first REQ credit in that
                         cycle, and the regulator may withhold the rest.
response credits         an NDR, DRS or BIREQ is sent only while the device holds
                         a credit of that host and channel, counting a credit
                         returned in cycle t from t + 2, losing one returned in
                         cycle 1, and failing a host that returns more than 64
REQ and BIRSP credits    a host sends a REQ or BIRSP only with a credit, which it
                         may spend in the cycle of its return
media ready              ``bready`` and ``rready`` low in reset and in cycles 1 and
                         2, ``bready`` high in every cycle from cycle 3, and the
                         cycles from cycle 3 with ``rready`` low never more than
                         the reads that can have been forwarded (below)
media ID                 while ``arvalid`` or ``awvalid`` is high, the ID equals
                         the low ``MEDIA_ID_WIDTH`` bits of the line number
media payload            ``AxLEN``, ``AxSIZE``, ``AxBURST`` and ``wlast`` stay
                         stable until ready, beside the checks of the memory
                         model on ID, address, data, strobes and the fixed burst
                         fields at the handshake
======================== ==========================================================

Forwarding is not visible at the ports, so the ``rready`` check uses an upper
bound. A read counts as possibly forwarded once its interval from REQ to DRS
overlaps the interval from REQ to NDR of a full write (``WR`` with a meta other
than ``WB``) to the same media line, decoded by the model. Every forwarded
read counts, and a read that media served can count too, so in a test with
many such overlaps an extra ``rready`` low cycle can go unseen. A test without
them allows no ``rready`` low cycle at all.

Exact credit return at t + 2 holds only in an idle device, so ``credit_return``
switches it on while it sends isolated requests. The 16-cycle bound of error
records and the cycles of the corrected-error threshold need register reads in
known cycles, so ``ras_record_bound`` and ``ras_ce_timing`` take them from the
monitor's log of APB reads, each with the cycle in which the device carried it
out.

For a stray BIRSP sent in cycle t to an empty buffer, the specification does
not say whether the BIRSP reaches the head of the buffer in cycle t or t + 1,
so ``ras_record_bound`` accepts both. It checks that no record counts before
t + 2 and that one counts from t + 17. The initial credits are checked against
the cycle that the Reset section gives, not against a read of
``STATUS.READY``.

Configurations
--------------

The top-level builds are listed in ``dv/tests/configs``, and the verification
document (section Top-level builds) gives the parameters of each, the target
that runs it and the tests it runs. In ``h8m3`` a home has 64 snoop-filter
sets, so 17 lines 64 lines apart fill a set, and its 32 extents per port hold
the lines that the eviction tests use. In the default build a port holds
4,096 lines against 512 sets of 16 ways, so no snoop-filter eviction can
happen there, and the eviction tests run on ``h8m3``.

Top-level tests of the data path
--------------------------------

======================= ============================================================
Test                    What it checks
======================= ============================================================
private_read            reads with every meta value, blocking and with many tags in
                        flight, from every host
private_write           full and partial writes of every mask shape, merging,
                        writebacks of lines taken exclusive
forwarding              reads right behind full writes, write-read-write-read on one
                        line, reads behind partial writes
same_line_hosts         several hosts writing and reading the same lines through
                        different HPAs
same_line_race          two requests to one line at every small gap and media
                        latency
deny                    decode misses, unowned and unallocated extents and opcode 3
                        beside allowed traffic, with their error records
dup_tag                 a second request with an outstanding tag is dropped and the
                        first completes once
credit_return           in an idle device with the regulators disabled, the REQ
                        credit of every REQ and the BIRSP credit of every BIRSP in
                        exactly the second cycle after it and in no other cycle,
                        for single reads and writes of every host, bursts of one
                        REQ per cycle to distinct homes and stray BIRSPs four or
                        more cycles apart (default and minimal builds)
reset_idle              power-up from random initial state with every input of the
                        device held at 0 from time 0 through reset and for four
                        times the reset walks (extent table and snoop filter)
                        after it, with every bound assertion armed from the
                        release of reset. No NDR, DRS or BIREQ may be sent, and
                        each host must see exactly ``REQ_CREDITS`` cycles with a
                        REQ credit. The inputs are then let go, a second reset
                        is applied and a write and a read must complete (default
                        and minimal builds, two seeds each)
req_on_credit           host 0 queues 160 reads to media port 0 while its
                        ``arready`` is held low, until the host holds no REQ
                        credit for 200 cycles. Once ``arready`` rises the host
                        sends each further REQ in the cycle in which its
                        ``host_req_credit`` is high, which the specification
                        allows (section Credits). At least 8 must go so, and
                        every read completes without poison (minimal build)
birsp_on_credit         host 0 reads 24 shared lines spread over every media port
                        with RD S, host 1 writes all 24, and host 0 answers each
                        BIREQ one cycle after it arrives. Once it holds no BIRSP
                        credit it sends each further BIRSP in the cycle in which
                        ``host_birsp_credit`` is high. At least 4 must go so,
                        every write completes and host 0 then reads the new data
                        (default build)
tag_reuse               every host streams reads, writes and partial writes and, in
                        70% of the cycles with an NDR or DRS, sends a new request
                        with that response's tag in the same cycle (at least 20
                        per channel and host). Then each host in turn holds back
                        its NDR and DRS credits, and for three writes and three
                        reads lets one credit back and sends a second REQ with the
                        waiting tag so that it arrives exactly one cycle before the
                        response, while the other hosts keep streaming with tag
                        reuse. Each second REQ must be dropped with one
                        ``ERR_TAG_DUPLICATE`` record that the model expects, and
                        the first request must complete once. On builds with the
                        snoop filter every host then streams again while its
                        reused tags go to RD S, RD E and, for a line it holds
                        modified, WR WB on six lines per port of a region shared
                        by every host (at
                        least 20 shared reads and 5 writebacks per host). It runs
                        on the default, minimal and h8m3 builds
miss_hold               48 decode misses of a host that holds back its NDR and DRS
                        credits for 600 cycles fill the host port's local response
                        queues, and every miss completes with poison once the
                        credits return
media_poison            RUSER poison, SLVERR and DECERR reads, write errors, a
                        partial write keeping poison and a full write clearing it,
                        corrected reads counted per port
axi_backpressure        random traffic with every AXI channel and the host credits
                        stalled at random
interleave3_top         3-way interleave at the top of the HPA space and of the
                        media ports, with the AW address of each line
interleave_sweep        one decoder for every way count the build allows and every
                        granularity from 256 B to 16 KB, with the AW port and
                        address and the read-back data of both ends of the first
                        and last chunks of each window
reads_in_flight         reads in flight at one slow media port up to the read
                        buffer size. It reads random lines, and a read that waits
                        behind another read of its line holds a tracker entry
                        without an AR, so 64 reads need 64 distinct lines at once
                        (interface specification, section Media ports). Seed 17
                        reaches 63 and fails. Its random stream changed when
                        tb_top gained a cover module of the model.
reads_in_flight_orders  Media port 0 holds every R while reads of private lines
                        arrive there, with random gaps, lines and meta. The reads
                        come from one host whose quotas cover the home and whose
                        reserve is 0, its reset value or the whole home while every
                        other reserve is 0, then from every host at the reset
                        settings with 24 reads each, and then from every host with
                        12 writes to other lines mixed in among its 24 reads. In
                        each case, once no AR has come for 400 cycles, exactly 64
                        reads (the read buffer, or the tracker when it is smaller)
                        are outstanding at the port. A fourth case repeats the
                        second with one host reading its first line twice. The
                        second read waits behind the first and holds its entry and
                        its room, so exactly 63 are outstanding. Five seeds give
                        five orders of arrival.
home_stall              one stalled home and a host's requests to the other homes
reset_traffic           reset in mid-traffic and accesses in the first cycles after
                        it, a second reset during the zeroing
random                  random traffic with random media and host settings
perf_read               read throughput of 4 hosts at 8 ways and 256 B, printed
                        beside its target in the interface specification,
                        section Performance
perf_mix                the same with a 2:1 read-to-write mix, beside its target
latency                 uncontended read latency, REQ to AR and R to DRS, beside
                        the budgets of the same section
default_build           the ``stock`` build while its reset zeroing runs: build
                        registers, every extent SANITIZING and refused by
                        ADD_EXTENT, decoder commits and refusals at the 256 MB extent
                        size, denied reads and writes, decode misses and their error
                        records, and the first zero writes on every media port (one
                        extent per home, each line once, zero data, every strobe,
                        no poison)
======================= ============================================================

Top-level tests of the configuration path
-----------------------------------------

These tests drive the APB port with the configuration tasks of the
testbench and check the results themselves, besides the model. In every run
the bound checker of ``lpc_regs`` checks the handshake: one wait state after
a setup cycle, at most two when the setup cycle fell in reset, ``apb_pready``,
``apb_pslverr`` and read data only in the cycle that completes a transfer,
one register-bus cycle per transfer, and a transfer held stable by the
requester from its setup cycle to its completion.

================= ============================================================
Test              What it checks
================= ============================================================
cfg_regs          reset value of every register of the map, every decoder
                  register, read-only registers ignoring writes, writable
                  bits of read-write registers, write-only registers reading
                  zero, write-one-to-clear of IRQ_STATUS and the irq line,
                  byte strobes, PSLVERR and zero data at every hole of the
                  map, and reset of written registers
regs_header       every register of sw/include/lpc_regs.h at its offset and
                  idle value, and its access type, on the default, minimal,
                  range_min and h2m16 builds
cfg_decoder       each commit check (alignment of base, size and DPA base, a
                  size that is zero, not a multiple of ways times the extent
                  size or past the end of the port, way and granularity codes,
                  a target at NUM_MEDIA, a repeated port, HPA overlap, and
                  per-port DPA overlap, also with the ports in swapped
                  positions), the cases that must be accepted beside them,
                  read-only fields of a committed decoder, every row of the
                  CONTROL table, traffic through 3-, 6- and 12-way decoders up
                  to the last line of the window, reset of every decoder, and
                  PSLVERR on a CONTROL write during a long uncommit
cfg_mailbox       NOP, unknown commands, UNSUPPORTED in the minimal build,
                  every BAD_ARGUMENT and BAD_INDEX case including 32-bit
                  wrap, BAD_STATE for ADD and RELEASE with nothing changed,
                  the order of the checks, shared ADD, MB_RESULT kept on a
                  refused GET, arguments copied at the doorbell, PSLVERR on a
                  doorbell before READY and while busy, MB_DONE and irq
cfg_release       reads at media when RELEASE_EXTENT completes are served with
                  their data, requests after it are denied, the extent stays
                  RELEASING while reads drain, then becomes FREE
cfg_release_reads on the default and h8m3 builds, eight reads of the owner to
                  one extent whose AR has reached media while the media model
                  holds their R beats, and RELEASE_EXTENT completed while they
                  wait. The extent stays RELEASING with no zero write and no
                  SANITIZE_DONE for 400 cycles, the owner's reads and writes
                  are denied with their ``ERR_DENIED`` records, the held reads
                  then return their data without poison, the zero writes
                  start only after the last held R and write every line once,
                  the extent passes SANITIZING to FREE with SANITIZE_DONE, a
                  new owner reads zeros and the old one stays denied
cfg_release_drain six extents of one port released in one command while
                  reads of each wait at slow media, more than the home's
                  drain queue of four holds. The reads return their data, and
                  every extent becomes FREE and denies its old owner
cfg_sanitize      SANITIZE_BUSY, SANITIZE_DONE, states up to FREE, a
                  poisoned line cleared by its zero write, and a new owner
                  that reads zeros only
cfg_reset_stale   reset while the extent is ALLOCATED, RELEASING or half way
                  through SANITIZING, with the media keeping the old data.
                  ADD right after READY returns BAD_STATE, the extent is
                  SANITIZING, and after zeroing the new owner reads zeros
cfg_uncommit      DEC_ST_SHARED_BUSY while a shared extent in the decoder's
                  range is ALLOCATED, RELEASING or SANITIZING, decoding kept
                  after the refusal, OK once every such extent is FREE, and OK
                  over private extents
decode_race       one host sends up to one read, write or partial write a
                  cycle, 70% of them to a 2-way window of decoder 1 and the
                  rest to a committed decoder, from 150 cycles before to 150
                  cycles after each of five commands on decoder 1: a commit,
                  an uncommit, a second commit, a lock and an uncommit of the
                  locked decoder. The model checks every response (see
                  Reference model and scoreboard). The test sorts the window
                  requests into those answered in or before the first access
                  cycle of the CONTROL write, those sent in or after the last
                  access cycle of the DEC_STATUS read that returned BUSY 0,
                  and the others, and needs each group to be non-empty. The
                  commits and the uncommit must leave the model with racing
                  requests that it accepted, the lock and the refused uncommit
                  with none
cfg_errors        order of one producer's records, 32 kept and the rest
                  counted at a full FIFO, poison on two ports in one cycle
                  with both records kept, the fields of a firewall record,
                  ERR_NONEMPTY and ERR_DROP, and reset of the records
cfg_bg_progress   an extent on a port that four hosts flood with reads and
                  writes becomes FREE within 34 cycles per line plus 3,000
                  cycles, while the home keeps serving the hosts
cfg_reset_release the release of cfg_release_drain rung without waiting, and a
                  reset while the fifth extent waits at the home's full drain
                  queue and ``MB_STATUS.BUSY`` is set. After reset every
                  extent is FREE with no host, mapped again it reads zeros and
                  takes writes, and the same release then runs to its end
cfg_decoder_lock  decoder 0 of host 0 committed with ``CONTROL`` = 3, then
                  ``CONTROL`` written 0, 1, 3, 2, 3, 1, 0 and 3. After each
                  write the first ``DEC_STATUS`` read must show ``BUSY`` 0 and
                  the state of the action table (section Decoders): 0x003
                  after the commit, 0x903 from the first refused uncommit on,
                  because every later write is either refused with
                  ``DEC_ST_LOCKED`` or an action of none. ``CONTROL`` must
                  read 3, and a write and a read through the decoder must
                  complete after every step (default and minimal builds)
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
qos_isolation        Every host's region is on media port 0. Hosts 1 to 3 read at
                     20% of port rate, first with host 0 idle and then with host
                     0 flooding reads at full port rate and no regulator limit.
                     Each light host's 99th-percentile latency, from the cycle
                     the read is queued at the host to its DRS, must stay within
                     1.5 times its value alone (default and minimal builds).
qos_isolation_sweep  The isolation figure measured as the interface
                     specification, section Performance, describes, once for
                     each of ``+STIMULI`` stimuli (40 in tests.list) in one
                     run. Every host sends each request in the cycle in which
                     it gets its REQ credit and returns 64 NDR and DRS credits
                     at once. In every cycle
                     each light host offers a RD NC with probability 0.2 on a
                     line that it is not already reading, and its latency runs
                     from the cycle of the offer to the cycle of the DRS. A
                     stimulus is 4,000 cycles with host 0 idle, 1,000 cycles of
                     host 0 flooding reads with up to 1,024 outstanding, and
                     4,000 measured cycles beside the flood, with every QoS
                     register at its reset value. The test prints each light
                     host's p99 alone and beside the flood, the ratio, the
                     bursts of 12 offers within 40 cycles and the worst ratio
                     of the run, which must be at most 1.5 for every light host
                     of every stimulus (default and minimal builds).
qos_isolation_burst  Host 0 floods reads at home 0, hosts 1 and 2 read one line
                     every 6 cycles (about 9 reads each in flight) and host 3,
                     after reading at the same pace, sends 12 reads 3 cycles
                     apart. Host 3 then holds about 21 reads, within its
                     reset quota of 24 and the pool that host 0's 24 leave,
                     so no read of the burst waits for one of host 3's own
                     reads to finish. The slowest
                     read of the burst, from its offer to its DRS, must stay
                     within 1.5 times the slowest read of the same burst with
                     host 0 idle. The test prints the offer to AR and offer to
                     DRS cycles of every read of the burst (default and minimal
                     builds).
qos_regulation       Each host is regulated to 5%, 20%, 50% or 90% of a line per
                     cycle with a request always waiting. The REQ transfers in
                     every 10,000-cycle window that starts in a 22,000-cycle
                     record, one window per cycle, must be within 3% of the
                     programmed rate.
qos_regulation_low   Each host is regulated to 0x00DB, 0x0100, 0x0290 or 0x0800
                     (0.33% to 3.1% of a line per cycle) with a burst of 255, 0, 8
                     or 32, enabled while it is idle by one ``REG_CONTROL`` write,
                     or with ``+BURST_BEFORE_ENABLE`` by a write of the burst and
                     then one of ``ENABLE``. The host then always has a request
                     waiting. Its credits over the 34,000-cycle record must be
                     those of a bucket full at the enable plus the rate, at most
                     two lines fewer or one more. Every 10,000-cycle window that
                     starts after the host has sent ``REQ_CREDITS`` + max(BURST,
                     1) requests, one window per cycle and at least three end to
                     end, must be within 3% of the programmed rate, which is one
                     line at 0x00DB.
qos_level            every load level 0 to 3 on NDR and DRS from the home
                     thresholds of either occupancy, from the regulator (k
                     requests at rate 0 leave k - 1 credits owed), and the larger
                     of the two, and level 0 when idle with reset settings
qos_weights          Four hosts flood reads at media port 0, which takes an AR on
                     half the cycles. The tracker quotas beyond four entries per
                     host are shared by weight, so that every host keeps reads
                     queued at dispatch. Each host's share of the reads must be
                     within 5% of w(h) / (sum of w) for weights 1, 2, 4, 8 and 0,
                     3, 1, 15 and equal weights.
qos_drs_hold         Host 0 returns no response credit for the whole run while it
                     floods reads over every home. Every other host must complete
                     reads in every 1,000-cycle interval.
qos_drs_forward      Host 0 returns no response credit and reads lines of a
                     shared extent right behind host 1's full writes, while host
                     1 streams reads of its own region at the same home. Host 1's
                     own reads must complete in every 1,000-cycle interval. The
                     minimal build does not track the lines, so there the reads
                     are forwarded.
qos_forward_copy     Host 0 returns no response credit and reads 160 lines right
                     behind host 1's full writes, a few of them written again
                     behind the read, while host 2 reads its own region at the
                     same home. Host 2's reads and host 1's writes must complete
                     in every 1,000-cycle interval, and after host 0 returns its
                     credits the model checks every read. In the minimal build
                     the reads are forwarded, each through a copy into a
                     read-buffer slot of host 0 while it has room.
qos_edges            rate 0 stops the host once its credits are spent, a rate of
                     one line per cycle runs it as fast as no regulator, a rate
                     written above one line reads back as one line, a burst of
                     one and of eight after an idle time, rate changes under
                     traffic within the credit bound of the specification,
                     tracker and read-buffer quotas lowered and raised under
                     traffic, seen as the reads outstanding at media
qos_hold_credits     Every host but the last holds back its NDR and DRS credits
                     behind a full backlog of reads and writes that visits every
                     home in turn. The last host reads and writes its private
                     lines with 8 requests in flight, first alone and then beside
                     them. Each of its requests must complete within the wait
                     limit below, some at every home, and its rate beside the
                     held credits is printed against its rate alone. The credits
                     then return, and every request of every host must be
                     answered once (default and minimal builds).
qos_quota_lower      Host 0 holds back its NDR and DRS credits behind a full
                     backlog of reads on every home while media port 0 takes no
                     AR, so every read that home 0 takes waits at AR. Its quotas
                     are then lowered to 4 and its reserves to 2, below what it
                     holds, and the port runs again. Exactly the reads that home
                     0 had taken (the smaller of its quota and its reserve plus
                     the whole pool) must reach AR before host 0 returns its
                     credits, and no new one. Hosts 1 to 3 keep every request
                     within the wait limit throughout, off port 0 while it is
                     stopped. Every request of host 0 completes, and once those
                     sent before the lowering are answered, host 0 has at most 4
                     reads at any media port. The reset values are then written
                     back under traffic (default and minimal builds).
qos_shared_hold      Hosts 0 and 1 share one extent per media port with host 3.
                     In the default build host 0 holds a line of every port
                     modified and host 1 another shared. Hosts 0 and 1, which
                     advertise two credits per channel, hold back their NDR, DRS
                     and BIREQ credits with requests open on two more shared
                     lines per port and a full backlog on their private lines.
                     Host 3 sends two requests per port to those shared lines,
                     which may wait, while hosts 2 and 3 read and write their
                     private lines with 6 requests in flight, each within the
                     wait limit. Once the credits return, every request completes
                     once. The minimal build has no snoop filter, and its lines
                     are shared through decoders of several hosts that map the
                     same media, so there the shared requests wait only behind
                     the open requests of hosts 0 and 1 on their lines (default
                     and minimal builds).
qos_reserve_regs     reset value of every TRACKER_RESERVE and RBUF_RESERVE, holes
                     past the last host, a write cut to what the other reserves
                     leave, a lowered reserve that leaves room for another, byte
                     strobes applied before the cut, and the reset values again
                     after a reset (default and minimal builds)
birsp_flood          Every host's region is on media port 0, as in qos_isolation.
                     Hosts 1 to 3 read and write it at 20% of port rate, first
                     alone and then while host 0 sends a BIRSP whose id names
                     home 0 and no BI in every cycle that its four BIRSP credits
                     allow. Each light host's 99th-percentile read latency must
                     stay within 1.5 times its value alone, and every request
                     must be answered once. Host 0 then sends three such BIRSPs
                     to every home in turn. Each BIRSP must leave one
                     ``ERR_BI_UNEXPECTED`` record with the fields of
                     Back-invalidate or one count in ``ERR_DROPS``, every record
                     of the second part must be kept, and the BIRSP credits must
                     all come back (default and minimal builds).
qos_bg_reserve       Hosts 0 to 2 hold back their NDR and DRS credits behind a
                     full backlog of reads and writes, two writes in three, on
                     every home and on media port 1 for every other request,
                     until no host can send. Host 3 then releases its extent on
                     port 1, which must be FREE within the zeroing limit below.
                     The scrub then starts at interval 2 and must reach line 32
                     within the scrub limit below, with the credits still held.
                     Before this, the test checks from the unanswered reads that
                     every home's read-buffer pool still has room. Once the
                     credits return, every request completes once. The minimal
                     build has no background op, so there the test checks only
                     that RELEASE_EXTENT returns UNSUPPORTED, that
                     ``SCRUB_CONTROL`` answers PSLVERR and that every request
                     completes (default and minimal builds).
qos_scrub_rbuf_full  Every ``RBUF_RESERVE`` is 0 and every ``RBUF_QUOTA`` the
                     whole read buffer. Every host holds back its NDR and DRS
                     credits behind reads over every home, sending a read to a
                     home only once its previous read there has reached AR, until
                     every home refuses a read of every host. With the reserves
                     at 0 this means that the hosts hold every read-buffer slot
                     (and every port has at least ``READ_BUF_SLOTS`` unanswered
                     reads past AR). The scrub then starts at interval 2 and must
                     reach line 32 within the scrub limit below, with the credits
                     still held, and log one ``ERR_SCRUB_POISON`` record per port
                     for a poisoned line. Once the credits return, every request
                     completes once. The minimal build checks the full read
                     buffers, that ``SCRUB_CONTROL`` answers PSLVERR and that
                     every request completes (default and minimal builds).
media_bg_bound       Media port 1 raises AWREADY, WREADY and ARREADY in one cycle
                     of every 51 while the scrub reads every port at an interval
                     of 2 and the zero writes of a released extent wait there.
                     Host 3 reads its own lines on the port, two at a time, and
                     each read must reach AR within the background bound below.
qos_reset            reset in mid-traffic with every regulator, quota and weight
                     changed, REG_RATE written in the first cycle after reset, a
                     request sent with each host's first credit, one credit only
                     for a host at rate 0, and every QoS register at its reset
                     value
ras_record_loss      Poisoned reads and failing writes run at full rate over
                     every media port, with R and B errors in the same cycles and
                     nothing popped until the end. The records read out plus
                     ``ERR_DROPS`` must equal the poisoned responses.
ras_scrub_rate       the interval between scrub reads at every port against a
                     programmed 37 cycles, reads in line order, then one pass at
                     the shortest interval reading every line of every port once
                     and wrapping to line 0 with SCRUB_WRAP and SCRUB_PASSES
ras_scrub_corner     poison on a line that the scrub reads while host 0 reads it
                     and then writes it partially and reads it again: both host
                     reads poisoned, the partial write without poison, one scrub
                     record, and after a full write a clean read and no record
                     on the next pass
ras_poison_host      media poison, SLVERR and DECERR on host reads, each giving a
                     poisoned DRS with the line's data and one media record with
                     every field
ras_poison_scrub     the same three kinds found by the scrub, each giving one
                     scrub record, no host response, and the poison kept in media
ras_poison_sanitize  a poisoned line of a released extent, which gets no media
                     read and no record while it is zeroed and no corrected
                     count, and whose next owner reads zeros without poison
ras_poison_partial   a partial write to a poisoned line, which gets an NDR
                     without poison and no record, with the merged line read back
                     with poison and cleared by a full write
ras_poison_deny      denied reads and writes, which get zero data and poison, one
                     ERR_DENIED record from the home, and no media access
ras_ce               corrected-error counts from host reads and scrub reads, the
                     record, CE_CROSSED and CE_THRESHOLD at the crossing and
                     never again until a clear, thresholds written at or below
                     the count, threshold 0, CE_CLEAR, CORRECTED equal to
                     CE_COUNT, other ports untouched
ras_record_bound     A decode miss, a denied read, a duplicate tag, a media R
                     error, a media B error, a stray BIRSP and a corrected-error
                     threshold crossing, one at a time in an idle device, each
                     while ``ERR_LEVEL`` is read back to back. Every read
                     carried out before event + 2 must read 0, and the first
                     one at or after event + 16 must read 1. Each event runs
                     at shifted phases until a read has fallen before
                     event + 2, and each leaves exactly its own record.
ras_ce_timing        A host read of a corrected line crosses a threshold of 1
                     while ``CE_COUNT`` and ``IRQ_STATUS`` are read in turn,
                     at shifted phases until both registers were read on both
                     sides of their edges. With R in cycle t, ``CE_COUNT``
                     must read 0 up to t + 2 and 1 from t + 3,
                     ``CE_THRESHOLD`` 0 up to t + 3 and 1 from t + 4, and irq,
                     with only that source enabled, must be low up to t + 4
                     and high from t + 5 (default and minimal builds).
ras_ce_rearm         ``CE_THRESHOLD[2]`` = 2 and two host reads with ``ruser[1]``
                     on port 2 give one ``ERR_CORRECTED`` record,
                     ``CE_CROSSED[2]`` and ``IRQ_STATUS.CE_THRESHOLD``.
                     ``CE_THRESHOLD[2]`` is then written to 4. The write logs
                     nothing and leaves ``CE_CROSSED[2]`` set, the third read
                     logs nothing, and the fourth logs a second record and
                     sets ``IRQ_STATUS.CE_THRESHOLD`` again with
                     ``CE_CROSSED[2]`` still set. ``CE_CLEAR`` then clears
                     both (minimal and default builds).
ras_media_drop       Host 0 sends 16 poisoned reads and host 1 sends 16 failing
                     writes to one media port, which holds back R and B and then
                     returns them together, so R and B errors reach one home in
                     the same cycles. With the FIFO never full, ``ERR_DROPS`` is
                     not zero, every read record is kept, and the write records
                     kept plus ``ERR_DROPS`` equal the writes.
apb_reset            Reset falls in the setup and in the access cycle of a write,
                     a read and a doorbell, with the requester abandoning the
                     transfer or holding it through the reset. PREADY must be low
                     in reset and in the first cycle after it. A held transfer
                     and a transfer started in the first cycle after reset must
                     complete within nine cycles against the reset values, and
                     afterwards the registers must hold their reset values and
                     the mailbox must work.
apb_irq              for each of the six interrupt sources, its status with the enable
                     clear, the other enables set, its own enable, a clear
                     without its byte strobe, a clear while records wait for
                     ``ERR_NONEMPTY``, and its clear, reading the irq line
==================== ============================================================

Bounded waits of the isolation tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A host whose NDR and DRS credits flow, and whose reserves are at least 1,
completes its requests to lines that it does not share with the hosts that
hold back their credits in a bounded wait (interface specification, Quality of
service). ``qos_hold_credits``, ``qos_quota_lower`` and ``qos_shared_hold``
check every request of such a host against a limit L, counted from the cycle
the request is queued at the host to the cycle of its response. The host keeps
at most K requests in flight, on lines with nothing outstanding, and K is at
most its reserve at one home. With D the media latency and H the number of
hosts,

.. code-block:: text

   L = 8 + 4 + D + 5 + K x (2H + 2)

The terms are the budget from REQ to AR of an uncontended read (8 cycles),
the four cycles by which a freed unit can be counted late, the media latency,
the budget from R to DRS (5 cycles), and for each request of the host that can
be ahead of it at one home one round of the home arbiter over every host, one
round of the dispatch arbiter at weight 1, and one cycle each of the host's
request and response channels. Writes are taken to have the budgets of reads.
No background op runs in these tests. With D = 40 and four hosts, L is 137
cycles for K = 8 and 117 cycles for K = 6. The testbench's cycle watchdog
stands behind the limit.

``media_bg_bound`` checks each host read r at the slowed media port against
the background rule of the interface specification (Quality of service,
Weighted arbitration), under which two background grants are at least 32
grants to other sources apart while a host op waits. Let S(r) be the scrub
reads (ARs that are not host reads), Z(r) the zero writes (AWs to the
released extent) and A(r) the host reads that the port takes after r's REQ
and before r's AR, and E the tracker entries of a home (64). Then

.. code-block:: text

   S(r) <= E + 6 + floor(A(r) / 32)
   Z(r) <= E + 10 + S(r) + A(r)

At most E background ops are in the home when r arrives, at most 4 more are
taken while r travels to the home and one while r waits at the head of its
request FIFO, and once r is in its host's read queue at most 1 + floor(A / 32)
scrub reads go ahead of it. The zero writes add the AW handshakes that share
the ready cycles of r's wait, which is why AWREADY and ARREADY are raised in
the same cycles. A read that is still waiting when either count passes its
bound fails at once, so the test ends without the watchdog under a rule that
counts cycles.

``qos_bg_reserve`` bounds one background op at a home whose hosts all hold
back their credits. With D the media latency, an op waits at most 33 picks
under the background rule at the home and 33 grants at the media channel,
takes the REQ to AR budget (8 cycles) to reach media, D cycles there and the R
to DRS budget (5 cycles) for its response to free its entry, and its unit
returns to the pool at most 8 cycles later. Ops are counted one at a time, as
a reserve of one unit allows, so for an extent of N lines and a scrub interval
I

.. code-block:: text

   B = 33 + 33 + 8 + D + 5 + 8
   zeroing limit = N x B + 1000
   scrub limit   = 32 x (I + 2 x B)

The 1,000 cycles cover the mailbox commands and the polls of GET_EXTENT. A
scrub line may wait for one zero write as well, because a home that has both
takes them in turn. With D = 40, N = 256 (16 KB extents) and I = 2, B is 127
cycles, the zeroing limit 33,512 cycles and the scrub limit 8,192 cycles.

``qos_scrub_rbuf_full`` holds the scrub to the same limit, 8,192 cycles for 32
lines at I = 2, while the hosts hold every read-buffer slot of every home. The
same B applies, because a scrub read takes no read-buffer slot and holds only
its tracker entry (the background entry or a unit of the pool) until its R
beat arrives, so the held slots never hold it back.

Unit tests
----------

============= =================================================================
Testbench     What it checks
============= =================================================================
common        FIFO, round-robin arbiter, RAM wrappers, credit counters and
              reset synchronizer against models, with resets in mid-traffic
ram           ``lpc_ram_1r1w``, ``lpc_ram_1rw`` and ``lpc_fifo`` at the shapes
              of the builds (see below). Random reads, writes and idle cycles
              run in phases of back-to-back reads, single reads held over long
              runs of idle cycles and of writes to the read address, reads in
              the cycle after a write of their address, and, for
              ``lpc_ram_1r1w``, a read and a write of one address in one cycle.
              ``rd_data`` is checked in every cycle from the cycle after a read
              up to the cycle after the next read. FIFO level, flags and head
              are checked in every cycle through fill, drain, hold, idle and
              streaming phases and three resets in mid-traffic, each followed
              by a push in the first cycle after it.
addr_decode   forward and reverse decode against a model for every way count
              and granularity, and the commit checks
host_side     host ports, decoders and crossbars together: credits, tag
              table, duplicate tags, response arbitration, BIREQ routing,
              REQ credits of regulated hosts against their rates, and BIRSPs
              that no BIREQ asked for (ids of homes in and outside the build,
              beside duplicate tags), each of which must reach no home and
              leave exactly one ``ERR_BI_UNEXPECTED`` record with source
              ``SRC_HOME`` when its id names a home of the build
home          The home slice runs with an AXI model. It checks budgets, one op
              per cycle, ordering, firewall and responses, and that AR and AW
              are each one 64-byte INCR beat. With media holding every R,
              exactly as many reads must be outstanding as the smaller of the
              read-buffer slots and the request entries. This is checked for
              one host whose quotas allow every slot, for every host at the
              reset quotas with and without writes queued, and for two hosts
              whose quotas add up to the slots, each in five arrival orders,
              and with one read fewer when a host reads one line twice. Host 0
              then holds its DRS credits at a read-buffer quota of 4 while host
              1 writes a line that host 0 reads, nine times at a tracker quota
              of 8, and reads another line, and all of this must finish within
              3,000 cycles. Every host then holds its NDR credits with every
              request entry held by its writes, while six zero writes must each
              be taken within 400 cycles and complete. Next every host holds
              its DRS credits with every read-buffer slot held, and a scrub
              read must be taken, reach AR and complete within 400 cycles and
              two zero writes must complete, all with the credits still held.
              ``media_rready`` is never low for two cycles in a row. The
              configuration ``sf`` adds shared extents with RD NC, S and E, a
              BI responder that answers clean after up to 200 cycles, two
              snoop-filter sets with 30 lines each so that ways are evicted
              while BIs are out, the added latency of a conflict-free shared
              read, and directed dirty and poisoned BI answers, including the
              eviction of ways whose lines a host holds modified, half of them
              poisoned. Every ``ERR_BI_POISON`` and ``ERR_BI_UNEXPECTED``
              record of the pipeline is matched by type, host, tag, port and
              address against the answers sent. A poisoned clean answer poisons
              nothing and logs nothing, a poisoned dirty answer under a full
              write is dropped and logged, and stray answers (free request and
              eviction slots, a slot above the engine's, a second answer) write
              nothing to media. A read whose dirty BI data gets SLVERR on its
              media write gets a poisoned DRS with zero data while media keeps
              its old line.
sf            snoop filter and BI engine against a model of the
              specification's decision table, BI slots and wait queues:
              stalls, full sets, evictions, every way busy, writebacks, dirty
              and poisoned answers, random traffic on a few hot sets with
              slow hosts, and stray BIRSPs (free slots, hosts that were not
              targets, repeated answers, and a late answer whose slot was
              launched again for another line), each of which must leave
              every slot and way unchanged
tracker       Hazard chains and release points are checked against a reference
              order of each line, with background and configuration ops.
              Forwards are made only while the reading host has read-buffer
              room, and a read without room is served from media after the
              write, with the next write on the line behind it. A background op
              under a host flood is passed over by at most 32 host requests.
              With background ops always offered while the tracker frees an
              entry about once in 40 cycles, no two background ops are taken
              during one host head's wait with fewer than 32 other ops between
              them. Every request entry is filled with a read held at media,
              the free count reaches 0, and every entry is free again after the
              R data. The configuration ``full2048`` (one home of 2,048 request
              entries and the four eviction entries above them) runs only that
              fill, with a free count of 2,048 before and after it.
media         Media dispatch and data buffers are checked for AXI ID
              allocation, reordered responses, reads in flight, forwarding
              through a copy into a read-buffer slot, AR shares by weight, the
              home level on every response, and a host whose DRS room is held
              low for a whole phase, with other hosts' writes forwarded to it,
              while the other hosts' reads keep completing and the held host
              stays within its read-buffer room (the testbench holds a host
              read at its read-buffer quota where the home arbiter would). A
              background read under a host flood at 60% ``media_arready`` must
              be issued within 34 host ARs of its dispatch (32 host picks after
              it reaches the head, the read in the AR register and the one
              picked as it is dispatched). At least 4 scrub reads must complete
              in 400 cycles while one host with no DRS room holds every
              read-buffer slot.
qos           The regulator is checked against a model of the specification's
              bucket in every cycle (allow and level), for regulated rate over
              sliding 10,000-cycle windows at 5%, 20%, 50% and 90%, rates of
              zero and of a full line, a burst of one, a burst after an idle
              time, random settings under traffic, and reset under traffic. The
              home level is checked against the threshold rule for every level
              value, with queued counts above the request entries. Tracker
              quota flags are checked against the entries held, with
              allocations of configuration, BI, replayed and background ops
              beside the host requests and quotas lowered below use. Tracker
              reserves and pool are checked against the exact counts (never
              more held or reserved than the home has, a host below its reserve
              never held back, the pool open while it has room), with random
              reserves, reserves that fill the home, a host that frees nothing
              for a phase and a reserve lowered under traffic. The QoS
              registers are checked for reset values, strobes, the rate clamp,
              the reserve clamp, holes and reset.
config        registers, mailbox, capacity, sanitize and RAS with home
              models, see below
lpc_regs_h    on each build of ``tb_config``, the C header compiled as C99
              and C++11 against every register that APB reads after reset:
              the same set of offsets, every reset value, and the writable
              bits that the header gives, read back after a write of all
              ones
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
                  ``SCRUB_WRAP`` set, and scrub reads and zero writes in turn
irq_sources       each ``IRQ_STATUS`` source alone: set, masked, enabled,
                  cleared by its own bit only and only with its strobe
apb_reset         an access phase held over a reset (``apb_pready`` low in
                  reset, high after two wait states), a setup phase in the
                  first cycle after reset (one wait state), a write cut by
                  reset at the requester leaves the reset value
================= ============================================================

The RAM testbench (``tb_ram``) runs every shape below side by side for 8,000
cycles on one seed in one build. Each shape has its own model, an associative
array that gives the expected word from the port behaviour table of the
microarchitecture document (section RAM macros). Addresses are drawn near the
row edges of the tiling, in a small window that moves every phase, and across
the whole depth. A read of an address that was never written is not checked,
and neither is the data that it leaves until the next read. The macro and tiling
columns follow that document's tiling table, and each shape prints them with
its count of checked words by kind.

======== ============= ========================================= ===========================
Wrapper  Depth x width Macros                                    Size in the builds
======== ============= ========================================= ===========================
1R1W     16 x 638      ``fakeregfile_32x46``, 1 row of 14        host REQ FIFO
                       columns, 6 padding bits
1R1W     64 x 512      ``fakeregfile_64x64``, 1 row of 8 columns read buffer
1R1W     45 x 576      ``fakeregfile_64x64``, 1 row of 9 columns write buffer of ``h2m16``
1R1W     64 x 304      ``fakeregfile_64x64``, 1 row of 5         snoop filter of ``h8m3``
                       columns, 16 padding bits
1R1W     77 x 576      ``fakeregfile_128x64``, 1 row of 9        write buffer
                       columns
1R1W     512 x 176     ``fakeregfile_128x64``, 4 rows of 3       snoop filter of the builds
                       columns, 16 padding bits                  with 16 KB extents
1R1W     183 x 576     ``fakeregfile_128x64``, 2 rows of 9       write buffer of ``h8m3``
                       columns, the second row in part
1R1W     4,096 x 12    ``fakeregfile_128x64``, 32 rows of 1      ``home2048``
                       column, 52 padding bits
1R1W     512 x 464     ``fakeregfile_128x64``, 4 rows of 8       snoop filter of ``stock``
                       columns, 48 padding bits
1R1W     64 x 65       ``fakeregfile_64x64``, 1 row of 2         just above the flop limit
                       columns, 63 padding bits
1R1W     64 x 64       flops                                     at the flop limit
1R1W     32 x 79       flops                                     error FIFO
1R1W     16 x 4        flops                                     sanitize queue of the
                                                                 builds with 16 KB extents
1RW      2,048 x 11    ``fakeram7_2048x39``, 1 row of 1 column,  extent table of ``stock``
                       28 padding bits
1RW      512 x 11      ``fakeram7_256x32``, 2 rows of 1 column,  extent table of the
                       21 padding bits                           reduced build of
                                                                 ``make pnr``
1RW      300 x 80      ``fakeram7_256x32``, 2 rows of 3 columns, several columns
                       16 padding bits
1RW      2,600 x 40    ``fakeram7_2048x39``, 2 rows of 2         several rows and columns
                       columns, 38 padding bits
1RW      128 x 11      flops                                     extent table of the builds
                                                                 with 16 KB extents
1RW      256 x 16      flops                                     at the flop limit
FIFO     16 x 638      ``lpc_ram_1r1w`` on ``fakeregfile_32x46`` host REQ FIFO
FIFO     16 x 300      ``lpc_ram_1r1w`` on ``fakeregfile_32x46`` several columns
FIFO     3 x 1,500     ``lpc_ram_1r1w`` on ``fakeregfile_32x46`` a shallow FIFO on a RAM
FIFO     2 x 631       flops                                     crossbar request queue
FIFO     128 x 7       flops                                     a deep FIFO in flops
FIFO     1 x 8         flops                                     a FIFO of one entry
======== ============= ========================================= ===========================

Formal proofs
-------------

``make formal`` runs SymbiYosys on the proofs in ``formal/``, one folder per
proof. Each folder holds a wrapper that instantiates one RTL unit by its ports
at a small size, constrains its inputs to what the interface specification and
the neighbouring units guarantee, and states each property as an immediate
assertion. A proof with the ``abc pdr`` engine (for ``home_arb`` after
``scorr``) holds in every reachable state.
A bounded proof (``abc bmc3``, or ``smtbmc`` with yices for ``home_order``)
holds for every input sequence up to its depth, counted in cycles from reset,
and says nothing beyond it. The verification
document (section Formal proofs) describes how the target runs and fails.

.. list-table::
   :header-rows: 1
   :widths: 18 24 46 12

   * - Proof
     - Unit and size
     - Property
     - Kind
   * - rr_arb_n2 to n9
     - ``lpc_rr_arb``, 2, 3, 5 and 9 requesters
     - The grant is one requester that asks. A requester that keeps asking is
       granted after at most N - 1 grants to others.
     - unbounded
   * - media_queues_h2, media_queues_h3
     - ``lpc_media_queues``, 2 hosts with weights up to 15, 3 hosts with
       weights up to 3, 2 entries per class
     - With the pick input free in every cycle, every pick is a queued op of a
       class with room. A waiting host sees at most W x (N - 1) picks of other
       hosts (W the largest weight), and two background picks in its wait are
       at least 32 host picks apart. Waiting background is passed over by at
       most 32 host picks. In runs that take a pick in every cycle that has
       one, a host waits at most W x (N - 1) + 1 + floor(W x (N - 1) / 32)
       cycles and background at most 32.
     - unbounded
   * - home_arb_h2, home_arb_h4
     - ``lpc_home_arb``, 2 and 4 hosts
     - The proof assumes slots free in every cycle (a slot has no held
       pipeline, no waiting configuration op and tracker room). A waiting
       background op is then passed over by at most 32 slots, each of them a
       pick of another source. Two background picks in the wait of an
       eligible host are at least 32 picks of other sources (BIRSPs, replays
       and hosts) apart. The proof
       counts each host's takes from the pops as the interface specification
       gives them, and no host is popped while an eligible host had a smaller
       count in the cycle before. No count exceeds 128 plus the cycles since
       the last halving. While no eligible host has a smaller count, an
       eligible host is passed over by at most N - 1 host grants, and in runs
       where every cycle is a slot with no BIRSP or replay waiting it waits at
       most N cycles.
     - unbounded
   * - host_port_m2
     - ``lpc_host_port``, 2 homes, 8 REQ credits, tags 0 to 3
     - A response reaches the host only for an outstanding tag, and decode
       never holds two requests with one tag. A request with an outstanding
       tag logs exactly one ``ERR_TAG_DUPLICATE`` record, two cycles later.
       With host credits, an offered response reaches the host at most
       2 x (NUM_MEDIA + 1) + 1 cycles after it is offered.
     - bounded, depth 10
   * - home_firewall
     - ``lpc_home``, 2 hosts, 8 entries, 8 read-buffer slots, 16 extents of
       16 KB, 2-bit AXI IDs, FEATURE_SF = 0
     - A request taken while its host is outside its extent's mask makes no
       AR or AW to the extent, gets an NDR with poison or a DRS with poison and
       zero data, and logs exactly one ``ERR_DENIED`` record within 6 cycles.
       An allowed request logs none.
     - bounded, depth 10
   * - home_order
     - the same with 2 read-buffer slots
     - One media op (AR to R, AW to B) is open on a line at a time. Of two
       requests on a line, the second reaches media after the first (a read
       not before the AR of an earlier write, a write not before the AR of an
       earlier read, and the first W of two partial writes carries the first
       mask).
     - bounded, depth 10
   * - media_read_s2e2
     - ``lpc_media_read``, 2 read-buffer slots, 2 entries, 1-bit AXI IDs (a
       read order table of 4 nodes)
     - Reads are loaded freely on free entries and slots, and R beats arrive
       on any ID with a read outstanding. The R beat of any read, host or
       scrub, is the one its ID order gives it. A host read's beat fills its
       own slot and a scrub read's beat fills none, and the completion one
       cycle later names the read's own entry.
     - unbounded

The wrappers assume the following, each from the specification or from the
unit's neighbours. Crossbar heads, configuration ops, background ops and
media responses hold until taken. Media answers only outstanding IDs. The host
sends only with a REQ credit and returns at most 64 NDR and DRS credits. The
firewall proof watches one extent that at most one request ever names and that
no background op touches, and the order proof watches one line that at most
two allowed requests name, so every media access to them belongs to the
watched requests. Both requests of the order proof pass the firewall, and two
writes on its line are partial writes with different masks, so that their W
beats can be told apart. The media-queue proof picks nodes from a range per
class, so that the pick's class can be read from its node. The host-port
proof uses 4 tags, because its 4,096-entry tag table otherwise stalls the
solver.

To show that the bounded home proofs reach the faults they target, two
deliberate test bugs were planted by hand in a copy of the RTL, never in the
product, and both were found. A firewall that checks every request against the
mask bit of host 0 fails ``home_firewall`` at step 6, and a hazard compare
that never hits fails ``home_order`` at step 9.

The tracker is proved through ``lpc_home`` by its ports, so the proofs do not
depend on its internal structure. The snoop filter is left out of the home
proofs (``FEATURE_SF`` = 0), and the order of shared lines rests on the
simulation checkers and the protocol models.

Every property is also a concurrent assertion in the bound checker of its
unit, so it runs in every Verilator test: ``lpc_rr_arb_chk``,
``lpc_media_queues_chk``, ``lpc_home_arb_chk``, ``lpc_host_port_chk`` (tag
accounting and duplicate records) and ``lpc_home_chk`` (the firewall
against a mask model of every extent, media access only while an allowed
request or background op on the extent is in flight, and one media op per
line). The AW part of the media check runs only without the snoop filter,
because an eviction writes a line that no request names. The checkers judge
every request, extent and line, where the proofs watch one at a time, and
they bound waits in grants, because the cycle bounds of the proofs hold only
with a pick or a slot in every cycle. The order of two requests on one line
is checked only by the proof, and in simulation by the reference model's
serial order.

Cover points
------------

The cover points are ``cover property`` statements in cover modules under
``dv/coverage``, one module per unit, bound into the RTL the way the checkers
in ``dv/checkers`` are. They read the unit's own signals and add no logic to
the design. The exceptions are ``lpc_host_tag_cov``, which is instantiated in
``tb_top`` on the host ports of ``lpc_top``, because its events are defined by
the port transfers alone, and ``lpc_ref_bi_cov`` and ``lpc_model_cov``, also
in ``tb_top``, which count cases of the specification that the reference model
recognizes at the ports. ``dv/coverage/cover_points.list`` names every point
with a short description, and the tables below give the condition of each and
the tests that reach it.

A test build compiled with ``--coverage-user`` writes the counts of every run
to ``coverage.dat`` in the run folder. Verilator names a point in that file by
its module (the ``page`` field, ``v_user/MODULE``) and its label (the ``o``
field) and sums the instances of one module, so the list names a point as
``MODULE.LABEL``. A module specialized by its parameters gets a suffix after
a double underscore (``lpc_capacity_cov__T80``), which the script drops. To
print the count of every listed point, give the data files of the runs,
merged or not, to the script:

.. code-block:: text

   python3 scripts/cover_points.py build/test/top/*/run/*/*/coverage.dat

The script adds the counts of every file and fails when a listed point is
missing from the data or has a count of zero, or when a line of a file cannot
be parsed. Verilator's ``get_coverage()`` returns 0, so the counts are read
from the data files only. A point inside a feature that a build leaves out is
absent from that build's data, and the counts of the other builds stand for
it.

Each point samples on the rising clock edge. A point on a state (a queue at
full, a channel stalled) is counted only while the unit is out of reset. A
reset point is the sequence ``condition ##1 !rst_n``, which matches when the
condition holds in the last cycle before the unit's reset asserts.

The tests in the last column reached the point in the runs of the default
build and of a 4K snoop-filter build, whose tests run on ``h8m3``. Where the
point lies in a build or a test that was not run with the cover modules, the
column names the tests meant to reach it.

Corner cases
~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_firewall_cov.corner_release_busy``         An extent release reaches a home while       cfg_bg_progress, cfg_release,
                                                 tracker entries of that home are busy        cfg_release_drain
``lpc_home_cov.corner_release_reads``            An extent release reaches a home (its bank   cfg_release, cfg_release_drain,
                                                 entry's host mask is cleared) while a host   cfg_release_reads (default,
                                                 read of a host in the old mask to a line of  h8m3)
                                                 that extent has had its AR handshake at the
                                                 home's media port and not its R handshake.
                                                 Scrub reads do not count
``lpc_snoop_filter_cov.sf_writeback_stale``      A writeback that crossed a BI finds its host sf_crossing_writeback,
                                                 no longer the exclusive owner                sf_random,
                                                                                              sf_eviction_writeback (h8m3)
``lpc_snoop_filter_cov.corner_evict_all_busy``   A new line finds its set full with a way     sf_evict_all_busy,
                                                 busy for every BI request slot of the home   sf_way_wait (h8m3)
``lpc_addr_decode_cov.corner_ways_3_top``        A request to the last line of a 3-way        cfg_decoder, interleave3_top
                                                 decoder window
``lpc_media_dispatch_cov.corner_scrub_poison``   Media poison returned to a patrol scrub read ras_poison_scrub,
                                                                                              ras_scrub_corner
================================================ ============================================ ==============================

Snoop-filter decisions
~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_snoop_filter_cov.sf_hit``                  A request finds its line in the filter       cfg_errors, cfg_reset_stale,
                                                                                              home_stall
``lpc_snoop_filter_cov.sf_allocate``             RD S or RD E takes a free way                sf_birsp_dirty_poison,
                                                                                              sf_birsp_same_cycle,
                                                                                              sf_birsp_unexpected
``lpc_snoop_filter_cov.sf_evict``                RD S or RD E starts an eviction of a victim  sf_evict_all_busy (h8m3),
                                                 way                                          sf_evict_dirty (h8m3),
                                                                                              sf_eviction_hazard (h8m3)
``lpc_snoop_filter_cov.sf_wait_way``             RD S or RD E parks with no way to take or    sf_evict_all_busy (h8m3),
                                                 evict                                        sf_evict_dirty (h8m3),
                                                                                              sf_reset_evict (h8m3)
``lpc_snoop_filter_cov.sf_handover``             An eviction hands its way to the waiting     cfg_uncommit,
                                                 entry                                        sf_birsp_same_cycle (h8m3),
                                                                                              sf_evict_all_busy (h8m3)
``lpc_snoop_filter_cov.sf_bi_launch``            A request launches BIs to other holders      cfg_errors, cfg_reset_stale,
                                                                                              sf_birsp_dirty_poison
``lpc_snoop_filter_cov.sf_bi_evict``             An eviction launches BIs to the victim's     cfg_mailbox, cfg_reset_stale,
                                                 holders                                      home_stall
``lpc_snoop_filter_cov.sf_bi_sanitize``          A sanitize zero write launches BIs           cfg_errors, cfg_reset_stale,
                                                                                              sf_birsp_unexpected
``lpc_snoop_filter_cov.sf_slot_wait``            A request that needs BIs waits for a BI slot sf_birsp_unexpected,
                                                                                              sf_release_in_flight,
                                                                                              sf_sanitize_dirty
``lpc_snoop_filter_cov.sf_writeback_owner``      A writeback from the exclusive owner is      sf_crossing_writeback,
                                                 written                                      sf_random,
                                                                                              sf_eviction_writeback (h8m3)
``lpc_snoop_filter_cov.sf_birsp_last``           A BI response updates the set                cfg_mailbox, cfg_regs,
                                                                                              cfg_uncommit
``lpc_snoop_filter_cov.sf_set_stall``            A shared op stalls at P1 on a set an older   sf_birsp_same_cycle,
                                                 op will write                                sf_crossing_writeback,
                                                                                              sf_dirty_read_release
``lpc_bi_engine_cov.bi_launch``                  The BI engine takes a launch into a request  cfg_errors, cfg_mailbox,
                                                 slot                                         cfg_regs
``lpc_bi_engine_cov.bi_evict_launch``            The BI engine takes an eviction entry        sf_evict_all_busy (h8m3),
                                                                                              sf_evict_dirty (h8m3),
                                                                                              sf_eviction_hazard (h8m3)
``lpc_bi_engine_cov.bi_wait_slot``               An entry queues for a BI request slot        sf_birsp_unexpected,
                                                                                              sf_release_in_flight,
                                                                                              sf_sanitize_dirty
``lpc_bi_engine_cov.bi_wait_evict_entry``        An entry queues for an eviction entry        sf_evict_all_busy (h8m3),
                                                                                              sf_evict_dirty (h8m3),
                                                                                              sf_reset_evict (h8m3)
================================================ ============================================ ==============================

BIRSP kinds
~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_bi_engine_cov.birsp_clean``                An expected clean BIRSP                      sf_birsp_dirty_poison,
                                                                                              sf_birsp_same_cycle,
                                                                                              sf_birsp_unexpected
``lpc_bi_engine_cov.birsp_dirty``                An expected dirty BIRSP without poison       home_stall,
                                                                                              sf_birsp_same_cycle,
                                                                                              sf_birsp_unexpected
``lpc_bi_engine_cov.birsp_poisoned``             An expected dirty BIRSP with poison          sf_birsp_dirty_poison
``lpc_bi_engine_cov.birsp_unexpected``           A BIRSP that no BI expects                   cfg_errors, cfg_mailbox,
                                                                                              cfg_regs
================================================ ============================================ ==============================

Interleave way counts and granularities of decoded requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_addr_decode_cov.ways_1``                   A request decoded at 1 way                   cfg_bg_progress, cfg_errors,
                                                                                              cfg_release
``lpc_addr_decode_cov.ways_2``                   A request decoded at 2 ways                  cfg_uncommit,
                                                                                              sf_birsp_same_cycle,
                                                                                              sf_dirty_read_release
``lpc_addr_decode_cov.ways_3``                   A request decoded at 3 ways                  cfg_decoder, interleave3_top
``lpc_addr_decode_cov.ways_4``                   A request decoded at 4 ways                  sf_random, sf_random (h8m3)
``lpc_addr_decode_cov.ways_6``                   A request decoded at 6 ways                  cfg_decoder
``lpc_addr_decode_cov.ways_8``                   A request decoded at 8 ways                  apb_irq, apb_reset,
                                                                                              axi_backpressure
``lpc_addr_decode_cov.ways_12``                  A request decoded at 12 ways                 cfg_decoder (h2m16),
                                                                                              interleave_sweep (h2m16)
``lpc_addr_decode_cov.ways_16``                  A request decoded at 16 ways                 random (h2m16),
                                                                                              interleave_sweep (h2m16)
``lpc_addr_decode_cov.gran_256``                 A request decoded at 256 B granularity       apb_irq, apb_reset,
                                                                                              axi_backpressure
``lpc_addr_decode_cov.gran_512``                 A request decoded at 512 B granularity       interleave_sweep
``lpc_addr_decode_cov.gran_1k``                  A request decoded at 1 KB granularity        cfg_decoder, interleave3_top,
                                                                                              random
``lpc_addr_decode_cov.gran_2k``                  A request decoded at 2 KB granularity        interleave_sweep
``lpc_addr_decode_cov.gran_4k``                  A request decoded at 4 KB granularity        cfg_reset_stale
``lpc_addr_decode_cov.gran_8k``                  A request decoded at 8 KB granularity        interleave_sweep
``lpc_addr_decode_cov.gran_16k``                 A request decoded at 16 KB granularity       cfg_sanitize
``lpc_addr_decode_cov.decode_miss``              A request that misses every decoder          apb_irq, cfg_errors,
                                                                                              cfg_uncommit
================================================ ============================================ ==============================

Decoder command status
~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_addr_decode_cov.decoder_ok``               Decoder command status OK                    apb_irq, apb_reset,
                                                                                              axi_backpressure
``lpc_addr_decode_cov.decoder_align``            Decoder command status ALIGN                 cfg_decoder, ras_ce,
                                                                                              sf_birsp_same_cycle
``lpc_addr_decode_cov.decoder_size``             Decoder command status SIZE                  cfg_decoder,
                                                                                              cfg_release_drain,
                                                                                              interleave3_top
``lpc_addr_decode_cov.decoder_ways``             Decoder command status WAYS                  cfg_decoder, cfg_uncommit,
                                                                                              ras_ce
``lpc_addr_decode_cov.decoder_gran``             Decoder command status GRAN                  cfg_decoder, cfg_regs,
                                                                                              ras_poison_sanitize
``lpc_addr_decode_cov.decoder_target``           Decoder command status TARGET                cfg_decoder, random
``lpc_addr_decode_cov.decoder_repeat``           Decoder command status REPEAT                cfg_decoder,
                                                                                              ras_poison_sanitize, sf_random
``lpc_addr_decode_cov.decoder_overlap_hpa``      Decoder command status OVERLAP_HPA           cfg_decoder, cfg_reset_stale,
                                                                                              home_stall
``lpc_addr_decode_cov.decoder_overlap_dpa``      Decoder command status OVERLAP_DPA           cfg_decoder, cfg_regs, random
``lpc_addr_decode_cov.decoder_locked``           Decoder command status LOCKED                cfg_regs, qos_reset, sf_random
``lpc_addr_decode_cov.decoder_shared_busy``      Decoder command status SHARED_BUSY           cfg_errors, cfg_mailbox,
                                                                                              media_poison
================================================ ============================================ ==============================

Ordering, forwarding and the background age rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_tracker_cov.tracker_forward``              A read forwarded from a full write           axi_backpressure,
                                                                                              cfg_bg_progress, forwarding
``lpc_tracker_cov.tracker_chain``                A new op linked behind a live entry of its   apb_reset, axi_backpressure,
                                                 line                                         cfg_bg_progress
``lpc_tracker_cov.tracker_chain_other_host``     A new op linked behind a live entry of       sf_crossing_writeback,
                                                 another host                                 sf_dirty_read_release,
                                                                                              sf_p2_events
``lpc_home_arb_cov.home_background_aged``        A background op taken by the age rule while  cfg_bg_progress
                                                 hosts wait
================================================ ============================================ ==============================

Media responses
~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_media_dispatch_cov.media_read_poison``     R with poison in RUSER                       cfg_errors, cfg_sanitize,
                                                                                              media_poison
``lpc_media_dispatch_cov.media_read_corrected``  R with a corrected error in RUSER            apb_irq, media_poison, ras_ce
``lpc_media_dispatch_cov.media_read_slverr``     R with SLVERR                                media_poison, ras_poison_host,
                                                                                              ras_poison_scrub
``lpc_media_dispatch_cov.media_read_decerr``     R with DECERR                                media_poison, ras_poison_host,
                                                                                              ras_poison_scrub
``lpc_media_dispatch_cov.media_write_error``     B with SLVERR or DECERR                      media_poison, ras_record_loss
================================================ ============================================ ==============================

Error record types written to the FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_ras_cov.record_tag_duplicate``             ERR_TAG_DUPLICATE record                     dup_tag
``lpc_ras_cov.record_decode_miss``               ERR_DECODE_MISS record                       apb_irq, cfg_errors,
                                                                                              cfg_uncommit
``lpc_ras_cov.record_denied``                    ERR_DENIED record                            cfg_errors, cfg_release,
                                                                                              cfg_release_drain
``lpc_ras_cov.record_media_poison``              ERR_MEDIA_POISON record                      cfg_errors, cfg_sanitize,
                                                                                              media_poison
``lpc_ras_cov.record_media_write``               ERR_MEDIA_WRITE record                       media_poison, ras_record_loss
``lpc_ras_cov.record_corrected``                 ERR_CORRECTED record                         apb_irq, ras_ce
``lpc_ras_cov.record_bi_poison``                 ERR_BI_POISON record                         sf_birsp_dirty_poison
``lpc_ras_cov.record_bad_opcode``                ERR_BAD_OPCODE record                        deny
``lpc_ras_cov.record_scrub_poison``              ERR_SCRUB_POISON record                      ras_poison_scrub,
                                                                                              ras_scrub_corner
``lpc_ras_cov.record_bi_unexpected``             ERR_BI_UNEXPECTED record                     sf_birsp_unexpected
``lpc_ras_cov.record_two_in_cycle``              Two producers raise a record in one cycle    cfg_errors, qos_reset,
                                                                                              ras_record_loss
================================================ ============================================ ==============================

Mailbox commands, return codes and extent states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_mailbox_cov.mailbox_nop``                  NOP completes                                apb_irq, apb_reset,
                                                                                              cfg_mailbox
``lpc_mailbox_cov.mailbox_add``                  ADD_EXTENT completes                         apb_irq, apb_reset,
                                                                                              axi_backpressure
``lpc_mailbox_cov.mailbox_release``              RELEASE_EXTENT completes                     apb_irq, cfg_bg_progress,
                                                                                              cfg_mailbox
``lpc_mailbox_cov.mailbox_get``                  GET_EXTENT completes                         apb_irq, cfg_bg_progress,
                                                                                              cfg_mailbox
``lpc_mailbox_cov.mailbox_unknown``              An unknown command completes                 cfg_mailbox
``lpc_mailbox_cov.mailbox_ok``                   Return code OK                               apb_irq, apb_reset,
                                                                                              axi_backpressure
``lpc_mailbox_cov.mailbox_bad_command``          Return code BAD_COMMAND                      cfg_mailbox
``lpc_mailbox_cov.mailbox_bad_index``            Return code BAD_INDEX                        cfg_mailbox
``lpc_mailbox_cov.mailbox_bad_state``            Return code BAD_STATE                        cfg_mailbox, cfg_reset_stale
``lpc_mailbox_cov.mailbox_bad_argument``         Return code BAD_ARGUMENT                     cfg_mailbox
``lpc_mailbox_cov.mailbox_unsupported``          Return code UNSUPPORTED                      cfg_mailbox (minimal)
``lpc_mailbox_cov.mailbox_add_bad_state``        ADD_EXTENT refused with BAD_STATE (an extent cfg_mailbox, cfg_reset_stale
                                                 still SANITIZING after reset)
``lpc_mailbox_cov.get_free``                     GET_EXTENT reads FREE                        apb_irq, cfg_bg_progress,
                                                                                              cfg_mailbox
``lpc_mailbox_cov.get_allocated``                GET_EXTENT reads ALLOCATED                   cfg_mailbox
``lpc_mailbox_cov.get_releasing``                GET_EXTENT reads RELEASING                   cfg_bg_progress, cfg_release,
                                                                                              cfg_reset_stale
``lpc_mailbox_cov.get_sanitizing``               GET_EXTENT reads SANITIZING                  apb_irq, cfg_bg_progress,
                                                                                              cfg_mailbox
================================================ ============================================ ==============================

Queues, credits and quotas at full
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_host_port_cov.port_request_full``          REQ ingress FIFO full                        cfg_bg_progress, forwarding,
                                                                                              private_read
``lpc_host_port_cov.port_local_ndr_full``        Local NDR queue of decode misses full        miss_hold
``lpc_host_port_cov.port_local_drs_full``        Local DRS queue of decode misses full        miss_hold
``lpc_host_port_cov.port_birsp_full``            BIRSP ingress FIFO full                      sf_evict_all_busy (h8m3),
                                                                                              sf_random (h8m3)
``lpc_host_port_cov.port_ndr_credit_wait``       An NDR waits for a host credit               axi_backpressure, random,
                                                                                              random
``lpc_host_port_cov.port_drs_credit_wait``       A DRS waits for a host credit                axi_backpressure,
                                                                                              qos_drs_hold, random
``lpc_host_port_cov.port_bireq_credit_wait``     A BIREQ waits for a host credit              sf_random
``lpc_host_port_cov.port_duplicate_tag``         A request with an outstanding tag is dropped dup_tag
``lpc_qos_regulator_cov.regulator_empty``        A REQ credit is held back by an empty token  qos_edges, qos_level,
                                                 bucket                                       qos_reset
``lpc_xbar_cov.xbar_request_full``               A request crossbar FIFO full                 apb_reset, axi_backpressure,
                                                                                              cfg_bg_progress
``lpc_xbar_cov.xbar_birsp_full``                 A BIRSP crossbar FIFO full                   sf_birsp_dirty_poison,
                                                                                              sf_birsp_same_cycle,
                                                                                              sf_birsp_unexpected
``lpc_xbar_cov.xbar_ndr_full``                   An NDR crossbar FIFO full                    axi_backpressure, forwarding,
                                                                                              interleave3_top
``lpc_xbar_cov.xbar_drs_full``                   A DRS crossbar FIFO full                     apb_reset, axi_backpressure,
                                                                                              forwarding
``lpc_xbar_cov.xbar_bireq_full``                 A BIREQ crossbar FIFO full                   sf_reset_bi
``lpc_home_arb_cov.home_tracker_full``           A host request held, its share of the        qos_hold_credits,
                                                 request entries used up                      qos_quota_lower
``lpc_home_cov.home_quota_full``                 A host at its tracker quota                  home_stall, qos_drs_hold,
                                                                                              qos_edges
``lpc_home_cov.home_read_quota_full``            A host whose reads wait for read-buffer room qos_drs_hold, qos_edges
``lpc_home_cov.home_read_buffer_full``           No free read-buffer slot                     qos_drs_hold
``lpc_home_cov.home_drain_full``                 A release refused at a full drain queue      cfg_release_drain,
                                                                                              sf_sanitize_evict (h8m3)
``lpc_home_cov.media_reads_full``                As many reads outstanding at a media port as cfg_reset_stale
                                                 read-buffer slots
``lpc_bi_engine_cov.bi_request_slots_full``      Every BI request slot of a home busy         sf_release_in_flight,
                                                                                              sf_sanitize_dirty,
                                                                                              sf_evict_all_busy (h8m3)
``lpc_bi_engine_cov.bi_evict_entries_full``      Every eviction entry of a home busy          sf_evict_all_busy (h8m3),
                                                                                              sf_evict_dirty (h8m3),
                                                                                              sf_eviction_writeback (h8m3)
``lpc_media_dispatch_cov.media_record_drop``     A media record lost at a full record queue   ras_media_drop
``lpc_ras_cov.record_fifo_full``                 Error-record FIFO full                       apb_irq, cfg_errors, deny
``lpc_ras_cov.record_register_drop``             A record lost at a full producer register    ras_record_loss
``lpc_ras_cov.record_fifo_drop``                 A record lost at a full FIFO                 apb_irq, cfg_errors, miss_hold
``lpc_ras_cov.record_media_drop``                A media-side record loss reaches the drop    ras_media_drop
                                                 counter
``lpc_home_cov.media_ar_stall``                  AR held by the media port                    axi_backpressure, dup_tag,
                                                                                              home_stall
``lpc_home_cov.media_aw_stall``                  AW held by the media port                    axi_backpressure, dup_tag,
                                                                                              interleave3_top
``lpc_home_cov.media_w_stall``                   W held by the media port                     axi_backpressure, dup_tag,
                                                                                              interleave3_top
================================================ ============================================ ==============================

Tag reuse at the host ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_host_tag_cov.tag_reuse_ndr``               A REQ with the tag of an NDR to its host in  tag_reuse
                                                 the same cycle
``lpc_host_tag_cov.tag_reuse_drs``               A REQ with the tag of a DRS to its host in   tag_reuse
                                                 the same cycle
``lpc_host_tag_cov.tag_duplicate_ndr_before``    A REQ with the tag of an NDR to its host in  tag_reuse
                                                 the next cycle
``lpc_host_tag_cov.tag_duplicate_drs_before``    A REQ with the tag of a DRS to its host in   tag_reuse
                                                 the next cycle
``lpc_host_tag_cov.tag_reuse_shared_read``       A RD S or RD E with the tag of an NDR or DRS tag_reuse
                                                 to its host in the same cycle
``lpc_host_tag_cov.tag_reuse_writeback``         A WR or WRP with meta WB with the tag of an  tag_reuse
                                                 NDR or DRS to its host in the same cycle
================================================ ============================================ ==============================

Reference model
~~~~~~~~~~~~~~~

``lpc_model_cov`` is instantiated in ``tb_top`` and reads a pulse that the
monitor raises in the cycle after the model accepted a response.

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_model_cov.decode_race_inside``             The response of a request that raced a       decode_race
                                                 decoder commit or uncommit, accepted with
                                                 one of its allowed decodes
================================================ ============================================ ==============================

Back-invalidate cases of the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_ref_bi_cov.bi_dirty_poison_or``            A media write of dirty data after several    sf_dirty_poison_or
                                                 dirty answers to one BI, some with poison
                                                 and some without
``lpc_ref_bi_cov.bi_dirty_write_refused_read``   A DRS with zero data and poison of a read    sf_dirty_write_refused,
                                                 whose write of dirty data media refused      sf_holder_after_poison
``lpc_ref_bi_cov.holder_after_poison_drs``       A BIREQ to a host that holds the line        sf_holder_after_poison,
                                                 through a DRS with poison                    sf_dirty_write_refused
================================================ ============================================ ==============================

Interrupt sources
~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_regs_cov.irq_mailbox_done``                Mailbox done, enabled                        apb_irq, cfg_mailbox
``lpc_regs_cov.irq_sanitize_done``               Sanitize done, enabled                       apb_irq, apb_reset, cfg_regs
``lpc_regs_cov.irq_record``                      Error record waiting, enabled                apb_irq
``lpc_regs_cov.irq_record_drop``                 Error record lost, enabled                   apb_irq
``lpc_regs_cov.irq_scrub_wrap``                  Scrub pass wrapped, enabled                  apb_irq
``lpc_regs_cov.irq_corrected``                   Corrected-error threshold crossed, enabled   apb_irq
``lpc_regs_cov.irq_line``                        Irq asserted                                 apb_irq, apb_reset,
                                                                                              cfg_mailbox
================================================ ============================================ ==============================

Reset in mid-traffic at each unit boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ============================================ ==============================
Cover point                                      Condition                                    Reached by
================================================ ============================================ ==============================
``lpc_host_port_cov.reset_port_request``         Reset with a request at the host port        reset_traffic, sf_reset_evict
                                                                                              (h8m3)
``lpc_host_port_cov.reset_port_response``        Reset with an NDR or DRS waiting at the host qos_reset, reset_traffic
                                                 port
``lpc_host_port_cov.reset_port_bi``              Reset with a BIREQ or BIRSP at the host port sf_reset_bi
``lpc_addr_decode_cov.reset_decode``             Reset with a request in the decode stages    qos_reset, reset_traffic,
                                                                                              sf_reset_evict (h8m3)
``lpc_xbar_cov.reset_xbar_request``              Reset with a request in the request crossbar reset_traffic, sf_reset_evict
                                                                                              (h8m3)
``lpc_xbar_cov.reset_xbar_response``             Reset with a response in the response        qos_reset, reset_traffic
                                                 crossbar
``lpc_home_cov.reset_home_request``              Reset with a request offered to a home       reset_traffic, sf_reset_evict
                                                                                              (h8m3)
``lpc_home_cov.reset_home_birsp``                Reset with a BIRSP offered to a home         reset_birsp, sf_reset_bi
``lpc_home_cov.reset_home_response``             Reset with a response leaving a home         reset_traffic
``lpc_home_cov.reset_home_config``               Reset with a configuration op offered to a   cfg_reset_release
                                                 home
``lpc_home_cov.reset_home_background``           Reset with a zero write or scrub read        apb_reset, cfg_reset_stale,
                                                 offered to a home                            reset_traffic
``lpc_home_cov.reset_media_reads``               Reset with reads outstanding at a media port cfg_reset_stale, qos_reset,
                                                                                              reset_traffic
``lpc_home_cov.reset_media_write``               Reset with AW or W valid at a media port     apb_reset, cfg_reset_stale,
                                                                                              qos_reset
``lpc_bi_engine_cov.reset_bi_outstanding``       Reset with a BI slot busy                    sf_reset_evict (h8m3)
``lpc_capacity_cov.reset_allocated``             Reset while the extent table holds an        cfg_decoder, cfg_errors,
                                                 ALLOCATED extent                             cfg_reset_stale
``lpc_capacity_cov.reset_releasing``             Reset while the extent table holds a         cfg_reset_stale
                                                 RELEASING extent
``lpc_capacity_cov.reset_sanitizing``            Reset while the extent table holds a         apb_reset, cfg_reset_stale,
                                                 SANITIZING extent                            reset_traffic
``lpc_mailbox_cov.reset_mailbox``                Reset with a mailbox command in progress     cfg_reset_release
``lpc_regs_cov.reset_apb``                       Reset in an APB transfer                     apb_reset, cfg_regs,
                                                                                              cfg_reset_stale
``lpc_regs_cov.apb_first_cycle``                 APB access in the first cycle after reset    apb_irq, apb_reset, cfg_regs
================================================ ============================================ ==============================

Design review findings
----------------------

The following top-level tests exercise the review findings that concern the
configuration path. The design review document keeps the full table.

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
line). A read may return dirty data that media has not received yet. When
several hosts answer one BI dirty, the model accepts the data of any of the
answers, as the specification leaves that choice free.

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
dirty data at media            WUSER equals the OR of the poison of every
                               dirty answer of the line since its last
                               write, which is the BIRSP's own poison when
                               one host answers, and a read may carry poison
                               from poisoned dirty data. A request write with
                               every strobe set must carry WUSER 0, also
                               after poisoned dirty data, and a partial write
                               over that data, alone or merged with it into
                               a full line, may carry 1
refused dirty data             after media answers the write of dirty data
                               with an error, a read of the line sent before
                               the answer and not yet seen at media may get
                               a DRS with zero data and poison, and must when
                               it is the only such read. For each read that
                               gets it the model expects an
                               ``ERR_MEDIA_WRITE`` record with source
                               ``SRC_MEDIA``, the read's host and tag, the
                               port and the line's port-local address
holder after poison            a DRS with poison of an RD S or RD E makes
                               its host a holder like any other DRS
                               (exclusive after RD E), so the single writer,
                               owned line, new value and writeback checks
                               apply to it. The data of such a copy is not
                               compared with other copies. A zero DRS with
                               poison of a read that raced an extent command
                               may be a denial and makes no holder
BIRSP records                  a test that reads the error records finds
                               exactly one ``ERR_BI_UNEXPECTED`` record for
                               every BIRSP whose id was open for no BI of its
                               host when it was sent (an id naming a home
                               outside the build excepted), one
                               ``ERR_BI_POISON`` record for every dirty
                               BIRSP with poison, and the
                               ``ERR_MEDIA_WRITE`` records of refused dirty
                               data above. The first two have source
                               ``SRC_HOME``, the BIRSP's host, the BI id as
                               tag, the home of the id as port, and address
                               0 for a stray or the port-local byte address
                               of the line for poison
stray just before a BI         A BIREQ that reaches a host within 32 cycles
                               of a stray BIRSP of the same id may have been
                               launched before the stray entered the home,
                               so whether the stray answers it is free. The
                               model takes the host's copy as given up at
                               that BIREQ and uses no data of its answer,
                               and that answer counts as a stray for the
                               next BI of its id.
open BIs                       every BIREQ is answered by the end of the
                               test
============================== =============================================

The host model answers every BIREQ after a random delay (0 to 8 cycles
unless the test sets it), dirty with the writeback's data when a writeback
of the line has not completed, dirty with the line when it holds it M, and
clean otherwise. It drops the line on answering, marks a fill outstanding on
the line as used once, and returns every credit. A test can hold the answers
of a host, poison its dirty answers, force the next answer on a line dirty
with data and poison of its choice, or send BIRSPs with ids of its own
choice. A forced dirty answer from a host that holds the line shared breaks
the host rules of the specification, and the tests that use it expect what
the specification gives for that case.

Snoop-filter tests
------------------

=========================== ========= ===========================================
Test                        Build     Stimulus and expected outcome
=========================== ========= ===========================================
sf_read_dirty_other         default   Host g holds X modified and h reads X with
                                      each meta. Host h gets g's data, g is
                                      invalidated and media holds the data
                                      afterwards.
sf_write_after_holders      default   Every other host holds X S with slow BI
                                      answers, and h writes, partially writes or
                                      reads E. Every holder gets a BIREQ and
                                      answers before h's response.
sf_crossing_writeback       default   Host g writes X back while h writes X, up to
                                      4 cycles apart in either order, with g's REQ
                                      channel held in odd rounds and a read right
                                      behind. The stale writeback completes with
                                      an NDR and no media write, and X ends with
                                      h's data (first review 1, 7 and 9).
sf_read_behind_bi_write     default   Host g's write waits on a held BI to k, and h's
                                      RD E or RD S behind it is not served before
                                      k answers, then gets g's data (first review
                                      3).
sf_dirty_read_release       default   Host h reads X held modified by g, with
                                      every B of X's port held, and i reads X
                                      right behind. No AR of X leaves between the
                                      write of the dirty data and its B, and both
                                      reads get g's data (second review 2).
sf_pipe_dirty_read_release  default   The same with h's RD S and i's RD E sent
                                      in one cycle.
sf_birsp_dirty_poison       default   Host g answers dirty with poison. A read of
                                      X is poisoned, media keeps the poison until
                                      a full write, a partial write merges over
                                      it, and each answer leaves one
                                      ``ERR_BI_POISON`` record of g and X beside
                                      the ``ERR_MEDIA_POISON`` records of the
                                      media reads. Clean answers with poison set
                                      by an E and an S holder poison nothing and
                                      log nothing. Where a set fits the shared
                                      range (not in the default build), the
                                      eviction of a modified line answered with
                                      poison logs one record and leaves the line
                                      poisoned.
sf_p2_events                default   Three hosts read one line in one cycle,
                                      and a fourth host writes it and reads it
                                      with meta E a cycle or two later.
sf_birsp_same_cycle         default,  The BIRSP of an RD E arrives 0 to 15
                            h8m3      cycles after its BIREQ while two reads of
                                      the same set pass the pipeline.
sf_birsp_unexpected         default   BIRSPs arrive with ids that no BI expects,
                                      as a second answer to an answered BI and
                                      with an id naming a home outside the build.
                                      Each is dropped with an
                                      ``ERR_BI_UNEXPECTED`` record (the last may
                                      have none), every credit returns, and the
                                      filter still works.
sf_stray_birsp              default   Hosts 0 to 2 run random shared traffic on
                                      lines of three sets of one home while host 3
                                      holds nine lines of the same sets exclusive,
                                      has them written by the others and repeats
                                      its answers 1 to 8 cycles later (racing the
                                      next launch of the slot), then sends late
                                      answers, ids of BIs open for other hosts and
                                      invented ids. The model checks every
                                      response, no line has two writers, and every
                                      stray answer leaves exactly one
                                      ``ERR_BI_UNEXPECTED`` record of host 3 and
                                      the home of its id.
sf_drs_withhold             default   Host 0 returns no DRS credit and reads (RD
                                      NC) lines that host 1 holds modified, so
                                      each read waits on host 1's dirty BIRSP,
                                      while host 1 runs a 2:1 mix of reads and
                                      writes in a private region of the same home.
                                      Host 1 completes reads in every 1,000-cycle
                                      interval, and its reads and writes in 4,000
                                      cycles are each at least 1 / 1.5 of those of
                                      the same traffic with host 0 idle, the
                                      latency factor of the isolation requirement
                                      taken as throughput at a fixed number of
                                      requests in flight.
sf_release_in_flight        default   The extent is released while host 0 holds
                                      lines S, E and M and host 1 has 16 reads at
                                      slow media. The reads complete, a writeback
                                      sent after the release is denied, the
                                      sanitize invalidates every copy and a new
                                      owner reads zeros.
sf_sanitize_dirty           default   Three hosts hold 28 lines, 12 modified, when
                                      the extent is released. Every holder gets a
                                      BIREQ at its own HPA, a holder's decoder
                                      cannot be uncommitted before the extent is
                                      FREE, and a new owner reads zeros (first
                                      review 6).
sf_eviction_hazard          h8m3      A read of a new line of a full set, and
                                      writes and RD E of every line of the set a
                                      few cycles later (models M1).
sf_victim_lost_write        h8m3      One host writes a line of a full set twice
                                      with the first B held, and a new line needs
                                      a way. The line ends with the second write
                                      (second review 4).
sf_victim_read_overtaken    h8m3      A read of a line has its AR out when a new
                                      line needs a way, and a write of the line is
                                      sent after that AR. The read returns the
                                      older value (models M2).
sf_victim_second_bi         h8m3      An RD E waits behind a slow read of a line
                                      when a new line needs a way (models M2).
sf_eviction_writeback       h8m3      Every line of a full set is written back
                                      while new lines take ways, and later
                                      writes of every line win (first review 8).
sf_evict_all_busy           h8m3      Every line of a full set has an RD E waiting
                                      on a held BI, in a BI slot or queued for
                                      one, when six new lines of the set arrive,
                                      more than there are eviction entries. None
                                      is served before the BI answers, and all are
                                      served after (models M3, victim-rule review
                                      V1, V2, V4 and V7).
sf_sanitize_evict           h8m3      The extent is released while reads of new
                                      lines of a full set are evicting its lines
                                      (victim-rule review V3).
sf_reset_evict              h8m3      A reset while evictions and BIs are in
                                      flight, then the same traffic again
                                      (victim-rule review V5).
sf_way_wait                 h8m3      Host 0 holds the 16 lines of a set, every
                                      second one modified, and answers each
                                      BIREQ after D cycles while host 1 sends RD E
                                      to every line. Once 8 BIREQs have reached
                                      host 0, one RD S of host 2 to a new line of
                                      the set is sent, with D of 60, 150 and 300
                                      and, at D of 150, behind five RD S of other
                                      hosts to new lines. The wait from its REQ
                                      to its DRS is printed and checked against
                                      the bound of the interface specification
                                      (section Back-invalidate), with every term
                                      counted at the ports: D and L as the
                                      longest BI answer and media access that
                                      ended within the wait, p, q, a and e from
                                      the requests sent before the read and not
                                      yet answered. An earlier read to a new
                                      line counts in p as well as in e, because
                                      the specification leaves open whether a
                                      read that sends no BIREQ of its own counts.
sf_evict_dirty              h8m3      Evictions of 16 modified lines write each
                                      line's own data (first review 4).
sf_random                   default,  Three or more hosts share 24 lines (20
                            h8m3      per set with the 4K filter of h8m3, so
                            twice,    evictions are frequent) with reads of
                            sf128k    every meta, full and partial writes,
                                      stores, full and partial writebacks,
                                      silent drops, random BI delays, small
                                      BIREQ credits, media reordering and
                                      backpressure, then reads every line back.
sf_dirty_poison_or          default   Hosts 1 and 2 hold X shared and are forced
                                      to answer dirty, one of them with poison,
                                      the poisoned answer first in even rounds
                                      and last in odd ones. Host 0 reads X with
                                      meta E (two rounds) or writes it
                                      partially (two rounds). The media write
                                      of the dirty data carries WUSER 1, the
                                      read gets the data of either answer with
                                      poison, a read after the WRP gets either
                                      answer with the WRP's bytes and poison,
                                      and each round leaves one
                                      ``ERR_BI_POISON`` record and the
                                      ``ERR_MEDIA_POISON`` record of the read
                                      of media.
sf_dirty_write_refused      default   Host 0 holds X modified and media answers
                                      every write of X with SLVERR. Host 1
                                      reads X with meta E, S, NC and E, the
                                      last with a poisoned answer. The read
                                      gets zero data with poison, the dirty
                                      data is written once and X is not read
                                      again before the DRS, the model matches
                                      one ``ERR_MEDIA_WRITE`` record with host
                                      1's tag per round, and host 2's RD NC
                                      then reads media's copy of X without
                                      poison and invalidates host 1 first
                                      after its RD E.
sf_holder_after_poison      default   Host 1 reads X with meta S or E and gets
                                      poison from RUSER, SLVERR, DECERR or a
                                      refused write of host 3's dirty data.
                                      Host 2's next RD E, RD NC, WR or RD S
                                      of X sends host 1 a BIREQ first, and
                                      after an RD E with poison host 1's
                                      writeback of X is written.
sf_poison_wrp_full_mask     default   Host 0 writes X partially with every mask
                                      bit set after host 1, holding X modified,
                                      answers dirty with poison, and after hosts
                                      1 and 2, holding X shared, are forced to
                                      answer dirty, the first with poison. The
                                      WRP's own write carries WUSER 0, its NDR
                                      has no poison, and a read of X returns the
                                      WRP's data without poison and leaves no
                                      ``ERR_MEDIA_POISON`` record.
sf_reset_bi                 default   Host 1 writes eight lines of one home that
                                      host 0 holds, which has one BIREQ credit and
                                      returns none, and eight lines of another
                                      home that hosts 2 and 3 hold, which hold
                                      their answers and then send them one cycle
                                      apart. A reset falls 9 cycles into that
                                      burst, with seven BIREQs waiting for host 0
                                      at its port and in the crossbar, and then
                                      the same traffic runs to its end against the
                                      model and every line is read back.
reset_birsp                 default   Host 1 writes a line of a shared extent
                                      that host 0 holds, host 0 answers the BIREQ,
                                      and ``rst_n`` falls within the cycle that
                                      starts k edges after the BIRSP transfer, for
                                      k from 0 to 11 in one run. The sweep spans
                                      the cycles in which that BIRSP can be offered
                                      to its home on any path of up to 11 cycles
                                      from the host port, because the
                                      specification gives that path no bound.
                                      After each reset the write gets no NDR,
                                      every host's first REQ and BIRSP credits
                                      come in cycle ``NUM_MEDIA x MEDIA_EXTENTS``
                                      + 2, all of them come back, and a read
                                      queued during reset, the first access
                                      after it, is answered as a decode miss.
                                      The traffic then runs to its end.
sf_no_filter                minimal   No BIREQ is sent and stray BIRSPs are
                                      dropped with their credits returned.
latency                     default   A read of a shared line that no host holds
                                      adds at most 2 cycles to the private read
                                      (first review 11).
=========================== ========= ===========================================

The counterexamples of the protocol models in ``dv/tests/cases`` are run as
``sf_dirty_read_release``, ``sf_pipe_dirty_read_release``,
``sf_eviction_hazard``, ``sf_p2_events``, ``sf_victim_lost_write``,
``sf_victim_read_overtaken``, ``sf_victim_second_bi`` and
``sf_evict_all_busy``. The eviction tests take the set of a line from the
low bits of its port-local line number, as the microarchitecture document
gives it.
