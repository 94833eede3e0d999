Lena-PMC implementation
=======================

Lena-PMC is implemented with the stock OpenROAD flow scripts on ASAP7 at
360 MHz (2,778 ps). ``make synth`` synthesizes and times a build,
``make pnr`` lays out the reduced build unit by unit, and ``make gls``
simulates the synthesized netlists. None of them is part of CI. Each needs
``FLOW_HOME`` set to the flow's ``flow`` folder, and synthesis and layout read
the same two files, syn/config.mk and syn/constraints.sdc. The figures that
these targets measured are in the README, in the measured results, the area
table and the layout table.

The reduced build of the requirements has 2 host ports, 2 media ports, 128
tracker entries and a 4K-entry snoop filter. Its sizes are the ``build`` line
of syn/pnr_units.

Synthesis
---------

``make synth`` synthesizes the full default build and times the netlist at the
slow corner before placement. Timing covers data pins only, because the reset
tree is not buffered until placement. The synchronized reset is then one net
(70,550 pins in the full build), so syn/timing.tcl leaves the paths that start
at the reset synchronizer out of the figure before placement. Those paths must
be timed after the reset tree is built. Arrays above 4,096 bits are mapped to
the platform's fakeram macros (microarchitecture document, section RAM
macros).

scripts/synth_report.py then prints the cell count, the macro count, the worst
setup slack, the ten worst endpoints, and the cells, flops, macros and area
of every kept unit. It fails if a report or a section of one is missing. The
area is the standard-cell and macro area before placement, and a unit's row
leaves out the kept units below it. syn/timing.tcl also writes the three worst
paths in full to a file beside the report.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - What it synthesizes
   * - ``make synth``
     - the full default build
   * - ``make synth SYNTH_TOP=name``
     - one unit of the default build alone, with its ports at 30% of the cycle
   * - ``make synth SYNTH_BUILD=reduced``
     - the reduced build, with its results under the flow variant ``reduced``
       and its netlist at
       ``$(BUILD)/synth/results/asap7/lpc/reduced/1_2_yosys.v``
       (``SYNTH_REDUCED_NETLIST`` in mk/synth.mk)
   * - ``make synth SYNTH_BUILD=reduced SYNTH_TOP=name``
     - one unit with the parameters that it has inside the reduced build
   * - ``SYNTH_KEEP_MODULES="name ..."`` on the command line
     - keeps the named sub-units as modules, so that a parent's own cells can
       be counted
   * - ``make synth BUILD=build/gls_synth LPC_TOP_PARAMS="..."``
     - the build with the given top-level parameters, such as the netlist for
       the gate-level test (section Gate-level runs)

The eight homes, the host ports and the crossbar rows and columns elaborate to
one module each only with slang's instance cache
(``--disable-instance-caching=false`` in syn/config.mk), which its authors
call experimental.

Full default build
~~~~~~~~~~~~~~~~~~

The last ``make synth`` of the full build was run before the APB read path was
registered. Its worst path was the combinational APB read path from
``apb_penable`` to ``apb_prdata``. Every register-to-register path met the
clock, the worst from the P2 op register of ``lpc_home_pipe`` to its P2 entry
register. The paths from the reset synchronizer to the APB outputs and to the
decoder-window state of ``lpc_regs_dec`` failed by far, and they can be timed
only once placement has built the reset tree. The README gives the slacks,
the run time and the memory. On the full build the listing of the three worst
paths in full did not finish and was stopped.

The full build has not been synthesized again since the APB change, the
forward copy, the split of the tracker and the dispatch, and the read-buffer
reservation. The area table in the README therefore has no row for
``lpc_home_rbuf_quota``, and its rows of ``lpc_tracker`` and
``lpc_media_dispatch`` hold the logic of their sub-units. The reduced build,
synthesized after those changes, meets the clock before placement, but its
APB port and its units are smaller than those of the default build. The
netlist has not been checked for equivalence against the RTL.

Yosys's mapping buffers by fanout, and after it no net other than the reset
drives more than 1,000 pins. A tracker net with a fanout near 1,370 is
therefore split by buffers before placement and is not replicated in the RTL.

The homes hold 73% of the area, and the media dispatch (97,317 cells per home)
is the largest unit, larger than the tracker. The crossbars hold 81,080 flops
in their FIFOs of depth 2, and the sanitize lanes 16,384. The reasons these
arrays stay in flops, and the copies of a line that the request and response
paths keep in flops, are given in the microarchitecture document (section
Arrays kept in flops).

APB port
~~~~~~~~

The APB port captures each transfer in its setup cycle and completes it with
one wait state. The register bus, the read multiplexer of the decoder window
(768 words in the default build) and every register write therefore run from
flop to flop, and ``apb_prdata`` and ``apb_pslverr`` come from flops. The
configuration units synthesized alone meet 360 MHz
(``make synth SYNTH_TOP=lpc_config``, ports at 30% of the cycle). The full
build with the APB port budgets of syn/constraints.sdc has not been timed
since this change.

