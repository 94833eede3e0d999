Lena-PMC verification
=====================

Lena-PMC is checked by six make targets that CI runs together: lint, the
tests, elaboration, coverage, the formal proofs and the mutants. You can run
each of them alone from the top of the repository, and every build goes under
``$(BUILD)`` (``build`` by default). Two more checks run outside CI.
``make test-release`` runs the tests of the range builds that CI leaves out, and
``make model`` runs the protocol models. The tests themselves, and what each
one checks, are listed in the test plan.

Tests
-----

``make test`` builds and runs every unit testbench and every top-level test of
the CI builds with scripts/tests.py, ``JOBS`` at a time (every core by
default), and ends with a line ``N passed, N failed``. Every build prints its
CPU seconds when it has been compiled and every test when it has run, and the
run ends with a table of CPU seconds per build and per build's tests.

Each test has a limit of ``TEST_TIMEOUT`` CPU seconds, 900 by default, and a
wall-clock limit of four times as much. The limit is set by
``same_line_hosts`` on ``h8m3``, which sends 4,800 operations of eight hosts
to one line through the snoop filter and takes about 460 s of wall clock.

To run a part of the suite, give ``scripts/tests.py run`` a list of test-name
globs, for example::

   python3 scripts/tests.py run --jobs 3 --only 'top/stock/*,unit/media/*'

Add ``--reuse`` to run against builds that are already compiled, so that only
the missing ones are compiled.

Every test starts from random initial state. The builds use Verilator's
``--x-initial unique``, and every run passes ``+verilator+rand+reset+2`` with
``+verilator+seed+N``, so each variable without a reset starts with a value
drawn from the seed, also in the homes, host ports and decoders that a
top-level build links as libraries. N is the test's seed in
dv/tests/tests.list, and 1 for every unit testbench, so two seeds of one
top-level test start from different states. ``reset_idle`` prints a fold of
the device's data outputs after the power-on reset, which you can compare
between its seeds. The top-level testbench
asserts ``rst_n`` before the first rising edge and holds it for 3 to 10
cycles, and the bound checkers are armed from the first edge after its
release. Note that with these options Verilator reads a bit or element past
the end of a vector or array as 0, never as an unknown value. The tests
therefore cannot show that a check is wrong when it reads a table through an
index from a flop without reset outside that index's valid cycles, so such a
check must name the valid in its antecedent.

Every top-level test of one build shares the build's compiled model and picks
its test with ``+TEST``, ``+SEED`` and its own plusargs from
dv/tests/tests.list. The design is compiled at ``-O1`` and the test
procedures of tb_top without optimization (scripts/tb_top_opt.mk), because
they make the largest C++ file and run only a few times per test.

The register header sw/include/lpc_regs.h is checked by
``unit/config/NAME/lpc_regs_h`` on the default, minimal and wide builds of
``tb_config``, whose compiled model it reuses. With ``+REG_DUMP`` the
testbench reads every word address from 0x0000 to 0xFFFC as the first APB
transfer after a reset, then writes all ones to each mapped address and reads
it back. scripts/regs_header.py compiles dv/unit/config/lpc_regs_list.c with
the header as C99 and as C++11 (``-Wall -Wextra -Werror -pedantic``) at the
parameters that the testbench prints, and fails on a register in one list and
not the other, a differing offset, value after reset or writable bits, a
``_RESET`` macro that the list leaves out, or a line it cannot parse. The
first read sees ``STATUS.SANITIZE_BUSY`` set, because the reset walk queues
every extent for zeroing, and ``READY`` set without ``FEATURE_DC``. The header
assumes the parameters of the default build unless you define its
``LPC_PARAM_`` macros, and the check compiles it once without them to confirm
that, but no RTL build at those parameters is read.

The top-level test ``regs_header`` checks the header against the ``default``,
``minimal``, ``range_min`` and ``h2m16`` builds of tb_top, from a list that
scripts/regs_header.py compiles from the header at the build's parameters and
passes with ``+REG_LIST``. Once the zeroing after reset has finished, the test
reads every address below 0x2000 and every 256th word above it, expects each
listed register at its listed value and PSLVERR everywhere else, then writes
every register by its access type in the interface specification and reads it
back, restoring each value it changed. Write-only registers, ``SCRUB_CONTROL``
and decoder ``CONTROL`` are written only with zero, which starts nothing.

Port rule monitors
------------------

Some rules of the interface specification are timing rules that no
transaction model sees: the cycles in which credits come back, the ready
outputs of the media ports, and the cycles in which error records and the
corrected-error threshold become visible over APB. The rules that hold in
every test are checked in every top-level run by the monitors in
dv/tb/lpc_port_monitors.svh, which tb_top includes. The rules that hold only
in an idle device are checked by three directed tests, which switch on an
exact check or read the monitor's logs. The test plan lists each rule and
what the monitors accept where the specification leaves the outcome open.

