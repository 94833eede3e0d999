# Lena-PMC

Lena-PMC is a pooled-memory controller for a CXL-class type-3 memory expander.
It shares the DRAM behind up to 16 AXI4 media ports among up to eight hosts.
Each host port carries decoded memory transactions with credit return. Every
request is decoded per host with interleave, checked against a table of
dynamically allocated 256 MB extents, ordered by the home slice of its media
port and served from media. Lines of extents that several hosts share are kept
coherent by a snoop filter and a back-invalidate engine in every home.
Configuration is over APB with a command mailbox and an interrupt. The RTL is
hand-written SystemVerilog on one clock, aimed at 360 MHz on ASAP7.

```
 host h  REQ, BIRSP ──► lpc_host_port ──► lpc_qos_regulator ──► lpc_addr_decode ──► lpc_req_xbar ──┐
         NDR, DRS, BIREQ ◄── lpc_host_port ◄── lpc_rsp_xbar ◄──────────┐                           │
                            (lpc_host_side: one port, regulator and     │                           ▼
                             decoder per host, reverse decode)     lpc_home[m]: pipeline, firewall bank,
                                                                   tracker with quotas, snoop filter,
                                                                   BI engine, media dispatch, data
                                                                   buffers, response stage ──► AXI4 port m
 APB ──► lpc_regs ─► lpc_regs_dec, lpc_regs_qos, lpc_regs_ras, lpc_mailbox, lpc_capacity,
                     lpc_sanitize, lpc_scrub, lpc_ras ──► irq                        (lpc_config)
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, channel payloads, credits, decode, extents, coherence and host rules, QoS, poison, reset, ordering, registers |
| doc/microarchitecture.rst | unit boundaries, the home pipeline, the snoop filter and its bounded wait, RAM macros |
| doc/design_review.rst | the review findings and the tests that cover them |
| doc/protocol_models.rst | the Murphi models of the back-invalidate protocol and home pipeline |
| doc/test_plan.rst | the tests and what each one checks |
| sw/include/lpc_regs.h | the register map for software |

## Building and testing

The CI command is:

```
make ci
```

It runs six targets, which you can also run one by one:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, minimal and range builds, a check that both tools refuse every size listed in lint/rejected_builds with the message that lpc_top prints, and Verilator `-Wall` on the top-level testbench and every unit testbench. The waivers of the RTL are in lint/verilator.vlt and those of the testbench in lint/testbench.vlt, each with its reason. |
| `make test` | builds and runs every unit testbench and every top-level test of the CI builds, and ends with a line `N passed, N failed` |
| `make elab` | reads the default, minimal and range builds into Yosys with `read_slang` and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | line and branch coverage of rtl/ and the cover points of the test plan, read from the runs of `make test` |
| `make formal` | the SymbiYosys proofs, failing on a proof that fails or is undecided |
| `make mutants` | the deliberate test faults of dv/mutants/mutants.tsv for the units in dv/mutants/ci_units |

`make ci` runs `make lint`, `make elab` and `make formal` in the background
while the tests and the mutants share one job pool of `JOBS` (all cores by
default). Each mutant starts as soon as
the test that should catch it has passed. `make coverage` runs once the pool
is done. At the end `make ci` prints the status, wall-clock seconds and CPU
seconds of each target and of the whole run, and it fails if any target
fails. A target that cannot run, such as a missing `make formal`, fails it
too. `.ci/run` installs what is missing and runs `make ci`.

To run a part of the suite, give `scripts/tests.py run` a list of test-name
globs, for example
`python3 scripts/tests.py run --jobs 3 --only 'top/stock/*,unit/media/*'`.
Add `--reuse` to run against builds that are already compiled. Every build
prints its CPU seconds when it is compiled and every test when it has run,
and the run ends with a table of CPU seconds per build and per build's tests.
`make test-release` runs the tests of the builds listed in
dv/tests/release_builds, which CI leaves out (see the table of top-level builds
below).
`make model` runs the Murphi models with rumur, outside CI.

### Coverage

Every build of `make test` is compiled with Verilator's line and user
coverage (`--coverage-line --coverage-user`), so coverage needs no build of
its own. dv/coverage/scope.vlt keeps the testbench, the reference model and
the checkers uninstrumented. Each test run leaves `coverage.dat` in its run
folder. `make coverage` merges those of every CI test, unit and top-level,
with `verilator_coverage`. A line counts as covered when a line or branch
point that holds it was reached, as in the lcov output of `verilator_coverage`,
and a branch is each arm of an `if` and of a `?:` operator. It leaves out the lines and branches listed in dv/coverage/exclusions.list, each
with its reason. It prints the figures per file, the totals and the largest
uncovered areas, and it fails below 90% for either lines or branches, when a
CI test left no data (a known failure may), or when an exclusion matches
nothing. It then runs `scripts/cover_points.py` on the merged file, which
prints every cover point of dv/coverage/cover_points.list with its count, and
fails if that script fails or is missing. The script fails on a point that is
missing or at zero. Run `make test` first.

Every top-level test of one build shares its compiled model and picks its test
with `+TEST`, `+SEED` and its own plusargs from dv/tests/tests.list. The design
is compiled at `-O1` and the test procedures of tb_top without optimization
(scripts/tb_top_opt.mk), because they make the largest C++ file and run only a
few times per test.

`make formal` runs the SymbiYosys proofs in formal/ (doc/test_plan.rst,
section Formal proofs), three at a time, and prints each proof's result,
whether it is unbounded (abc pdr) or bounded and to what depth, and its time,
then the wall and CPU time of the whole run. Every proof instantiates one unit
at a small size by its ports: the round-robin arbiter, the weighted media
arbiter, the home source arbiter with its age rule, the tag accounting and
response arbitration of a host port, and the firewall and line order of a
home slice. A proof that fails, times out (`FORMAL_TIMEOUT`, 1,200 s) or ends
undecided fails the target, and so does a missing `sby` or `yosys`. Each
property is also a concurrent assertion in the bound checker of its unit.

`make synth` synthesizes the full default build with the OpenROAD flow
scripts on ASAP7 (`FLOW_HOME` must point at the flow's `flow` folder) and times
the netlist at the slow corner before placement, on data pins only, because
the reset tree is not buffered until placement. It uses syn/config.mk and
syn/constraints.sdc, the same two files that `make pnr` takes.
scripts/synth_report.py then prints the cell
count, the macro count, the worst setup slack and the ten worst endpoints, and
fails if a report or a section of one is missing. `make synth SYNTH_TOP=lpc_home`
synthesizes one unit alone with the same files, its ports at 30% of the cycle.
`make synth SYNTH_BUILD=reduced` synthesizes the reduced build of the
requirements (2 host ports, 2 media ports, 128 tracker entries and a 4K snoop
filter), whose sizes are the `build` line of syn/pnr_units, and keeps its
results under the flow variant `reduced`. Its netlist is
`$(BUILD)/synth/results/asap7/lpc/reduced/1_2_yosys.v`
(`SYNTH_REDUCED_NETLIST` in mk/synth.mk). With `SYNTH_TOP` it synthesizes
one unit with the parameters that the unit has inside the reduced build.
`make synth` is not part of CI. Arrays above 4,096 bits are mapped to the platform's fakeram macros
(doc/microarchitecture.rst, section RAM macros).

`make pnr UNIT=lpc_home_level` lays out one unit of the reduced build with the
stock OpenROAD flow (synthesis, floorplan, placement, CTS, global and detailed
routing and the final reports) from syn/config.mk and syn/constraints.sdc.
`make pnr` alone lays out every unit of syn/pnr_units in turn, one at a time,
smallest first. The reduced build is about 717,000 cells, far past what a
layout on a 24 GB machine can hold, so it is laid out unit by unit, and each
unit gets the parameter values that it has inside the reduced build (its line
in syn/pnr_units). A unit instantiated more than once (a home's units, a host's
port and decoder) is laid out once. The modules that join the units
(`lpc_top`, `lpc_host_side`, `lpc_home` and `lpc_config`) are listed there as
glue and are not laid out. The flow runs with `PNR_CORES` threads (3 by default), and a lock keeps
a second `make pnr` from starting in the same build folder. A unit above
`PNR_MAX_CELLS` (40,000) cells after synthesis is stopped before the
floorplan, because about 60,000 ASAP7 cells take 18 GB, and it must be laid out
as sub-units. About 30,000 cells route in an hour, so the whole list takes
several runs. At the end scripts/pnr_report.py prints one row per unit and
fails if a report or a section of one is missing, a line cannot be parsed, a
net is unrouted, the router left a DRC violation, or the setup slack at the
slow corner or the hold slack at the fast corner is negative. `make pnr` is
not part of CI. The results are in the layout table below.

After a reset every extent is zeroed before it can be added, because the
DRAM keeps its contents through a reset. In the default build each home zeroes
its 256 extents of 4M lines, about 3 seconds at 360 MHz, with all homes in
parallel. A 256 MB extent is 4M lines, so the unit and top-level tests that
run zeroing to completion use builds with `EXTENT_SHIFT=14` (16 KB extents) and
`MEDIA_EXTENTS=16` (32 in `h8m3`), listed in dv/tests/configs. Every other parameter of the
default test build is the default. The top-level builds are:

| Build | Parameters | Run by | Tests |
| --- | --- | --- | --- |
| `default` | defaults, 16 KB extents | `make test` | the private path, the measurements, the configuration, QoS, RAS and APB tests and the snoop-filter tests |
| `minimal` | all four feature options off | `make test` | private path, random, configuration, isolation, load-level and interrupt tests |
| `h8m3` | 8 hosts on 3 media ports, a 4K-entry snoop filter (64 sets per home), 32 extents per port | `make test` | random, 3-way interleave, configuration, the snoop-filter eviction tests and two shared random runs |
| `h2m16` | 2 hosts on 16 media ports | `make test` | random and reads at 16 KB granularity, configuration |
| `range_min` | 1 host, 1 media port, 64 tracker entries, 4K snoop filter, 1 decoder | `make test` | random, private writes, forwarding, configuration |
| `range_max` | 8 hosts, 16 media ports, 2,048 tracker entries, 128K snoop filter, 8 decoders | `make test-release` | a short random run, decoder commit |
| `home2048` | 4 hosts on 1 media port, so one home holds all 2,048 tracker entries | `make test-release` | a short random run |
| `stock` | every parameter at its default, 256 MB extents | `make test-release` | `default_build` |
| `sf128k` | a 128K-entry snoop filter | `make test-release` | a short shared random run |

CI builds the five configurations that the requirements name: the default
and minimal builds and the three corner configurations. The smallest snoop
filter rides on `h8m3`, which is compiled anyway. The other four range builds
take about 110 CPU minutes to compile between them (`home2048` alone 48), which
does not fit the CI budget of 150 CPU minutes for all six targets, so they are
listed in dv/tests/release_builds and run with `make test-release` before every
release. `make lint` and `make elab` still check the range builds in CI.

The `stock` build cannot add an extent within a test, because zeroing after
reset takes millions of cycles. Its test `default_build` checks the build
registers, that every extent is SANITIZING and cannot be added, decoder commits
and refusals at the 256 MB extent size, denied reads and writes, decode misses
and their error records, and the first zero writes on every media port (one
extent per home, each line once, zero data with every strobe and no poison).
The range builds are linted and elaborated as well. A size that cannot work is
refused at elaboration, and lint/rejected_builds lists one build for each rule.

### Gate-level runs (make gls)

`make gls` simulates two netlists that `make synth` writes at the reduced
sizes (2 host ports, 2 media ports, a 128-entry tracker and a 4K-entry snoop
filter) with the platform's cell models (the `*RVT*.v` files and `empty.v` of
`verilog/stdcell` under `FLOW_HOME`) and the macro models of
rtl/common/macros. It runs the four checks below in turn. Each one fails on
its own, and `make gls` fails if any of them fails or cannot run, for example
on a missing tool or cell model. A missing netlist fails the checks that need
it and prints the command that makes it. `GLS_STEPS` picks some of the
checks, for example `make gls GLS_STEPS="reset test_reset"`. `make gls` is
not part of CI.

| Check | Netlist | Simulator |
| --- | --- | --- |
| `cells` | a chain of four flop cells (dv/gls/tb_gls_cells.sv) | Icarus 13 and Verilator 5.052 |
| `reset` | the reduced build, with its 256 MB extents (`GLS_NETLIST`) | Icarus 13 |
| `test_reset` | the same sizes with 16 KB extents (`GLS_TEST_NETLIST`) | Icarus 13 |
| `test` | the same sizes with 16 KB extents (`GLS_TEST_NETLIST`) | Verilator 5.052 |

The reduced build is the one that `make pnr` lays out, and
`make synth SYNTH_BUILD=reduced` writes its netlist. The top-level test
cannot run on it. Its extents are 256 MB, every extent is zeroed after reset
before a host can be given one, and each home zeroes 256 extents of 4M lines,
about a billion cycles. The test therefore runs on a second netlist of the
same sizes with the 16 KB extents and 16 extents per port of the top-level
test builds, which you make with
`make synth BUILD=build/gls_synth LPC_TOP_PARAMS="NUM_HOSTS 2 NUM_MEDIA 2
TRACKER_ENTRIES 128 SF_ENTRIES 4096 EXTENT_SHIFT 14 MEDIA_EXTENTS 16"`. The
reset check runs on both netlists, so that the reset check and the test run on
one netlist.

