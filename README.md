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
| `default` | defaults, 16 KB extents | the private path, the measurements, the configuration, QoS, RAS and APB tests and the snoop-filter tests |
| `minimal` | all four feature options off | private path, random, configuration, isolation, load-level and interrupt tests |
| `h8m3` | 8 hosts on 3 media ports | random, 3-way interleave, configuration |
| `h2m16` | 2 hosts on 16 media ports | random and reads at 16 KB granularity, configuration |
| `range_min` | 1 host, 1 media port, 64 tracker entries, 4K snoop filter, 1 decoder | random, private writes, forwarding, configuration |
| `range_max` | 8 hosts, 16 media ports, 2,048 tracker entries, 128K snoop filter, 8 decoders | a short random run, decoder commit |
| `home2048` | 4 hosts on 1 media port, so one home holds all 2,048 tracker entries | a short random run |
| `stock` | every parameter at its default, 256 MB extents | `default_build` |
| `sf4k` | a 4K-entry snoop filter, 32 sets per home | the snoop-filter eviction tests and a shared random run |
| `sf128k` | a 128K-entry snoop filter | a short shared random run |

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
| Snoop filter and back-invalidate | per home: 16-way inclusive snoop filter on a 1R1W RAM with its reset walk, set read at P1 with the set-conflict stall, decision at P3 and set write at P4; BI engine with 8 request slots and 4 eviction slots, BIREQ through reverse decode, every BIRSP accepted, dirty and poisoned data used for reads and merged under writes, unexpected BIRSP logged and dropped; eviction entries from a reserve, linked as the tail of the victim line, with the way handed to the waiting op so the wait is bounded; writeback owner check for full and partial writebacks; sanitize zero writes through the filter; without `FEATURE_SF` a shared extent of more than one host is refused by ADD_EXTENT |
| Dynamic capacity | master extent table with the reset walk, ADD, RELEASE and GET through the mailbox, release drain, zeroing of released extents and of every extent after reset, with one zeroing lane per home |
| QoS | token-bucket REQ regulator per host (rate in 1/65536 line per cycle, burst in lines) acting on REQ credits alone, per-host tracker and read-buffer quotas in every home, weighted round robin of AR and AW per media port, load level in NDR and DRS from home occupancy and the regulator; regulators removed by `FEATURE_QOS_REG=0` |
| Patrol scrub | `lpc_scrub` reads every line of every media port at a programmed interval as background reads through the homes, shares each home's background channel with the zero writes, logs poison as scrub records, with progress, pass count and a wrap interrupt; removed by `FEATURE_SCRUB=0` |
| Registers and RAS | APB4 completer with PSLVERR that holds PREADY low in reset, a register bus to the decoder, QoS, RAS and snoop-filter windows, identity and build registers, six interrupt sources, mailbox, error-record FIFO with one register per producer and every lost record counted in ERR_DROPS (the media-side record queues included), per-port corrected-error counters with programmable thresholds, and the C header sw/include/lpc_regs.h |
| RAM macros | arrays above 4,096 bits tiled onto ASAP7 fakeram and fakeregfile macros, with simulation models of the macros in rtl/common/macros |

## Measured results

Figures measured by `make test` on the default test build unless the row says otherwise, by `make model`, and by `make synth`. The synthesis figures are from the OpenROAD flow on ASAP7 at the slow corner before placement, without wire load.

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
| Worst setup slack at 360 MHz, full default build | at least 0 ps | not measured (known issues) | `make synth` |
| Worst setup slack at 360 MHz, one home slice with default parameters, before the snoop filter joined the home pipeline | at least 0 ps | +514 ps, and +1,404 ps register to register | `make synth SYNTH_TOP=lpc_home` |
| Cells and RAM macros, the same home slice | none | 176,888 cells, 17 macros | `make synth SYNTH_TOP=lpc_home` |
| Mutants of the units in dv/mutants/ci_units | every row killed, at most two waived | 32 of 34 killed, 2 waived as equivalent, in the run before the forwarded-write charge of `lpc_home_quota` was removed with its two rows; the 32 rows left have not been run again; the 4 snoop-filter rows do not run in CI yet (known issues) | `make mutants` |

## Known issues

Each line is a test that fails, a target that is missed or not measured, a feature not yet built, or a weakness found by a test, a model or a review.