A new check is trusted only once it has been seen to fire. Each check was
run against planted bugs, deliberate test bugs in rows P03 to P18 of
dv/checkers/planted_bugs.tsv (section Planted bugs of the checkers), each
applied to a copy of rtl/ and never to the product. The table gives the row,
the bug and what stopped the test. A row whose bug an older bound checker
stopped first shows the bug caught, but not the new check firing.

.. list-table::
   :header-rows: 1
   :widths: 18 8 44 30

   * - Check
     - Row
     - Planted bug
     - What stopped the test
   * - initial credits
     - P13
     - the BIRSP credits of a host start one cycle after its REQ credits
     - the initial-credit check in ``private_read``
   * - initial credits
     - P03
     - one REQ credit fewer after reset
     - ``a_req_slots`` of the host-port checker, first
   * - REQ credit at t + 2
     - P04
     - the REQ credit of a request held back for one cycle
     - the REQ credit check in ``credit_return``
   * - BIRSP credit at t + 2
     - P05
     - the BIRSP credit held back for one cycle after the BIRSP leaves the
       buffer
     - the BIRSP credit check in ``credit_return``
   * - response credits
     - P06, P14, P16, P18
     - a credit usable in the cycle it is returned, every returned credit
       counted twice, a DRS that spends no credit, or a DRS that spends none
       when a credit returns in the same cycle
     - ``a_available_flag`` and ``a_no_excess_return`` of the credit
       checker, first, in ``tag_reuse`` and ``qos_drs_hold``
   * - ``bready``
     - P07
     - ``bready`` low for one cycle after every B handshake
     - the ``bready`` check in ``private_write``
   * - ready in reset and cycles 1 and 2
     - P08
     - ``bready`` high in reset
     - the ready check in ``private_read``
   * - ``rready``
     - P09
     - ``rready`` low for one cycle after every R handshake
     - the ``rready`` limit in ``private_read``
   * - media ID
     - P10
     - ``arid`` from line bits 1 and up
     - the media ID check in ``private_read``
   * - error-record bound
     - P11
     - no ``ERR_DECODE_MISS`` record from the decoder
     - the record bound in ``ras_record_bound``
   * - corrected-error threshold and irq
     - P17
     - the corrected bit of an R beat reaches the counter one cycle late
     - the irq check at t + 5 in ``ras_ce_timing``
   * - corrected-error threshold and irq
     - P12, P15
     - irq set one cycle early, or the crossing event one cycle late
     - ``a_irq`` of the register checker and ``a_event`` of the RAS
       register checker, first

The response-credit check, the check of a record before event + 2 and the
separate checks of ``CE_COUNT`` at t + 3 and ``IRQ_STATUS.CE_THRESHOLD`` at
t + 4 have not been seen to fire. Every planted bug tried for the response
credits was stopped first by the credit checker inside the host port.

On the default build ``ras_record_bound`` saw ``ERR_LEVEL`` count each record
between event + 5 and event + 14, with reads four cycles apart, so a planted
delay of the error-record bound must add at least three cycles to the slowest
path (a denied request) to be caught.

The REQ and BIRSP credit rule checks the host models, so no fault of the
design can make it fire. The loss of a credit returned in cycle 1 is checked
by the response-credit monitor, but the host models never return a credit
before the first REQ credit, so no test drives that case.

Top-level builds
----------------

The DRAM keeps its contents through a reset, so every extent is zeroed after
reset before it can be added. In the default build each home zeroes its 256
extents of 4M lines, which takes about 3 seconds at 360 MHz with all homes in
parallel. The unit and top-level tests that run zeroing to completion
therefore use builds with ``EXTENT_SHIFT=14`` (16 KB extents) and
``MEDIA_EXTENTS=16`` (32 in ``h8m3``), listed in dv/tests/configs. Every other
parameter of the default test build is the default.

.. list-table::
   :header-rows: 1
   :widths: 10 34 14 42

   * - Build
     - Parameters
     - Run by
     - Tests
   * - ``default``
     - defaults, 16 KB extents
     - ``make test``
     - the private path, the measurements, the configuration, QoS, RAS and
       APB tests and the snoop-filter tests
   * - ``minimal``
     - all four feature options off
     - ``make test``
     - private path, random, configuration, isolation, load-level and
       interrupt tests
   * - ``h8m3``
     - 8 hosts on 3 media ports, a 4K-entry snoop filter (64 sets per home),
       32 extents per port
     - ``make test``
     - random, 3-way interleave, configuration, tag reuse, the snoop-filter
       eviction tests and two shared random runs
   * - ``h2m16``
     - 2 hosts on 16 media ports
     - ``make test``
     - random and reads at 16 KB granularity, configuration
   * - ``range_min``
     - 1 host, 1 media port, 64 tracker entries, 4K snoop filter, 1 decoder
     - ``make test``
     - random, private writes, forwarding, configuration
   * - ``range_max``
     - 8 hosts, 16 media ports, 2,048 tracker entries, 128K snoop filter,
       8 decoders
     - ``make test-release``
     - a short random run, decoder commit
   * - ``home2048``
     - 4 hosts on 1 media port, so one home holds all 2,048 tracker entries
     - ``make test-release``
     - a short random run
   * - ``stock``
     - every parameter at its default, 256 MB extents
     - ``make test-release``
     - ``default_build``
   * - ``sf128k``
     - a 128K-entry snoop filter
     - ``make test-release``
     - a short shared random run