Tracker port-to-port paths
~~~~~~~~~~~~~~~~~~~~~~~~~~

``lpc_tracker`` is laid out alone with the port budgets of
syn/constraints.sdc, so a path from one of its input ports to one of its
output ports has 1,062 ps (the cycle less 833 ps at each end and 50 ps of
uncertainty). In the synthesis of the whole build both ends are registers of
other units, so these paths do not show there.

Each bank registers its freed vector (microarchitecture document, section
Home pipeline and tracker), because the path from the port
``pipe_trk_replay_entry_p2`` through a bank's free check to the port
``trk_fw_freed`` failed while the check drove the port directly. The quota
takes the registered vector without an input register of its own, so a free
reaches the quota use in the same cycle as it did before. Runs of
``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker`` on that earlier
logic gave −47.5 to −113.1 ps on the one path, so the slack of a path can
move by tens of picoseconds from one run to the next.

The same command after the change gives a worst setup slack of −0.6 ps on one
endpoint, with no path through ``trk_fw_freed`` among the ten worst. The path
runs from ``rsp_pipe_drs_ready`` through the pick of a local DRS in
``lpc_tracker_rsp`` (the round robin over the entries and the AND-OR select of
the tag) to ``pipe_rsp_drs``. The next ones, at +34.5 ps and above, run from
the same ready flags to other bits of the DRS tag and from
``pipe_trk_replay_entry_p2`` to the replay flags of P2. Both kinds lie within
that spread, so the layout of ``lpc_tracker`` can still fail on them until the
DRS pick starts from registered state. ``lpc_tracker_bank`` alone
(``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker_bank``) has
+1,482.7 ps and no path from an input port to an output port, and ``lpc_home_quota``
alone (``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_home_quota``) has
+1,301.3 ps, with +1,411.6 ps from ``trk_quota_freed`` to its first count
register. These runs keep no sub-unit as a module.

Layout
------

The reduced build is about 717,000 cells, far more than a layout on a 24 GB
machine can hold, because about 60,000 ASAP7 cells take 18 GB. It is
therefore laid out unit by unit with the stock flow (synthesis, floorplan,
placement, CTS, global and detailed routing and the final reports), from the
one syn/config.mk and syn/constraints.sdc. Each unit gets the parameter values
that it has inside the reduced build, given on its line of syn/pnr_units.

``make pnr UNIT=name`` lays out one unit. ``make pnr`` alone lays out every
unit of syn/pnr_units in turn, one at a time, smallest first. A unit that is
instantiated more than once (a home's units, a host's port and decoder) is
laid out once. The flow runs with ``PNR_CORES`` threads (3 by default), and a
lock keeps a second ``make pnr`` from starting in the same build folder. About
30,000 cells route in an hour, so the whole list takes several runs.

A unit above ``PNR_MAX_CELLS`` (40,000) cells after synthesis is stopped
before the floorplan and must be laid out as sub-units. At the end
scripts/pnr_report.py prints one row per unit. It fails if a report or a
section of one is missing, a line cannot be parsed, a net is unrouted, the
router left a DRC violation, or the setup slack at the slow corner or the hold
slack at the fast corner is negative.

Glue modules
~~~~~~~~~~~~

The modules that join the units (``lpc_top``, ``lpc_host_side``,
``lpc_home``, ``lpc_home_pipe_sf``, ``lpc_home_media`` and ``lpc_config``) are
listed as glue in syn/pnr_units and are not laid out. ``lpc_top`` holds the
reset synchronizer, which is laid out as ``lpc_reset_sync``.
``lpc_host_side``, ``lpc_home``, ``lpc_home_pipe_sf`` and ``lpc_home_media``
hold no cell of their own, and the background flag of ``lpc_home_quota`` goes
straight to ``lpc_home_arb``. ``lpc_config`` holds one tie
cell, the constant response of the snoop-filter window where it enters
``lpc_regs``, and in a build with ``FEATURE_DC`` = 0 also the flop
``init_done_q``, which reports the end of initialization one cycle after
reset in place of ``lpc_capacity``. The quota enables and the clamp of the
queued count for the load level sit in ``lpc_home_quota``,
``lpc_home_rbuf_quota`` and ``lpc_home_level``.

Sub-units placed as macros
~~~~~~~~~~~~~~~~~~~~~~~~~~

