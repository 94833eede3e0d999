Lena-PMC implementation
=======================

Lena-PMC is implemented with the stock OpenROAD flow scripts on ASAP7 at
360 MHz (2,778 ps). ``make synth`` synthesizes and times a build,
``make pnr`` lays out the reduced build unit by unit, and ``make gls``
simulates the synthesized netlists. None of them is part of CI. Each needs
``FLOW_HOME`` set to the flow's ``flow`` folder, and synthesis and layout read
the same two files, syn/config.mk and syn/constraints.sdc. The README gives
the figures that these targets measured in its measured results and layout
tables. Section Area by unit gives the area of the full build, and section
Gate-level runs the result of every gate-level check.

The reduced build has 2 host ports, 2 media ports, 128 tracker entries and a
4K-entry snoop filter. Its sizes are the ``build`` line
of syn/pnr_units.

Synthesis
---------

``make synth`` synthesizes the full default build and times the netlist at the
slow corner before placement. Timing covers data pins only, because the reset
tree is not buffered until placement. The synchronized reset is then one net,
the only one above 1,000 pins in the full build, so syn/timing.tcl leaves the
paths that start at the reset synchronizer out of the figure before placement
(section Full default build). Arrays above 4,096 bits are mapped to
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

``make synth`` with no options synthesizes the whole block at its default
parameters. The README gives the worst setup slack and worst path of the last
run, its size, and its wall time and peak memory on 8 cores. The table of
section Area by unit gives the commit of that run and the cells, flops, macros
and area of every unit.

The paths from the reset synchronizer are left out by syn/timing.tcl, because
the reset tree is built only at placement. They are timed in each unit's
layout, where they start at the unit's reset port. syn/constraints.sdc gives
that port the default input delays, and the recovery and removal checks of
the unit's reset tree are timed against them. Only at ``lpc_top`` and
``lpc_reset_sync`` is ``rst_n`` the asynchronous reset, and there it is a false
path. Layouts made before commit 6f812e2 treated every reset port as a false
path. The netlist has not been checked for equivalence against the RTL.

On an earlier run of the full build the listing of the three worst paths ran
for 5 minutes without finishing and was stopped, so on the full build you
should expect the summary only.

Yosys's mapping buffers by fanout, and after it no net other than the reset
drives more than 1,000 pins. A tracker net with a fanout near 1,370 is
therefore split by buffers before placement and is not replicated in the RTL.

The eight homes hold most of the area. The crossbars hold 81,080 flops in
their FIFOs of depth 2, and the sanitize lanes 16,384.
The reasons these arrays stay in flops, and the copies of a line that the
request and response paths keep in flops, are given in the microarchitecture
document (section Arrays kept in flops).

Area by unit
~~~~~~~~~~~~

Each row of the table is one instance of a unit that ``make synth`` keeps in
the full default build, without the kept units below it. The instance count
is in its own column, and the total covers every instance. Every unit that
``make pnr`` lays out is kept, so the rows of ``lpc_tracker`` and
``lpc_media_dispatch`` hold only their own logic. The tracker banks have two
parameter sets, kept as ``lpc_tracker_bank_1`` (the first three banks of a
home) and ``lpc_tracker_bank_2`` (the last bank, which holds the remaining
entries). The area of a row is rounded to 1 um2, so the rows add up
to a little less than the total.