CI builds five configurations, the default and minimal builds and the three
corner configurations ``h8m3``, ``h2m16`` and ``range_min``. The smallest
snoop filter rides on ``h8m3``, which is compiled anyway. The other four builds
are listed in dv/tests/release_builds, and their tests run with
``make test-release`` before every release (section Release builds). Their
compiles are left out of CI because a two-core CI run already takes more than
its aim of 150 CPU minutes (section CI time). ``make lint`` and ``make elab``
check each of them in CI, ``stock`` as their ``default`` build, which has the
same parameters.

The ``stock`` build cannot add an extent within a test, because zeroing after
reset takes millions of cycles. Its test ``default_build`` checks the build
registers, that every extent is SANITIZING and cannot be added, decoder
commits and refusals at the 256 MB extent size, denied reads and writes,
decode misses and their error records, and the first zero writes on every
media port (one extent per home, each line once, zero data with every strobe
and no poison).

A size that cannot work is refused at elaboration (section Lint and
elaboration).

Release builds
--------------

``make test-release`` runs the tests of the builds listed in
dv/tests/release_builds with the same script and options as ``make test``.
The last run, ``make test-release JOBS=2`` on the RTL of commit f97be85,
passed 5 tests of 5 in 1,000 s of wall clock and 3,101 CPU seconds, of which
2,887 went into the compiles. It ran on an 8-core machine shared with a layout
and other builds, from an empty build folder and without ccache, so two builds
compiled side by side with two jobs each.

.. list-table::
   :header-rows: 1
   :widths: 12 24 8 10 10 8 14 14

   * - Build
     - Test and seed
     - Result
     - Compile wall s
     - Compile CPU s
     - Run s
     - Peak memory, compile
     - Peak memory, test
   * - ``range_max``
     - ``random`` 91 (``+OPS=300``)
     - passed
     - 312
     - 537
     - 68
     - 1.4 GB
     - 0.39 GB
   * - ``range_max``
     - ``cfg_decoder`` 93
     - passed
     - (same build)
     - (same build)
     - 76
     - (same build)
     - 0.39 GB
   * - ``home2048``
     - ``random`` 92 (``+OPS=300``)
     - passed
     - 966
     - 1,706
     - 34
     - 5.6 GB
     - 0.14 GB
   * - ``stock``
     - ``default_build`` 94
     - passed
     - 208
     - 341
     - 14
     - 1.1 GB
     - 0.17 GB
   * - ``sf128k``
     - ``sf_random`` 141 (``+OPS=150``)
     - passed
     - 199
     - 303
     - 21
     - 1.2 GB
     - 0.18 GB

The peak memory of a compile is the largest sum of the resident memory of the
build's processes, sampled every 3 s. The peak memory of a test is the maximum
resident set of its simulation, run again alone with the command in its
``run.cmd``.

Coverage
--------

Every build of ``make test`` is compiled with Verilator's line and user
coverage (``--coverage-line --coverage-user``), so coverage needs no build of
its own. dv/coverage/scope.vlt keeps the testbench, the reference model and
the checkers uninstrumented. Each test run leaves ``coverage.dat`` in its run
folder, so you must run ``make test`` before ``make coverage``.

``make coverage`` merges the files of every CI test, unit and top-level, with
``verilator_coverage``. A line counts as covered when a line or branch point
that holds it was reached, as in the lcov output of ``verilator_coverage``,
and a branch is each arm of an ``if`` and of a ``?:`` operator. The lines and
branches listed in dv/coverage/exclusions.list are left out, each with its
reason. The target prints the figures per file, the totals and the largest
uncovered areas. It fails below 90% for either lines or branches, when a CI
test left no data (a known failure may), or when an exclusion matches
nothing.

It then runs scripts/cover_points.py on the merged file (test plan, section
Cover points), and ``make coverage`` fails if that script fails or is
missing.

The cover points include the six tag-reuse points, ``decode_race_inside`` and
``home_tracker_full`` (a host request held with its share of the request
entries used up).