The flop chain check sends a one-cycle pulse into two `DFFHQx4` and two
`DFFASRHQNx1` cells (the two flops that synthesis maps to) on one clock and
expects the pulse one flop further at every edge. It runs in both
simulators, because the top-level test means something only if Verilator runs
the flop models as Icarus does. With its default optimizations Verilator 5.052
fails it: a `DFFASRHQNx1` takes the value that the flop before it takes at the
same edge, so after edges 2, 3 and 4 the chain holds 0110, 1000 and 0000
against 0010, 0100 and 1000. The race stayed with `--inline-mult 0`,
`-fno-inline`, `-fno-gate`, `--x-assign unique` and without `--timing`, and it
went away with `-O0` and with `-fno-dfg` alone, in either order of the
instances. scripts/gls.sh therefore passes `-fno-dfg` to every Verilator run
that reads the cell models.

The reset check (dv/gls/tb_gls_reset.sv) runs the whole `lpc_top` netlist in
Icarus, so every register starts at X. It holds reset for 16 cycles with every
host, media and APB input idle (no valid, no credit, AXI ready low), releases
it, and then samples the control outputs in the middle of each of 3,000
cycles: the valid and credit of every host channel, every AXI valid and ready,
`apb_pready`, `apb_pslverr` and `irq`. The 3,000 cycles cover the extent table
walk, the snoop-filter walk and the first zero writes. Each output bit that is
X or Z is printed by name with the cycle it was first seen, and any such bit
fails the check. On the 16 KB-extent netlist the testbench takes the 18-bit
media address of that netlist (`AXI_ADDR_W`).