.. list-table:: Full default build, commit 303dba9
   :header-rows: 1
   :widths: 34 13 14 13 12 14

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Area (um2)
   * - ``lpc_top`` (glue)
     - 1
     - 2
     - 0
     - 0
     - 0
   * - ``lpc_addr_decode``
     - 4
     - 33,753
     - 4,596
     - 0
     - 4,657
   * - ``lpc_config`` (glue)
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lpc_capacity``
     - 1
     - 2,144
     - 286
     - 1
     - 3,631
   * - ``lpc_mailbox``
     - 1
     - 905
     - 103
     - 0
     - 117
   * - ``lpc_ras``
     - 1
     - 28,757
     - 5,455
     - 0
     - 4,033
   * - ``lpc_regs``
     - 1
     - 2,141
     - 270
     - 0
     - 268
   * - ``lpc_regs_dec``
     - 1
     - 45,793
     - 7,079
     - 0
     - 6,421
   * - ``lpc_regs_qos``
     - 1
     - 4,118
     - 491
     - 0
     - 562
   * - ``lpc_regs_ras``
     - 1
     - 3,050
     - 297
     - 0
     - 366
   * - ``lpc_sanitize``
     - 1
     - 97,267
     - 17,400
     - 0
     - 13,588
   * - ``lpc_scrub``
     - 1
     - 1,892
     - 229
     - 0
     - 240
   * - ``lpc_home`` (glue)
     - 8
     - 2
     - 0
     - 0
     - 0
   * - ``lpc_bi_engine``
     - 8
     - 13,285
     - 1,954
     - 0
     - 1,731
   * - ``lpc_data_buf``
     - 8
     - 9,738
     - 1,741
     - 17
     - 5,706
   * - ``lpc_firewall``
     - 8
     - 8,777
     - 1,409
     - 0
     - 1,224
   * - ``lpc_home_arb``
     - 8
     - 8,634
     - 69
     - 0
     - 820
   * - ``lpc_home_level``
     - 8
     - 385
     - 140
     - 0
     - 77
   * - ``lpc_home_pipe``
     - 8
     - 6,773
     - 1,618
     - 0
     - 1,034
   * - ``lpc_home_quota``
     - 8
     - 6,969
     - 827
     - 0
     - 957
   * - ``lpc_home_rbuf_quota``
     - 8
     - 2,020
     - 241
     - 0
     - 278
   * - ``lpc_home_rsp``
     - 8
     - 13,861
     - 2,872
     - 0
     - 2,170
   * - ``lpc_media_dispatch``
     - 8
     - 102
     - 7
     - 0
     - 11
   * - ``lpc_media_queues``
     - 16
     - 3,927
     - 703
     - 0
     - 572
   * - ``lpc_media_read``
     - 8
     - 12,704
     - 2,563
     - 0
     - 1,872
   * - ``lpc_media_records``
     - 8
     - 1,284
     - 284
     - 0
     - 207
   * - ``lpc_media_side``
     - 8
     - 24,543
     - 3,773
     - 0
     - 3,448
   * - ``lpc_media_write``
     - 8
     - 10,536
     - 2,074
     - 0
     - 1,527
   * - ``lpc_snoop_filter``
     - 8
     - 11,063
     - 1,076
     - 32
     - 10,115
   * - ``lpc_tracker``
     - 8
     - 6,871
     - 27
     - 0
     - 599
   * - ``lpc_tracker_bank_1``
     - 24
     - 9,450
     - 1,476
     - 0
     - 1,220
   * - ``lpc_tracker_bank_2``
     - 8
     - 7,850
     - 1,230
     - 0
     - 1,016
   * - ``lpc_tracker_cam``
     - 8
     - 3,796
     - 69
     - 0
     - 521
   * - ``lpc_tracker_count``
     - 8
     - 443
     - 42
     - 0
     - 63
   * - ``lpc_tracker_events``
     - 8
     - 7,876
     - 104
     - 0
     - 761
   * - ``lpc_tracker_rsp``
     - 8
     - 32,905
     - 855
     - 0
     - 3,365
   * - ``lpc_host_port``
     - 4
     - 29,723
     - 4,956
     - 14
     - 5,239
   * - ``lpc_tag_table``
     - 4
     - 27,142
     - 4,096
     - 0
     - 3,695
   * - ``lpc_qos_regulator``
     - 4
     - 552
     - 76
     - 0
     - 78
   * - ``lpc_req_xbar`` (glue)
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``lpc_req_xbar_row``
     - 4
     - 50,562
     - 10,654
     - 0
     - 7,305
   * - ``lpc_reset_sync``
     - 1
     - 5
     - 2
     - 0
     - 1
   * - ``lpc_rsp_xbar`` (glue)
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``lpc_rsp_xbar_column``
     - 8
     - 21,149
     - 4,808
     - 0
     - 3,230
   * - Total, every instance
     -
     - 2,735,163
     - 398,060
     - 449
     - 477,430

APB port
~~~~~~~~

The APB port captures each transfer in its setup cycle and completes it with
one wait state. The register bus, the read multiplexer of the decoder window
(768 words in the default build) and every register write therefore run from
flop to flop, and ``apb_prdata`` and ``apb_pslverr`` come from flops. The
configuration units synthesized alone met 360 MHz
(``make synth SYNTH_TOP=lpc_config``, ports at 30% of the cycle) on RTL from
before the changes of commit 359682c, so that figure is stale. The full build
times the registered APB port with the APB budgets of syn/constraints.sdc, and
it met them in the last run (section Full default build).

RAM wrappers
~~~~~~~~~~~~

A RAM wrapper with ``READ_HOLD`` at 1 holds its read word in a register
behind one multiplexer after the macro output. The data buffers and the snoop
filter use the word only in the cycle after its read and set ``READ_HOLD`` to
0 (microarchitecture document, section RAM macros). The table gives the cost
of the hold as the RAM units synthesized alone at the reduced sizes
(``make synth SYNTH_BUILD=reduced SYNTH_TOP=name``, ports at 30% of the cycle)
showed it on the RTL of commit 494965b, in which every wrapper held its word.
The README gives the figures of the data buffers and the snoop filter without
the hold on later RTL.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Unit
     - Worst setup slack, hold in the wrapper (without)
     - Cells (without)
     - Paths out of the macros
   * - ``lpc_data_buf``
     - +414.3 ps (+385.0 ps)
     - 16,611 (9,921)
     - up to 95 ps longer (1,677.0 to 1,581.7 ps of slack)
   * - ``lpc_snoop_filter``
     - +590.3 ps (+590.0 ps)
     - 8,905 (7,251)
     -
   * - ``lpc_capacity``
     - +782.6 ps (+770.2 ps)
     - 1,613 (1,552)
     -

No unit's worst path was longer with the hold, but each data buffer had about
1,100 more flops, which is why the data buffers and the snoop filter leave it
out.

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
reaches the quota use in the same cycle as with the unregistered vector. Runs
of ``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker`` with the
unregistered vector gave −47.5 to −113.1 ps on the one path, so the slack of
a path can move by tens of picoseconds from one run to the next.

Three more kinds of path from an input port to an output port would run
through a mux or a pick over every entry, so each starts or ends at a flop
(microarchitecture document, section Home pipeline and tracker):

* The replay flags of P2 are registered at P1 from the next-cycle state of
  the banks, so ``pipe_trk_replay_entry_p2`` reaches no output port.