``reset_home_birsp`` is reached by a test that places the reset.
``reset_birsp`` asserts ``rst_n`` at each of 12 cycles after a BIRSP that
answers a real BIREQ, so the point is hit on every run while the path of a
BIRSP from its host port to its home takes at most 11 cycles, whatever it
takes within that range. The interface specification gives the return of the
BIRSP credit (2 cycles in an idle device) but no bound on that path, so a
longer path would leave the point at zero and ``make coverage`` would fail.
Run with one offset at a time on the default build, only the reset that falls
2 cycles after the BIRSP hit the point, so the sweep leaves 9 cycles of
margin.

``corner_release_busy`` counts a release that meets any busy tracker entry,
which is weaker than the corner case of a release while the extent's owner
still has reads in flight. ``corner_release_reads`` holds that
case exactly. It follows each host read by its read-buffer slot from its AR
handshake to its R handshake and matches the read's extent and host against
the host mask that the release clears, so scrub reads, which have no slot,
never count. ``cfg_release_reads`` reaches it on purpose on the default and
``h8m3`` builds, because it rings RELEASE_EXTENT only after the AR of every
read of the owner and while the memory model holds their R beats.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in formal/ (test plan, section
Formal proofs), three at a time (``FORMAL_JOBS``). It prints each proof's
result, whether it is unbounded (abc pdr) or bounded and to what depth, and
its time, then the wall and CPU time of the whole run. A proof that fails,
times out (``FORMAL_TIMEOUT``, 1,200 s) or ends undecided fails the target,
and so does a missing ``sby`` or ``yosys``.

The test plan (section Formal proofs) gives each proof with its unit, size
and properties. Nine proofs are unbounded (abc pdr, for home_arb after
scorr), among them both
starvation proofs with free slots and picks and the media read order table.
Three proofs are bounded. The host-port proof and the two home proofs reach
10 cycles from reset. That depth holds a request's path through the home, its
record and its response, but not a long wait behind other ops on the same
line. Larger sizes and depths ran past the time budget of ``make formal``.

The home arbiter proof keeps its own take count of each host, built from
the pops as section Tracker and read-buffer shares of the interface
specification gives it. Every count is halved in the cycle in which a 7-bit
count of cycles from reset wraps, and the take of that cycle is added after
the halving. The proof shows that no host is popped while an eligible host had
a smaller count in the cycle before, and that a count never exceeds 128 plus
the cycles since the last halving, so it stays within 256. The bound of
``NUM_HOSTS`` - 1 grants and the bound in cycles for a waiting host are counted
only while no eligible host has a smaller count. With ``abc pdr`` alone the
2-host task had not finished after 8 minutes (4 minutes with the count bound
in the form above), because PDR has to find that the proof's counts equal the
arbiter's. The proof therefore runs ``scorr``
before ``pdr``. It proves such equal registers by induction and merges them,
and then both tasks pass in 2 s and 6 s (``scripts/formal.py --only
home_arb``). Because ``scorr`` does not see assumptions, the proof drives reset
from its first cycle instead of assuming it. The same proof fails within four
cycles on a copy of the arbiter that ignores the preference mask or reads the
compare matrix transposed.

The read order table of a media port has one node for every read-buffer slot
and one for every tracker entry of the home, because a scrub read keeps its
place in the ID order by its entry. With 8 slots and 9 entries the home order
proof ran for more than 20 minutes, and with 4 slots it took about 190 CPU
seconds against about 60 with 2, so it runs with 2 slots and 11 nodes, while
the firewall proof keeps 8 slots. Within its 10 cycles the order proof
therefore never has more than 2 host reads past AR at once, although scrub
reads can fill the other nodes. The table itself is proved unbounded in the
media read proof, for any read and any order of R beats, at 2 slots, 2 entries
and 2 IDs (4 nodes). That proof with 2 slots and 3 entries (5 nodes, the
uneven count of the real builds) was stopped undecided after 4 minutes, and
so was one with 4 slots and 4 entries after 1 minute, so a table with a node
count that is not a power of two is proved only inside the bounded home
proofs.

At the size of the home proofs the write buffer is tiled from
``fakeregfile_32x46`` models. Yosys reads their undefined read words as x,
which the proofs turn into free inputs, so the proofs hold for any word that
the macro returns there.

The solver time of ``home_order`` at depth 10 changes by more than ten times
with small changes of the tracker's logic. With the registered response pick
and replay flags of the tracker and 8 read-buffer slots it took 800 s, against
48 s before them. With 2 read-buffer slots, the size at which it runs, it
took 180 s (``scripts/formal.py --only home``, which ``make formal`` runs, on a
loaded machine). After the house-style renames of the home RTL, which Yosys
showed logic-equivalent module by module, ``abc bmc3`` spent 164 s on step 8
and did not finish step 9 within the 1,200 s limit of ``make formal``, against
6 s for step 8 before the renames. The order task therefore runs on
``smtbmc`` with yices, which proves depth 10 in about 30 s, and bitwuzla in
about 23 s (``scripts/formal.py --only home``, commit cd65f29).