Three units are above the 40,000-cell limit. Their sub-units are units of
their own in syn/pnr_units, and a ``blocks`` line there names a parent and the
sub-units that it places as macros. For such a parent ``make pnr`` writes the
abstract of each finished sub-unit (its LEF and a liberty timing model for
each corner) and synthesizes the parent with the sub-units as black boxes, so
only the parent's own cells count against the limit.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Parent
     - Sub-units placed as macros
     - Own cells
   * - ``lpc_host_port``
     - its tag table (``lpc_tag_table``, 27,176 cells)
     - 21,754
   * - ``lpc_tracker``
     - its hazard compare (``lpc_tracker_cam``), its response pick
       (``lpc_tracker_rsp``), its free count (``lpc_tracker_count``) and four
       banks of 17 entries (``lpc_tracker_bank``), which hold the entry state,
       the payload and the next-state logic
     - 15,008
   * - ``lpc_media_dispatch``
     - its two ``lpc_media_queues``, its side table (``lpc_media_side``), its
       read path (``lpc_media_read``), its write path (``lpc_media_write``)
       and its error-record queue (``lpc_media_records``)
     - 92

The own cells of a parent come from
``make synth SYNTH_BUILD=reduced SYNTH_TOP=name`` with its sub-units named in
``SYNTH_KEEP_MODULES``. Placing a macro has been run only as far as the
synthesis of ``lpc_tracker`` with ``lpc_tracker_count`` as a macro and the
read of its netlist against the abstract. No parent has been laid out with a
macro yet.

Port budgets and floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port of a unit keeps the budget that syn/constraints.sdc gives a unit
synthesized alone: 833 ps of the 2,778 ps cycle outside the unit for the
maximum delay, and 20 ps (input) and −10 ps (output) for the minimum delay.
The media and APB groups have budgets of their own.

The port delays are taken from the clock pin of one register of the unit, so
that after CTS the neighbour that launches or captures at a port has the
clock latency of the unit's own registers, as it would on the balanced tree of
the whole block. Delays taken from the clock port leave the inputs short of
hold by about the insertion delay of the unit's clock tree (−121 ps on
``lpc_home_level``), which the hold repair of CTS ran out of buffers trying to
fix. Before CTS the register clock pin sees the ideal clock, so the synthesis
figures do not change. The method assumes that the whole block's tree is
balanced to that pin. The wires between units and the clock tree of the whole
block are not timed.

Hold is repaired to 10 ps above zero (``HOLD_SLACK_MARGIN``), because CTS and
global routing repair on estimated parasitics. The core is sized at 40%
utilization, and lower for a unit whose ports need more core edge (three M4 or
M5 tracks per port) or whose core would be under 10 um on a side
(syn/pnr_floorplan.tcl).

Layout results
~~~~~~~~~~~~~~

The layout table of the README has one row per unit of syn/pnr_units. The
layout columns are those that scripts/pnr_report.py prints, and the synthesis
column gives the cells of one instance in the synthesis of the whole reduced
build, or of the unit synthesized alone where the row says so. A unit laid
out alone has more cells after layout because of its port, clock, repair and
hold buffers. The slacks are from the final netlist on the parasitics that
OpenRCX extracted, setup at the slow corner (WC) and hold at the fast corner
(BC). A row marked not run waits for a later run of ``make pnr``.

``lpc_data_buf`` failed global routing at 40% and at 25% core utilization
(9,907 cells in the second attempt). The congestion lies beside its RAM
macros, whose pins all sit on one edge in M4, so the next attempt needs a
macro placement that turns those edges toward open core.

These units have changed since their layout and must be laid out again:

* ``lpc_home_arb``, for the background rule counted in picks;
* ``lpc_home_quota`` and ``lpc_home_rbuf_quota``, for the reserves and the
  pool, with ``lpc_home_reserve`` inside both, and the background entry;
* ``lpc_regs_qos``, ``lpc_firewall``, ``lpc_tracker_bank`` and
  ``lpc_home_level``.

Gate-level runs
---------------