* Each host's candidate for a local NDR and DRS is registered, so
  ``rsp_pipe_ndr_ready`` and ``rsp_pipe_drs_ready`` reach ``pipe_rsp_ndr``
  and ``pipe_rsp_drs`` only through the round robin among the hosts.
* The free-entry pick finds the two lowest free entries from the state, and
  ``pipe_trk_alloc_entry_p2`` only chooses between them.

The table gives the runs with all three. They were made on RTL from before
the changes of commit 359682c, so their figures are stale. A unit synthesized
alone has no reset synchronizer and ``rst_n`` is a false path, so the worst
path excludes nothing. These runs keep no sub-unit as a module.

.. list-table::
   :header-rows: 1
   :widths: 30 14 34 12 10

   * - Command
     - Worst setup slack
     - Worst path
     - Register to register
     - Cells
   * - ``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker``
     - +363.3 ps
     - ``pipe_trk_sf_entry_p4`` to ``trk_pipe_start_p2``
     - +1,508.0 ps
     - 71,191
   * - ``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker_rsp``
     - +173.3 ps
     - ``san_pending_q`` to ``home_san_done``
     - +1,632.8 ps
     - 21,668
   * - ``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker_bank``
     - +676.9 ps
     - ``pipe_trk_sf_park_p4`` to ``sf_done_next``
     - +2,208.6 ps
     - 8,691

The registered candidates, their round-robin masks and the replay flags add
about 190 flops and 9,900 cells to ``lpc_tracker``. A bank alone has paths
from its input ports to its next-state outputs, which end at flops inside
``lpc_tracker``. Laid out alone, those outputs must meet the budget of an
ordinary output port, and in synthesis they do so with the slack in the table.

``lpc_home_quota`` alone (``make synth SYNTH_BUILD=reduced
SYNTH_TOP=lpc_home_quota``) had +1,301.3 ps on the RTL of commit d554c45,
with +1,411.6 ps from ``trk_quota_freed`` to its first count register. The full
default build was made after these changes (section Full default build).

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

The modules that join the units (``lpc_top``, ``lpc_host_side``, ``lpc_home``,
``lpc_home_pipe_sf``, ``lpc_home_media`` and ``lpc_config``) are listed as
glue in syn/pnr_units and are not laid out. ``lpc_top`` holds the reset
synchronizer, which is laid out as ``lpc_reset_sync``. ``lpc_host_side``,
``lpc_home``, ``lpc_home_pipe_sf`` and ``lpc_home_media`` hold no cell of
their own, and the background flag of ``lpc_home_quota`` goes straight to
``lpc_home_arb``. ``lpc_config`` holds one tie cell, the constant response of
the snoop-filter window where it enters ``lpc_regs``, and in a build with
``FEATURE_DC`` = 0 also the flop ``init_done_q``, which reports the end of
initialization one cycle after reset in place of ``lpc_capacity``. The quota
enables and the clamp of the queued count for the load level sit in
``lpc_home_quota``, ``lpc_home_rbuf_quota`` and ``lpc_home_level``.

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
       (``lpc_tracker_rsp``), its free count (``lpc_tracker_count``), its
       completion events (``lpc_tracker_events``) and four banks
       (``lpc_tracker_bank``, three of 18 entries and one of 15), which hold
       the entry state, the payload and the next-state logic
     - 15,008, measured before ``lpc_tracker_events`` was split out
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
synthesized alone. The maximum delay outside the unit is 833 ps of the
2,778 ps cycle, and the minimum delay is 20 ps at an input and −10 ps at an
output. The media and APB groups have budgets of their own.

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
(BC). A row marked not run is queued for a later run of ``make pnr``,
because the whole list takes several runs. The commit column names the RTL
that a row was laid out on, where it was recorded.

Layout time and memory grow with the cells of a unit. ``lpc_sanitize`` took
75 minutes on three cores and 9.3 GB (commit 6288201), and ``lpc_media_read``
33 minutes and 5.5 GB (commit f26abeb). On the release RTL (commit c199e45)
the units up to ``lpc_home_quota`` and then ``lpc_tracker_cam`` were laid out
one at a time on three cores, in the order of syn/pnr_units, beside the CI and
gate-level runs. Each took 2 to 18 minutes and at most 4.9 GB, and every one routed clean with no negative
setup or hold slack, with the recovery and removal checks of its reset port
timed. After the decoder status and reset quota changes of commit f97be85,
``lpc_regs_qos`` was laid out again in 7 minutes and ``lpc_regs_dec`` for the
first time in 82 minutes and 9.2 GB on three cores, both clean.

Commit 303dba9 resets the control fields of storage in many units and adds the
take counts to ``lpc_home_arb``. The units whose RTL it changed were laid out
again in the order of syn/pnr_units, in three build folders side by side on
two cores each, beside the gate-level runs and ``.ci/run``. ``lpc_capacity``,
``lpc_regs_qos``, ``lpc_media_queues``, ``lpc_firewall``, ``lpc_home_arb``,
``lpc_tracker_bank``, ``lpc_rsp_xbar_column`` and ``lpc_home_quota`` took 7 to
29 minutes each and every one routed clean. ``lpc_home_arb`` now meets setup by +134.2 ps, against
+212.2 ps before the take counts. The other changed units were not laid out
again and are marked stale in the README.