Mutants
-------

Each row of dv/mutants/mutants.tsv is a one-line RTL fault and the test that
should catch it. The rows are drawn by dv/mutants/draw.py and only appended.
``make mutants`` runs dv/mutants/run.py on the rows of the units listed in
dv/mutants/ci_units. It applies each row to a copy of rtl/ under the build
folder, builds the named test against the copy and expects the test to fail
within ``MUTANT_TIMEOUT`` (300 s). A row whose fault is equivalent is waived in
its status column with a reason, and at most two rows may be waived. The
mutant builds leave out the coverage counters, which judge no run, so
``make coverage`` reads the test runs only. The rows that CI runs include
those of the snoop filter, the pick counters, the reserves, the BIRSP check,
the background entry and the scrub slots.

Bound checkers
--------------

Each checker in dv/checkers is bound to its unit by one of the bind files
there, and every testbench that compiles a bind file also lists the checkers
it names. A checker reads the unit's ports and the internal signals named in
its bind, and its assertions are disabled during reset. The checkers of the
tracker parts, the quota units, the side table, the home pipeline wrapper and
the mailbox are listed below.

================================ =====================================================================
Checker                          Properties
================================ =====================================================================
``lpc_tracker_cam_chk``          a hit names a tail of the P0 line and no such tail is missed, and
                                 the free pick is a free request entry other than the one taken at P2
``lpc_tracker_count_chk``        the count never exceeds the request entries, offers no eviction
                                 entry, and equals the free request entries of two cycles before
``lpc_home_quota_chk``           an owned entry is freed before it is owned again, and every owned
                                 free reaches the reserve of its host or background two cycles later
``lpc_home_rbuf_quota_chk``      a host gives back only room it holds, the reads that hold room fit
                                 in the read buffer, and every return reaches the count one cycle later
``lpc_media_side_chk``           every read port of the side table returns the last op of its entry
                                 in each cycle that uses it (``ar_load``, ``aw_load`` and the read
                                 and write done valids), and the AR bypass returns the incoming op
``lpc_home_pipe_sf_chk``         allocations, media ops and write-buffer slots name entries in range,
                                 and without the snoop filter no BIREQ, eviction or BI event occurs
``lpc_mailbox_chk``              busy timing of the doorbell, NOP and done cycle, the command
                                 handshake with ``lpc_capacity``, and the argument checks of a command
                                 that is sent
================================ =====================================================================

``lpc_media_side`` has no reset, so its checker is bound to ``lpc_media_dispatch``
and reads the side table's ports through the instance. ``lpc_home_media`` holds
only instances, and its ports are checked by the checkers of ``lpc_media_dispatch``,
``lpc_data_buf``, ``lpc_home_rsp``, ``lpc_home_level`` and ``lpc_home``.

Planted bugs of the checkers
----------------------------

A bound checker is shown to fire with a planted bug, a deliberate test bug
listed in dv/checkers/planted_bugs.tsv and never a switch in the product.
The table has the columns of the mutant table, and its rows are written by
hand rather than drawn. dv/mutants/run.py applies each row to a copy of rtl/
under the build folder and builds its test with every bound checker:

::

   python3 dv/mutants/run.py --table dv/checkers/planted_bugs.tsv \
     --units dv/checkers/planted_units --ids P01,P02 --build build --jobs 2

``make mutants`` never reads this table. When you format a file that a row
names, move that row's line number as for the mutant table.

The checker of ``lpc_linked_fifos`` (dv/checkers/lpc_linked_fifos_chk.sv,
bound in dv/checkers/lpc_media_bind.sv) keeps for every node in a list its
key and its place in that key's push order. It asserts that a pop comes only
from a non-empty list and takes the oldest node of its key, that a push
names a node below ``NODES`` that is in no list, that the nodes in the lists
add up to the pushes less the pops, and, for every key, that the nonempty
flag agrees with the count, that the head is the oldest node and links to the
second oldest, that the tail is the newest node, and that head and tail are
one node exactly when the list holds one.

===== ================================================== =========================================== =========================================
Row   Planted bug in ``lpc_linked_fifos``                With the checker in ``unit/media/default``  Without the checker
===== ================================================== =========================================== =========================================
P01   a push to a list whose last node is popped in the  ``a_pop_in_order`` at cycle 737, when the   the testbench fails at cycle 745 on a
      same cycle leaves the head on the popped node      read queue of host 3 pops node 62 again     read done for entry 62 that has no read
P02   a push to an empty list also writes the link of    ``a_head_link`` at cycle 836, when the      ``a_r_slot`` of the dispatch checker at
      that key's old tail node                           read order of ID 14 links its head to       cycle 840, when an R fills the wrong slot
                                                         node 7
===== ================================================== =========================================== =========================================