The top-level test builds tb_top in Verilator from dv/gls/gls_top.f, which
puts the netlist in place of the RTL and leaves out the bound checkers and
cover modules, whose targets are gone after synthesis. The test is
`private_write` with seed 2, run as dv/tests/tests.list runs it: full and
partial writes, writebacks, reads and random streams of both hosts, with every
response checked against the reference model and every directed read against
the data written. In RTL at those sizes it passes in 15,748 cycles, 5,315 of
them in bring-up. The netlist's `lpc_top` has no parameters, so Verilator
reports the ones that tb_top passes as not found, and a report of that kind
about a port fails the build.

A build of tb_top on the whole netlist in one Verilator run was stopped after
64 minutes and 5.4 GB, before it had written any C++. Verilator's inlining and
scheduling stages grow with about the square of the cells in one module, as
the table below shows for units cut from the netlist of the reduced build
(`verilator --cc --stats`, one thread). Verilator's own hierarchical mode (`hier_block` with
`--hierarchical`) does not help, because it passes every file of the top-level
build to the run of each block, and tb_top pulls the whole netlist in through
`lpc_top`. Each block's run then held 2.5 GB, even for the 536 cells of
`lpc_qos_regulator`.

| Unit | Cells | Verilator to C++ | Inlining | Scheduling (`sched-create-nba`) | Peak memory |
| --- | --- | --- | --- | --- | --- |
| `lpc_home_pipe` | 6,370 | 10.8 s | 0.3 s | 0.6 s | 0.2 GB |
| `lpc_bi_engine` | 17,758 | 30.1 s | 1.9 s | 1.4 s | 0.5 GB |
| `lpc_tracker` | 58,756 | 130.7 s | 20.5 s | 12.9 s | 1.4 GB |

scripts/gls.sh therefore splits the netlist into one file per module and
verilates every module that holds only cells and macros (each unit that
synthesis keeps, such as `lpc_tracker`) into a library of its own with
`--lib-create`, `GLS_JOBS` at a time. A library is built again only when its
module changes. The modules that join them (`lpc_top`, `lpc_home`,
`lpc_config`, and `lpc_host_port`, which holds `lpc_tag_table`) are compiled
with tb_top, which reaches each library through the wrapper module that
Verilator writes for it. The two homes and the two host ports share the
libraries of their units. A wrapper evaluates its block on every change of
the block's inputs and on every clock edge, and a path that leaves a block and
comes back through another is settled by Verilator's loop over circular
logic (its `UNOPTFLAT` warnings). Verilator runs the user-defined primitives
of the cell models and ignores their specify blocks, which hold only timing. The libraries run in the testbench's
Verilator context, so `+verilator+rand+reset+2` gives their registers random
initial values as in RTL, which was checked on a small library.

| Variable | Default | Read by |
| --- | --- | --- |
| `GLS_NETLIST` | `$(BUILD)/synth/results/asap7/lpc/reduced/1_2_yosys.v` | `reset` |
| `GLS_TEST_NETLIST` | `$(BUILD)/gls_synth/synth/results/asap7/lpc/default/1_2_yosys.v` | `test_reset`, `test` |
| `GLS_STEPS` | `cells reset test_reset test` | `make gls` |
| `GLS_TEST`, `GLS_SEED` | `private_write`, 2 | `test` |
| `GLS_JOBS` | 2 | `test`, libraries built at once and compile jobs of tb_top |
| `GLS_TIMEOUT` | 14,400 s | each simulation |

The results below were measured on an 8-core machine shared with layout and
other builds, each from `make gls` with `GLS_STEPS` set to the checks of the
row. The 16 KB-extent netlist was synthesized from commit fbb722e by
`make synth` in 1,816 s and 3.5 GB (635,637 cells, 68 macros, worst setup
slack +387.9 ps before placement). The netlist of the reduced build was
synthesized from commit 7c5ca00. `make gls` fails today, because the top-level
test does not leave bring-up on the netlist (known issues).

| Run | Netlist | Result | Cycles | Wall time | Peak memory |
| --- | --- | --- | --- | --- | --- |
| `cells`, Icarus 13 | four flop cells | passed, the pulse moved one flop per edge | 18 | compile and run under 1 s | |
| `cells`, Verilator 5.052 with `-fno-dfg` | four flop cells | passed, the pulse moved one flop per edge | 18 | build 20 s, run under 1 s | 0.3 GB to build |
| `cells`, Verilator 5.052 with its default optimizations | four flop cells | failed, after edges 2, 3 and 4 the chain held 0110, 1000 and 0000 against 0010, 0100 and 1000 | 18 | build 20 s, run under 1 s | 0.3 GB to build |
| `reset`, Icarus 13 | reduced build, 717,208 cells | passed, no X or Z on any control output (an earlier run) | 16 in reset, 3,000 after | compile 133 s, run 1,394 s | 7.2 GB to compile, 2.8 GB to run |
| `test_reset`, Icarus 13 | 16 KB extents, 635,637 cells | passed, no X or Z on any control output | 16 in reset, 3,000 after | compile 102 s, run 1,057 s | 6.4 GB to compile, 2.5 GB to run |
| `test`, libraries of the 26 units with `-fno-dfg` | 16 KB extents, 368,058 cells in the units once | built | | 1,250 s with `GLS_JOBS=3` (`lpc_media_dispatch` 942 s, `lpc_tracker` 457 s) | 1.9 GB for `lpc_media_dispatch` |
| `test`, tb_top with those libraries | 16 KB extents | built | | 421 s | 2.1 GB |
| `test`, `private_write` seed 2 | 16 KB extents | stopped after 669 s with no line after the reset release, so bring-up had not finished | about 17,000, from the clock calls of one library (26 cycles a second) | 669 s | 0.1 GB |
| `test`, libraries of the 26 units with the default optimizations | 16 KB extents | built | | 1,719 s with `GLS_JOBS=3` (`lpc_media_dispatch` 1,313 s, `lpc_tracker` 636 s) | 1.9 GB for `lpc_media_dispatch` |
| `test`, tb_top with those libraries | 16 KB extents | built | | 638 s | 2.8 GB |
| `test`, `private_write` seed 2 on those libraries | 16 KB extents | stopped after 715 s with no line after the reset release, so bring-up had not finished | about 20,000, from the clock calls of one library (30 to 40 cycles a second) | 715 s | |
| `private_write` seed 2 in RTL, for its cycle count | none, RTL at the same sizes with the checkers | passed | 15,748 | build 290 s, run 4 s | 0.7 GB to build |

## Features

