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
                                                               tracker, media dispatch, data buffers,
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

`make lint` runs Verilator `-Wall` and slang on the default and the minimal
build. `make test` builds and runs every unit testbench and every top-level
test and ends with a line `N passed, N failed`. `make elab` reads both builds
into Yosys with `read_slang` and fails on a latch, a combinational loop, an
undriven or a multiply driven net. `make mutants` runs the deliberate test
faults of dv/mutants/mutants.tsv, and `make model` runs the Murphi models with
rumur (outside CI). `.ci/run` installs what is missing and runs `make ci`,
which is the test command followed by `make mutants`.

After a reset every extent is zeroed before it can be added, because the
DRAM keeps its contents through a reset. In the default build each home zeroes
its 256 extents of 4M lines, about 3 seconds at 360 MHz, with all homes in
parallel. A 256 MB extent is 4M lines, so the unit and top-level tests that
run zeroing to completion use builds with `EXTENT_SHIFT=14` (16 KB extents) and
`MEDIA_EXTENTS=16`, listed in dv/tests/configs. Every other parameter of the
default test build is the default. The corner builds are 1 host with 1 media
port and 64 tracker entries, 8 hosts on 3 media ports, 2 hosts on 16 media
ports, and the minimal build with all four feature options off.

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

## Measured results

Figures measured by `make test` (tests `perf_read`, `perf_mix` and `latency` on the default test build) and `make model`. Timing at 360 MHz has not been measured: no synthesis or layout target exists yet.

| Figure | Requirement | Measured | Make target, test |
| --- | --- | --- | --- |
| Read throughput, 4 hosts, random private reads, 8 ways at 256 B, 40-cycle media, 20,000 cycles | at least 3.6 lines per cycle | 3.97 | `make test`, `perf_read` |
| The same with a 2:1 read-to-write mix | at least 3.2 lines per cycle | 3.97 | `make test`, `perf_mix` |
| Host REQ to media AR, uncontended private read | at most 8 cycles | 8 | `make test`, `latency` |
| Media R to host DRS, uncontended | at most 5 cycles | 4 | `make test`, `latency` |
| Reads outstanding on one media port | 64 | 64 | `make test`, `reads_in_flight` |
| Message model of the back-invalidate protocol | within 5 minutes | 1,472,674 states, 123 s, no error | `make model` |
| Pipeline model of the home | within 5 minutes | 2,795,395 states, 134 s, no error | `make model` |
| Mutants killed | every row killed, at most two waived | 28 of 30 killed, 2 waived as equivalent | `make mutants` |

## Known issues

Each line is a test that fails, a target that is missed or not measured, a feature not yet built, or a weakness found by a test, a model or a review.

1. The snoop filter and back-invalidate engine are not built. `FEATURE_SF` selects no logic, BIREQ stays idle, and a shared extent is served as a private one, so hosts that cache lines of a shared extent are not kept coherent. The protocol is specified and model-checked (`make model`), and its cases are in doc/test_plan.rst.
2. A snoop-filter parked entry can wait without bound while new requests keep every way of its set live (found by reasoning over the model rule of second-review case 4, row M3 of doc/design_review.rst). The snoop-filter RTL must bound it.
3. The isolation and regulation targets (light hosts' 99th-percentile latency within 1.5 times unloaded, regulated rate within 3% per 10,000-cycle window) and the load-level values at the ports are not measured at the top level on this branch, because no top-level QoS test is on it yet. The regulator's rate is checked over sliding 10,000-cycle windows in the QoS testbench (`dv/unit/qos`, `make test`) at 5%, 20%, 50% and 90%, against a model of the port's credit loop rather than the full device (worst window error 0.18% at 5%), and the REQ credits of four regulated hosts are counted in the host-side testbench. The throughput, latency and reads-in-flight figures above were measured again with the reset quotas (48 tracker entries and 48 read-buffer slots per host at each home) and are unchanged.
5. Timing at 360 MHz is not measured. There is no `make synth` or `make pnr` yet. A Yosys and OpenSTA estimate of the tracker alone showed about 1.7 ns of logic ahead of a net with a fanout near 1,370, and Yosys counts up to 46 gate levels through the media side, so these paths are likely to fail the 2.78 ns cycle. `lpc_rr_arb` finds its winner with a subtraction, which is slow at 64 requesters.
6. Coverage and formal targets do not exist yet.
7. A host that withholds its DRS credits fills at most its read-buffer quota of a home's slots, and a write of another host forwarded to its reads is charged to its tracker quota, so it cannot pin entries charged to the writer; known issue 17 shows a case that still stops another host. The media testbench holds one host's DRS room low for a whole 6,000-cycle phase, forwards included, while the other hosts' reads keep completing. The charge rule is checked in the QoS testbench, and in the media testbench only through the testbench's own stand-in for the home arbiter; no top-level test on this branch runs the case.
9. `.ci/run` took 16 minutes on a clean clone on an 8-core machine (lint 32 s, test 686 s, elab 75 s, mutants 163 s), more than the ten-minute aim. Most of it is the five top-level builds and the top-level simulations.
10. The top-level tests run on builds with `EXTENT_SHIFT=14` and `MEDIA_EXTENTS=16`, because every extent is zeroed after reset. The default-parameter build (256 MB extents) is linted and elaborated but not simulated.
11. The host model's back-invalidate responder has never run, because the design sends no BIREQ. The testbench itself is not linted with `-Wall`.
14. The poisoned dirty BIRSP path (`wuser` on the media write, poison on every read served from that data, an `ERR_BI_POISON` record) is specified in doc/interface.rst, section Poison, but needs the snoop filter and is not built.
15. The register read path from `apb_paddr` to `apb_prdata` is combinational in the access cycle, through the read multiplexer of the decoder window (768 words in the default build). Its timing at 360 MHz is not measured.
16. No top-level test yet drives R and B errors in the same cycles until the media-side record queue overflows. The queue's loss counting is tested in the `ras` unit testbench against the specification's queue rule and checked by the `lpc_media_record_chk` assertions in every run that includes a home.
17. The top-level test `qos_drs_forward`, which is not yet in this tree, fails on this RTL: while host 0 reads lines that host 1 writes and returns no DRS credit, host 1's private reads on the same media port stop after about 1,000 cycles with 44 in flight. Charging forwarded writes to the reading host's tracker quota did not remove it, and the remaining cause is not found yet.
