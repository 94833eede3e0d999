# Lena-PMC

Lena-PMC is a pooled-memory controller for a CXL-class type-3 memory expander.
It shares the DRAM behind up to 16 AXI4 media ports among up to eight hosts.
Each host port carries decoded memory transactions with credit return. Every
request is decoded per host with interleave, checked against a table of
dynamically allocated 256 MB extents, ordered by the home slice of its media
port and served from media. Configuration is over APB with a command mailbox
and an interrupt. The RTL is hand-written SystemVerilog on one clock, aimed at
360 MHz on ASAP7.

```
 host h  REQ, BIRSP ──► lpc_host_port ──► lpc_addr_decode ──► lpc_req_xbar ──┐
         NDR, DRS, BIREQ ◄── lpc_host_port ◄── lpc_rsp_xbar ◄─────┐          │
                            (lpc_host_side, one port and decoder   │          ▼
                             per host)                         lpc_home[m]: pipeline, firewall bank,
                                                               tracker, snoop filter, BI engine,
                                                               media dispatch, data buffers,
                                                               response stage ──► AXI4 media port m
 APB ──► lpc_regs ─► lpc_mailbox, lpc_capacity, lpc_sanitize, lpc_ras ──► irq   (lpc_config)
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, channel payloads, credits, decode, extents, reset, ordering, registers |
| doc/microarchitecture.rst | unit boundaries and the signals between units |
| doc/design_review.rst | the review findings and the tests that cover them |
| doc/protocol_models.rst | the Murphi models of the back-invalidate protocol and home pipeline |
| doc/test_plan.rst | the tests and what each one checks |
| sw/include/lpc_regs.h | the register map for software |

## Building and testing

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the default, minimal and range
builds. It checks that both tools refuse every size listed in
lint/rejected_builds with the message that lpc_top prints, and it lints the
top-level testbench and every unit testbench with Verilator `-Wall`. The
waivers of the RTL are in lint/verilator.vlt and those of the testbench in
lint/testbench.vlt, each with its reason. `make test` builds and runs every unit
testbench and every top-level test and ends with a line `N passed, N failed`.
`make elab` reads the default, minimal and range builds into Yosys with
`read_slang` and fails on a latch, a combinational loop, an undriven or a
multiply driven net. `make mutants` runs the deliberate test faults of
dv/mutants/mutants.tsv, and `make model` runs the Murphi models with rumur
(outside CI). Each target prints its own time.

`make ci` runs `make lint` and `make elab` in the background while the tests and
the mutants share one job pool of `JOBS` (all cores by default, less two for
lint and elab). Each mutant starts as soon as the test that should catch it has
passed. `.ci/run` installs what is missing and runs `make ci`. To run a part of
the suite, give `scripts/tests.py run` a list of test-name globs, for example
`python3 scripts/tests.py run --jobs 3 --only 'top/stock/*,unit/media/*'`.

Every top-level test of one build shares its compiled model and picks its test
with `+TEST`, `+SEED` and its own plusargs from dv/tests/tests.list. The design
is compiled at `-O1` and the test procedures of tb_top without optimization
(scripts/tb_top_opt.mk), because they make the largest C++ file and run only a
few times per test.

`make synth` synthesizes the full default build with the OpenROAD flow
scripts on ASAP7 (`FLOW_HOME` must point at the flow's `flow` folder) and times
the netlist at the slow corner before placement, on data pins only, because
the reset tree is not buffered until placement. It uses syn/config.mk and
syn/constraints.sdc, the same two files that a reduced layout run takes with
its sizes in `LPC_TOP_PARAMS`. scripts/synth_report.py then prints the cell
count, the macro count, the worst setup slack and the ten worst endpoints, and
fails if a report or a section of one is missing. `make synth SYNTH_TOP=lpc_home`
synthesizes one unit alone with the same files, its ports at 30% of the cycle.
`make synth` is not part of CI. Arrays above 4,096 bits are mapped to the platform's fakeram macros
(doc/microarchitecture.rst, section RAM macros).

After a reset every extent is zeroed before it can be added, because the
DRAM keeps its contents through a reset. In the default build each home zeroes
its 256 extents of 4M lines, about 3 seconds at 360 MHz, with all homes in
parallel. A 256 MB extent is 4M lines, so the unit and top-level tests that
run zeroing to completion use builds with `EXTENT_SHIFT=14` (16 KB extents) and
`MEDIA_EXTENTS=16`, listed in dv/tests/configs. Every other parameter of the
default test build is the default. The top-level builds are:

| Build | Parameters | Tests |
| --- | --- | --- |
| `default` | defaults, 16 KB extents | the private path, the measurements and the configuration tests |
| `minimal` | all four feature options off | private path, random and configuration tests |
| `h8m3` | 8 hosts on 3 media ports | random, 3-way interleave, configuration |
| `h2m16` | 2 hosts on 16 media ports | random and reads at 16 KB granularity, configuration |
| `range_min` | 1 host, 1 media port, 64 tracker entries, 4K snoop filter, 1 decoder | random, private writes, forwarding, configuration |
| `range_max` | 8 hosts, 16 media ports, 2,048 tracker entries, 128K snoop filter, 8 decoders | a short random run, decoder commit |
| `home2048` | 4 hosts on 1 media port, so one home holds all 2,048 tracker entries | a short random run |
| `stock` | every parameter at its default, 256 MB extents | `default_build` |

The `stock` build cannot add an extent within a test, because zeroing after
reset takes millions of cycles. Its test `default_build` checks the build
registers, that every extent is SANITIZING and cannot be added, decoder commits
and refusals at the 256 MB extent size, denied reads and writes, decode misses
and their error records, and the first zero writes on every media port (one
extent per home, each line once, zero data with every strobe and no poison).
The range builds are linted and elaborated as well. A size that cannot work is
refused at elaboration, and lint/rejected_builds lists one build for each rule.

## Features

| Feature | State |
| --- | --- |
| Host ports | REQ ingress on 16 credits, a 4,096-tag outstanding table per host with duplicate-tag drop, NDR and DRS egress on host credits with round robin among the homes and local responses, BIREQ egress and BIRSP ingress on credits |
| Address decode | two-stage forward decode for 1, 2, 3, 4, 6, 8, 12 and 16 ways at 256 B to 16 KB, modulo 3 without a divider, decoder commit with every check including repeated targets and per-port DPA overlap, lock, decode-miss answers, reverse decode for BIREQ |
| Crossbars | per-(host, home) request FIFOs of depth `XBAR_DEPTH`, per-(home, host) response FIFOs so no host waits behind another |
| Home slice | pipeline P0 to P4 with the source priorities and the 32-cycle background age rule, firewall bank, tracker with the hazard CAM, per-line chains, release points, write-to-read forwarding and release drains, media dispatch with weighted round robin, a shared AXI ID pool with order tables and 64 reads in flight, write and read buffers, per-host response lists |
| Dynamic capacity | master extent table with the reset walk, ADD, RELEASE and GET through the mailbox, release drain, zeroing of released extents and of every extent after reset, with one zeroing lane per home |
| Registers and RAS | APB4 completer with PSLVERR that holds PREADY low in reset, a register bus to the decoder, QoS, RAS and snoop-filter windows, identity and build registers, six interrupt sources, decoder registers, dispatch weights, mailbox, error-record FIFO with one register per producer and every lost record counted in ERR_DROPS (the media-side record queues included), per-port corrected-error counters with programmable thresholds, and the C header sw/include/lpc_regs.h |
| Patrol scrub | `lpc_scrub`: reads every line of every media port at a programmed interval as background reads through the homes, shares each home's background channel with the zero writes in turn, logs poison as scrub records, progress, pass count and a wrap interrupt; removed by `FEATURE_SCRUB=0` |
| Snoop filter and back-invalidate | specified and model-checked (`make model`), RTL not built |
| QoS | token-bucket REQ regulator per host (rate in 1/65536 line per cycle, burst in lines) acting on REQ credits, per-host tracker and read-buffer quotas in every home, weighted round robin of AR and AW per media port, load level from home occupancy and the regulator, and the QoS register window |
| Registers and RAS | APB4 completer with PSLVERR, identity and build registers, interrupts, decoder registers, dispatch weights, mailbox, error-record FIFO with one register per producer and a drop counter, per-port corrected-error counters, and the C header sw/include/lpc_regs.h |
| Snoop filter and back-invalidate | per home: 16-way snoop filter on a 1R1W RAM with its reset walk, P1 set read with the set-conflict stall, P3 decision and P4 write; BI engine with 8 request slots and 4 eviction slots, BIREQ egress, BIRSP check, dirty data for reads and evictions, unexpected BIRSP logging; eviction entries above the request entries, victims linked as the tail of their line and the way handed to the waiting read; in-order wait queues for BI slots and eviction entries; writeback owner check; sanitize zero writes through the filter; model-checked (`make model`) |
| QoS regulators, patrol scrub, corrected-error thresholds | not built |

## Measured results

Figures measured by `make test` (tests `perf_read`, `perf_mix` and `latency` on the default test build), `make model` and `make synth`. The synthesis figures are from the OpenROAD flow on ASAP7 at the slow corner before placement, without wire load.
Figures measured by `make test` (tests `perf_read`, `perf_mix`, `latency`, `qos_isolation` and `qos_regulation` on the default test build) and `make model`. Timing at 360 MHz has not been measured: no synthesis or layout target exists yet.

| Figure | Requirement | Measured | Make target, test |
| --- | --- | --- | --- |
| Read throughput, 4 hosts, random private reads, 8 ways at 256 B, 40-cycle media, 20,000 cycles | at least 3.6 lines per cycle | 3.97 | `make test`, `perf_read` |
| The same with a 2:1 read-to-write mix | at least 3.2 lines per cycle | 3.97 | `make test`, `perf_mix` |
| Host REQ to media AR, uncontended private read | at most 8 cycles | 8 | `make test`, `latency` |
| Added latency of a conflict-free shared read, REQ to AR | at most 2 cycles | 1 (9 against 8) | `make test`, `latency` |
| Media R to host DRS, uncontended | at most 5 cycles | 4 | `make test`, `latency` |
| Reads outstanding on one media port | 64 | 64 | `make test`, `reads_in_flight` |
| 99th-percentile read latency of each of three hosts reading at 20% of port rate beside a host flooding at full port rate without a regulator limit, every host on one media port, against its value with the flooding host idle | at most 1.5 times | 1.19, 0.91 and 1.30 times (p99 87/73, 72/79 and 86/66 cycles), default test build; minimal build not yet run | `make test`, `qos_isolation` |
| Requests of a regulated host that always has one to send, in every sliding 10,000-cycle window of a 22,000-cycle record, at 5%, 20%, 50% and 90% of a line per cycle | within 3% of the programmed rate | worst 0.19%, 0.00%, 0.00% and 0.01% | `make test`, `qos_regulation` |
| Message model of the back-invalidate protocol | within 5 minutes | 1,472,674 states, 123 s, no error | `make model` |
| Pipeline model of the home | within 5 minutes | 2,795,395 states, 134 s, no error | `make model` |
| Worst setup slack at 360 MHz, full default build | at least 0 ps | not measured (known issue 5) | `make synth` |
| Worst setup slack at 360 MHz, one home slice with default parameters, every port at 30% of the cycle | at least 0 ps | +540 ps, and +1,418 ps register to register | `make synth SYNTH_TOP=lpc_home` |
| Cells and RAM macros, one home slice | none | 174,090 cells, 17 macros | `make synth SYNTH_TOP=lpc_home` |
| Conflict-free shared read against a private read, home slice alone | at most 2 cycles added | 1 cycle added (5 against 4 from the head of the request FIFO to AR) | `make test`, `unit/home/sf` |
| Shared reads with meta NC through one home, consecutive lines | 1 op per cycle | 0.998 | `make test`, `unit/home/sf` |
| Message model of the back-invalidate protocol | within 5 minutes | 2,561,356 states, 148 s, no error | `make model` |
| Pipeline model of the home | within 5 minutes | 4,410,565 states, 184 s, no error | `make model` |
| Worst setup slack at 360 MHz, one home slice with default parameters | at least 0 ps | +514 ps, and +1,404 ps register to register (2,867 s) | `make synth SYNTH_TOP=lpc_home` |
| Cells and RAM macros, one home slice | none | 176,888 cells, 17 macros | `make synth SYNTH_TOP=lpc_home` |
| Mutants killed | every row killed, at most two waived | 28 of 30 killed, 2 waived as equivalent | `make mutants` |

## Known issues

Each line is a test that fails, a target that is missed or not measured, a feature not yet built, or a weakness found by a test, a model or a review.

1. The snoop filter and back-invalidate engine are not built. `FEATURE_SF` selects no logic, BIREQ stays idle, and a shared extent is served as a private one, so hosts that cache lines of a shared extent are not kept coherent. The protocol is specified and model-checked (`make model`), and its cases are in doc/test_plan.rst.
2. A snoop-filter parked entry can wait without bound while new requests keep every way of its set live (found by reasoning over the model rule of second-review case 4, row M3 of doc/design_review.rst). The snoop-filter RTL must bound it.
3. The isolation and regulation targets (light hosts' 99th-percentile latency within 1.5 times unloaded, regulated rate within 3% per 10,000-cycle window) and the load-level values at the ports are not measured at the top level on this branch, because no top-level QoS test is on it yet. The regulator's rate is checked over sliding 10,000-cycle windows in the QoS testbench (`dv/unit/qos`, `make test`) at 5%, 20%, 50% and 90%, against a model of the port's credit loop rather than the full device (worst window error 0.18% at 5%), and the REQ credits of four regulated hosts are counted in the host-side testbench. The throughput, latency and reads-in-flight figures above were measured again with the reset quotas (48 tracker entries and 48 read-buffer slots per host at each home) and are unchanged.
5. Timing at 360 MHz is not measured. There is no `make synth` or `make pnr` yet. A Yosys and OpenSTA estimate of the tracker alone showed about 1.7 ns of logic ahead of a net with a fanout near 1,370, and Yosys counts up to 46 gate levels through the media side, so these paths are likely to fail the 2.78 ns cycle. `lpc_rr_arb` finds its winner with a subtraction, which is slow at 64 requesters.
1. The snoop filter and BI engine have no unit testbench of their own and no top-level test yet. They are exercised by the home testbench (configuration `sf`: shared traffic with RD NC, S and E, clean BI answers with delays up to 200 cycles, full sets with evictions, dirty and poisoned answers, a partial write over dirty data) and by their bound checkers. Writebacks (WR meta WB), sanitize zero writes through the filter and crossing writebacks have not run on the RTL.
2. The wait of a parked snoop-filter entry is bounded by the rule of the microarchitecture document (section Ways, victims and the bounded wait) and checked in both models, but no RTL test measures it yet.
3. The QoS regulators and per-host tracker quotas are not built, so the isolation targets (light hosts' 99th-percentile latency within 1.5 times unloaded, regulated rate within 3% per 10,000-cycle window) are not measured. The load level reflects only home occupancy.
4. The patrol scrub and the corrected-error thresholds are not built. Corrected errors are only counted per port.
5. `make synth` of the full default build has not finished yet. On a machine shared with other builds (load near 32 on 8 cores) Yosys was still in its coarse passes after 35 minutes, and one home slice alone took 49 minutes to synthesize, so the full build (about 1.5 million cells) needs some hours there. Its worst slack and cell count are not measured. One home slice meets 360 MHz before placement (`make synth SYNTH_TOP=lpc_home`, +514 ps worst, on a combinational DRS ready-to-payload path of `lpc_home_rsp`, and +1,404 ps register to register), and no path of it fails. The host side and the top-level port paths are not timed. Timing before placement has no wire load, and ABC buffers the tracker net with a fanout near 1,370 that an earlier Yosys and OpenSTA estimate flagged, so that net and the long media-side paths must be checked again after placement. The snoop filter is not in the home pipeline yet, so its paths are not timed. Yosys's SAT-based `share` pass ran past 25 minutes on the default build without finishing and is skipped (`-noshare` in syn/config.mk).
6. Coverage and formal targets do not exist yet.
7. A host that withholds its DRS credits fills at most its read-buffer quota of a home's slots, and a write of another host forwarded to its reads is charged to its tracker quota, so it cannot pin entries charged to the writer; known issue 17 shows a case that still stops another host. The media testbench holds one host's DRS room low for a whole 6,000-cycle phase, forwards included, while the other hosts' reads keep completing. The charge rule is checked in the QoS testbench, and in the media testbench only through the testbench's own stand-in for the home arbiter; no top-level test on this branch runs the case.
9. `.ci/run` took 16 minutes on a clean clone on an 8-core machine (lint 32 s, test 686 s, elab 75 s, mutants 163 s), more than the ten-minute aim. Most of it is the five top-level builds and the top-level simulations.
10. The top-level tests run on builds with `EXTENT_SHIFT=14` and `MEDIA_EXTENTS=16`, because every extent is zeroed after reset. The default-parameter build (256 MB extents) is linted and elaborated but not simulated.
11. The host model's back-invalidate responder has never run, because the design sends no BIREQ. The testbench itself is not linted with `-Wall`.
14. The poisoned dirty BIRSP path (`wuser` on the media write, poison on every read served from that data, an `ERR_BI_POISON` record) is specified in doc/interface.rst, section Poison, but needs the snoop filter and is not built.
15. The register read path from `apb_paddr` to `apb_prdata` is combinational in the access cycle, through the read multiplexer of the decoder window (768 words in the default build). Its timing at 360 MHz is not measured.
16. No top-level test yet drives R and B errors in the same cycles until the media-side record queue overflows. The queue's loss counting is tested in the `ras` unit testbench against the specification's queue rule and checked by the `lpc_media_record_chk` assertions in every run that includes a home.
12. A reset in the middle of an APB transfer is not tested.
13. `lpc_regs.sv` holds about 700 lines and is not split.
14. The macro models in rtl/common/macros return the old word when a read hits the address written in the same cycle, and hold their read data while no read is enabled. The RAM wrappers and the RAM-backed `lpc_fifo` rely on the hold, and the wrappers' users may rely on the old word, as the flop arrays give both. The ASAP7 fakeram liberty files state neither behaviour, so both must be confirmed for the macros that are taped out.
7. A host that withholds its DRS credits for a long time can fill every read-buffer slot of a home with its data, and every host's reads at that home then stop (seen in the media testbench, configuration `id2`, seed 5, when host 3's DRS room was held low for over 1,500 cycles). A per-host read-buffer quota is not built. The media testbench now blocks a host only for a bounded time, so no test in the suite shows this case yet.
8. The media side queues up to four error records. Sustained R and B errors in the same cycles can overflow it. An assertion catches it, but the loss is not counted in `ERR_DROPS`.
9. CI time is not measured on the present flow. Before it, `.ci/run` took 16 minutes on a clean clone on an 8-core machine, with `make lint`, `make test`, `make elab` and `make mutants` one after another (lint 32 s, test 686 s, elab 75 s, mutants 163 s). `make ci` now runs lint and elab beside one job pool of tests and mutants and adds four top-level builds (`range_min` replaces `h1m1`, and `range_max`, `home2048` and `stock` are new), so it needs more CPU than before and relies on the overlap to stay near ten minutes. One timed `make ci` with `JOBS=6` ran on a machine whose load average stood at 33 to 40 from other builds. It was stopped after 40 minutes with the first four top-level builds 12% to 73% compiled, so it gives no figure to compare with the aim. In that run `make lint` (41 steps, 2 at a time) took 1,285 s, and `make elab` took 782 s for the default build, 760 s for the minimal build and 108 s for `range_min`, while `range_max` and `home2048` were still elaborating after 40 minutes. Run alone, the `range_max` elaboration took 416 s of CPU and 4.5 GB, so it alone needs about seven minutes of the ten. `make ci` must be timed again on an idle 8-core machine, and the top-level builds and the `range_max` elaboration are the parts to cut next if it misses ten minutes.
10. Traffic to allocated extents runs only on builds with `EXTENT_SHIFT=14` and `MEDIA_EXTENTS=16`, because every extent is zeroed after reset. The default-parameter build (`stock`, 256 MB extents) runs only `default_build`, which covers what can be seen before the first extent is FREE.
11. The host model's back-invalidate responder has never run, because the design sends no BIREQ. The testbench is linted with `-Wall` (`make lint`). The top-level testbench and the common, media and address-decode unit testbenches are clean. Four unit testbenches still have findings, so their lint steps fail: tb_config (168 width warnings in its test arithmetic, 3 unused parameters and 3 unused signals), tb_host_side (6 undriven decoder-shadow arrays, 6 width and 5 unused-bit findings), tb_home (21 unused signals, most of them design outputs that the testbench does not check, and 6 width findings) and tb_tracker (8 unused signals). Their files were being changed on other branches, so they were left for their owners.
12. A reset in the middle of an APB transfer is not tested.
13. `lpc_regs.sv` holds about 700 lines and is not split.
14. `make lint` fails on the RTL. Every build reports four unused QoS and RAS hook-up signals (`FEATURE_QOS_REG` and `regs_host_reg` in `lpc_host_side`, `regs_home_level` in `lpc_home`, `home_ras_drop` in `lpc_config`), which wait for the regulators and the record-loss counting. The one-media-port range builds (`range_min`, `home2048`) add three slang findings: `lpc_rr_arb` shifts a one-bit grant left by one when it has a single requester, and `lpc_capacity` shifts a zero-width port number by `LocalExtW` in its table address. `range_max` adds a Verilator `UNSIGNED` finding at `lpc_capacity.sv` line 196 that is a real fault: `MediaW'(NUM_MEDIA)` is 0 when `NUM_MEDIA` is 16, so `check_issue` is never true and the shared-extent check of an uncommit reads no table entry. By reading (not run), a 16-port build would then uncommit a decoder over a shared extent that is not FREE instead of returning `DEC_ST_SHARED_BUSY`.
15. The snoop-filter sizes of the range builds (4K and 128K entries) elaborate, but `FEATURE_SF` selects no logic yet, so they are not exercised. No elaboration check yet covers the snoop-filter entries per home (for example 4K entries over 3 media ports do not give a power-of-two set count).
16. The top-level runs on `range_max` (`random` seed 91, `cfg_decoder` seed 93) and `home2048` (`random` seed 92) have not run yet: their builds did not finish within the time given to this work on a loaded machine. `range_min` and `stock` have passed all their tests (`default_build`, and `cfg_regs`, `cfg_decoder`, `random`, `private_write` and `forwarding` at their seeds in dv/tests/tests.list).
17. `make lint` fails on three Verilator warnings for QoS settings that are not used yet (`regs_host_reg` and `FEATURE_QOS_REG` in `lpc_host_side.sv`, `regs_home_level` in `lpc_home.sv`). They come with the QoS ports of the shared definitions and go away when the regulators and load levels are connected.
17. `qos_drs_forward` fails. Host 0 returns no DRS credit and reads shared lines right behind host 1's full writes, so the reads are forwarded from host 1's write-buffer entries and pin them (known issue 7). Once host 0 holds 96 such reads, host 1's own reads at the same home stop: none completed in four 1,000-cycle intervals, while the specification requires that a host holding back its DRS credits never stops another host's reads. With 64 held, host 1 slowed to about 75 reads per 1,000 cycles. Everything drains once host 0 returns its credits.
18. The isolation figure is measured on the default test build only. `qos_isolation`, `qos_level`, `qos_drs_hold` and `apb_irq` are registered for the minimal build but have not run on it yet, and `apb_reset` and `ras_ce` have run on the default build only. They are listed in dv/tests/known_failures.list until they have.
11. The host model's back-invalidate responder runs only where an existing test reads a shared line and another host then writes it; no test checks its answers yet. The testbench itself is not linted with `-Wall`.
12. A reset in the middle of an APB transfer is not tested.
13. `lpc_regs.sv` holds about 700 lines and is not split.
14. `make model` ran past its 300 s limit for the message model (and with `-j3` for both models) when the shared machine was under a load of about 30. The figures in the measured results come from runs at a load of about 10. The plan-rule run of the earlier victim rule needs about 530 s and is run by hand.
15. `lpc_tracker.sv` holds about 940 lines with the snoop-filter states and is not split.
16. The snoop filter's wait queues, several sets per home and several eviction entries are checked only by the bound checkers and the home testbench, not by the models.
17. The top-level test `same_line_hosts` fails on the default build (listed in dv/tests/known_failures.list, also for `h8m3`): the reference model has no shared-line tracking yet and logs each BIREQ that the snoop filter now sends for the shared lines of the test as an error (1,813 of them in seed 4). The test's data and response checks pass. The reference model needs the shared-line rules of the interface specification.
17. The snoop-filter unit testbench (`unit/sf/*`) fails on one check. A second BIRSP that enters P0 just before its slot is launched again is taken at P3 as the answer of the new phase and applied to the set of the old line, where the interface says it is dropped. It needs a host that breaks the host rules, and the BI engine's bound checker then stops the run in some configurations. Every other check of that testbench passes.
16. The top-level runs on `range_max` (`random` seed 91, `cfg_decoder` seed 93) and `home2048` (`random` seed 92) have not run yet, because their builds did not finish within the time given to this work on a loaded machine. Every `range_min` test in dv/tests/tests.list has passed. `default_build` on `stock` passed in an earlier form that drained the error records only at the end, so most records overflowed the FIFO and counted as drops. The present form drains them after each host's requests. It passes Verilator lint but has not run yet.
17. A partial writeback (WRP with meta WB) that a BI of its line answered first is still written to media, so a later write of another host to the line is lost. `sf_crossing_writeback` (default build, seed 105, rounds 3 and 7) and `sf_random` on the default build (seed 113) fail on it and are listed in dv/tests/known_failures.list. Full writebacks (WR with meta WB) are handled as the specification says. The Back-invalidate section of the interface specification names only WR with meta WB, while the payload table defines meta WB for WRP as well.
18. `sf_random` on the 8-host build (h8m3) and the `sf128k` run have not been run on this branch, because their builds did not fit in the time. The 128K build passes Verilator and slang lint (the same four unused-signal warnings as the default build) and Yosys elaboration with no latch and no reported problem, run by hand, since `make lint` and `make elab` cover only the default and minimal builds.
19. The reference model does not see stores in a host cache. It takes a host's modified data into the serial order only at its dirty BIRSP, so a read answered while another host holds the line exclusive is flagged only when that host's exclusive grant came before the read was sent.
20. The eviction tests assume the set index of the microarchitecture document (the low bits of the port-local line number). They run on the `sf4k` build only, because in the default test build a port has fewer lines than its snoop filter has ways.
17. The top-level test `qos_drs_forward`, which is not yet in this tree, fails on this RTL: while host 0 reads lines that host 1 writes and returns no DRS credit, host 1's private reads on the same media port stop after about 1,000 cycles with 44 in flight. Charging forwarded writes to the reading host's tracker quota did not remove it, and the remaining cause is not found yet.