The crossbars are laid out as one request row and one response column,
because each crossbar whole stopped in detail routing at the machine's memory
limit (9.9 GB for ``lpc_rsp_xbar`` and 22 GB for ``lpc_req_xbar``). The
``lpc_tag_table`` layout did not converge in detail routing. At 40% utilization
it left 17,179, 4,576 and 4,050 violations after its first three passes and
was stopped. At 30% utilization its first pass left 17,489, most of them M2
end-of-line keep-outs between abutted cells, while global routing used 17% of
the tracks. With cell padding and a placement density of 0.45 at 30%
(commit d9e5517) it left 16,060 and 4,309 after two passes (about 15 minutes
and 11.4 GB each on three cores), and it was stopped to free the machine for
the synthesis of the full build. Because every unit is laid out alone, the wires
between units and the clock tree of the whole block are not timed.

``lpc_data_buf`` places its 17 RAM macros by hand (syn/pnr_data_buf_macros.tcl)
in two columns along the long sides of a core of 69 by 324 um at 26%
utilization. Every pin of these macros sits on one edge in M4, and most of
their nets go straight to ports, so each column turns its pin edges toward the
nearer core boundary, with 10 um of standard cells outside it and 32 um
between the columns. The flow's own macro placement left global routing with
275 overflows at 40% and 142 at 25%. The write-data pins of the macros start
about 60 to 75 ps short of hold at the fast corner, and with the default
buffers the clock-tree hold repair reached its buffer limit, so this unit
also lets the repair use the platform's hold buffers (syn/pnr_hold_buffers.tcl,
the HB cells that the platform leaves out only through its pattern for
fractional-drive cells).

A row marked stale was laid out before the unit's sizes in the reduced build
or its RTL last changed (the background entry added one tracker entry to every
home, and the house-style changes of the home and the scrub reads without a
read-buffer slot touched the others), and must be laid out again.
syn/pnr_units is checked against an elaboration of the reduced build by
scripts/pnr_units_check.py, which ``make lint`` and ``make pnr`` run, so a
unit line cannot keep old sizes. The last of the four tracker banks of a home
holds 15 entries against 18 in the others, and its variant line names that
version, which is not laid out on its own.

Gate-level runs
---------------

``make gls`` simulates two netlists that ``make synth`` writes at the reduced
sizes. Icarus runs them with the platform's cell models (the ``*RVT*.v`` files
and ``empty.v`` of ``verilog/stdcell`` under ``FLOW_HOME``). Verilator runs
them with the same combinational cells and with the flop models of
dv/gls/lpc_gls_seq_cells.v in place of the sequential file, for the reason
given in section Flop models for Verilator. Both take the macro models of
rtl/common/macros. Where the platform leaves a macro output undefined, the
models return a new ``$urandom`` word in each cycle, so the RTL and a netlist
agree only on the words that the RAM wrappers pass on.

With no options ``make gls`` runs every check below in turn and ends with a
results table (``$(BUILD)/gls/results.txt``) that has one row per check, one
row per mixed run and a row for the libraries, each with its result, the
cycles simulated, the wall time and the peak memory. Each check fails on its
own, and ``make gls`` fails if any check fails or cannot run, for example on a
missing tool, cell model or netlist. For a missing netlist the target prints
the command that makes it. ``GLS_STEPS`` picks some of the checks, for
example ``make gls GLS_STEPS="reset test_reset"``.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Check
     - What it runs
     - Simulator
   * - ``cells``
     - a chain of four flops, two of each cell that synthesis maps to
       (dv/gls/tb_gls_cells.sv)
     - Icarus on the platform's models, Verilator on the flop models
   * - ``ring``
     - two flops that load each other (dv/gls/tb_gls_ring.sv)
     - Icarus and Verilator on the platform's models, Verilator on the flop
       models
   * - ``models``
     - the flop models against the platform's cells on random inputs
       (dv/gls/tb_gls_seq_models.sv)
     - Icarus
   * - ``capacity``
     - ``lpc_capacity`` of the test netlist against its RTL
       (dv/gls/tb_gls_capacity.sv)
     - Verilator, and Icarus for the netlist alone
   * - ``reset``
     - the reduced build with its 256 MB extents (``GLS_NETLIST``)
     - Icarus
   * - ``test_reset``
     - the test netlist, the same sizes with 16 KB extents
       (``GLS_TEST_NETLIST``)
     - Icarus
   * - ``mixed``
     - tb_top on the RTL with one unit of the test netlist in place, for the
       RTL alone and for every unit in turn
     - Verilator
   * - ``test``
     - tb_top on the whole test netlist
     - Verilator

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
     - ``capacity``, ``test_reset``, ``mixed``, ``test``
   * - ``GLS_STEPS``
     - ``cells ring models capacity reset test_reset mixed test``
     - ``make gls``
   * - ``GLS_UNITS``
     - ``none`` and every module of the test netlist below ``lpc_top``
     - ``mixed``
   * - ``GLS_TEST``, ``GLS_SEED``
     - ``private_write``, 2
     - ``mixed``, ``test``, and ``models`` takes the seed
   * - ``GLS_JOBS``
     - 2
     - libraries built at once, and compile jobs of tb_top
   * - ``GLS_MIXED_RUNS``
     - 2
     - mixed runs side by side, each on its own copy of tb_top
   * - ``GLS_TIMEOUT``
     - 14,400 s
     - each simulation
   * - ``GLS_VERILATOR_OPT``
     - empty, Verilator's default
     - Verilator's optimization of the netlist, for example ``-O0``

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