1. `make synth` of the full default build has not been measured. Two attempts were made on a build machine shared with other jobs (load near 32 on 8 cores): Yosys was still in its coarse passes after 35 minutes, and one home slice alone took 48 minutes, so the full build (about 1.5 million cells) needs some hours there. One home slice meets 360 MHz before placement (`make synth SYNTH_TOP=lpc_home`, +514 ps worst on a combinational DRS ready-to-payload path of `lpc_home_rsp`), but that run predates the snoop filter in the home pipeline, so the snoop-filter paths are not timed. The host side and the top-level port paths are not timed. Timing before placement has no wire load, so the tracker net with a fanout near 1,370 and the long media-side paths must be checked again after placement. Yosys's `share` pass ran past 25 minutes without finishing and is skipped (`-noshare` in syn/config.mk). There is no `make pnr` yet.
2. The register read path from `apb_paddr` to `apb_prdata` is combinational in the access cycle, through the read multiplexer of the decoder window (768 words in the default build). Its timing at 360 MHz is not measured.
3. The macro models in rtl/common/macros return the old word when a read hits the address written in the same cycle, and hold their read data while no read is enabled. The RAM wrappers and the RAM-backed `lpc_fifo` rely on the hold. The ASAP7 fakeram liberty files state neither behaviour, so both must be confirmed for the macros that are taped out.
4. `qos_drs_forward` fails on the default and the minimal build. Host 0 returns no DRS credit and reads lines of a shared extent right behind host 1's full writes, while host 1 streams reads of its own region at the same home. Reads on shared lines are not forwarded, so the forwarding path is not the cause (a forward now copies the line into a read-buffer slot of the reading host and holds nothing of the writer's). The cause is the order on each line: host 1's write to a line often reaches the home after host 0's read of it and is linked behind that read, which waits in the read queue for host 0's read-buffer quota. Each such write then holds one of host 1's tracker entries until host 0 returns its credits, and once host 0's 42 waiting reads and host 1's 22 waiting writes hold all 64 entries of the home, host 1's private reads stop. The serial order requires the write to wait until the read before it has its data, so a fix must let such a read take its media data without a read-buffer slot of its host, or bound the entries of other hosts that wait behind it. On the minimal build the lines are not tracked and the same stop follows, with only 3 of the 278 reads forwarded. `qos_forward_copy`, where the host that writes the lines sends nothing else to the home, passes on both builds. Everything drains once host 0 returns its credits.
5. The snoop-filter unit testbench (`unit/sf/*`) fails on one check. A second BIRSP of a host that enters P0 just before its slot is launched again for another line is taken at P3 as an answer of the new phase and applied to the set of the old line, where the interface says it is dropped and logged. Only a host that breaks the host rules can cause it, but such a host can then corrupt the snoop-filter state of another line, and the BI engine's bound checker stops the run. A fix is to accept an answer only when the slot's line equals the line looked up at P0. The snoop-filter mutant rows (unit `sf` in dv/mutants/mutants.tsv) are drawn but do not run in CI until this testbench passes.
6. A dirty BIRSP with poison set is written to media with `wuser` and its poison reaches every read served from it (`sf_birsp_dirty_poison`), but the home logs no `ERR_BI_POISON` record for it, although the interface specification (section Poison) says it does. No test checks that record yet.
7. A home whose request entries, eviction entries and dirty-data slots would not fit the 11-bit tracker index (one media port with 2,048 tracker entries) takes 2,036 request entries instead of 2,048.
8. The snoop filter's wait queues, several sets per home and several eviction entries are checked by the bound checkers, the home testbench and the snoop-filter unit testbench, not by the Murphi models. The bound on the wait for a way is checked in both models, and `sf_evict_all_busy` exercises the wait at the top level without measuring it against the bound. With 8 request slots per home, at most 8 ways of a set wait on a BI at once.
9. `make model` ran past its 300 s limit when the build machine was under a load of about 30. The figures above come from runs at a load of about 10. The run of the earlier victim rule that shows its unbounded wait needs about 530 s and is run by hand.
10. `lpc_tracker.sv` still holds the entry state, the chains, the forwarding decisions and the snoop-filter states together in 785 lines (about 470 of them logic after the declarations), because they all update one next-state block. The hazard compare (`lpc_tracker_cam`), the response pick with the replay head (`lpc_tracker_rsp`) and the free count with the load level (`lpc_tracker_count`) are split out under it. Splitting the next-state block itself would need its per-entry updates to be arbitrated across modules.
11. The reference model does not see stores in a host cache. It takes a host's modified data into the serial order only at its dirty BIRSP, so a read answered while another host holds the line exclusive is flagged only when that host's exclusive grant came before the read was sent.
12. The eviction tests run on the `sf4k` build only, because in the default test build a port has fewer lines than its snoop filter has entries. They assume the set index of the microarchitecture document.
13. The home testbench does not check the media write address channel's `awlen`, `awsize` and `awburst`, though it checks those of the read channel. The top-level AXI model checks both.
14. Traffic to allocated extents runs only on builds with `EXTENT_SHIFT=14` and `MEDIA_EXTENTS=16`, because every extent is zeroed after reset. The default-parameter build (`stock`, 256 MB extents) runs only `default_build`, which covers what can be seen before the first extent is FREE.
15. Coverage and formal targets do not exist yet.
16. CI takes far longer than the ten-minute aim. The last `.ci/run` on a clean clone on this 8-core machine took 2,757 s (46 minutes): `make lint` 258 s and `make elab` 490 s beside `make test` and `make mutants`, which took the whole 2,757 s with 6 jobs (145 passed, 0 failed, 4 known failures; 32 of 34 mutants killed, 2 waived). In that run `make elab` failed on `home2048`, because the quota counters passed slang's default unroll limit; the limit was raised in scripts/elab.sh afterwards, and `home2048` was then elaborated clean by hand, but the whole of `.ci/run` has not been run again. Ten top-level builds take 7 to 48 CPU minutes each to compile (`range_max` 32, `home2048` 48). The wall-clock limit per test is 900 s, because `same_line_hosts` on `h8m3` sends 4,800 operations of eight hosts to one line through the snoop filter (292 s in that run). The builds to merge or cut next are `sf128k` (whose run could move to `range_max`, which also has a 128K snoop filter) and `h2m16` (covered in part by `range_max`).