``make gls`` simulates two netlists that ``make synth`` writes at the reduced
sizes, with the platform's cell models (the ``*RVT*.v`` files and ``empty.v``
of ``verilog/stdcell`` under ``FLOW_HOME``) and the macro models of
rtl/common/macros. It runs the six checks below in turn. Each check fails on
its own, and ``make gls`` fails if any of them fails or cannot run, for
example on a missing tool or cell model. A missing netlist fails the checks
that need it, and the target prints the command that makes it. ``GLS_STEPS``
picks some of the checks, for example
``make gls GLS_STEPS="reset test_reset"``.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Check
     - Netlist
     - Simulator
   * - ``cells``
     - a chain of four flop cells (dv/gls/tb_gls_cells.sv)
     - Icarus 13 and Verilator 5.052
   * - ``reset``
     - the reduced build, with its 256 MB extents (``GLS_NETLIST``)
     - Icarus 13
   * - ``test_reset``
     - the same sizes with 16 KB extents (``GLS_TEST_NETLIST``)
     - Icarus 13
   * - ``capacity``
     - ``lpc_capacity`` of the 16 KB-extent netlist against its RTL
       (dv/gls/tb_gls_capacity.sv)
     - Verilator 5.052, and Icarus 13 for the netlist alone
   * - ``mixed``
     - one unit of the 16 KB-extent netlist at a time, the rest in RTL
     - Verilator 5.052
   * - ``test``
     - the same sizes with 16 KB extents (``GLS_TEST_NETLIST``)
     - Verilator 5.052

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Variable
     - Default
     - Read by
   * - ``GLS_NETLIST``
     - ``$(BUILD)/synth/results/asap7/lpc/reduced/1_2_yosys.v``
     - ``reset``
   * - ``GLS_TEST_NETLIST``
     - ``$(BUILD)/gls_synth/synth/results/asap7/lpc/default/1_2_yosys.v``
     - ``test_reset``, ``test``
   * - ``GLS_STEPS``
     - ``cells capacity reset test_reset mixed test``
     - ``make gls``
   * - ``GLS_UNITS``
     - every module of the netlist below ``lpc_top``
     - ``mixed``, units joined by ``+`` run in one build
   * - ``GLS_PROBE``
     - none
     - ``mixed``, a module whose port changes are printed
   * - ``GLS_TEST``, ``GLS_SEED``
     - ``private_write``, 2
     - ``mixed``, ``test``
   * - ``GLS_JOBS``
     - 2
     - ``mixed``, ``test``, libraries built at once and compile jobs of tb_top
   * - ``GLS_TIMEOUT``
     - 14,400 s
     - each simulation
   * - ``GLS_VERILATOR_OPT``
     - ``-O0``
     - ``capacity``, ``mixed``, ``test``, Verilator's optimization of the
       netlist, empty for its default

Netlists
~~~~~~~~

The reduced build is the one that ``make pnr`` lays out, and
``make synth SYNTH_BUILD=reduced`` writes its netlist. The top-level test
cannot run on it. Its extents are 256 MB, every extent is zeroed after reset
before a host can be given one, and each home zeroes 256 extents of 4M lines,
about a billion cycles. The test therefore runs on a second netlist of the
same sizes with the 16 KB extents and 16 extents per port of the top-level
test builds, which you make with::

   make synth BUILD=build/gls_synth LPC_TOP_PARAMS="NUM_HOSTS 2 NUM_MEDIA 2
   TRACKER_ENTRIES 128 SF_ENTRIES 4096 EXTENT_SHIFT 14 MEDIA_EXTENTS 16"

The reset check runs on both netlists, so that the reset check and the test
also run on one netlist.

Flop chain check
~~~~~~~~~~~~~~~~

The flop chain check sends a one-cycle pulse into two ``DFFHQx4`` and two
``DFFASRHQNx1`` cells (the two flops that synthesis maps to) on one clock and
expects the pulse one flop further at every edge. It runs in both simulators,
because the top-level test means something only if Verilator runs the flop
models as Icarus does.

With its default optimizations Verilator 5.052 fails it. A ``DFFASRHQNx1``
takes the value that the flop before it takes at the same edge, so after
edges 2, 3 and 4 the chain holds 0110, 1000 and 0000 against 0010, 0100 and
1000. The race stayed with ``--inline-mult 0``, ``-fno-inline``,
``-fno-gate``, ``--x-assign unique`` and without ``--timing``, and it went
away with ``-O0`` and with ``-fno-dfg`` alone, in either order of the
instances. scripts/gls.sh therefore passes ``-fno-dfg`` to every Verilator run
that reads the cell models. The capacity check below found a second fault
that ``-fno-dfg`` does not clear, so the netlist is also verilated at
``-O0`` (``GLS_VERILATOR_OPT``).

Reset check
~~~~~~~~~~~

The reset check (dv/gls/tb_gls_reset.sv) runs the whole ``lpc_top`` netlist
in Icarus, so every register starts at X. It holds reset for 16 cycles with
every host, media and APB input idle (no valid, no credit, AXI ready low),
releases it, and samples the control outputs in the middle of each of 3,000
cycles: the valid and credit of every host channel, every AXI valid and
ready, ``apb_pready``, ``apb_pslverr`` and ``irq``. The 3,000 cycles cover the
extent table walk, the snoop-filter walk and the first zero writes. Each
output bit that is X or Z is printed by name with the cycle in which it was
first seen, and any such bit fails the check. On the 16 KB-extent netlist the
testbench takes the 18-bit media address of that netlist (``AXI_ADDR_W``).

Top-level test
~~~~~~~~~~~~~~

The top-level test builds tb_top in Verilator from dv/gls/gls_top.f, which
puts the netlist in place of the RTL and leaves out the bound checkers and
cover modules, whose targets are gone after synthesis. The test is
``private_write`` with seed 2, run as dv/tests/tests.list runs it: full and
partial writes, writebacks, reads and random streams of both hosts, with
every response checked against the reference model and every directed read
against the data written. In RTL at those sizes it passes in 18,093 cycles,
7,494 of them in bring-up (``make gls GLS_STEPS=mixed GLS_UNITS=none``). The netlist's ``lpc_top`` has no parameters, so
Verilator reports the ones that tb_top passes as not found, and a report of
that kind about a port fails the build.