Both rows were killed by the checker's assertion. The run without the
checker removed its bind from a working copy and was not committed. It shows
that the checker stops each bug at the cycle in which the lists go wrong, a
few cycles before the testbench or the dispatch checker. Neither row is a bug
that only this checker finds in ``unit/media/default``.

Rows P19 to P26 break the units of the checkers listed in section Bound checkers.
Each row was run with the command above, and each was killed by the new
checker's assertion named below, before the testbench's own checks.

===== ================================================== ========================== ==============================
Row   Planted bug                                        Test                       Assertion that stopped it
===== ================================================== ========================== ==============================
P19   the free pick ignores the entry allocated at P2    ``unit/tracker/default``   ``a_pick_free``
P20   the AW port of the side table reads the AR entry   ``unit/media/default``     ``a_aw_fields``
P21   the quota passes each freed count on repeatedly    ``unit/qos/default``       ``a_free_returned``
P22   a slotless DRS gives no read-buffer room back      ``unit/home/default``      ``a_return_counted``
P23   a NOP is sent to the capacity unit                 ``unit/config/default``    ``a_nop_latency``
P24   the free count is one above the free entries       ``unit/tracker/default``   ``a_count_limit``
P25   the host round robin ignores the take preference   ``unit/home/default``      ``a_pop_fewest``
P26   the take preference reads the compare transposed   ``unit/home/default``      ``a_pop_fewest``
===== ================================================== ========================== ==============================

Lint and elaboration
--------------------

``make lint`` runs Verilator ``-Wall`` and slang on the default and minimal
builds and on the range builds ``range_min``, ``range_max``, ``home2048`` and
``sf128k``, and Verilator ``-Wall`` on the top-level testbench and every
unit testbench. It also checks that both tools refuse every size listed in
lint/rejected_builds with the message that ``lpc_top`` prints, and that every
RTL file is in the format that ``verible-verilog-format`` gives it with the
flags of lint/verible_format.flags. To format a file, run
``verible-verilog-format --flagfile=lint/verible_format.flags --inplace FILE``
and then move the rows of dv/mutants/mutants.tsv that name its lines. The
waivers of the RTL are in lint/verilator.vlt and those of the testbench in
lint/testbench.vlt, each with its reason.

``make elab`` reads the default and minimal builds, the corner builds
``h8m3`` and ``h2m16`` and the four range builds into Yosys with
``read_slang`` and fails on a latch, a combinational loop, or an undriven or
multiply driven net. Most of its time goes into Yosys's ``check`` pass on
``range_max`` and ``home2048``. They also take the most memory, so
``range_max`` is started first and ``home2048`` last to keep them apart when
``ELAB_JOBS`` is 2.

The three builds at the top of the ranges were elaborated clean on the RTL of
commit f97be85, each alone on two cores with
``taskset -c 0,1 scripts/elab.sh NAME``, the script of ``make elab``. The
Verilator lint of ``sf128k`` in ``make lint`` took 35 CPU seconds and 0.8 GB,
and its slang lint less than a second.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - Wall s
     - CPU s
     - Peak memory
   * - ``range_max``
     - 313
     - 314
     - 9.2 GB
   * - ``home2048``
     - 291
     - 276
     - 5.4 GB
   * - ``sf128k``
     - 68
     - 68
     - 2.7 GB

Protocol models
---------------

``make model`` checks the Murphi models of the back-invalidate protocol and of
the home pipeline with rumur, each within a limit of 300 s, and the rules that
the models must still refute (protocol models document, section Running the
models). The figures in the README come from runs at a machine load of about
10. At a load of about 30 a run went past the limit. The earlier victim rule
needs about 530 s, so it is left out of ``make model`` and you run it by hand
as that section shows.

Limits of the checks
--------------------

The Murphi models check the bound on the wait for a way with one set of one
way and one eviction entry. The wait queues of the snoop filter, several sets
per home and several eviction entries are checked only by the bound checkers
and by the unit testbenches of the home and the snoop filter.
``sf_way_wait`` measures the wait for a way at the top level on ``h8m3`` and
checks it against the bound of the interface specification, for one set with
no eviction ahead and with five. With 8 request slots per home, at most 8 ways
of a set can be in a BI phase at once, so the other 8 ways of the full set
hold requests that wait for a slot rather than for an answer.

The top-level reference model sees a BI only when its BIREQ leaves the
device, so it cannot tell a stray BIRSP that must be dropped from one whose
outcome is free. It treats a BIREQ within 32 cycles of a stray of its id as
free, takes the host's answer to it as the stray of the next BI of that id,
and checks only the other lines for them. When such a BI ends before the host
has answered, the model expects the stray's error record from that later
answer. This assumes the clean answers that ``sf_stray_birsp`` sends. The
race itself is checked by the snoop-filter unit testbench.