| Feature | State |
| --- | --- |
| Host ports | REQ ingress on 16 credits, a 4,096-tag outstanding table per host with duplicate-tag drop, NDR and DRS egress on host credits with round robin among the homes and local responses, BIREQ egress and BIRSP ingress on credits |
| Address decode | two-stage forward decode for 1, 2, 3, 4, 6, 8, 12 and 16 ways at 256 B to 16 KB, modulo 3 without a divider, decoder commit with every check including repeated targets and per-port DPA overlap, lock, decode-miss answers, reverse decode for BIREQ |
| Crossbars | per-(host, home) request FIFOs of depth `XBAR_DEPTH`, per-(home, host) response FIFOs so no host waits behind another |
| Home slice | pipeline P0 to P4 with the source priorities and the 32-cycle background age rule, firewall bank, tracker with the hazard CAM, per-line chains, release points, write-to-read forwarding and release drains, media dispatch with weighted round robin, a shared AXI ID pool with order tables and 64 reads in flight, write and read buffers, per-host response lists |
| Snoop filter and back-invalidate | per home: 16-way inclusive snoop filter on a 1R1W RAM with its reset walk, set read at P1 with the set-conflict stall, decision at P3 and set write at P4; BI engine with 8 request slots and 4 eviction slots, BIREQ through reverse decode, a BIRSP taken only by a slot that waits on its host for the line it looked up on entry, dirty and poisoned data used for reads and merged under writes, a stray BIRSP dropped with an `ERR_BI_UNEXPECTED` record and a poisoned dirty one logged as `ERR_BI_POISON`; eviction entries from a reserve, linked as the tail of the victim line, with the way handed to the waiting op so the wait is bounded; writeback owner check for full and partial writebacks; sanitize zero writes through the filter; without `FEATURE_SF` a shared extent of more than one host is refused by ADD_EXTENT |
| Dynamic capacity | master extent table with the reset walk, ADD, RELEASE and GET through the mailbox, release drain, zeroing of released extents and of every extent after reset, with one zeroing lane per home |
| QoS | token-bucket REQ regulator per host (rate in 1/65536 line per cycle, burst in lines) acting on REQ credits alone, per-host tracker and read-buffer quotas in every home, weighted round robin of AR and AW per media port, load level in NDR and DRS from home occupancy and the regulator; regulators removed by `FEATURE_QOS_REG=0` |
| Patrol scrub | `lpc_scrub` reads every line of every media port at a programmed interval as background reads through the homes, shares each home's background channel with the zero writes, logs poison as scrub records, with progress, pass count and a wrap interrupt; removed by `FEATURE_SCRUB=0` |
| Registers and RAS | APB4 completer with one wait state, registered read data and PSLVERR, and PREADY low in reset, a register bus to the decoder, QoS, RAS and snoop-filter windows, identity and build registers, six interrupt sources, mailbox, error-record FIFO with one register per producer and every lost record counted in ERR_DROPS (the media-side record queues included), per-port corrected-error counters with programmable thresholds, and the C header sw/include/lpc_regs.h |
| RAM macros | arrays above 4,096 bits tiled onto ASAP7 fakeram and fakeregfile macros, with simulation models of the macros in rtl/common/macros |

## Measured results

Figures measured by `make test` on the default test build unless the row says otherwise, by `make model`, by `make formal`, and by `make synth`. The synthesis figures are from the OpenROAD flow on ASAP7 at the slow corner before placement, without wire load.

| Figure | Requirement | Measured | Make target, test |
| --- | --- | --- | --- |
| Read throughput, 4 hosts, random private reads, 8 ways at 256 B, 40-cycle media, 20,000 cycles | at least 3.6 lines per cycle | 3.97 | `make test`, `perf_read` |
| The same with a 2:1 read-to-write mix | at least 3.2 lines per cycle | 3.97 | `make test`, `perf_mix` |
| Host REQ to media AR, uncontended private read | at most 8 cycles | 8 | `make test`, `latency` |
| Media R to host DRS, uncontended | at most 5 cycles | 4 | `make test`, `latency` |
| Added latency of a conflict-free shared read, REQ to AR | at most 2 cycles | 1 (9 against 8) | `make test`, `latency` |
| Reads outstanding on one media port | 64 | 64 | `make test`, `reads_in_flight` |
| 99th-percentile read latency of each of three hosts reading at 20% of port rate beside a host flooding at full port rate without a regulator limit, every host on one media port, against its value with the flooding host idle | at most 1.5 times | default build 1.07, 0.93 and 0.94 times (p99 80/75, 74/80 and 76/81 cycles); minimal build 1.19, 1.13 and 1.04 times (p99 75/63, 76/67 and 78/75 cycles) | `make test`, `qos_isolation` |
| Requests of a regulated host that always has one to send, in every sliding 10,000-cycle window of a 22,000-cycle record, at 5%, 20%, 50% and 90% of a line per cycle | within 3% of the programmed rate | worst 0.19%, 0.00%, 0.00% and 0.01% | `make test`, `qos_regulation` |
| Message model of the back-invalidate protocol | within 5 minutes | 2,561,356 states, 148 s, no error | `make model` |
| Pipeline model of the home | within 5 minutes | 4,410,565 states, 184 s, no error | `make model` |
| Worst setup slack at 360 MHz, full default build, every path | at least 0 ps | −138,328 ps, on paths that start at the reset synchronizer (one net of 70,550 pins before placement, known issues) | `make synth` |
| Worst setup slack at 360 MHz, full default build, without the paths from the reset synchronizer | at least 0 ps | −1,075 ps on `apb_penable` to `apb_prdata` (known issue 2), total −34,818 ps; worst register to register +724.8 ps (`lpc_home_pipe` P2 entry) | `make synth` (syn/timing.tcl) |
| Cells, RAM macros and area, full default build | none | 3,040,935 cells, 449 macros, 505,649 um2 (by unit below) | `make synth` |
| Wall time and peak memory of `make synth`, full default build, 8 cores shared with other jobs | none | 1 h 29 min and 15.5 GB in all: Yosys 54 min and 2.1 GB, netlist into OpenROAD 4 min and 7.4 GB, timing 26 min and 15.5 GB to the summary, then 5 min of the full path listing before it was stopped (known issues) | `make synth` |
| Worst setup slack at 360 MHz, reduced build (2 hosts, 2 media ports, 128 tracker entries, 4K snoop filter), without the paths from the reset synchronizer | at least 0 ps | +366.6 ps (`media_arready` to `rquota_arb_full` of `lpc_home_rbuf_quota`), +596.1 ps register to register (`lpc_home_pipe` P2 entry); 717,208 cells, 80 macros, 110,287 um2 | `make synth` with the reduced sizes (now `make synth SYNTH_BUILD=reduced`) |
| Worst setup slack at 360 MHz, one home slice with default parameters, before the snoop filter joined the home pipeline | at least 0 ps | +514 ps, and +1,404 ps register to register | `make synth SYNTH_TOP=lpc_home` |
| Cells and RAM macros, the same home slice | none | 176,888 cells, 17 macros | `make synth SYNTH_TOP=lpc_home` |
| Worst setup slack at 360 MHz, configuration units alone (`lpc_config`) with the registered APB read path, ports at 30% of the cycle | at least 0 ps | +1,109 ps, and +1,644 ps register to register (`apb_addr_q` to `apb_prdata`); 185,561 cells, 1 macro | `make synth SYNTH_TOP=lpc_config` |
| SymbiYosys proofs of doc/test_plan.rst, section Formal proofs, inside `.ci/run` on a clean clone | every proof passes, within about 5 minutes of wall clock and 15 CPU minutes | 11 of 11 pass (8 unbounded by abc pdr, 3 bounded at depth 10), wall 125 s, CPU 321 s | `make formal` |
| Mutants of the units in dv/mutants/ci_units, the snoop-filter rows included | every row killed, at most two waived | 34 of 36 killed, 2 waived as equivalent, 0 survived | `make mutants` in `.ci/run` |
| Wall clock of `.ci/run` with its six targets on a clean clone, 8 cores | at most 30 minutes | 1,977 s (33 minutes), missed (known issues) | `.ci/run` |
| CPU time of every job of `.ci/run` together | at most 150 minutes | 260 minutes as `make ci` counts its jobs (`make test` 202, of which 164 in the builds and test runs, `make mutants` 21, `make elab` 25, `make lint` 7, `make formal` 5), missed (known issues) | `.ci/run` |
| Line coverage of rtl/, merged from every CI test run of every CI build (156 runs) | at least 90% | 98.9% (2,923 of 2,957 lines), no exclusion | `make coverage` in `.ci/run` |
| Branch coverage of rtl/, the same runs | at least 90% | 99.2% (976 of 984 branches), no exclusion | `make coverage` in `.ci/run` |
| Cover points of the test plan (dv/coverage/cover_points.list), the same runs | every point hit | 145 of 145 hit | `make coverage` in `.ci/run` |

