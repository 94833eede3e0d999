# Lena-PMC

Lena-PMC is a pooled-memory controller for a CXL-class type-3 memory expander.
It shares the DRAM behind up to 16 AXI4 media ports among up to eight hosts.
Each host port carries decoded memory transactions with credit return. Every
request is decoded per host with interleave, checked against a table of
dynamically allocated 256 MB extents, ordered by the home slice of its media
port and served from media. Lines of extents that several hosts share are kept
coherent by a snoop filter and a back-invalidate engine in every home.
Configuration is over APB with a command mailbox and an interrupt. The RTL is
hand-written SystemVerilog on one clock, aimed at 360 MHz on ASAP7. This is
release 1.0, as the `VERSION` register reports (0x0001_0000, major 1, minor 0).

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

## Features

| Feature | Description |
| --- | --- |
| Host ports | REQ ingress on 16 credits. A 4,096-tag outstanding table per host drops a duplicate tag. NDR and DRS egress on host credits, with round robin among the homes and local responses. BIREQ egress and BIRSP ingress on credits. Each BIRSP is checked against the BIREQs sent to that host, and an unasked one is dropped at the port with its record. |
| Address decode | Two-stage forward decode for 1, 2, 3, 4, 6, 8, 12 and 16 ways at 256 B to 16 KB, with modulo 3 and no divider. Decoder commit with every check, including repeated targets and per-port DPA overlap, and lock. Decode-miss answers, and reverse decode for BIREQ. |
| Crossbars | Per-(host, home) request FIFOs of depth `XBAR_DEPTH` and per-(home, host) response FIFOs, so no host waits behind another. |
| Home slice | Pipeline P0 to P4 with the source priorities and a background rule counted in picks (a background op passed over by 32 picks of other sources takes the next one). Firewall bank. Tracker with the hazard CAM, per-line chains, release points, write-to-read forwarding and release drains. Media dispatch with weighted round robin, a shared AXI ID pool with order tables and 64 reads in flight. Write and read buffers, and per-host response lists. |
| Snoop filter | A 16-way inclusive snoop filter per home on a 1R1W RAM, with its reset walk. The set is read at P1 with the set-conflict stall, decided at P3 and written at P4. Sanitize zero writes pass through the filter. Without `FEATURE_SF`, ADD_EXTENT refuses an extent shared by more than one host. |
| Back-invalidate | A BI engine per home with 8 request slots and 4 eviction slots, and BIREQ through reverse decode. A BIRSP is taken only by a slot that waits on its host for the line it looked up on entry. Dirty and poisoned data are used for reads and merged under writes. A stray BIRSP is dropped with an `ERR_BI_UNEXPECTED` record, and a poisoned dirty one is logged as `ERR_BI_POISON`. Eviction entries come from a reserve and are linked as the tail of the victim line. The way is handed to the waiting op, so the wait is bounded. Full and partial writebacks get an owner check. |
| Dynamic capacity | Master extent table with its reset walk. ADD, RELEASE and GET through the mailbox, with the release drain. Released extents, and every extent after reset, are zeroed, with one zeroing lane per home. |
| QoS | A token-bucket REQ regulator per host (rate in 1/65536 line per cycle, burst in lines) acts on REQ credits alone, and `FEATURE_QOS_REG=0` removes it. Every home has per-host tracker and read-buffer quotas above per-host reserves and a shared pool, so a host that holds back its credits never takes another host's reserve. One tracker entry in every home is kept for zero writes. AR and AW are picked by weighted round robin per media port. NDR and DRS carry a load level from home occupancy and the regulator. |
| Patrol scrub | `lpc_scrub` reads every line of every media port at a programmed interval, as background reads through the homes. The scrub reads share each home's background channel with the zero writes. Poison is logged as scrub records. Progress, pass count and a wrap interrupt are reported. `FEATURE_SCRUB=0` removes the scrub. |
| Registers and RAS | APB4 completer with one wait state, registered read data and PSLVERR, and PREADY low in reset. A register bus reaches the decoder, QoS, RAS and snoop-filter windows. Identity and build registers, six interrupt sources and the mailbox. An error-record FIFO with one register per producer, and every lost record counted in ERR_DROPS, the media-side record queues included. Per-port corrected-error counters with programmable thresholds. The C header sw/include/lpc_regs.h. |
| RAM macros | Arrays above 4,096 bits are tiled onto ASAP7 fakeram and fakeregfile macros. The wrapper holds the read word and bypasses a same-address write. The simulation models in rtl/common/macros return a new random word wherever the platform leaves the output undefined, and `unit/ram` checks them at 25 shapes. |

## Documents