A build of tb_top on the whole netlist in one Verilator run was stopped after
64 minutes and 5.4 GB, before it had written any C++. Verilator's inlining and
scheduling stages grow with about the square of the cells in one module, as
the table below shows for units cut from the netlist of the reduced build
(``verilator --cc --stats``, one thread). Verilator's own hierarchical mode
(``hier_block`` with ``--hierarchical``) does not help, because it passes
every file of the top-level build to the run of each block, and tb_top pulls
the whole netlist in through ``lpc_top``. Each block's run then held 2.5 GB,
even for the 536 cells of ``lpc_qos_regulator``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Verilator to C++
     - Inlining
     - Scheduling (``sched-create-nba``)
     - Peak memory
   * - ``lpc_home_pipe``
     - 6,370
     - 10.8 s
     - 0.3 s
     - 0.6 s
     - 0.2 GB
   * - ``lpc_bi_engine``
     - 17,758
     - 30.1 s
     - 1.9 s
     - 1.4 s
     - 0.5 GB
   * - ``lpc_tracker``
     - 58,756
     - 130.7 s
     - 20.5 s
     - 12.9 s
     - 1.4 GB

scripts/gls.sh therefore splits the netlist into one file per module and
verilates every module that holds only cells and macros (each unit that
synthesis keeps, such as ``lpc_tracker``) into a library of its own with
``--lib-create``, ``GLS_JOBS`` at a time. A library is built again only when
its module or its Verilator flags change, and a mixed run builds only the
libraries below its units. The modules that join them (``lpc_top``,
``lpc_home``, ``lpc_config``, and ``lpc_host_port``, which holds
``lpc_tag_table``) are compiled with tb_top, which reaches each library through
the wrapper module that Verilator writes for it. The two homes and the two
host ports share the libraries of their units. Verilator takes one
optimization level for a whole run, so a build of tb_top that compiles one of
these netlist modules runs at ``GLS_VERILATOR_OPT`` for the RTL as well, and a
mixed run whose units are all libraries keeps Verilator's default for tb_top.

A wrapper evaluates its block on every change of the block's inputs and on
every clock edge, and a path that leaves a block and comes back through
another is settled by Verilator's loop over circular logic (its
``UNOPTFLAT`` warnings). Verilator runs the user-defined primitives of the
cell models and ignores their specify blocks, which hold only timing. The
libraries run in the testbench's Verilator context, so
``+verilator+rand+reset+2`` gives their registers random initial values as in
RTL, which was checked on a small library. A flop of the modules compiled with
tb_top that feeds a flop inside a small library, which feeds a flop outside it
again, moved a pulse one flop per edge as in Icarus, so the clock edge at a
library boundary was checked.

Mixed runs
~~~~~~~~~~

A mixed run builds tb_top on the RTL at the sizes of the 16 KB-extent netlist
(the ``-G`` values of ``GLS_TEST_SIZES`` in mk/gls.mk) with one unit taken from
the netlist, and runs ``private_write`` seed 2 against the reference model as
the top-level test does. A unit that is a leaf of the netlist (``lpc_tracker``,
``lpc_regs``) comes in as its library from the ``test`` step. A unit that
holds other units (``lpc_home``, ``lpc_config``, ``lpc_host_port``) comes in
as its netlist module with the libraries of every unit below it, so its row
covers them too. Each unit of the netlist below ``lpc_top`` gets a run of its
own, and a run that fails points at that unit or at the boundary between its
library and the RTL.

scripts/gls_mixed.py writes the file list of each run. It drops the RTL
file of every replaced module, and it leaves out each bound checker and cover
module that binds into a replaced module or reaches into one through a
hierarchical path (the reserve checker of ``lpc_home`` reads
``u_quota.u_reserve.use_q``). It prints the name of each one that it leaves
out. Every other checker stays bound, so the RTL around the unit is still
checked. The netlist modules have no parameters, so a parameter that the RTL
passes to one is reported as not found, and a report of that kind, a width
warning or an open connection about a port fails the build.

``GLS_PROBE`` names a module whose ports are printed at every falling clock
edge on which they change, with the simulation time, for example::

   make gls GLS_STEPS=mixed GLS_UNITS="none lpc_config" GLS_PROBE=lpc_sanitize

The unit ``none`` builds the RTL alone. The first line at which the two logs
differ gives the first cycle and port at which the netlist leaves the RTL.
Every gate-level build of tb_top also binds dv/gls/lpc_gls_progress.sv,
which prints the cycle every 1,000 cycles and flushes the log, so a run that
stops still shows how far it got.

Results
~~~~~~~