With ``BUILD=build`` this writes the netlist where ``GLS_TEST_NETLIST``
expects it. For another build folder, give ``make synth`` that folder
followed by ``/gls_synth``. The reset check runs on both netlists, so that the
reset check and the test also run on one netlist.

Flop models for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

The platform's flop cells are built from sequential UDPs. Verilator 5.052
turns each such UDP into a block triggered by the clock that updates the
flop with blocking assignments. A flop that reads another flop's output can
therefore take the value that the other flop takes at the same edge, and
which flops do so depends on Verilator's ordering and optimization. The
``ring`` check shows this with two cells, a ``DFFHQx4`` and a ``DFFASRHQNx1``
that load each other. Icarus and Verilator at ``-O0`` run the platform's
models as a ring of period four, and Verilator at its default optimization,
with or without ``-fno-dfg``, gets 6 of the 9 states wrong. ``-O0`` avoids the
fault but makes the libraries several times larger and slower to build.

dv/gls/lpc_gls_seq_cells.v therefore models the two sequential cells that
synthesis maps to, ``DFFHQx4_ASAP7_75t_R`` and ``DFFASRHQNx1_ASAP7_75t_R``,
with the module and port names of the platform and nonblocking assignments.
In ``DFFASRHQNx1`` a low ``SETN`` wins over a low ``RESETN``, and releasing
``SETN`` while ``RESETN`` is low resets the flop, as the UDP table gives it.
The ``models`` check runs both models beside the platform's cells in Icarus
for 200,000 cycles of random clock, data, ``RESETN`` and ``SETN``, and it
fails on any difference, X included. Every pin changes away from the clock
edges, because an edge on a data or asynchronous pin at the clock edge is a
timing violation whose outcome the models need not share. scripts/gls.sh
fails before any Verilator build of a netlist that instantiates a cell of the
platform's sequential file that the models lack, and it lists the
sequential cells that the netlist uses.

The ``ring`` check passes only while the fault shows, with the platform's
models in Verilator at its default optimization, and not with the flop
models. If a later Verilator runs the platform's models correctly, the check
fails and tells you that the flop models may no longer be needed.

The ``cells`` check passes on the flop models with and without
``-fno-dfg``. The netlist builds still turn Verilator's data-flow
optimization off, because it merges the AND-OR trees of
``lpc_media_dispatch`` into expressions of which one took 5.9 GB to compile.
Without it the largest compile of that library takes under 1 GB.

Reset check
~~~~~~~~~~~

The reset check (dv/gls/tb_gls_reset.sv) runs the whole ``lpc_top`` netlist
in Icarus on the platform's models, so every register starts at X. It holds
reset for 16 cycles with every host, media and APB input idle (no valid, no
credit, AXI ready low), releases it, and samples the control outputs in the
middle of each of 3,000 cycles: the valid and credit of every host channel,
every AXI valid and ready, ``apb_pready``, ``apb_pslverr`` and ``irq``. The
3,000 cycles span the extent table walk, the snoop-filter walk and the first
zero writes. Each output bit that is X or Z is printed by name with the cycle
in which it was first seen, and any such bit fails the check. This failure
path has been run only against a stand-in ``lpc_top`` with one output bit at
X and one at Z, which the check named and failed on. On the test
netlist the testbench takes its 18-bit media address (``AXI_ADDR_W``).