The model follows the back-invalidate rules of the specification for several
dirty answers to one BI, for a read whose write of dirty data media refuses
and for a holder whose DRS carries poison. It expects the OR of the answers'
poison on the write of dirty data and accepts the data of any answer, and it
expects WUSER 0 on a request write with every strobe set, which clears the
poison of its line also after poisoned dirty data. It cannot see which read
took the dirty data, so after a refused write it accepts a zero DRS with
poison from every read of the line sent before the answer and not yet seen at
media, requires it when there is only one such read, and expects the
``ERR_MEDIA_WRITE`` record of each read that gets it. An RD S or RD E with
poison makes its host a holder, and exclusive after RD E, so a grant, a write
or a writeback that ignores that holder is flagged. The model does not compare
the data of a poisoned DRS with the serial order of its line, except for the
zero data of a denied read or a refused write, and it does not compare the
data of a copy granted with poison with other copies.

A request that races a decoder commit or uncommit may be decoded with the
decoder before or after the command, and the model accepts both. It learns
which one the device used from the W channel for a write and from the
response otherwise, and checks everything that follows against that decode.
Until then the request bounds no read of its host on either line, a BIREQ
does not mark it as a fill that met a BI, and its host's copies of both lines
count as given up from its send. A read whose two decodes allow the same
data, for example two lines that hold equal values, is accepted with the first
of them. ``decode_race`` runs this on one host of the default build with
private extents only, so no shared line races a decoder command in any test.

A REQ that takes the tag of a response in the cycle of that response is
opened at the response, ahead of the BIREQs of the cycle, as a REQ with a
free tag would be, and ``tag_reuse`` runs such REQs for shared reads and
writebacks on the default and ``h8m3`` builds.

Continuous integration
----------------------

``make ci`` runs ``make lint``, ``make elab`` and ``make formal`` in the
background while the tests and the mutants share one job pool of ``JOBS``
(every core by default). Each mutant starts as soon as the test that should
catch it has passed. ``make coverage`` runs once the pool is done. At the end
``make ci`` prints the status, wall-clock seconds and CPU seconds of each
target and of the whole run. It fails if any target fails, and a target that
cannot run, such as a missing ``make formal``, fails it too.

The pool takes every core, because ``make lint``, ``make elab`` and
``make formal`` end within the first part of the run. The pool starts the
top-level builds first and the mutants last, so the run ends on jobs of less
than a minute each. Each build compiles with two jobs of its own beside the
pool's jobs, which keeps the cores busy while another build runs Verilator or
links.

``.ci/run`` is the command that CI calls. It installs the distribution
packages that are missing (make, g++, perl, python3, coreutils and ccache),
and it fails unless the machine image provides ``verilator``,
``verilator_coverage``, ``yosys``, ``slang``, ``sby``, ``iverilog`` and
``verible-verilog-format``. It then runs ``make ci`` and ends with the test
count of ``make test``.

CI time
-------

CI stops a run at 120 minutes, and the machine that runs it may have only two
cores. ``.ci/run`` restricted to two cores must therefore end within
100 minutes, and on eight cores it aims at 30 minutes. To measure it as CI
would, run it on a clean clone with no layout running on the same cores::

   taskset -c 0,1 .ci/run

``nproc`` then reports 2, so ``make ci`` runs a pool of two jobs. Both cores
stay busy until the pool ends on its short mutant jobs, so the wall clock of
such a run is about half of its CPU time, and only less CPU can shorten it.
The README gives the wall clock and CPU time of the last runs.

The last eight-core run, on a clean clone of commit 2638792, ran beside
layouts, synthesis and the gate-level runs of ``make gls``. Every target
passed in 1,722 s of wall clock and 9,686 CPU seconds (``make lint`` 829 s
wall and 461 s CPU, ``make elab`` 1,722 and 945, ``make formal`` 70 and 176,
and the shared pool of ``make test`` and ``make mutants`` 1,635 s wall with
7,292 and 808 CPU seconds), and ``make test`` passed 223 tests with one known
failure (``reads_in_flight`` seed 17 on the default build).

The last two-core run, on a clean clone of commit 259a387, gave the figures
below for each target, 4,829 s of wall clock and 182 CPU minutes in all
(``make test`` 138, of which 115 in the builds and test runs, ``make mutants``
22, ``make lint`` 9, ``make elab`` 9 and ``make formal`` 5). ``make test`` and
``make mutants`` share the pool, so both show its wall clock, and
``make lint``, ``make elab`` and ``make formal`` run beside it with one job
each.

.. list-table::
   :header-rows: 1
   :widths: 22 42 18 18

   * - Target
     - Status
     - Wall s
     - CPU s
   * - ``make lint``
     - passed
     - 1,643
     - 555
   * - ``make test``
     - 180 passed, 0 failed, 2 known failures
     - 4,820
     - 8,275
   * - ``make elab``
     - passed
     - 1,526
     - 512
   * - ``make coverage``
     - passed
     - 7
     - 7
   * - ``make formal``
     - 11 of 11
     - 335
     - 285
   * - ``make mutants``
     - 45 killed, 2 waived
     - 4,820
     - 1,297