The mixed runs below were measured on an 8-core machine shared with other
builds, two cores given to ``make gls``, with ``GLS_STEPS=mixed`` and the units
of each row in ``GLS_UNITS``. They were made before ``GLS_VERILATOR_OPT``, so
the libraries and tb_top were verilated at Verilator's default optimizations
with ``-fno-dfg``. Their 16 KB-extent netlist was synthesized from
commit 4444131 by ``make synth`` in 1,705 s (620,286 cells, 68 macros, worst
setup slack +506.8 ps before placement). Its 26 libraries took 2,072 s with
``GLS_JOBS=2``, the largest ``lpc_media_dispatch`` with 994 s and 1.8 GB. A
build is slower when another build shares its two cores, and a build that
finds its objects in the compiler cache takes under a minute. The RTL of the
same commit passes the test in 18,093 cycles and leaves bring-up at cycle
7,494.

.. list-table::
   :header-rows: 1
   :widths: 28 36 10 14 12

   * - Units from the netlist
     - Result
     - Cycles
     - Wall time
     - Peak memory
   * - none (RTL alone)
     - passed
     - 18,093
     - build 531 s, run 3.7 s
     - 0.75 GB to build, 47 MB to run
   * - ``lpc_config`` and the nine units below it
     - failed, bring-up did not finish and the cycle watchdog stopped the
       test. Media port 0 had seen 512 zero writes and port 1 256, where
       bring-up writes 4,096 to each.
     - 150,003
     - build 40 s, run 298 s
     - 0.44 GB to build, 29 MB to run
   * - ``lpc_home`` and the twelve units below it, in both homes
     - stopped by hand with no line after the reset release, so bring-up had
       not finished
     - 12,000
     - build 412 s, run 197 s
     - 0.75 GB to build, 39 MB to run
   * - ``lpc_host_port`` with ``lpc_tag_table``, ``lpc_addr_decode``,
       ``lpc_qos_regulator``, ``lpc_req_xbar`` and ``lpc_rsp_xbar``
     - failed, bring-up finished at cycle 7,494 as in RTL, then every host
       write came back poisoned with no media write (5,126 model errors)
     - 11,161
     - build 1,177 s, run 106 s
     - 70 MB to run

   * - ``lpc_capacity``
     - failed as the ``lpc_config`` run, with the same 512 and 256 zero writes
     - 150,003
     - build 647 s, run 59 s
     - 20 MB to run
   * - ``lpc_req_xbar``
     - passed
     - 18,093
     - build 642 s, run 23 s
     - 52 MB to run
   * - ``lpc_addr_decode``
     - failed as the host-side run, with every host write poisoned
     - 11,161
     - build 431 s, run 25 s
     - 53 MB to run
   * - ``lpc_host_port`` with ``lpc_tag_table``
     - stopped by its 300 s limit (``GLS_TIMEOUT=300``) after 70 errors, the
       first at cycle 14,963 (an NDR for host 0 tag 0xc09 with no request
       outstanding)
     - 73,000
     - build 1,010 s, run 300 s
     - 59 MB to run

Each of the three groups fails on its own. Of the single units, only
``lpc_capacity``, ``lpc_req_xbar``, ``lpc_addr_decode`` and ``lpc_host_port``
were run. The runs of the other 22 units and of the whole netlist (``test``)
were not made on this netlist.

The ``lpc_config`` run was repeated with ``GLS_PROBE=lpc_sanitize`` against
the RTL with the same probe. Both sanitize lanes zero their first extent and
ask ``lpc_capacity`` to mark it done. In RTL the table acknowledges each
request one cycle later (cycles 455 and 478). In the mixed run it acknowledges
lane 0 at cycle 455, and lane 1's request from cycle 482 is never
acknowledged. From cycle 916 both lanes hold a done request and no port of
``lpc_sanitize`` changes again. The ports first differ at cycle 37, on
``home_san_done`` from the RTL homes, because the memory model's random
latencies are drawn in another order once the set of processes differs, so the
order of completions differs from there on while the lanes still see every
completion. The run of ``lpc_capacity`` alone fails in the same way, and its
port changes show the first done request acknowledged at cycle 455 and lane
1's request from cycle 477 never taken, with no ``cap_home_cfg_valid`` to
home 1.

The capacity check (``make gls GLS_STEPS=capacity``) puts the RTL and the
netlist of ``lpc_capacity`` side by side with the same inputs. It lets the
table walk finish and then sends one done request on each lane in turn,
dropping each request in the cycle after its acknowledgement, as
``lpc_sanitize`` does. In Verilator, with the flags of the libraries
(``--x-initial unique -fno-dfg``), the netlist holds ``cap_san_req_ack`` and
``cap_home_cfg_valid`` for one cycle after the RTL drops them, for each of the
four requests. In Icarus the same netlist drops them in the same cycle as the
RTL. The netlist is therefore right on this stimulus, and Verilator runs it
wrongly. A second configuration operation sent to a home in that extra cycle
would explain the stopped lanes, but that step was not traced. The same
build with Verilator's ``-O0`` passes the capacity check. It still fails with
``-fno-gate``, ``-fno-table``, ``-fno-reorder``, ``-fno-subst`` and
``-fno-life`` added to ``-fno-dfg``, and ``-fno-inline`` did not build.