To find the unit where an X starts, run that unit's netlist alone in the same
way. dv/gls/tb_gls_tracker_reset.sv does this for ``lpc_tracker``, outside
``make gls``. It releases reset through two flop cells, as ``lpc_reset_sync``
does, so the tracker leaves reset at a clock edge as it does in the block, and
it checks the valid outputs, the busy and freed flags and the free count for
200 cycles. With ``+x_data`` every payload and entry input is held at X, and
so is ``pipe_trk_pred_valid_p2``, which the allocation valid qualifies. The
other valid inputs stay low. ``+vcd`` writes the waveform. For the tracker of
the test netlist you run::

   make synth SYNTH_TOP=lpc_tracker BUILD=build/trk \
     LPC_TOP_PARAMS="NUM_HOSTS 2 NUM_MEDIA 2 TRACKER_ENTRIES 130 LINE_W 12 FEATURE_SF 1"
   iverilog -g2012 -s tb_gls_tracker_reset -Ptb_gls_tracker_reset.LINE_W=12 \
     -o tracker.vvp rtl/lpc_pkg.sv dv/gls/tb_gls_tracker_reset.sv \
     rtl/common/macros/*.sv $FLOW_HOME/platforms/asap7/verilog/stdcell/*RVT*.v \
     $FLOW_HOME/platforms/asap7/verilog/stdcell/empty.v \
     build/trk/synth/results/asap7/lpc/lpc_tracker/1_2_yosys.v
   vvp -n tracker.vvp +x_data

abc can build other gates for a unit synthesized alone than for the same
module inside the whole netlist, and an X that depends on those gates then
shows only in the whole netlist. To run the module of the whole netlist
instead, cut it out and give that file in place of the unit's netlist::

   awk '/^module lpc_tracker\(/,/^endmodule/' \
     build/gls_synth/synth/results/asap7/lpc/default/1_2_yosys.v >lpc_tracker.v

Libraries of the netlist
~~~~~~~~~~~~~~~~~~~~~~~~

A build of tb_top on the whole netlist in one Verilator run does not finish,
because Verilator's inlining and scheduling grow with about the square of the
cells in one module. scripts/gls.sh therefore splits the test netlist into
one file per module and verilates every module that holds only cells and
macros (each unit that synthesis keeps, such as ``lpc_tracker``) into a
library of its own with ``--lib-create``, ``GLS_JOBS`` libraries at a time.
A library is built again only when its module, the flop models or its flags
change. The modules that join the units (``lpc_top``, ``lpc_home``,
``lpc_config`` and ``lpc_host_port``, which holds ``lpc_tag_table``) are
compiled with tb_top, which reaches each library through the wrapper module
that Verilator writes for it. The two homes and the two host ports share the
libraries of their units.

Each library compiles its C++ with one job, at ``-O1`` and at ``-O0`` for the
code that runs once, and ``GLS_JOBS`` libraries build at once, largest first.
On two cores the 26 libraries took 1,200 s of wall time for 2,376 s of
summed build time, so both cores stayed busy to the end. Compiling the C++
of tb_top at ``-O0`` instead of ``-O1`` did not shorten a mixed build (452 s
against 443 s for the RTL alone).

Top-level test
~~~~~~~~~~~~~~

The ``test`` check builds tb_top from dv/gls/gls_top.f, which puts the
netlist in place of the RTL and leaves out the bound checkers and cover
modules, whose targets are gone after synthesis. It runs ``private_write``
with seed 2 as dv/tests/tests.list runs it: full and partial writes,
writebacks, reads and random streams of both hosts, with every response
checked against the reference model and every directed read against the data
written. The netlist's ``lpc_top`` has no parameters, so Verilator reports
the ones that tb_top passes as not found, and a report of that kind about a
port, a width warning or an open connection fails the build. Every
gate-level build of tb_top binds dv/gls/lpc_gls_progress.sv, which prints the
cycle every 1,000 cycles and flushes the log, so a run that stops still shows
how far it got.

Mixed runs and finding a faulty unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A mixed run builds tb_top on the RTL at the sizes of the test netlist (the
``-G`` values of ``GLS_TEST_SIZES`` in mk/gls.mk) with one unit taken from
the netlist, and runs ``private_write`` seed 2 against the reference model as
the ``test`` check does. A unit that is a leaf of the netlist comes in as its
library. A unit that holds other units (``lpc_home``, ``lpc_config``,
``lpc_host_port``) comes in as its netlist module with the libraries of every
unit below it, so its row includes them too. The first run, ``none``, builds
the RTL alone for comparison. The cycle counts of the rows need not match,
because the memory model draws its random latencies in another order once the
set of processes differs, and every response is checked against the reference
model in each run. If the whole-netlist test fails, the mixed rows tell you
which unit to look at.

scripts/gls_mixed.py writes the file list of each run. It drops the RTL file
of every replaced module and leaves out each bound checker and cover module
that binds into a replaced module or reaches into one through a hierarchical
path, and it prints the name of each one. Every other checker stays bound, so
the RTL around the unit is still checked.

To find the first difference of a failing unit, run the unit alone against its
RTL with the same inputs in a small testbench, as dv/gls/tb_gls_capacity.sv
does for ``lpc_capacity``. Two runs of tb_top cannot be compared port by port,
because the memory model draws its random latencies in another order once the
set of processes differs, so the ports of a unit that talks to the media ports
can differ early without a fault.

Results
~~~~~~~

The last run was made on the netlists of commit 303dba9, whose RTL is the
release RTL. The test netlist took 613 s in ``make synth`` (601,104 cells and
68 macros, worst setup slack +827.2 ps before placement), with 28,071
``DFFHQx4`` and 20,050 ``DFFASRHQNx1`` cells, and the reduced build took
2,068 s in ``make synth SYNTH_BUILD=reduced`` (684,855 cells and 80 macros,
+814.5 ps). ``cells``, ``ring``, ``models``, ``capacity`` and ``test`` ran in
one call of ``make gls``, and ``test_reset`` and ``reset`` in one call each,
beside ``.ci/run``, layouts and test builds on the same 8-core machine, so the
wall times are upper bounds. The mixed runs were not repeated on these
netlists.

.. list-table::
   :header-rows: 1
   :widths: 34 30 12 12 12

   * - Run
     - Result
     - Cycles
     - Wall time
     - Peak memory
   * - ``cells``, ``ring``, ``models`` and ``capacity``
     - passed
     -
     - under 25 s each
     - 21 MB
   * - ``reset``, reduced-build netlist, Icarus
     - passed, every control output known
     - 3,016
     - 1,479 s and 95 s to compile
     - 3.0 GB, 7.6 GB to compile
   * - ``test_reset``, test netlist, Icarus
     - passed, every control output known
     - 3,016
     - 2,285 s and 216 s to compile
     - 2.6 GB, 6.6 GB to compile
   * - ``test``, whole test netlist, Verilator, ``private_write`` seed 2
     - passed, 1,593 reads and 3,557 writes checked against the reference model
     - 17,963
     - 21 s, after 2,974 s for the unit libraries and the build
     - 2.7 GB to build

The run on the netlists of commit f97be85 failed both reset checks, with
``host_birsp_credit`` unknown from the first BIRSP credit return (cycle 532 of
the reduced build and 52 of the test netlist), and passed ``test``.

The run on the netlists of commit c199e45 passed ``reset`` (1,768 s),
``test_reset`` (895 s) and ``test`` (17,870 cycles, 1,593 reads and 3,557
writes checked against the reference model).

The run before it, with the mixed runs, was made on the netlists of commit
359682c, which has the same RTL as commit e0def52. In that RTL every control flop of the tracker banks and the home pipeline has a
reset. The test netlist took 1,325 s in ``make synth`` (589,641 cells and 68
macros, worst setup slack +849.9 ps before placement), with 41,131
``DFFHQx4`` and 14,947 ``DFFASRHQNx1`` cells. The reduced build took 1,433 s
in ``make synth SYNTH_BUILD=reduced`` (668,603 cells and 80 macros,
+803.7 ps). Both ran side by side with two cores each. The testbench was that
of commit 31547ec, which changes only the testbench and documents after
359682c.

The run was made on an 8-core machine that CI shared, as two calls of
``make gls``: every check but ``test`` in one with ``GLS_JOBS=4`` and
``GLS_MIXED_RUNS=3``, and ``test`` in the other, so the wall times in the
table are upper bounds. A mixed row names the unit taken from the netlist
(section Mixed runs and finding a faulty unit).

.. list-table::
   :header-rows: 1
   :widths: 34 30 12 12 12

   * - Run
     - Result
     - Cycles
     - Wall time
     - Peak memory
   * - ``cells``, flop chain on the cell models
     - passed
     -
     - 10 s
     - 7 MB
   * - ``ring``, flop ring
     - passed
     -
     - 20 s
     - 7 MB
   * - ``models``, flop models against the platform's cells
     - passed
     - 200,000
     - 2 s
     - 7 MB
   * - ``capacity``, ``lpc_capacity`` netlist against its RTL
     - passed
     -
     - 23 s
     - 20 MB
   * - ``mixed``, libraries of the 26 units of the test netlist
     - built
     -
     - 611 s
     -
   * - mixed, RTL alone
     - passed
     - 17,981
     - 158 s
     - 800 MB
   * - mixed, ``lpc_addr_decode``
     - passed
     - 17,981
     - 161 s
     - 812 MB
   * - mixed, ``lpc_bi_engine``
     - passed
     - 17,981
     - 160 s
     - 812 MB
   * - mixed, ``lpc_capacity``
     - passed
     - 17,981
     - 169 s
     - 811 MB
   * - mixed, ``lpc_config``
     - passed
     - 17,981
     - 179 s
     - 816 MB
   * - mixed, ``lpc_data_buf``
     - passed
     - 17,981
     - 180 s
     - 811 MB
   * - mixed, ``lpc_home``
     - passed
     - 17,870
     - 128 s
     - 809 MB
   * - mixed, ``lpc_firewall``
     - passed
     - 17,981
     - 147 s
     - 811 MB
   * - mixed, ``lpc_home_arb``
     - passed
     - 17,981
     - 153 s
     - 812 MB
   * - mixed, ``lpc_home_level``
     - passed
     - 17,981
     - 164 s
     - 812 MB
   * - mixed, ``lpc_home_pipe``
     - passed
     - 17,981
     - 165 s
     - 811 MB
   * - mixed, ``lpc_home_quota``
     - passed
     - 17,981
     - 159 s
     - 811 MB
   * - mixed, ``lpc_home_rbuf_quota``
     - passed
     - 17,981
     - 162 s
     - 811 MB
   * - mixed, ``lpc_home_rsp``
     - passed
     - 17,981
     - 158 s
     - 811 MB
   * - mixed, ``lpc_host_port``
     - passed
     - 17,981
     - 254 s
     - 836 MB
   * - mixed, ``lpc_mailbox``
     - passed
     - 17,981
     - 158 s
     - 811 MB
   * - mixed, ``lpc_media_dispatch``
     - passed
     - 17,870
     - 147 s
     - 809 MB
   * - mixed, ``lpc_qos_regulator``
     - passed
     - 17,981
     - 152 s
     - 812 MB
   * - mixed, ``lpc_ras``
     - passed
     - 17,981
     - 151 s
     - 812 MB
   * - mixed, ``lpc_regs``
     - passed
     - 17,981
     - 153 s
     - 811 MB
   * - mixed, ``lpc_regs_dec``
     - passed
     - 17,981
     - 142 s
     - 812 MB
   * - mixed, ``lpc_regs_qos``
     - passed
     - 17,981
     - 148 s
     - 812 MB
   * - mixed, ``lpc_regs_ras``
     - passed
     - 17,981
     - 144 s
     - 812 MB
   * - mixed, ``lpc_req_xbar``
     - passed
     - 17,981
     - 160 s
     - 811 MB
   * - mixed, ``lpc_rsp_xbar``
     - passed
     - 17,981
     - 154 s
     - 811 MB
   * - mixed, ``lpc_sanitize``
     - passed
     - 17,981
     - 155 s
     - 811 MB
   * - mixed, ``lpc_scrub``
     - passed
     - 17,981
     - 159 s
     - 811 MB
   * - mixed, ``lpc_snoop_filter``
     - passed
     - 17,981
     - 162 s
     - 812 MB
   * - mixed, ``lpc_tag_table``
     - passed
     - 17,981
     - 160 s
     - 811 MB
   * - mixed, ``lpc_tracker``
     - passed
     - 17,981
     - 103 s
     - 811 MB
   * - ``test``, whole test netlist, Verilator
     - passed, 1,593 reads and 3,557 writes checked against the reference model
     - 17,870
     - 356 s
     - 1.7 GB
   * - ``test_reset``, reset check of the test netlist, Icarus
     - passed, every control output known
     - 3,000
     - 1,140 s
     - 6.0 GB
   * - ``reset``, reset check of the reduced-build netlist, Icarus
     - passed, every control output known
     - 3,000
     - 1,436 s
     - 6.8 GB

The whole-netlist test and the mixed runs of ``lpc_home`` and
``lpc_media_dispatch`` end ``private_write`` seed 2 at cycle 17,870, and the
other 28 mixed runs at cycle 17,981. All of them pass against the reference
model. The netlist of ``lpc_media_dispatch`` is part of the three that end
earlier, as in earlier runs, and the cause has not been traced. The testbench
of commit 31547ec draws a different random stream from earlier ones, which
moves every end cycle.

X pessimism in the reset check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Icarus evaluates every cell in three values, so a netlist can show X where
the hardware is known. The usual shape is a cell that combines two terms
which are never high together, such as a lookup on an unknown index and its
complement. The product is always 0 in hardware, but ``X & X`` is X in
simulation. Which cones take that shape depends on the gates that abc picks,
and two synthesis runs of the same RTL can differ. dv/gls/tb_gls_xprop.sv
shows the effect with ten cells. A payload flop without reset feeds two terms
that cannot both be high, and their AND sets a control flop with reset to X
after reset, but only where the payload was never loaded. It passes while
Icarus shows exactly that::

   iverilog -g2012 -s tb_gls_xprop -o xprop.vvp dv/gls/tb_gls_xprop.sv \
     $FLOW_HOME/platforms/asap7/verilog/stdcell/*RVT*.v \
     $FLOW_HOME/platforms/asap7/verilog/stdcell/empty.v
   vvp -n xprop.vvp

The RTL therefore keeps every unknown value out of the control logic, so that
no netlist of it depends on the initial value of a flop or RAM. Storage whose
bits can reach a valid, ready, pop, credit, counter or state bit, directly or
through a compare, a lookup or an index, is reset. Where a reset would cost a
wide array, the read is masked to zero until the entry has been written, by a
flag of its own. A mask by the same condition that the reader already tests
would not do, because synthesis can remove it as redundant.

``lpc_fifo`` resets every entry bit above its ``PAYLOAD_W`` low bits, in the
flop form and in the head register of the RAM form. The RAM form shows its
RAM output only after a read of a written entry. A user that sets
``PAYLOAD_W`` must read those low bits only as data. ``lpc_linked_fifos``
keeps a written flag per node and shows an unwritten link as zero, and
``lpc_capacity`` shows the extent table read as zero until the first read.
The RAM wrappers have no reset. Their ``read_q``, ``collision_q`` and
``rd_row_q`` flops load in every cycle, so they are known after the first
clock edge of reset.

The storage below keeps no reset, and none of it reaches control logic. Each
is read only as data, or only into a register that loads under a valid and
has a reset.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Storage
     - Unit
     - Read as
   * - FIFO payload (``PAYLOAD_W``)
     - ``lpc_host_port``, ``lpc_req_xbar_row``, ``lpc_rsp_xbar_column``,
       ``lpc_media_write``
     - request mask and data, BIRSP data, DRS data, W beat
   * - request register, error records, BIREQ and DRS data
     - ``lpc_host_port``
     - decode stage one inputs, FIFO data, record and host data outputs
       (the tag has a reset copy for the tag table)
   * - BIRSP data
     - ``lpc_req_xbar_row``
     - data to the home
   * - stage one registers, stage two address and payload, error record
     - ``lpc_addr_decode``
     - stage two inputs, request data, record
   * - stage one and two registers, stage three HPA
     - ``lpc_dec_reverse``
     - stage three inputs, BIREQ address
   * - write data and mask at P1 and P2
     - ``lpc_home_pipe``
     - write-buffer data
   * - response stage tag, poison and data
     - ``lpc_home_rsp``
     - NDR and DRS fields
   * - slot tag and poison, read tag and poison, copy data, buffer RAMs
     - ``lpc_data_buf``
     - DRS fields and data
   * - entry tag
     - ``lpc_tracker_bank``
     - response and forwarding tag
   * - side table
     - ``lpc_media_side``
     - AXI address, media ID and slot fields into registers with reset,
       error record fields
   * - AR address, R data, slot entry table
     - ``lpc_media_read``
     - AXI address, read data, completion entry register
   * - AW address, W poison
     - ``lpc_media_write``
     - AXI address, W user bit
   * - record queue and register
     - ``lpc_media_records``
     - error records
   * - P4 set
     - ``lpc_snoop_filter``
     - set RAM write data
   * - record slots, drain and head records, record RAM
     - ``lpc_ras``
     - error records, shown only while the head is valid
   * - set RAM
     - ``lpc_snoop_filter``
     - P3 registers with reset, read only after the walk that follows reset
   * - extent table
     - ``lpc_capacity``
     - written by the walk that follows reset, shown as zero until the first
       read
   * - extent queue RAM
     - ``lpc_sanitize``
     - queued entries only, into extent registers with reset
   * - shared bit per entry
     - ``lpc_tracker``
     - bound checker only, removed by synthesis

When a reset check fails, find the first control flop that goes to X and
trace its cone back to the storage that is unknown. Evaluate the cone in two
values with that storage filled at random. If it always gives the same
value, the X is pessimism, and the storage needs a reset or a mask of its own
as above. The reset check itself always starts from X, so that a control flop
that really is left without reset still fails it.