### Area by unit, full default build

The table comes from `make synth` (scripts/synth_report.py). Each row is one
instance of a kept unit without the kept units below it, and the share is that
of all its instances in the area of the block. Area is the standard-cell and
macro area in um2 before placement. The run predates the move of the tracker's
entries into `lpc_tracker_bank` and the split of `lpc_media_dispatch`, so the
rows of those two units hold the logic that now sits in their sub-units.

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Share |
| --- | ---: | ---: | ---: | ---: | ---: | ---: |
| `lpc_top` (reset synchronizer) | 1 | 6 | 2 | 0 | 1 | 0.0% |
| `lpc_addr_decode` | 4 | 33,406 | 4,602 | 0 | 4,543 | 3.6% |
| `lpc_config` | 1 | 1 | 0 | 0 | 0 | 0.0% |
| `lpc_capacity` | 1 | 2,064 | 273 | 1 | 3,621 | 0.7% |
| `lpc_mailbox` | 1 | 900 | 103 | 0 | 119 | 0.0% |
| `lpc_ras` | 1 | 27,704 | 5,455 | 0 | 3,938 | 0.8% |
| `lpc_regs` | 1 | 1,874 | 181 | 0 | 223 | 0.0% |
| `lpc_regs_dec` | 1 | 46,546 | 7,079 | 0 | 6,456 | 1.3% |
| `lpc_regs_qos` | 1 | 1,701 | 252 | 0 | 228 | 0.0% |
| `lpc_regs_ras` | 1 | 3,133 | 297 | 0 | 372 | 0.1% |
| `lpc_sanitize` | 1 | 97,800 | 17,400 | 0 | 13,625 | 2.7% |
| `lpc_scrub` | 1 | 1,859 | 229 | 0 | 237 | 0.0% |
| `lpc_home` (glue) | 8 | 11 | 0 | 0 | 1 | 0.0% |
| `lpc_bi_engine` | 8 | 17,853 | 2,837 | 0 | 2,331 | 3.7% |
| `lpc_data_buf` | 8 | 8,461 | 1,273 | 17 | 5,459 | 8.6% |
| `lpc_firewall` | 8 | 7,753 | 1,399 | 0 | 1,092 | 1.7% |
| `lpc_home_arb` | 8 | 8,067 | 10 | 0 | 735 | 1.2% |
| `lpc_home_level` | 8 | 373 | 140 | 0 | 77 | 0.1% |
| `lpc_home_pipe` | 8 | 6,505 | 1,611 | 0 | 1,017 | 1.6% |
| `lpc_home_quota` | 8 | 7,150 | 868 | 0 | 951 | 1.5% |
| `lpc_home_rsp` | 8 | 37,227 | 4,984 | 0 | 4,817 | 7.6% |
| `lpc_media_dispatch` | 8 | 97,317 | 8,853 | 0 | 11,203 | 17.7% |
| `lpc_snoop_filter` | 8 | 10,310 | 1,074 | 32 | 10,058 | 15.9% |
| `lpc_tracker` | 8 | 66,953 | 7,402 | 0 | 8,562 | 13.5% |
| `lpc_host_port` | 4 | 25,459 | 4,164 | 14 | 4,633 | 3.7% |
| `lpc_tag_table` | 4 | 27,137 | 4,096 | 0 | 3,696 | 2.9% |
| `lpc_qos_regulator` | 4 | 515 | 76 | 0 | 76 | 0.1% |
| `lpc_req_xbar` | 1 | 200,709 | 42,616 | 0 | 29,162 | 5.8% |
| `lpc_rsp_xbar` | 1 | 166,730 | 38,464 | 0 | 25,450 | 5.0% |
| Total, every instance | | 3,040,935 | 407,711 | 449 | 505,649 | 100% |

The homes hold 73% of the area, and the media dispatch (97,317 cells per
home) is the largest unit, larger than the tracker. The crossbars hold 81,080
flops in their FIFOs of depth 2, and the sanitize lanes 16,384. The reasons
these arrays stay in flops, and the copies of a line that the request and
response paths keep in flops, are given in doc/microarchitecture.rst (section
Arrays kept in flops).

### Layout of the reduced build (make pnr)

The reduced build is laid out unit by unit, from the one syn/config.mk and
syn/constraints.sdc, with `make pnr UNIT=name` for each unit of syn/pnr_units.
Each row is one layout of one unit with the parameters it has inside the
reduced build. The cells of the synthesis column are those of one instance in
the synthesis of the whole reduced build (`make synth` with the reduced sizes,
results above), and a unit laid out alone has more after layout because of the
port, clock, repair and hold buffers. Slacks are from the final netlist timed
on the parasitics that OpenRCX extracted at the end of the flow, setup at the
slow corner (WC) and hold at the fast corner (BC). The figures come from
scripts/pnr_report.py at the end of `make pnr`.