Runs at -O0
~~~~~~~~~~~

``make gls`` now verilates the netlist at ``-O0`` (``GLS_VERILATOR_OPT``).
The runs below were made on the same netlist, with the RTL and testbench of
commit 4444131 from which it was synthesized and the gate-level scripts that
hold ``GLS_VERILATOR_OPT``, on two cores of the shared machine. The capacity check was run at ``-O0`` and again with
``GLS_VERILATOR_OPT`` empty, which gives Verilator's default. The library rows
give one ``make gls`` block build each, and the ``lpc_addr_decode`` rows
give only the run of Verilator that writes the C++ (``verilator --cc`` with
the flags of a library).

.. list-table::
   :header-rows: 1
   :widths: 30 34 10 14 12

   * - Run
     - Result
     - Cycles
     - Wall time
     - Peak memory
   * - ``capacity`` at ``-O0``
     - passed in Verilator and in Icarus
     -
     - 225 s, both simulators
     - 0.3 GB
   * - ``capacity`` at Verilator's default
     - failed, the netlist held ``cap_san_req_ack`` and
       ``cap_home_cfg_valid`` one cycle longer than the RTL at cycles 65, 77,
       89 and 101. Icarus passed.
     -
     - 59 s, the RTL objects from the compiler cache
     - 0.3 GB
   * - ``lpc_capacity`` library at ``-O0``
     - built, 171 C++ files
     -
     - 219 s
     - 0.3 GB
   * - ``lpc_capacity`` library at the default, from the table above
     - built, 14 C++ files
     -
     - 53 s
     - 0.3 GB
   * - mixed run of ``lpc_capacity`` at ``-O0``, tb_top at the default
     - passed, bring-up finished at cycle 7,494 as in RTL
     - 18,093
     - build 316 s, run 15 s
     - 0.75 GB to build, 52 MB to run
   * - ``lpc_req_xbar`` library at ``-O0``
     - stopped by hand after about 16 minutes with 42 of its 258 C++ files
       compiled, against 49 files and 298 s in all at the default
     -
     -
     - 1.5 GB in Verilator
   * - ``lpc_addr_decode`` to C++ at ``-O0``
     - 369 C++ files, 215 MB
     -
     - 110 s
     - 1.6 GB
   * - ``lpc_addr_decode`` to C++ at the default
     - 62 C++ files, 48 MB
     -
     - 51 s
     - 0.75 GB
   * - ``lpc_addr_decode`` library at ``-O0``, its C++ compiled at
       ``-O0`` with two jobs
     - built, 370 C++ files
     -
     - 963 s
     - 1.6 GB
   * - ``lpc_addr_decode`` library at the default, from the table above
     - built
     -
     - 349 s, one job
     - 0.75 GB

The netlist of ``lpc_capacity`` therefore passes ``private_write`` seed 2 at
``-O0``, and the earlier failures of the ``lpc_capacity`` and ``lpc_config``
runs came from Verilator, not from the netlist. The ``lpc_config`` run has not
been repeated at ``-O0``.

The ``lpc_addr_decode`` library was built by hand with the Verilator flags of
``make gls`` but with its C++ compiled at ``-O0`` and two jobs, because
scripts/gls.sh compiles a library at ``-O1`` with one job. A mixed run of
``lpc_addr_decode`` on it built in 379 s (0.75 GB) and ran about 1,000 cycles
a minute, where the run of ``lpc_capacity`` ran about 1,200 cycles a second.
It left bring-up at cycle 7,494 as in RTL and was stopped by hand at cycle
11,000 with no error, where the host-side run at the default gave its first
error at cycle 7,873 (a write with no media write before its NDR). It did not
reach the verdict of the test, so it is not counted as passed, but the
host-side failure at the default is most likely the same fault of Verilator.

At ``-O0`` Verilator writes five to twelve times as many C++ files for a
library. The ``lpc_req_xbar`` build compiled about 42 files in 16 minutes on
one core while a second build of the same library held the other, so at that
rate the library alone would take over an hour and a half. The libraries of
``lpc_req_xbar``, ``lpc_rsp_xbar`` and ``lpc_tag_table`` were not built at
``-O0``. The mixed runs of the host side, ``lpc_req_xbar`` and ``lpc_home``
have not been made at ``-O0``, and neither has the whole netlist (``test``).
The ports of ``lpc_addr_decode`` were not compared with Icarus or with the
RTL (``GLS_PROBE``).