In that run the top-level builds took from 461 CPU s (``default``) down to
332 (``range_min``) to compile. The elaboration of ``range_max``,
``home2048`` and ``sf128k`` and the lint of ``sf128k`` were not part of that
run. They take about 690 CPU seconds (section Lint and elaboration), which
adds about 350 s of wall clock when both cores are busy. The two
``qos_isolation_sweep`` runs add about 585 CPU seconds, or about 290 s of
wall clock, so a two-core run is estimated at about 5,500 s against the limit
of 6,000 s. No two-core run has measured it. Since then the release drain has changed, ``qos_bg_reserve``
passes on the default build, and ``make test`` passed 182 tests of 182 on
four cores.

Most of the CPU goes into compiling the C++ that Verilator writes for the five
top-level builds and into running the top-level tests. scripts/tests.py keeps
the compile time down as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Reason
   * - ``lpc_home``, ``lpc_host_port`` and ``lpc_addr_decode`` are compiled
       once per top-level build as a Verilator library (``--lib-create``)
       that every instance links, when the build has more than one instance
     - Verilator 5.052 writes the code of a module once for every instance,
       and the homes alone were half of the C++ of the default build
   * - a library of less than 4 MB of C++ and every unit testbench are
       compiled as one C++ file
     - below that size the precompiled header and the headers that every
       file reads cost more than the code
   * - the C++ files of a top-level build below 64 KB are joined into one
       file for the fast code and one for the slow code
     - Verilator writes a file for each class of the testbench, about 200 of
       them in a build, and each loaded the precompiled header of the whole
       model for a few hundred bytes of code
   * - the test procedures of ``tb_top`` are joined into files of up to 4 MB
     - they are compiled without optimization and so without the precompiled
       header, and each of their 18 files read every header of the model
   * - the mutant builds leave out the coverage counters
     - a mutant unit testbench compiles and runs about 15% faster without
       them
   * - ccache is used within the run
     - ``.ci/run`` gives every run an empty ``HOME``, so only objects
       compiled earlier in the same run are reused, mostly the Verilator
       runtime of each kind of build

An earlier run of the pool alone (``make test`` and ``make mutants``) on two
cores, with 171 tests and 43 mutants, shows where the CPU goes. Its 48 builds
took 3,111 CPU s to compile, 1,044 of them for the 43 unit testbenches, and
the five top-level builds took the figures below. The tests took 3,590 CPU s
to run (``default`` 2,057 and ``h8m3`` 774) and the mutants 1,105. The pool
used 7,857 CPU s in 3,962 s of wall clock, so both cores were busy to its end.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Build
     - Compile CPU s
   * - ``default``
     - 454
   * - ``minimal``
     - 432
   * - ``h8m3``
     - 499
   * - ``h2m16``
     - 463
   * - ``range_min``
     - 219
   * - all five
     - 2,067

The changes below were measured and left out.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - Change
     - Measured
     - Result
   * - Hierarchical Verilation with ``hier_block`` on ``lpc_home``
     - the block was built on its own, but the parent elaborated the
       parameterized home again (81 MB of C++), and in a small test a block
       without parameters was substituted and one with parameters was not
     - left out
   * - Signals of ``lpc_home`` public, or every checker kept out of line
     - 87.6 MB and 75.9 MB of C++ against 74 MB
     - left out
   * - Per-entry assertions of the tracker and arbiter checkers as one
       assertion each
     - 36.3 MB of home C++ against 36.6 MB
     - left out
   * - ``--unroll-count 16``
     - 71.2 MB against 74 MB
     - left out
   * - ``-O0`` on ``range_min``
     - compile 500 CPU s against 563, tests 38 against 12
     - even, left out
   * - ``-Og`` on ``default``
     - compile 903 CPU s against 1,083, tests 18% to 43% slower
       (``same_line_hosts`` 210 s against 154, ``perf_read`` 66 against 46)
     - a loss on ``default``, not tried on the other builds since the joins
   * - clang 14 in place of gcc 12
     - unit ``sf`` build 285 CPU s against 68
     - left out
   * - Mutant builds compiled file by file, so that ccache reuses the
       files of the unit testbench that a mutant leaves unchanged
     - a mutant of the ``cfg`` testbench changed 1 to 8 of its 10 large C++
       files, and the testbench compiled file by file took about 44 CPU s
       at ``-O0`` against 23 as one file
     - left out
   * - slang's instance cache in ``make elab``
     - ``default`` 100 user s against 119, ``range_max`` 469 against 469,
       with 70% of the time in Yosys's ``check`` pass
     - left out

Coverage instrumentation costs about 8% of the C++ of the default build
(68.4 MB without it) and nothing measurable in its runs.