| Unit | Instances | Cells, synthesis | Cells, layout | Macros | Core area (um2) | Setup slack WC (ps) | Hold slack BC (ps) | Routed nets | DRC | Result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `lpc_reset_sync` | 1 | 5 alone | 14 | 0 | 97 | +1,743.7 | +13.7 | 16 | 0 | clean |
| `lpc_home_level` | 2 | 409 alone | 746 | 0 | 193 | +1,546.4 | +8.6 | 797 | 0 | clean |
| `lpc_tracker_count` | 2 | 418 alone | 545 | 0 | 149 | +1,485.0 | +10.8 | 613 | 0 | clean |
| `lpc_qos_regulator` | 2 | 536 | 630 | 0 | 185 | +1,293.7 | +9.3 | 658 | 0 | clean |
| `lpc_home_rbuf_quota` | 2 | 629 alone | 725 | 0 | 199 | +1,088.7 | +18.1 | 765 | 0 | clean |
| `lpc_regs_ras` | 1 | 906 | 1,170 | 0 | 272 | +553.4 | +9.4 | 1,267 | 0 | clean |
| `lpc_mailbox` | 1 | 937 | 1,110 | 0 | 276 | +1,151.3 | +8.5 | 1,208 | 0 | clean |
| `lpc_regs_qos` | 1 | 1,062 | 1,407 | 0 | 338 | +535.8 | +26.3 | 1,447 | 0 | clean |
| `lpc_scrub` | 1 | 1,094 | 1,403 | 0 | 349 | +653.6 | +8.1 | 1,490 | 0 | clean |
| `lpc_media_records` | 2 | 1,286 alone | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_capacity` | 1 | 1,611 | 2,225 | 2 | 2,297 | +742.9 | +8.4 | 2,459 | 0 | clean |
| `lpc_regs` | 1 | 1,926 | 2,795 | 0 | 747 | +822.5 | +9.6 | 3,150 | 0 | clean |
| `lpc_home_quota` | 2 | 2,688 alone | 3,129 | 0 | 1,001 | +1,370.4 | +10.0 | 3,215 | 0 | clean |
| `lpc_tracker_cam` | 2 | 3,402 alone | 5,656 | 0 | 6,435 | +231.7 | +28.2 | 7,865 | 0 | clean |
| `lpc_home_arb` | 2 | 4,171 | 6,454 | 0 | 13,001 | +262.8 | +11.4 | 8,935 | 0 | clean |
| `lpc_firewall` | 2 | 5,060 | 6,090 | 0 | 1,779 | +940.4 | +7.4 | 6,200 | 0 | clean |
| `lpc_media_queues` | 4 | 5,359 alone | 5,117 | 0 | 1,603 | +548.2 | +26.2 | 5,110 | 0 | clean |
| `lpc_home_pipe` | 2 | 6,370 | 8,301 | 0 | 5,318 | +584.9 | +8.2 | 9,020 | 0 | clean |
| `lpc_snoop_filter` | 2 | 6,968 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_tracker_bank` | 8 | 7,869 alone | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_home_rsp` | 2 | 8,283 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_data_buf` | 2 | 10,406 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_tracker_rsp` | 2 | 13,883 alone | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_bi_engine` | 2 | 17,758 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_media_read` | 2 | 18,840 alone | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_ras` | 1 | 19,358 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_rsp_xbar` | 1 | 20,847 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_regs_dec` | 1 | 22,877 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_media_write` | 2 | 23,892 alone | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_media_side` | 2 | 24,361 alone | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_req_xbar` | 1 | 26,399 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_tag_table` | 2 | 27,176 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_sanitize` | 1 | 27,356 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_addr_decode` | 2 | 33,368 | | | | | | | | not run (queued, the list takes several runs) |
| `lpc_host_port` | 2 | 21,754 and 27,176 in its tag table | | | | | | | | not run (queued, places its laid-out tag table as a macro) |
| `lpc_tracker` | 2 | 15,008 of its own, and its sub-units | | | | | | | | not run (places its cam, response pick, count and four banks as macros, not all laid out yet) |
| `lpc_media_dispatch` | 2 | 92 of its own, and its sub-units | | | | | | | | not run (places its two queues, side table, read path, write path and record queue as macros, not all laid out yet) |

The glue modules are not laid out. `lpc_top` holds the reset synchronizer,
which is laid out as `lpc_reset_sync`. `lpc_host_side` and `lpc_home` hold no
cell of their own. `lpc_config` holds one tie cell, the constant response of
the snoop-filter window where it enters `lpc_regs`. The quota enables and the
clamp of the queued count for the load level, which were once glue logic of
`lpc_home`, sit in `lpc_home_quota`, `lpc_home_rbuf_quota` and
`lpc_home_level`.

Three units are above the 40,000-cell limit and must be laid out as sub-units.
The sub-units are units of their own in syn/pnr_units, and their synthesis
column gives the cells of one instance synthesized alone
(`make synth SYNTH_BUILD=reduced SYNTH_TOP=name`). A blocks line of
syn/pnr_units names a parent and the sub-units that it places as macros.
For such a parent `make pnr` writes the abstract of each finished sub-unit
(its LEF and a liberty timing model for each corner) and synthesizes the
parent with the sub-units as black boxes, so only the parent's own cells count
against the limit. `lpc_host_port` is 21,754 cells around its tag table
(`lpc_tag_table`, 27,176), which it places as a macro. `lpc_tracker` places
its hazard compare (`lpc_tracker_cam`), its response pick
(`lpc_tracker_rsp`), its free count (`lpc_tracker_count`) and four banks of
17 entries (`lpc_tracker_bank`), which hold the entry state, the payload and
the next-state logic, and keeps 15,008 cells of its own.
`lpc_media_dispatch` places its two `lpc_media_queues`, its side table
(`lpc_media_side`), its read path (`lpc_media_read`), its write path
(`lpc_media_write`) and its error-record queue (`lpc_media_records`), and
keeps 92 cells of its own. The own cells of a parent come from
`make synth SYNTH_BUILD=reduced SYNTH_TOP=name` with its sub-units named in
`SYNTH_KEEP_MODULES` on the command line, so that they stay modules.

Every port of a unit keeps the budget that syn/constraints.sdc gives a unit
synthesized alone: 833 ps of the 2,778 ps cycle outside the unit for the
maximum delay, and 20 ps (input) and −10 ps (output) for the minimum delay,
with the media and APB groups at their own budgets. The delays are taken from
the clock pin of one register of the unit, so that after CTS the neighbour
that launches or captures at a port has the clock latency of the unit's own
registers, as it would on the balanced tree of the whole block. The first
layout of `lpc_home_level` took the delays from the clock port and stopped in
the hold repair of CTS, which ran out of buffers with −121 ps of hold slack
left at its inputs, about the insertion delay of its clock tree.
Before CTS the register clock pin sees the ideal clock, so the synthesis
figures do not change. Hold is repaired to 10 ps above zero
(`HOLD_SLACK_MARGIN`) because CTS and global routing repair on estimated
parasitics. The core is sized at 40% utilization and lowered for a unit whose
ports need more core edge (three M4 or M5 tracks per port) or whose core would
be under 10 um on a side (syn/pnr_floorplan.tcl).

### CI time

`.ci/run` must take at most 30 minutes of wall clock on an 8-core machine and
at most 150 CPU minutes for all its jobs together, so that a 2-core machine
stays well inside the CI limit of 120 minutes. The last run on a clean clone of
this 8-core machine misses both (known issues):

| Target | Status | Wall s | CPU s | Most of it |
| --- | --- | --- | --- | --- |
| `make lint` | passed | 417 | 429 | Verilator and slang on every build, the testbenches and the refused sizes |
| `make test` | 156 passed, 0 failed | 1,970 | 12,116 | the five top-level builds (596 to 1,498 CPU s of compile each), the 42 unit testbench builds, and the tests of `default` and `h8m3` |
| `make elab` | passed | 1,075 | 1,470 | `home2048` and `range_max`, most of it in Yosys's `check` pass |
| `make coverage` | passed | 6 | 6 | merging 156 coverage files |
| `make formal` | 11 of 11 | 136 | 322 | the three bounded proofs |
| `make mutants` | 34 killed, 2 waived | 1,970 | 1,242 | a unit testbench build for each of the 36 rows |
| all | passed | 1,977 | 15,585 | |

`make test` and `make mutants` share one pool of jobs, so their wall clock is
that of the pool. The pool takes every core, because `make lint`, `make elab`
and `make formal` end within the first part of the run, and the compiles of a
build take their jobs from the pool's job server rather than from a count of
their own.
The CPU time of the run spread over 8 cores (1,948 s) is about its wall
clock, so the machine was busy throughout and only less CPU can shorten it.