| Document | File | Contents |
| --- | --- | --- |
| Interface specification | doc/interface.rst | ports, decode, extents, coherence, QoS, RAS, reset, ordering and registers |
| Microarchitecture | doc/microarchitecture.rst | units, the home pipeline, the snoop filter and the RAM macros |
| Design review | doc/design_review.rst | the review findings and the tests that cover them |
| Protocol models | doc/protocol_models.rst | the Murphi models of the back-invalidate protocol and the home pipeline |
| Test plan | doc/test_plan.rst | the tests and what each one checks |
| Verification | doc/verification.rst | running the tests, coverage, proofs, mutants, lint and CI |
| Implementation | doc/implementation.rst | running synthesis, layout and the gate-level checks |
| Register header | sw/include/lpc_regs.h | the register map for software |

## Make targets

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build and testbench, with the size, format and layout-unit checks |
| `make test` | every unit testbench and top-level test of the CI builds, ending with `N passed, N failed` |
| `make elab` | Yosys elaboration of every shipped build, failing on a latch, a loop, or an undriven or multiply driven net |
| `make coverage` | line, branch and cover-point totals of the `make test` runs, failing below 90% or on a point at zero |
| `make formal` | the SymbiYosys proofs, failing on a proof that fails or is undecided |
| `make mutants` | each RTL fault of dv/mutants/mutants.tsv for the units in dv/mutants/ci_units, against its test |
| `make ci` | the six targets above, with the status, wall and CPU seconds of each |
| `.ci/run` | the CI entry point, which checks the machine's tools and runs `make ci` |
| `make test-release` | the tests of the range builds in dv/tests/release_builds, outside CI, before every release |
| `make model` | the Murphi models in rumur, outside CI |
| `make synth` | synthesis and timing on ASAP7 of the full default build (`SYNTH_BUILD=reduced`, `SYNTH_TOP=name`), outside CI |
| `make pnr` | layout of the reduced build unit by unit (`UNIT=name`), outside CI |
| `make gls` | the gate-level checks on netlists of the reduced sizes, outside CI |

## Measured results

Each figure was measured by the make target and test in its last column, on
the default test build unless the row names another, and on the RTL of the
commit in its commit column. The `make test` figures come from the logs of
a `.ci/run` on a clean clone of commit 2638792, whose RTL is the release RTL
of commit 303dba9. Where the
commit was not recorded, the figure comes from an earlier run. Synthesis figures are from the OpenROAD flow
on ASAP7 at the slow corner, before placement and without wire load.
syn/timing.tcl leaves out the paths from the reset synchronizer, because the
reset is one net until placement builds its tree. The paths from the reset
synchronizer are timed after the reset tree is built, in each unit's layout,
where the reset port has the budget of syn/constraints.sdc (from commit
6f812e2 on, known issue 1).