Five of the libraries, ``lpc_capacity``, ``lpc_regs``, ``lpc_regs_dec``,
``lpc_home_pipe`` and ``lpc_bi_engine``, are the only ones whose Verilator
wrapper treats an input other than ``clk`` as a clock (``rst_n``, and in
``lpc_bi_engine`` also ``xbar_home_bireq_ready`` and ``top_home_index``). Such
an input reaches the library only on the wrapper's clock call, not on its
combinational call. Two failing groups hold such a library and the third
(the host side) does not, so this alone does not explain the failures, and it
has not been checked in a small case.

The earlier runs below were measured on the netlist of commit fbb722e, which
``make synth`` made in 1,816 s and 3.5 GB (635,637 cells, 68 macros, worst
setup slack +387.9 ps before placement). The netlist of the reduced build was
synthesized from commit 7c5ca00.

.. list-table::
   :header-rows: 1
   :widths: 18 14 24 14 18 12

   * - Run
     - Netlist
     - Result
     - Cycles
     - Wall time
     - Peak memory
   * - ``cells``, Icarus 13
     - four flop cells
     - passed, the pulse moved one flop per edge
     - 18
     - compile and run under 1 s
     -
   * - ``cells``, Verilator 5.052 with ``-fno-dfg``
     - four flop cells
     - passed, the pulse moved one flop per edge
     - 18
     - build 20 s, run under 1 s
     - 0.3 GB to build
   * - ``cells``, Verilator 5.052 with its default optimizations
     - four flop cells
     - failed, after edges 2, 3 and 4 the chain held 0110, 1000 and 0000
       against 0010, 0100 and 1000
     - 18
     - build 20 s, run under 1 s
     - 0.3 GB to build
   * - ``reset``, Icarus 13
     - reduced build, 717,208 cells
     - passed, no X or Z on any control output (an earlier run)
     - 16 in reset, 3,000 after
     - compile 133 s, run 1,394 s
     - 7.2 GB to compile, 2.8 GB to run
   * - ``test_reset``, Icarus 13
     - 16 KB extents, 635,637 cells
     - passed, no X or Z on any control output
     - 16 in reset, 3,000 after
     - compile 102 s, run 1,057 s
     - 6.4 GB to compile, 2.5 GB to run
   * - ``test``, libraries of the 26 units with ``-fno-dfg``
     - 16 KB extents, 368,058 cells in the units once
     - built
     -
     - 1,250 s with ``GLS_JOBS=3`` (``lpc_media_dispatch`` 942 s,
       ``lpc_tracker`` 457 s)
     - 1.9 GB for ``lpc_media_dispatch``
   * - ``test``, tb_top with those libraries
     - 16 KB extents
     - built
     -
     - 421 s
     - 2.1 GB
   * - ``test``, ``private_write`` seed 2
     - 16 KB extents
     - stopped after 669 s with no line after the reset release, so bring-up
       had not finished
     - about 17,000, from the clock calls of one library (26 cycles a second)
     - 669 s
     - 0.1 GB
   * - ``test``, libraries of the 26 units with the default optimizations
     - 16 KB extents
     - built
     -
     - 1,719 s with ``GLS_JOBS=3`` (``lpc_media_dispatch`` 1,313 s,
       ``lpc_tracker`` 636 s)
     - 1.9 GB for ``lpc_media_dispatch``
   * - ``test``, tb_top with those libraries
     - 16 KB extents
     - built
     -
     - 638 s
     - 2.8 GB
   * - ``test``, ``private_write`` seed 2 on those libraries
     - 16 KB extents
     - stopped after 715 s with no line after the reset release, so bring-up
       had not finished
     - about 20,000, from the clock calls of one library (30 to 40 cycles a
       second)
     - 715 s
     -
   * - ``private_write`` seed 2 in RTL, for its cycle count
     - none, RTL at the same sizes with the checkers
     - passed
     - 15,748
     - build 290 s, run 4 s
     - 0.7 GB to build

The testbench flushes its log every 5,000 cycles, so with ``-fno-dfg`` the
test had printed no line after the reset release by cycle 15,000, where RTL at
the same sizes leaves bring-up after 5,315 cycles. The cause has not been
found. Not yet checked are the combinational paths that leave a block and
come back through another, the macro models inside libraries, and orders of
flops and gates inside the large units other than the four-flop chain.

The reset check passes on the same netlist in Icarus, which runs the flop
models correctly, but Icarus cannot compile tb_top, whose reference model uses
unpacked structs, ``inside`` and other constructs that Icarus rejects. The
smallest form of the test that could pass without Verilator is a directed test
of the private path in the language subset of tb_gls_reset for Icarus, which
brings the device up over APB, writes and reads lines of both hosts and checks
every read against the data written. It has not been written, and at the 2.9
cycles a second at which Icarus runs this netlist its bring-up alone would take
about 30 minutes.

The reset check samples the outputs with every input idle and the AXI ready
inputs low, and the gate-level runs have zero delay, so they do not check
timing.