Most of the CPU goes into the C++ that Verilator writes for the five top-level
builds, about 74 MB for the default build, compiled at about 12 CPU seconds a
megabyte at `-O1`. Verilator 5.052 writes the code of a module once for every
instance. An instance reads its inputs through its parent's signals, and every
assertion message carries the instance name, so the eight homes of the default
build make 36.6 MB of it as eight copies, and the sixteen homes of `h2m16`
make that build the slowest. These changes were measured against it and left
out:

| Change | Measured | Result |
| --- | --- | --- |
| Hierarchical Verilation with `hier_block` on `lpc_home` | the block was built on its own, but the parent elaborated the parameterized home again (81 MB of C++); in a small test a block without parameters was substituted and one with parameters was not | left out |
| Signals of `lpc_home` public, or every checker kept out of line | 87.6 MB and 75.9 MB of C++ against 74 MB | left out |
| Per-entry assertions of the tracker and arbiter checkers as one assertion each | 36.3 MB of home C++ against 36.6 MB | left out |
| `--unroll-count 16` | 71.2 MB against 74 MB | left out |
| `-O0` on `range_min` | compile 500 CPU s against 563, tests 38 against 12 | even, left out |
| `-Og` on `default` | compile 903 CPU s against 1,083, tests 18% to 43% slower (`same_line_hosts` 210 s against 154, `perf_read` 66 against 46) | a loss on `default`; on `minimal`, `h2m16` and `range_min` it would save an estimated 400 CPU s, not made |
| clang 14 in place of gcc 12 | unit `sf` build 285 CPU s against 68 | left out |
| slang's instance cache in `make elab` | `default` 100 user s against 119, `range_max` 469 against 469; 70% of the time is Yosys's `check` pass | left out |

Coverage instrumentation costs about 8% of the C++ of the default build
(68.4 MB without it) and nothing measurable in its runs.

`make test-release` was last run on this machine on the current RTL, one
build at a time: 5 passed, 0 failed, in 3,448 s of wall clock. Its builds took
7,954 CPU seconds to compile (`range_max` 2,154, `home2048` 3,514, `stock`
1,159 and `sf128k` 1,127) and 422 to run.

## Known issues

Each line is a test that fails, a target that is missed or not measured, a feature not yet built, or a weakness found by a test, a model or a review.