| Figure | Requirement | Measured | Commit | Make target, test |
| --- | --- | --- | --- | --- |
| Read throughput, 4 hosts, random private reads, 8 ways at 256 B, 40-cycle media, 20,000 cycles | at least 3.6 lines per cycle | 3.95 | 2638792 | `make test`, `perf_read` |
| The same with a 2:1 read-to-write mix | at least 3.2 lines per cycle | 3.96 | 2638792 | `make test`, `perf_mix` |
| Host REQ to media AR, uncontended private read | at most 8 cycles | 8 | 2638792 | `make test`, `latency` |
| Media R to host DRS, uncontended | at most 5 cycles | 4 | 2638792 | `make test`, `latency` |
| Added latency of a conflict-free shared read, REQ to AR | at most 2 cycles | 1 (9 against 8) | 2638792 | `make test`, `latency` |
| Reads outstanding on one media port, media holding every R, distinct lines | 64 | 64, for one host whose quota and reserve allow every slot and for four hosts at the reset settings with and without writes queued, on five seeds | 2638792 | `make test`, `reads_in_flight_orders`, and `unit/home` in five arrival orders |
| p99 read latency of three hosts at 20% of port rate beside one host flooding at full rate with no regulator limit, all on one media port, against the flooding host idle | at most 1.5 times | default build 0.82, 1.01 and 1.16 (p99 75/92, 78/77 and 72/62 cycles), minimal build 1.06, 0.89 and 0.91 (p99 82/77, 70/79 and 70/77 cycles), on one stimulus each | 2638792 | `make test`, `qos_isolation` |
| The same over 40 random stimuli per build, light hosts never offering a line they are still reading, and a directed burst of 12 reads within 40 cycles beside the flood | at most 1.5 times | default build worst 1.11 (p99 63 beside the flood against 57 alone, seed 101, stimulus 4), minimal build worst 1.09 (p99 60 beside the flood against 55 alone, seed 111, stimulus 34), burst 1.00 and 1.00 | 2638792 | `make test`, `qos_isolation_sweep` and `qos_isolation_burst` |
| Rate of the one host whose credits flow while every other host holds back its NDR and DRS credits with a full backlog on every home, against its rate alone | every request completes within a bounded wait | default build 0.143 against 0.143 requests per cycle (1.00), longest wait 58 cycles within the 137-cycle limit, minimal build 0.143 against 0.144 (1.00), every tag of every host completed once after the credits returned | 2638792 | `make test`, `qos_hold_credits` |
| Private requests of two hosts beside two hosts that hold back their NDR, DRS and BIREQ credits on lines shared with one of them, against their rate alone | every private request within 117 cycles | default build 1.00 and 0.99, longest wait 59 cycles, minimal build 1.00 and 1.01, longest wait 60 cycles | 2638792 | `make test`, `qos_shared_hold` |
| Scrub reads, zero writes and host reads that pass one host read at a media port ready one cycle in 51, background ops always queued | at most 70 scrub reads (microarchitecture document, section Arbiters and background ops) | at most 1, 2 and 1, 24 of 24 host reads granted, longest wait 141 cycles | 2638792 | `make test`, `media_bg_bound` |
| p99 read latency of three hosts reading and writing at 20% of port rate on one media port, beside a host sending an unexpected BIRSP to that home every cycle, against their values without it | at most 1.5 times | default build 1.33, 1.43 and 0.77 (seed 120) and 0.95, 1.37 and 1.07 (seed 121) at 1.00 BIRSP per cycle, every dropped BIRSP recorded or counted in ERR_DROPS, minimal build 1.03, 1.22 and 1.27 (seed 120) and 0.91, 0.84 and 1.16 (seed 121) | 2638792 | `make test`, `birsp_flood` |
| Release of an extent of the one host whose credits flow while the others hold back their NDR and DRS credits behind a full backlog on every home, and scrub progress after it | FREE within 33,512 cycles and 32 lines scrubbed within 8,192 (the test's bounds from the specification) | default build FREE after 13,981 and 13,966 cycles (seeds 122 and 123), scrub progress 32 and 32 lines after 1,581 and 1,583 cycles, the minimal build (no dynamic capacity) checks the held credits only | 2638792 | `make test`, `qos_bg_reserve` |
| Scrub progress while every host holds back its NDR and DRS credits and every read-buffer slot of every home | 32 lines within 8,192 cycles | default build line 32 after 79 cycles (seed 120) and line 33 after 80 cycles (seed 121), every request completed once after the credits returned, the minimal build checks the held credits only | 2638792 | `make test`, `qos_scrub_rbuf_full` |
| Release build `range_max` (8 hosts, 16 media ports, 2,048 tracker entries, 128K snoop filter, 8 decoders) | passes | `random` seed 91 (`+OPS=300`) and `cfg_decoder` seed 93 passed in 68 s and 76 s, 537 CPU s and 1.4 GB to compile | f97be85 | `make test-release`, `random` and `cfg_decoder` |
| Release build `home2048` (4 hosts on one media port, 2,048 tracker entries in one home) | passes | `random` seed 92 (`+OPS=300`) passed in 34 s, 1,706 CPU s and 5.6 GB to compile | f97be85 | `make test-release`, `random` |
| Full default build `stock` (every parameter at its default, 256 MB extents) | passes | `default_build` seed 94 passed in 14 s, 341 CPU s and 1.1 GB to compile | f97be85 | `make test-release`, `default_build` |
| Release build `sf128k` (128K-entry snoop filter) | passes | `sf_random` seed 141 (`+OPS=150`) passed in 21 s, 303 CPU s and 1.2 GB to compile | f97be85 | `make test-release`, `sf_random` |
| Elaboration of `range_max`, `home2048` and `sf128k`, each alone on two cores | no latch, loop, undriven or multiply driven net | clean, 313 s and 9.2 GB, 291 s and 5.4 GB, 68 s and 2.7 GB | f97be85 | `make elab` (scripts/elab.sh) |
| Requests of a regulated host that always has one to send, every sliding 10,000-cycle window of a 22,000-cycle record, at 5%, 20%, 50% and 90% of a line per cycle | within 3% of the programmed rate | worst 0.19%, 0.00%, 0.00% and 0.01% | 2638792 | `make test`, `qos_regulation` |
| The same at low rates, 0x00DB, 0x0100, 0x0290 and 0x0800 (1/65536 line per cycle) with bursts of 255, 0, 8 and 32, windows after the starting bucket | within 3% of the programmed rate | worst 1.75%, 2.40%, 0.90% and 0.16% (seeds 137 and 138) | 2638792 | `make test`, `qos_regulation_low` |
| Wait of an RD S for a way of a full snoop-filter set on `h8m3`, hosts answering BIREQs after D cycles | within the bound of the interface specification (section Back-invalidate) | 326, 494 and 793 cycles at D = 60, 150 and 300 against 499, 769 and 1,219, and 540 against 1,850 with 5 evictions ahead | 2638792 | `make test`, `sf_way_wait` |
| Cycles from an error's port event to `ERR_LEVEL` counting its record, idle device, seven kinds of event | at most 16 | 5 to 14, read every 4 cycles | 2638792 | `make test`, `ras_record_bound` |
| Message model of the back-invalidate protocol | within 5 minutes | 2,561,356 states, 148 s, no error | not recorded | `make model` |
| Pipeline model of the home | within 5 minutes | 4,410,565 states, 184 s, no error | not recorded | `make model` |
| Worst setup slack at 360 MHz, full default build, paths from the reset synchronizer left out, with the size, wall time and peak memory of the run | at least 0 ps | +396.3 ps (`g_home[0]` `u_pipe_sf.u_pipe` `pipe_sf_line_p1[2]` to `u_tracker` `g_bank[3]` `bank_trk_state[56]`), total negative slack 0.0 ps, 2,735,163 cells, 398,060 flops, 449 macros, 477,430 um2, 1,496 s for synthesis and timing together (Yosys 831 s), 10.5 GB at most in the steps that log their peak (the timing step logs none), on 8 cores beside test builds and the synthesis of the test netlist, one net above 1,000 pins (the reset, 157,389 pins) (implementation document, section Full default build) | 303dba9 | `make synth` (syn/timing.tcl) |
| Worst setup slack at 360 MHz, reduced build (2 hosts, 2 media ports, 128 tracker entries, 4K snoop filter), paths from the reset synchronizer left out | at least 0 ps | +814.5 ps (`media_wready` to the read enable of a write-buffer macro), +862.6 ps register to register (`pipe_sf_line_p1` of the home pipe to `bank_trk_state` of a tracker bank), 684,855 cells, 80 macros, 2,068 s beside `.ci/run`, layouts and gate-level runs | 303dba9 | `make synth SYNTH_BUILD=reduced` |
| Worst setup slack at 360 MHz, `lpc_config` alone with the registered APB read path, ports at 30% of the cycle | at least 0 ps | +1,109 ps, +1,644 ps register to register (`apb_addr_q` to `apb_prdata`), 185,561 cells, 1 macro, stale | not recorded, before 359682c | `make synth SYNTH_TOP=lpc_config` |
| Worst setup slack at 360 MHz, `lpc_tracker` alone at the reduced sizes (69 entries per home), ports at 30% of the cycle | at least 0 ps | +363.3 ps (`pipe_trk_sf_entry_p4` to `trk_pipe_start_p2`), +1,508.0 ps register to register, 71,191 cells, stale | not recorded, before 359682c | `make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_tracker` |
| Worst setup slack at 360 MHz of the RAM units alone at the reduced sizes, ports at 30% of the cycle | at least 0 ps | `lpc_data_buf` +241.8 ps and 9,571 cells, `lpc_snoop_filter` +591.2 ps and 7,692 cells, both reading the macro word without the hold, `lpc_capacity` +782.6 ps and 1,613 cells with it (implementation document, section RAM wrappers), stale | not recorded, before 359682c | `make synth SYNTH_BUILD=reduced SYNTH_TOP=name` |
| Top-level test on the netlist of the reduced sizes with 16 KB extents, `private_write` seed 2 against the reference model | passes | passed, 1,593 reads and 3,557 writes checked against the reference model in 17,963 cycles, 21 s to run and 2,995 s with the unit libraries and the build. The mixed runs of every unit were not repeated on this netlist, and passed on the netlists of commit 359682c (implementation document, section Gate-level runs) | 303dba9 | `make gls`, `test` |
| Reset check from X in Icarus, netlists of the reduced build and of its sizes with 16 KB extents | every control output known | passed on both, every control output known for 3,016 cycles, 1,479 s to run and 95 s to compile (3.0 GB and 7.6 GB) for the reduced build and 2,285 s and 216 s (2.6 GB and 6.6 GB) for the test netlist | 303dba9 | `make gls`, `reset` and `test_reset` |
| SymbiYosys proofs of the test plan, section Formal proofs, in `.ci/run` on a clean clone | every proof passes, within about 5 minutes of wall clock and 15 CPU minutes | 12 of 12 (9 unbounded, 3 bounded at depth 10), 61 s wall and 176 s CPU on eight cores shared with layouts, synthesis and gate-level runs | 2638792 | `make formal` |
| Mutants of the units in dv/mutants/ci_units | every row killed, at most two waived | 47 of 48 killed, 1 waived as equivalent (M33), 0 survived | 2638792 | `make mutants` in `.ci/run` |
| Wall clock of `.ci/run`, clean clone, 8 cores | at most 30 minutes | 1,722 s (29 minutes), every target passed, 223 tests passed and 1 known failure, on eight cores shared with layouts, synthesis and gate-level runs (verification document, section CI time) | 2638792 | `.ci/run` |
| Wall clock of `.ci/run`, clean clone, 2 cores (`taskset -c 0,1`) | at most 100 minutes | 4,829 s (80 minutes) on commit 259a387, not measured on commit 2638792 | 259a387 | `.ci/run` |
| CPU time of every job of `.ci/run` together | at most 150 minutes | 161 minutes (9,686 s) on eight cores shared with layouts, synthesis and gate-level runs (commit 2638792) and 182 minutes on two cores (commit 259a387), missed (known issue 8) | 2638792, 259a387 | `.ci/run` |
| Line coverage of rtl/, every CI test run of every CI build (224 runs) | at least 90% | 99.0% (3,425 of 3,461 lines), no exclusion, from the 223 runs that passed, because the known failure of `reads_in_flight` seed 17 leaves no coverage file | 2638792 | `make coverage` in `.ci/run` |
| Branch coverage of rtl/, the same runs | at least 90% | 99.4% (1,143 of 1,150 branches), no exclusion | 2638792 | `make coverage` in `.ci/run` |
| Cover points of dv/coverage/cover_points.list, the same runs | every point hit | 156 of 156 | 2638792 | `make coverage` in `.ci/run` |

## Layout of the reduced build

Each row is one `make pnr UNIT=name` at the unit's parameters inside the
reduced build, on the RTL of the commit in its commit column, with setup slack
at the slow corner and hold slack at the fast corner. The cells of synthesis
are those of one instance in `make synth SYNTH_BUILD=reduced` of commit
303dba9, the release RTL. Rows of commits c199e45, f97be85 and 303dba9 that
are not marked stale are laid out on the release RTL, with the reset port
timed, because the RTL of those units did not change after their commit. A
row marked stale must be laid out again, because the RTL or the reset
constraint changed after it (implementation document, section Layout
results).

| Unit | Instances | Cells, synthesis | Cells, layout | Macros | Core area (um2) | Setup slack WC (ps) | Hold slack BC (ps) | Routed nets | DRC | Commit | Result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| `lpc_reset_sync` | 1 | 5 | 14 | 0 | 97 | +1,743.7 | +13.7 | 16 | 0 | c199e45 | clean |
| `lpc_home_level` | 2 | 385 | 721 | 0 | 185 | +1,504.3 | +8.5 | 771 | 0 | c199e45 | clean |
| `lpc_tracker_count` | 2 | 443 | 605 | 0 | 162 | +1,484.3 | +14.6 | 673 | 0 | c199e45 | clean |
| `lpc_qos_regulator` | 2 | 552 | 655 | 0 | 191 | +1,209.8 | +11.0 | 683 | 0 | c199e45 | clean |
| `lpc_home_rbuf_quota` | 2 | 1,047 | 1,291 | 0 | 371 | +1,528.3 | +10.8 | 1,328 | 0 | c199e45 | clean |
| `lpc_regs_ras` | 1 | 877 | 1,145 | 0 | 266 | +568.6 | +7.4 | 1,241 | 0 | c199e45 | clean |
| `lpc_mailbox` | 1 | 947 | 1,112 | 0 | 276 | +1,151.5 | +8.3 | 1,210 | 0 | c199e45 | clean |
| `lpc_regs_qos` | 1 | 2,323 | 2,740 | 0 | 761 | +479.9 | +9.7 | 2,781 | 0 | 303dba9 | clean |
| `lpc_scrub` | 1 | 1,050 | 1,403 | 0 | 349 | +659.6 | +8.5 | 1,490 | 0 | c199e45 | clean |
| `lpc_media_records` | 2 | 1,284 | 1,392 | 0 | 516 | +1,396.9 | +15.7 | 1,482 | 0 | c199e45 | clean |
| `lpc_capacity` | 1 | 1,566 | 2,227 | 2 | 2,312 | +732.5 | +8.3 | 2,461 | 0 | 303dba9 | clean |
| `lpc_regs` | 1 | 2,003 | 2,816 | 0 | 748 | +685.8 | +7.3 | 3,170 | 0 | c199e45 | clean |
| `lpc_home_quota` | 2 | 4,266 | 4,984 | 0 | 1,451 | +1,045.2 | +9.7 | 5,092 | 0 | 303dba9 | clean |
| `lpc_tracker_cam` | 2 | 3,730 | 6,087 | 0 | 6,618 | +112.1 | +21.5 | 8,328 | 0 | c199e45 | clean |
| `lpc_home_arb` | 2 | 4,418 | 7,226 | 0 | 13,007 | +134.2 | +7.5 | 9,706 | 0 | 303dba9 | clean |
| `lpc_firewall` | 2 | 6,115 | 7,502 | 0 | 6,093 | +892.6 | +9.4 | 8,137 | 0 | 303dba9 | clean |
| `lpc_media_queues` | 4 | 3,619 | 3,545 | 0 | 1,276 | +393.2 | +9.8 | 3,536 | 0 | 303dba9 | clean |
| `lpc_home_pipe` | 2 | 6,702 | 8,301 | 0 | 5,318 | +584.9 | +8.2 | 9,020 | 0 | not recorded | clean, stale |
| `lpc_snoop_filter` | 2 | 7,741 | 8,604 | 8 | 8,103 | +569.2 | +12.6 | 9,094 | 0 | not recorded | clean, stale |
| `lpc_tracker_bank` | 8 | 9,452 | 12,344 | 0 | 5,529 | +472.8 | +8.7 | 12,716 | 0 | 303dba9 | clean |
| `lpc_home_rsp` | 2 | 8,099 | 9,935 | 0 | 6,139 | +333.0 | +9.6 | 10,949 | 0 | 12876ad | clean, stale |
| `lpc_data_buf` | 2 | 9,644 | 15,799 | 17 | 22,342 | +141.5 | +4.2 | 17,977 | 0 | 2bf3c7a, placement from cf73643 | clean, macros placed by hand, stale |
| `lpc_tracker_rsp` | 2 | 21,492 | 25,324 | 0 | 30,848 | -33.6 | +16.3 | 29,308 | 0 | 12876ad, second attempt f26abeb | stale, first attempt failed, setup from `san_pending_q` to `home_san_done`. Second attempt with that output registered (f26abeb, 21,725 cells) reached +0.8 ps after global routing, worst path `ready_vec` to `replay_index`, and was stopped in detail routing at 17.4 GB to free memory |
| `lpc_bi_engine` | 2 | 12,826 | 17,569 | 0 | 5,843 | +99.0 | +16.1 | 17,637 | 0 | not recorded | clean, stale |
| `lpc_media_read` | 2 | 12,682 | 13,097 | 0 | 4,466 | +647.0 | +8.3 | 13,554 | 0 | f26abeb | clean, stale |
| `lpc_ras` | 1 | 19,513 | 19,137 | 0 | 6,671 | +1,307.6 | +13.2 | 19,765 | 0 | 12876ad | clean, stale |
| `lpc_rsp_xbar_column` | 2 | 10,589 | 12,402 | 0 | 4,213 | +1,052.5 | +7.5 | 12,890 | 0 | 303dba9 | clean |
| `lpc_regs_dec` | 1 | 23,413 | 25,979 | 0 | 7,992 | +3.0 | +12.3 | 25,878 | 0 | f97be85 | clean, 4,906 s and 9.2 GB |
| `lpc_media_write` | 2 | 10,379 |  |  |  |  |  |  |  |  | not run |
| `lpc_media_side` | 2 | 24,506 |  |  |  |  |  |  |  |  | not run |
| `lpc_req_xbar_row` | 2 | 13,321 | 16,004 | 0 | 15,709 | +941.0 | +14.5 | 17,011 | 0 | 12876ad | clean, stale |
| `lpc_tag_table` | 2 | 27,142 |  |  |  |  |  |  | 4,050 | ebfbe86, d9e5517 | missed after two attempts, best figure 4,050 router violations. At 40% utilization three detail-routing passes left 17,179, 4,576 and 4,050 (74 minutes on two cores, 9.6 GB). At 30% with cell padding and a placement density of 0.45, two passes left 16,060 and 4,309 (11.4 GB), and the run was stopped for the full-build synthesis |
| `lpc_sanitize` | 1 | 26,557 | 26,877 | 0 | 9,406 | +1,156.8 | +12.5 | 26,700 | 0 | 6288201 | clean, stale |
| `lpc_addr_decode` | 2 | 33,122 |  |  |  |  |  |  |  |  | not run |
| `lpc_host_port` | 2 | 24,515 and 27,142 in its tag table |  |  |  |  |  |  |  |  | not run, places its tag table as a macro |
| `lpc_tracker` | 2 | 6,808 of its own, and its sub-units |  |  |  |  |  |  |  |  | not run, places its sub-units as macros |
| `lpc_tracker_events` | 2 | 7,912 |  |  |  |  |  |  |  |  | not run, split from `lpc_tracker` |
| `lpc_media_dispatch` | 2 | 110 of its own, and its sub-units |  |  |  |  |  |  |  |  | not run, places its sub-units as macros |

## Known issues

Each entry is a test that fails, a target that is missed or not measured, a
feature not yet built, or a weakness found by a test, a model or a review.

1. The full default build of commit f97be85 meets 360 MHz before placement
   without the paths from the reset synchronizer. Those paths are timed only
   in the unit layouts, from each unit's reset port, and not across the whole
   block. The full netlist has no equivalence check against the RTL
   (implementation document, section Full default build).
2. The figure of `lpc_config` alone with the registered APB port is stale,
   because it was measured before the RTL changes of commit 359682c. The full
   build of commit c199e45 meets the APB port budgets of syn/constraints.sdc
   (implementation document, section APB port).
3. The snoop filter's wait queues, several sets per home and several eviction
   entries are checked by the bound checkers, two unit testbenches and
   `sf_way_wait`, not by the Murphi models. `sf_way_wait` sees about 2D + 200
   cycles against the specification's bound of 3D + 3L + 196, so it catches
   only a large overrun (verification document, section Limits of the checks).
4. `make model` can run past its time limit on a loaded machine, and its
   figures come from runs at a lower load. The earlier victim rule takes
   longer than the limit and is run by hand (verification document, section
   Protocol models).
5. The reference model does not see stores in a host cache and takes a host's
   modified data into the serial order only at its dirty BIRSP. A read
   answered while another host holds the line exclusive is therefore flagged
   only when that grant came before the read was sent.
6. The eviction tests run on the `h8m3` build only, because in the default
   test build a port has fewer lines than its snoop filter has entries. They
   assume the set index of the microarchitecture document.
7. Traffic to allocated extents runs only on builds with 16 KB extents,
   because every extent is zeroed after reset. The `stock` build (256 MB
   extents) runs only `default_build` (verification document, section
   Top-level builds).
8. The two-core `.ci/run` was last measured on commit 259a387 (4,829 s). The
   elaborations of `range_max`, `home2048` and `sf128k` and the isolation
   sweeps added since then take about 690 and 585 CPU seconds, so the
   two-core run is estimated at about 5,500 s against its limit of 6,000 s.
   It was not measured on commit 2638792, whose run on eight shared cores
   took 1,722 s. CI misses its 150-minute CPU aim, with 161 minutes on eight
   cores (commit 2638792) and 182 minutes on two (commit 259a387), mostly in the C++ of the five top-level builds and
   their tests and in the elaboration of the range builds (verification
   document, section CI time).
   A two-core machine also needs about 16 GB for `range_max` beside the
   compiles.
9. The formal proofs run at small sizes. The host-port proof and the two home
   proofs are bounded at depth 10, which misses a long wait behind other ops
   on a line. A read order table whose node count is not a power of two is
   proved only inside them (verification document, section Formal proofs).
10. `reset_birsp` hits `reset_home_birsp` by placing reset at each of 12
    cycles after a BIRSP. That holds while a BIRSP reaches its home within 11
    cycles (2 today), a path that the specification does not bound
    (verification document, section Coverage).
11. The top-level model sees a BI only when its BIREQ leaves the device, so it
    treats a BIREQ shortly after a stray BIRSP of its id as free and checks
    only the other lines for it. The snoop-filter unit testbench checks that
    race (verification document, section Limits of the checks).
12. `make pnr` has laid out 20 of the 38 units of the reduced build clean on the
    release RTL (commits c199e45, f97be85 and 303dba9). 9 more were laid out
    clean on earlier RTL and are stale, 6 of them because the reset of their
    control fields changed their RTL in commit 303dba9. The layouts of
    `lpc_snoop_filter` and `lpc_media_read` on the release RTL were started
    and stopped unfinished to land the release. `lpc_tracker_rsp`
    missed setup on earlier RTL and is stale, `lpc_tag_table` missed after two
    attempts (best figure 4,050 router violations), and 7 are not laid out
    yet. `lpc_regs_dec` meets setup by 3.0 ps only. Wires between units and the block's clock tree are not
    timed (implementation document, section Layout results).
13. The reset checks pass on the netlists of commit 303dba9, whose RTL resets
    every field that can reach control logic or shows it as zero until it has
    been written (implementation document, section X pessimism in the reset
    check). That rule was applied by reading every unit, and no check finds a
    cone that the reading missed, so a later synthesis could still meet one.
    The mixed gate-level runs were not repeated on these netlists.
14. The reset check samples the outputs with every input idle and the AXI
    ready inputs low, and the gate-level runs have zero delay, so they do not
    check timing. Its failure path was run only against a stand-in
    (implementation document, section Reset check).
15. A host that holds back its BIREQ credits, or never answers a BIREQ, keeps
    the BI slots, eviction entries and snoop-filter ways that wait on it, so
    other hosts' requests to shared lines of that home can wait too. No test
    shows it (interface specification, section Tracker and read-buffer
    shares).
16. A release drain waits for the requests of the released extent that held a
    tracker entry at the release, so a host that holds back its NDR or DRS
    credits with requests to that extent still delays its zeroing. A home keeps
    one list of busy entries for all the releases that are draining, so such a
    host also delays the drain of another host's extent released at that home
    before its own (interface specification, section Extents, firewall and
    sanitize). No test shows the second case.
17. The register header, its field codes included, is compared with the RTL
    only on builds with 16 KB extents, not at its default 256 MB extents, whose zeroing after reset takes
    millions of cycles. Decoder `CONTROL`, `SCRUB_CONTROL` and the write-only
    registers are written only with zero, because a one starts a command
    (verification document, section Tests).
18. In `birsp_flood` the light hosts' p99 ratios reach 1.43 and 1.37 against
    the limit of 1.5 on the default build (seeds 120 and 121, commit
    2638792), on about 500 reads each, so the margin is small.
19. The split of `lpc_tracker` into `lpc_tracker` and `lpc_tracker_events`
    rests on the tests, because Yosys's equivalence check had not finished
    after 15 minutes. The later house-style changes of the RTL were shown
    equivalent with Yosys module by module at default parameters only, and
    not for `lpc_top` as a whole or for the macro forms of the RAM wrappers.
20. The two planted bugs of the `lpc_linked_fifos` checker are also caught
    without it, by the media unit testbench and the dispatch checker, so no
    case shows a fault that only this checker finds (verification document,
    section Planted bugs of the checkers).
21. The data buffers and the snoop filter read their RAMs without the read
    hold, which needs no read and write of one entry in the same cycle. Their
    checkers assert that rule in every simulation, but no proof shows it for
    the write RAM of the data buffer.
22. The reference model compares the data of a poisoned DRS with its line's
    serial order only for the zero data of a denied or refused read, and
    `decode_race` races decoder commands on private extents only (verification
    document, section Limits of the checks).
23. The port monitors can miss one extra `rready` low cycle where many writes
    and reads of one line overlap, and check the error-record bound with one
    record at a time in an idle device. No host model returns a credit in
    cycle 1, and four checks have not been seen to fail on a planted bug
    (verification document, section Port rule monitors).
24. `reads_in_flight` seed 17 fails with 63 reads outstanding on one port
    against 64, because a read behind another read of its line holds a tracker
    entry without an AR. `reads_in_flight_orders` reaches 64 with distinct
    lines (test plan, section Top-level tests of the data path).
25. A second unasked BIRSP waits at the head of its port's BIRSP buffer for as
    long as the same host causes a duplicate-tag record in every cycle, and
    the BIRSPs and credits behind it wait too. Only a host that breaks both
    rules meets it, and it delays only that host (interface specification,
    section Back-invalidate). No test shows it.
26. The isolation figure rests on the sweeps of `qos_isolation_sweep` (40
    stimuli per build in `make test`, and two more seeds of 48 stimuli per
    build run by hand). A light host whose burst holds more than its reset
    quota of 24 reads still waits for its own earlier reads, alone and beside
    a flood alike. A host that the home has taken many requests from gives way
    to hosts with smaller take counts for up to 1,152 cycles (interface
    specification, section Tracker and read-buffer shares). No test measures
    that wait.
27. An `ERR_POP` write, or a read of `ERR_RECORD0`, in the one cycle in which
    `ERR_LEVEL` first counts a record into an empty FIFO sees no record: the
    pop is ignored and the record reads as zero with its valid bit clear. The
    level counts the record while it is still in the FIFO RAM, before it
    reaches the head register. Software that reads `ERR_LEVEL` first cannot
    meet it, because APB transfers are at least three cycles apart (interface
    specification, section Error-record registers). No test shows it.
28. No test showed the fault of `a_rd_record` and `a_wr_record` in the
    side-table checker, which read the table outside their valid cycles,
    because Verilator reads an element past the end of a vector as 0. The
    checks now name their valids, and `reset_idle` runs from random state with
    every input at 0, but it passed before that change too.
29. With the reset quotas of 24, three hosts that hold back their credits can
    take all of a home's pool, which leaves zero writes and scrub reads only
    the background entry. In `qos_bg_reserve` the release reaches FREE after
    13,981 cycles against the test's bound of 33,512, and the scrub reaches
    line 32 after 1,581 cycles against 8,192. In `sf_way_wait` an RD S waits
    326, 494 and 793 cycles for a way at D = 60, 150 and 300 against bounds of
    499, 769 and 1,219. These figures are from `make test` on commit 2638792.
    The pool is the likely cause of the long release, but neither the release
    nor the length of the `sf_way_wait` waits was traced.