1. `make synth` of the full default build finishes on this machine (1 h 29 min, 15.5 GB, see the results), but the block did not meet 360 MHz before placement in that run, which was made before the APB read path was registered (entry 2). The synchronized reset is one net of 70,550 pins, because the reset tree is built only at placement, and the paths from the reset synchronizer to the APB outputs and the decoder-window state of `lpc_regs_dec` showed −138,328 ps. Those paths are left out of the figure before placement (syn/timing.tcl) and must be timed after the reset tree is built. Without them, the worst path of that run was the combinational APB read path (−1,075 ps from `apb_penable` to `apb_prdata`), which is now registered, and every register-to-register path met the clock (worst +724.8 ps, from the P2 op register of `lpc_home_pipe` to its P2 entry register). The full build has not been synthesized again since the APB change, the forward copy, the tracker split and the read-buffer reservation, so the area table has no row for `lpc_home_rbuf_quota`. The reduced build, synthesized after those changes, meets the clock before placement with +366.6 ps (+596.1 ps register to register, results), but its APB port and its units are smaller than the default build's. After Yosys's mapping, which buffers by fanout, no other net drives more than 1,000 pins, so the tracker net with a fanout near 1,370 from the earlier flat run is split by buffers before placement and was not replicated in the RTL. The eight homes, the host ports and the crossbar rows and columns elaborate to one module each only with slang's instance cache (`--disable-instance-caching=false` in syn/config.mk), which its authors call experimental. The netlist has not been checked for equivalence against the RTL.
2. The APB port captures each transfer in its setup cycle and completes it with one wait state, so the register bus, the read multiplexer of the decoder window (768 words in the default build) and every register write run from flop to flop, and `apb_prdata` and `apb_pslverr` come from flops. The configuration units synthesized alone meet 360 MHz with +1,109 ps (`make synth SYNTH_TOP=lpc_config`, ports at 30% of the cycle), but the full build with the APB port budgets of syn/constraints.sdc has not been timed since the change.
3. The macro models in rtl/common/macros return the old word when a read hits the address written in the same cycle, and hold their read data while no read is enabled. The RAM wrappers and the RAM-backed `lpc_fifo` rely on the hold. The ASAP7 fakeram liberty files state neither behaviour, so both must be confirmed for the macros that are taped out.
4. A read that the home has taken holds room in its host's read-buffer quota, but it can still wait at AR for a free slot while the other hosts hold every slot of the home. Requests behind it on its line then wait too. With the reset quotas (48 of 64 slots) a single host that holds back its DRS credits leaves 16 slots to the others, but two such hosts can hold all 64, and a third host's reads and the requests behind them then wait for their credits. The same wait follows when software lowers a host's quota below the slots it holds, because the reads already taken do not issue their ARs until the host holds fewer slots than the new quota. No test covers either case.
5. A home whose request entries, eviction entries and dirty-data slots would not fit the 11-bit tracker index (one media port with 2,048 tracker entries) takes 2,036 request entries instead of 2,048.
6. The snoop filter's wait queues, several sets per home and several eviction entries are checked by the bound checkers, the home testbench and the snoop-filter unit testbench, not by the Murphi models. The bound on the wait for a way is checked in both models, and `sf_evict_all_busy` exercises the wait at the top level without measuring it against the bound. With 8 request slots per home, at most 8 ways of a set wait on a BI at once.
7. `make model` ran past its 300 s limit when the build machine was under a load of about 30. The figures above come from runs at a load of about 10. The run of the earlier victim rule that shows its unbounded wait needs about 530 s and is run by hand.
8. `lpc_tracker` synthesized alone (`make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker` with its sub-units kept) has a worst setup slack of -82.5 ps, against +22.2 ps before its entries moved into `lpc_tracker_bank`. The path runs from the port `pipe_trk_replay_entry_p2` through the `next_q` and host reads, the forward decision of a replay, the one-hot decode of the events and the free check of a bank to the port `trk_fw_freed`, with the 833 ps budget of the SDC at each end, and about 330 ps of it lies in the bank. Runs of the same logic gave -47.5 to -89.4 ps. It is a path between two ports of the tracker, so the synthesis of the whole build, where both ends are registers of other units, does not show it, but the layout of `lpc_tracker` with the port budgets will fail on it until the RTL shortens the path.
9. The reference model does not see stores in a host cache. It takes a host's modified data into the serial order only at its dirty BIRSP, so a read answered while another host holds the line exclusive is flagged only when that host's exclusive grant came before the read was sent.
10. The eviction tests run on the `h8m3` build only, which has the 4K-entry snoop filter (64 sets per home), because in the default test build a port has fewer lines than its snoop filter has entries. They assume the set index of the microarchitecture document. Until the CI time was cut they ran on a build of their own with 4 hosts on 8 media ports (32 sets per home).
11. The home testbench does not check the media write address channel's `awlen`, `awsize` and `awburst`, though it checks those of the read channel. The top-level AXI model checks both.
12. Traffic to allocated extents runs only on builds with `EXTENT_SHIFT=14` and `MEDIA_EXTENTS` of 16 or 32, because every extent is zeroed after reset. The default-parameter build (`stock`, 256 MB extents) runs only `default_build`, which covers what can be seen before the first extent is FREE.
13. The last `.ci/run` on a clean clone on this 8-core machine passed in 1,977 s (33 minutes) with all six targets, against the 30-minute aim, and the CPU time of its jobs, 260 minutes as `make ci` counts them, misses the 150-minute limit, so on a 2-core machine CI would take about two hours and could pass its 120-minute limit. This is the second attempt at both figures. The earlier one cut the top-level builds from 10 to 5 and put coverage into the test builds; this one gave the test pool every core (38 minutes before) and measured the cuts listed under CI time, none of which paid. The compiles of the five top-level builds are most of the CPU (596 to 1,498 CPU seconds each), because Verilator 5.052 writes a module's C++ once for every instance, so the homes make half of each build's C++ as one copy per home. Getting under the limit needs C++ shared between the instances of a module, which a Verilator that substitutes a parameterized hierarchical block would give. The wall-clock limit per test is 900 s, because `same_line_hosts` on `h8m3` sends 4,800 operations of eight hosts to one line through the snoop filter (about 460 s of wall clock). Those figures predate the move of the tracker's entries into `lpc_tracker_bank` and the split of `lpc_media_dispatch`. Built side by side on the loaded machine, the default top-level model of the split RTL took 1,331 CPU s to build against 1,113 s before, and its runs of `private_write` seed 2 and `perf_read` seed 13 took 57 and 61 CPU s against 35 and 43 s, so the next `.ci/run` will take longer than the figures above. A `.ci/run` of the split RTL beside a layout run took 2,898 s and 333 CPU minutes, and its `make elab` was stopped by the kernel for lack of memory, which `make elab` run alone afterwards did not repeat (5 builds clean in 603 s, 7.9 GB at most). Neither of those runs measures the targets, because the machine was shared.
14. The formal proofs run at small sizes, and three of them are bounded (doc/test_plan.rst, section Formal proofs). The host-port proof and the two home proofs reach 10 cycles from reset, which covers a request's path through the home, its record and its response, but not a long wait behind other ops on the same line. The home proofs leave the snoop filter out (`FEATURE_SF=0`), the host-port proof uses 4 of the 4,096 tags, and the weighted-arbiter proof for 3 hosts uses weights up to 3 (2 hosts use every weight up to 15). Larger sizes and depths ran past the time budget of `make formal`.
15. The 32-cycle age rule of the media dispatch arbiter and of the home arbiter counts cycles, not grants. When a media port accepts an op less often than once every 33 cycles while background ops are always queued, every pick goes to background and the hosts at that port wait without a bound, and the same holds for the home arbiter when its slots (cycles with tracker room and no held pipeline) come that rarely. The proofs bound a host's wait only with a pick or a slot in every cycle. This was found by reasoning and no test shows it.
16. Every cover point of dv/coverage/cover_points.list was hit in the last `.ci/run`, and `make coverage` fails on any at zero. `reset_home_birsp` is hit once, in `sf_reset_bi`, and depends on the cycle in which reset falls during the burst of answers, so a change of latency on the host side could leave it at zero, which `make coverage` would then report. `corner_release_busy` counts a release that reaches a home with any busy tracker entry, which is weaker than the corner case of a release while the owner of the extent still has reads in flight.
17. `reads_in_flight` passes with 64 reads outstanding at one media port, but the figure depends on the random stream. A version of the testbench that declared two more tests ahead of it drew other values on seed 17 from `+verilator+rand+reset+2` and `$urandom`, and that run saw at most 63 reads outstanding against the target of 64. The test or the home needs a look to find whether 64 is reached only under some orders of arrival.
18. A top-level test sees a BI only when its BIREQ leaves the device, not when the home launches it. So the model cannot tell a stray BIRSP that entered the home just before its slot was launched again, which must be dropped, from one that entered just after, whose outcome is free. It treats every BIREQ that reaches a host within 32 cycles of a stray of the same id as free, and the host's answer to such a BI as a stray for the next BI of its id, and checks only the other lines for them. A BI of that kind that ends before the host has answered it (its id or line is used again) must have taken a stray of its id, so the model withdraws one record of such a stray and expects the record from the host's own answer, which comes later. This assumes clean answers, which is what the stray host of `sf_stray_birsp` sends. The race itself is checked in the snoop-filter unit testbench.
19. `make pnr` has laid out 17 of the 37 units of the reduced build (syn/pnr_units), each with every net routed, no DRC violation, no negative setup slack at the slow corner and no negative hold slack at the fast corner (the layout table in the results). The others are not run yet, because about 30,000 cells route in an hour on this machine and the list takes several runs of `make pnr`. Three units are above the 40,000-cell limit of the machine and place their sub-units as macros (the blocks lines of syn/pnr_units): `lpc_host_port` its tag table, `lpc_tracker` its cam, response pick, count and four banks, and `lpc_media_dispatch` its two queues, side table, read path, write path and record queue. Placing a macro was run only as far as the synthesis of `lpc_tracker` with `lpc_tracker_count` as a macro and the read of its netlist against the abstract, and no parent has been laid out with a macro yet. The units are laid out alone, so the wires between units and the clock tree of the whole block are not timed, and a unit's port delays are taken from the clock pin of one of its registers, which assumes the whole block's tree is balanced to that pin.
20. The top-level test of `make gls` (`private_write` seed 2 on the netlist with 16 KB extents) fails, so `make gls` fails. With its default optimizations Verilator 5.052 runs the sequential user-defined primitives of the platform's flop models with a race, shown by the flop chain check (Gate-level runs): a `DFFASRHQNx1` takes the value that the flop before it takes at the same edge. On libraries built that way the test ran for 715 s (about 20,000 cycles, counted from the clock calls of one library) without printing a line after the reset release. With `-fno-dfg` the chain check passes, but the test still printed no line after the reset release by cycle 15,000 (it was stopped after 669 s, about 17,000 cycles) (the testbench flushes its log every 5,000 cycles), where RTL at the same sizes leaves bring-up after 5,315 cycles. The cause has not been found. A flop of the modules compiled with tb_top that feeds a flop inside a small library, which feeds a flop outside it again, moved a pulse one flop per edge as in Icarus, so the clock edge at a library boundary was checked. Not checked are the combinational paths that leave a block and come back through another, the macro models inside libraries, and orders of flops and gates inside the large units other than the four-flop chain. The reset check passes on the same netlist in Icarus, and Icarus runs the flop models correctly, but it cannot compile tb_top, whose reference model uses unpacked structs, `inside` and other constructs that Icarus rejects. The Verilator build itself is bounded once each unit is a library of its own (1,250 s for the 26 libraries with three jobs, 421 s for tb_top). The smallest form of the test that could pass without Verilator is a directed test of the private path in the language subset of tb_gls_reset for Icarus, which brings the device up over APB, writes and reads lines of both hosts and checks every read against the data written. It has not been written, and at the 2.9 cycles a second at which Icarus runs this netlist its bring-up alone would take about 30 minutes.
21. The reset check of `make gls` samples the outputs with every input idle and the AXI ready inputs low, and the gate-level runs have zero delay, so they do not check timing. Its failure path was run only against a stand-in `lpc_top` that leaves one output bit at X and one at Z, which it printed by name before failing.
