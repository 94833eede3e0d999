Lena-PMC microarchitecture
==========================

Lena-PMC is split into units whose boundaries are fixed here. The behaviour
seen at the ports and registers is given in the interface specification. The
payload types named below are the packed structs of the package ``lpc_pkg``.

Unit map
--------

The top level (``lpc_top``) contains one reset synchronizer and the units
below. Every unit runs on ``clk`` and takes the synchronized active-low reset.

============================ ========== ===========================================
Unit                         Instances  Job
============================ ========== ===========================================
``lpc_host_port``            per host   credits, tag table, response egress, BIREQ
                                        egress, BIRSP ingress
``lpc_addr_decode``          per host   forward decode, decode-miss responses,
                                        decoder commit, reverse decode
``lpc_req_xbar``             one        per-(host, home) request and BIRSP FIFOs
``lpc_rsp_xbar``             one        per-(home, host) NDR, DRS and BIREQ FIFOs
``lpc_home``                 per media  pipeline, firewall bank, tracker, dispatch,
                                        data buffers, response stage
``lpc_regs``                 one        APB completer, global, mailbox and error
                                        registers, register bus
``lpc_regs_dec``             one        decoder registers and command sequencer
``lpc_regs_qos``             one        QoS window: weights, quotas, regulator
                                        settings and level thresholds
``lpc_regs_ras``             one        RAS window, corrected-error counters and
                                        thresholds
``lpc_scrub``                one        patrol scrub, background-op merge
``lpc_mailbox``              one        mailbox command sequencing
``lpc_capacity``             one        master extent table, configuration ops
``lpc_sanitize``             one        zero writes of released extents
``lpc_ras``                  one        error-record FIFO and drop counter
``lpc_qos_regulator``        per host   REQ token bucket and regulator level
``lpc_home_quota``           per media  per-host tracker use, reserve and quota
                                        flags
``lpc_home_rbuf_quota``      per media  per-host read-buffer use, reserve and
                                        quota flags
``lpc_home_reserve``         2 per home reserve and pool count of one resource
``lpc_home_level``           per media  home load level from occupancy
============================ ========== ===========================================

Signal names follow ``source_destination_meaning``. Arrays over hosts are
indexed ``[h]`` and arrays over homes ``[m]``, both packed, lowest index first.

Home boundary
-------------

Each ``lpc_home`` connects to the crossbars and to the configuration units with
the signals below. A head is valid while a FIFO is not empty, and the consumer
pops it with a one-cycle pulse.

================================ ====== ============================== =========================================
Signal                           Dir    Type                           Meaning
================================ ====== ============================== =========================================
``xbar_home_req_valid[h]``       in     logic                          request FIFO head of host h is valid
``xbar_home_req[h]``             in     ``dec_req_t``                  request FIFO head of host h
``home_xbar_req_pop[h]``         out    logic                          pop the head of host h
``xbar_home_birsp_valid[h]``     in     logic                          BIRSP FIFO head of host h is valid
``xbar_home_birsp[h]``           in     ``birsp_msg_t``                BIRSP FIFO head of host h
``home_xbar_birsp_pop[h]``       out    logic                          pop the BIRSP head of host h
``home_xbar_ndr_valid``          out    logic                          NDR transfer this cycle
``home_xbar_ndr``                out    ``ndr_msg_t``                  NDR, routed by its host field
``xbar_home_ndr_ready[h]``       in     logic                          room for one NDR to host h
``home_xbar_drs_valid``          out    logic                          DRS transfer this cycle
``home_xbar_drs``                out    ``drs_msg_t``                  DRS, routed by its host field
``xbar_home_drs_ready[h]``       in     logic                          room for one DRS to host h
``home_xbar_bireq_valid``        out    logic                          BIREQ transfer this cycle
``home_xbar_bireq``              out    ``bireq_msg_t``                BIREQ, routed by its host field
``xbar_home_bireq_ready[h]``     in     logic                          room for one BIREQ to host h
``cap_home_cfg_valid``           in     logic                          configuration op offered
``cap_home_cfg``                 in     ``cfg_op_t``                   configuration op
``home_cap_cfg_ready``           out    logic                          op taken this cycle
``home_cap_drain_valid``         out    logic                          a release snapshot has drained
``home_cap_drain_extent``        out    extent index                   the extent whose snapshot drained
``san_home_bg_valid``            in     logic                          background op offered
``san_home_bg``                  in     ``bg_op_t``                    background op
``home_san_bg_ready``            out    logic                          op taken this cycle
``home_san_done_valid``          out    logic                          a background op completed
``home_san_done``                out    ``bg_done_t``                  its completion
``regs_home_qos[h]``             in     ``qos_host_cfg_t``             tracker and read-buffer quotas and
                                                                       reserves and dispatch weight of host h
``regs_home_level``              in     ``qos_level_cfg_t``            load-level thresholds
``home_ras_err_valid[1:0]``      out    logic                          error record pulses, pipeline and media
``home_ras_err[1:0]``            out    ``err_rec_t``                  error records
``home_regs_corrected``          out    logic                          a read returned RUSER corrected
``home_ras_drop``                out    logic                          a media-side record was lost, one pulse each
================================ ====== ============================== =========================================

The ready flags toward the home are registered and do not depend on the valid
they answer, so the response stage can pick a host whose flag is set without a
combinational loop. A transfer happens in every cycle that valid is high, and
the home never raises valid for a host whose ready flag is low.

Host-side boundary
------------------

The crossbars, the host ports and the decoders are built together, so their
mutual signals are internal to the host side. The host side meets the other
units here.

============================== ====== ============================== ============================================
Signal                         Dir    Type                           Meaning
============================== ====== ============================== ============================================
``cap_port_init_done``         in     logic                          tables initialized, host ports may return
                                                                     their first credits
``regs_dec_cfg_valid[h]``      in     logic                          decoder command for host h, one-cycle pulse
``regs_dec_cfg[h]``            in     ``dec_cfg_t``                  commit or uncommit with the decoder fields
``dec_regs_cfg_done[h]``       out    logic                          command finished, one-cycle pulse
``dec_regs_cfg_status[h]``     out    ``dec_status_e``               result, valid with done
``port_ras_err_valid[h]``      out    logic                          tag error record pulse
``port_ras_err[h]``            out    ``err_rec_t``                  tag error record
``dec_ras_err_valid[h]``       out    logic                          decode-miss record pulse
``dec_ras_err[h]``             out    ``err_rec_t``                  decode-miss record
``regs_host_reg[h]``           in     ``qos_reg_cfg_t``              token-bucket regulator settings of host h
============================== ====== ============================== ============================================

Inside the host side, each host port and decoder takes its host index as a
constant input (``host_id``) rather than a parameter, so one elaborated module
serves every host.

Each host port checks a BIRSP at the head of its BIRSP buffer against an
outstanding bit per BI id, ``NUM_MEDIA`` x 16 bits in all (every slot value of
the id, of which a home uses 12). A BIREQ sets the bit of its id in the cycle
it is registered toward the host, and a BIRSP that passes to the crossbar
clears it. A head whose bit is clear is popped and dropped, and the port logs
``ERR_BI_UNEXPECTED`` for it with source ``SRC_HOME`` and the home of the id,
so the record is the one a home would log. The port's record output is shared
with the duplicate-tag record, which goes first. The dropped BIRSP's record
waits in a one-record register, and the next drop waits at the head while that
register is full, so the port loses no record. The bit is read through a mux
on the head's id, which comes from the buffer's flops, and the pop is decided
from flops, so the check adds no stage to the BIRSP path. The decoder's answer
for a BI that found no HPA does not pass the check, because its BIREQ never
left the port.

``lpc_req_xbar`` holds one BIRSP register per host rather than a FIFO per
(host, home), because the homes pop every BIRSP head at once.
A host can therefore pass one BIRSP every two cycles. The QoS regulator's load
level enters the host port on ``regs_port_load``. Each ``lpc_qos_regulator``
reads the port's owed REQ credit count (``port_reg_owed``) and the credit wire,
and gates the credit return with ``reg_port_allow``, a flop-only signal, so the
regulator adds no stage to the request path. With ``FEATURE_QOS_REG`` off the
allow is tied high and the level to zero.

A decoder command is issued only while no other command to the same host is
running. Commit checks run against the decoders of that host that are
committed. An uncommit always succeeds at the decoder. The checks that depend
on extent state (a shared extent that is not FREE inside the decoder's range)
are done by ``lpc_regs`` with ``lpc_capacity`` before the uncommit is sent.

Register block
--------------

``lpc_regs`` decodes the APB access and serves the global, mailbox and error
registers itself. The decoder window (0x1000 to 0x1FFF, ``lpc_regs_dec``), the
QoS window (``RegQosBase``, 0x0100 to 0x01FF), the RAS window (``RegRasBase``,
0x0400 to 0x04FF) and the snoop-filter window (``RegSfBase``, 0x0500 to
0x05FF) are served by sub-blocks on the register bus of ``lpc_pkg``.
``lpc_regs`` drives ``reg_req_t`` with ``read`` or ``write`` high for the
first access cycle of an APB transfer, and each sub-block answers
combinationally in that cycle with ``reg_rsp_t``. ``hit`` says that the
address is a mapped register of the sub-block, and ``error`` asks for
``apb_pslverr``. A write takes effect at the end of the first access cycle. An
address that no block hits completes with ``apb_pslverr``. ``lpc_regs`` raises
``read`` or ``write`` toward a sub-block only for an address inside its
window, and it takes ``hit`` only from the sub-block of the addressed window.
The snoop-filter window has no sub-block, and its response is tied to zero in
``lpc_config``.

``lpc_regs`` captures the address, direction, write data and strobes in the
setup cycle (``apb_capture``) and drives the register bus from those flops in
the first access cycle. The window decode and the read multiplexers of every
block (768 words in the decoder window of the default build) therefore run
from flop to flop, and their result is registered into ``apb_rdata_q`` and
``apb_error_q`` for the second access cycle, in which ``apb_pready`` is high.
No path leads from an APB input to ``apb_prdata``, ``apb_pslverr`` or a
register of a sub-block within one cycle. A three-state sequence (idle,
execute, done) holds ``apb_pready`` low in reset and in the first access
cycle. When the setup cycle fell in reset, the idle state sees the access
phase and captures the transfer there, which adds a second wait state.

``lpc_regs_ras`` also holds the per-port corrected-error counters, shown both
at ``CORRECTED[m]`` (through ``rras_regs_corrected``) and at ``CE_COUNT[m]``.
A threshold crossing is registered one cycle and then offered to ``lpc_ras``
as the record of that port's threshold producer, and as ``rras_regs_ce_event``
to the interrupt status.

Patrol scrub
------------

``lpc_scrub`` owns a 24-bit interval timer, the shared line pointer and one
lane per home. At each tick every lane holds one ``BG_SCRUB_READ`` op until its
home takes it, and the next tick waits until every lane is empty. Each lane
merges the scrub op with the zero writes of ``lpc_sanitize`` onto the home's
background channel. When both have an op, they alternate, and the choice is
held while the home has not taken the op, so ``san_home_bg`` is stable while
``san_home_bg_valid`` is high. Completions on ``home_san_done`` go to both
units, and each counts only its own kind. The home serves a scrub read as a
background read that takes no read-buffer slot. ``lpc_media_dispatch`` issues
its AR without one, drops its R beat before the read buffer and logs poison on
it as ``ERR_SCRUB_POISON``, and the tracker frees its entry and completes it on
``home_san_done`` without a host response. The tracker registers
``home_san_done``, so a completion reaches ``lpc_sanitize`` and ``lpc_scrub``
in the cycle after its entry is freed. With ``FEATURE_SCRUB`` = 0 the zero
writes drive the channel directly.

Error records
-------------

``lpc_ras`` has one input register per producer. The producer pulses valid
with the record and never waits. The producer order at ``lpc_ras`` is host
ports ``0 .. NUM_HOSTS-1``, decoders ``NUM_HOSTS .. 2*NUM_HOSTS-1``, home
pipelines ``2*NUM_HOSTS + m``, home media sides
``2*NUM_HOSTS + NUM_MEDIA + m`` and corrected-error thresholds
``2*NUM_HOSTS + 2*NUM_MEDIA + m``.

The media side of each home keeps a four-record queue in front of its producer
register, because an R and a B error can arrive in one cycle. When the queue is
full and both arrive, it keeps the R record and pulses ``home_ras_drop`` for the
B record, at most once per cycle. ``lpc_ras`` adds the slot drops, the FIFO
drop and every home's ``home_ras_drop`` of a cycle with a registered
population count, then adds that sum to ``ERR_DROPS`` in the next cycle.

RAM macros
----------

Every RAM sits behind ``lpc_ram_1r1w`` or ``lpc_ram_1rw``. An array of up to
4,096 bits is built from flops. A larger one is tiled from the ASAP7 fakeram
macros, in depth and in width, and the same tiling runs in simulation with the
models in rtl/common/macros, so every test exercises the macro mapping.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Depth
     - Macro
     - Tiling
   * - ``lpc_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
     - one row, ``ceil(WIDTH / 46)`` columns
   * - ``lpc_ram_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
     - one row, ``ceil(WIDTH / 64)`` columns
   * - ``lpc_ram_1r1w``
     - above 64
     - ``fakeregfile_128x64``
     - ``ceil(DEPTH / 128)`` rows, ``ceil(WIDTH / 64)`` columns
   * - ``lpc_ram_1rw``
     - up to 1,023
     - ``fakeram7_256x32``
     - ``ceil(DEPTH / 256)`` rows, ``ceil(WIDTH / 32)`` columns
   * - ``lpc_ram_1rw``
     - 1,024 and above
     - ``fakeram7_2048x39``
     - ``ceil(DEPTH / 2048)`` rows, ``ceil(WIDTH / 39)`` columns

A 1R1W array needs no banking, because ``fakeregfile`` has its own read and
write ports (``rclk``/``raddr_in`` and ``wclk``/``waddr_in``, both on the core
clock). The one-port ``fakeram7`` macros serve only ``lpc_ram_1rw``. The write
mask of ``fakeregfile`` is tied high, because no user writes part of a word.
The high address bits pick the row, and only that row is enabled. The padding
bits of the last column are written as zero and never read.

The macros are taken as the ASAP7 platform models them. Macro read data is
valid only in the cycle after the read enable. A ``fakeram7`` output changes
on a write and is undefined after an idle cycle. A ``fakeregfile`` read and
write of one address in one cycle returns an undefined word, because the
platform states no outcome for it. The models in rtl/common/macros drive every
undefined word to a new pseudo-random value in each cycle, so that a test sees
any use of it. The wrappers hide all of this, and their flop and macro
branches have the same port behaviour. The parameter ``READ_HOLD`` of both
wrappers sets how long the read word stays on ``rd_data``:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - ``READ_HOLD``
     - Read in cycle t
     - ``rd_data`` afterwards
   * - ``lpc_ram_1rw``
     - 1 (default)
     - the word stored at ``addr``, with ``en`` high and ``wr`` low
     - valid from cycle t + 1 and held until the cycle after the next read,
       through writes and idle cycles
   * - ``lpc_ram_1rw``
     - 0
     - the word stored at ``addr``, with ``en`` high and ``wr`` low
     - valid in cycle t + 1 only, and undefined (it can change) in every
       other cycle
   * - ``lpc_ram_1r1w``
     - 1 (default)
     - the word stored at ``rd_addr`` with ``rd_en`` high, or the word
       written in cycle t when ``wr_en`` is high for the same address
     - valid from cycle t + 1 and held until the cycle after the next read,
       through writes to any address and idle cycles
   * - ``lpc_ram_1r1w``
     - 0
     - the word stored at ``rd_addr`` with ``rd_en`` high. A read of the
       address written in cycle t is not allowed.
     - valid in cycle t + 1 only, and undefined (it can change) in every
       other cycle

A write in cycle t is seen by every later read, and with ``READ_HOLD`` at 1 by
a same-cycle read of ``lpc_ram_1r1w``. Read data before the first read after
reset is undefined.

With ``READ_HOLD`` at 1, the macro branch holds the word in a register that
takes the macro output in the cycle after a read, or the write data on a
same-address read and write, and selects it with one multiplexer after the
macro output. With ``READ_HOLD`` at 0, that register and multiplexer are left
out and ``rd_data`` comes straight from the row selected by the registered row
of the read. The flop branch keeps its registered read in both modes, and with
``READ_HOLD`` at 0 it drops the bypass of the write data. A ``lpc_ram_1r1w``
with ``READ_HOLD`` at 0 must never see ``rd_en`` and ``wr_en`` high for the
same address in one cycle, because neither branch defines the word it would
return. The wrapper checker has no reset and cannot tell such a read from the
random enables of a user before its first reset, so the checker of each user
asserts the rule instead. You can set ``READ_HOLD`` to 0 only where every
consumer takes the word in the cycle after the read.

.. list-table::
   :header-rows: 1

   * - Instance
     - Wrapper
     - ``READ_HOLD``
     - Consumer of the word
   * - ``lpc_data_buf.u_write_ram``
     - ``lpc_ram_1r1w``
     - 0
     - W beat FIFO push and forward copy register, both in the cycle after
       the read
   * - ``lpc_data_buf.u_read_ram``
     - ``lpc_ram_1r1w``
     - 0
     - DRS stage, sent or registered in the cycle after the read
   * - ``lpc_snoop_filter.u_set_ram``
     - ``lpc_ram_1r1w``
     - 0
     - P2 way compare, registered into P3 in the cycle after the read
   * - ``lpc_fifo`` above 4,096 bits
     - ``lpc_ram_1r1w``
     - 1
     - FIFO head, which can wait many cycles for its pop
   * - every other instance
     - either
     - 1
     - any

A ``lpc_fifo`` above 4,096 bits keeps its entries in ``lpc_ram_1r1w``
behind a head stage. The head is either a register or the RAM output. A push
into an empty FIFO is written to the head register, so an entry can be popped
in the cycle after its push, as in the flop version, and a pop that leaves
entries in the RAM reads the next one in the same cycle. A head on the RAM
output needs no register of its own, because the wrapper holds the word until
the next read, and the FIFO reads the RAM again only when the head is popped.
The write and read pointers meet only when the RAM is empty or the FIFO is
full, so a slot is never written and read in the same cycle. The FIFO's bound
checker asserts this.

In the default build each home holds 17 ``fakeregfile_64x64`` macros (9 for
the 64 x 576 write buffer and 8 for the 64 x 512 read buffer) and a snoop
filter of 512 sets of 16 ways of 32 bits, which tiles as 4 rows by 8 columns
of ``fakeregfile_128x64``. Each host port keeps its 16-entry REQ FIFO of 638
bits in 14 ``fakeregfile_32x46`` macros, and the 2,048-entry master extent
table is one ``fakeram7_2048x39``, 449 macros in all. The error FIFO and the
sanitize queues are under the limit and stay in flops.

Arrays kept in flops
~~~~~~~~~~~~~~~~~~~~

``make synth`` prints the flops of every kept unit. In the last synthesis of
the full default build about 394,000 flops remained outside the macros
(implementation document, section Area by unit). The arrays among them stay
in flops for the reasons below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array, default build
     - Reason it stays in flops
   * - ``lpc_req_xbar``
     - 32 request FIFOs (one per host and home) of 2 x 631 bits, 40,384 flops
     - The smallest macro has 32 words, so a FIFO of depth 2 would leave 30
       words of each macro unused and need 14 macros per FIFO (448 in all).
       One buffer per home instead would need a write port per host, because
       every host can push to the same home in one cycle. The FIFO head must
       also be readable in the cycle after the push, since the crossbar has
       one cycle of the 8-cycle read budget.
   * - ``lpc_rsp_xbar``
     - 32 DRS FIFOs (one per home and host) of 2 x 530 bits, 33,920 flops, and
       the NDR and BIREQ FIFOs of the same pairs
     - The same reasons as the request FIFOs, with one write port per home.
   * - ``lpc_sanitize``
     - 8 lane queues of 256 x 8 bits, 16,384 flops
     - Each queue is below the 4,096-bit limit. A lane tiled into
       ``fakeregfile_128x64`` macros would use 8 of their 64 bits, and 16
       macros of 281 um2 would save little against the flops. A bitmap of the
       extents waiting in each lane (256 flops) is the smaller design, but it
       would zero extents in index order rather than in release order.
   * - ``lpc_tag_table``
     - one outstanding bit per tag, 4,096 flops per host
     - A tag is set on REQ and cleared on NDR or DRS in the same cycle as
       other tags, which needs more ports than a macro has.
   * - ``lpc_ras``
     - the error-record FIFO of 32 x 79 bits and the producer registers
     - The FIFO is below the 4,096-bit limit, and every producer register is
       written in parallel.
   * - ``lpc_addr_decode``
     - the committed copy of the decoders of its host, read in parallel by
       every request
     - Decode compares every decoder window in one cycle.
   * - ``lpc_media_dispatch``
     - the per-entry side table of 76 x 49 bits, the order tables of the
       shared ID pool and the W FIFO of 2 x 577 bits
     - The side table is below the 4,096-bit limit and is read for the AR,
       the AW, the R and the B of one cycle, which is four read ports, each
       in the cycle of its choice. The order tables are linked lists whose
       heads move in the cycle of each R and B.

A line of write data is held in flops several times on its way to the write
buffer: in the host port's ingress register, in both decode stages, in the
crossbar FIFO and in P1 and P2 of the home pipeline, because the write-buffer
slot is the tracker entry chosen at P2. Read data is held in the response
stage of ``lpc_home_rsp`` (4 x 512 bits per home), in the crossbar DRS FIFO
and in the host port's egress register. Keeping the data in a side queue
beside the request, which only the write at P2 reads, would remove the copies
in decode and in P1, but it is not built.

Reset
-----

``lpc_reset_sync`` in the top level releases the synchronized reset two clock
edges after ``rst_n`` rises. ``lpc_capacity`` raises ``cap_port_init_done``
when its table walk has finished, and every host port then returns its
initial credits. With FEATURE_DC off there is no walk, and ``lpc_regs`` raises
``regs_port_init_done`` in the cycle after reset, which ``lpc_config`` passes
on as ``cap_port_init_done`` and as the READY status.

Home internals
--------------

``lpc_home`` contains the pipeline side (``lpc_home_arb``, ``lpc_home_pipe``,
``lpc_firewall``, ``lpc_tracker``, and with ``FEATURE_SF`` also
``lpc_snoop_filter`` and ``lpc_bi_engine``) and the media side
(``lpc_media_dispatch``, ``lpc_data_buf``, ``lpc_home_rsp``), and beside them
the QoS units ``lpc_home_quota``, ``lpc_home_rbuf_quota`` (each with an
``lpc_home_reserve``) and ``lpc_home_level``. ``lpc_home`` itself only
connects these units, so a unit that needs a signal in another form (a
per-host flag, a clamped count) derives it itself. To keep each file under 600
lines, two glue modules inside ``lpc_home`` hold part of this wiring.
``lpc_home_pipe_sf`` contains ``lpc_home_pipe`` with the snoop filter and the
BI engine (or their tie-offs without ``FEATURE_SF``), and ``lpc_home_media``
contains the media side and ``lpc_home_level``. The arbiter, the firewall
bank, the tracker and the quota units are instantiated in ``lpc_home`` itself.
The request entries of a home are
E = ``home_entries(TRACKER_ENTRIES, NUM_MEDIA)`` from the package, which hosts and background ops can take, and
the background entry above them, which only background ops can take (section
QoS in the home). A tracker index names a write-buffer slot, and with
``FEATURE_SF`` the write buffer holds the request entries, the four eviction
entries above them and the eight dirty-data slots above those (section Shared
ops in the pipeline). ``TrackerIndexW`` is 12 bits, enough for the 2,061 slots
of the largest home (2,048 request entries on one media port). A home uses the
low bits that its own slots need, and the high bits are zero, so a home of the
default build uses 7 of them.

The two sides meet with these signals.

=================================== ====== ================= ====================================================
Signal                              Dir    Type              Meaning
=================================== ====== ================= ====================================================
``pipe_disp_valid``                 p to m logic             enqueue a media op, one per cycle at most
``pipe_disp``                       p to m ``disp_op_t``     the op, queued by host and kind
``pipe_wbuf_valid``                 p to m logic             write a write-buffer slot
``pipe_wbuf_entry``                 p to m tracker index     slot, equal to the tracker entry
``pipe_wbuf_data``                  p to m 512 bits          line data
``pipe_wbuf_mask``                  p to m 64 bits           byte mask, all ones for a full write
``buf_trk_fwd_room[h]``             m to p logic             a read of host h may take a forward, registered
``trk_fwd_valid``                   p to m logic             forward a write-buffer slot to a read
``trk_fwd``                         p to m ``fwd_op_t``      source slot, host and tag of the read
``buf_trk_fwd_done_valid``          m to p logic             the forwarded data has been copied out
``buf_trk_fwd_done_entry``          m to p tracker index     source slot that was read
``disp_trk_rd_done_valid``          m to p logic             a read's R beat has arrived (for a host read, its data is in the read buffer)
``disp_trk_rd_done_entry``          m to p tracker index     its tracker entry
``disp_trk_wr_done_valid``          m to p logic             a write's B response arrived
``disp_trk_wr_done_entry``          m to p tracker index     its tracker entry
``disp_trk_wr_done_error``          m to p logic             BRESP was SLVERR or DECERR
``pipe_rsp_ndr_valid``              p to m logic             local NDR (write completion or denial)
``pipe_rsp_ndr``                    p to m ``ndr_msg_t``     the NDR
``pipe_rsp_drs_valid``              p to m logic             local DRS with zero data and poison (denial or refused dirty data)
``pipe_rsp_drs``                    p to m ``drs_msg_t``     the DRS, data field zero
``rsp_pipe_ndr_ready[h]``           m to p logic             room for a local NDR to host h, registered
``rsp_pipe_drs_ready[h]``           m to p logic             room for a local DRS to host h, registered
=================================== ====== ================= ====================================================

Each media op has exactly one completion. A host read completes through
``disp_trk_rd_done`` when its R data, host, tag and poison are in the read
buffer, and the response stage then sends its DRS without further help from
the tracker. A scrub read completes through ``disp_trk_rd_done`` in the cycle
after its R beat, at the same point as a host read, and its data never enters
the read buffer. A write completes through ``disp_trk_wr_done``, and the
tracker then sends its NDR through ``pipe_rsp_ndr`` (poisoned when the B
response was an error) or, for a background zero write, its ``home_san_done``.
A forwarding source slot stays allocated until ``buf_trk_fwd_done`` names it,
so a later write cannot overwrite the slot before the forward has copied it.

A forward takes a read-buffer slot in the cycle of ``trk_fwd_valid``, under
the reservation that the reading host made when the home took the read, and
``lpc_data_buf`` lowers ``buf_disp_slot_valid`` in that cycle, so the forward
and an AR never take a slot together. The forward waits in a four-entry queue
of ``lpc_data_buf`` with its source and slot. When the write buffer's read
port is idle (W reads go first) the source line is read into a holding
register, which frees the source, and the holding register is written into the
read buffer in a cycle without R data. ``buf_disp_r_hold`` is driven in the
cycle of the write-buffer read and pulls ``media_rready`` low for exactly one
cycle, so the R register is empty one cycle after the holding register fills
and the copy is written in that cycle at the latest. A copy costs R one cycle.
The write of the copy is announced on the ``buf_rsp_fill`` signals exactly as
R data is, so the response stage sends the DRS of a forwarded read from its
read-buffer slot. One copy is in flight at a time.

``buf_trk_fwd_room`` is registered and has the same value for every host. It
is high when, after the takes and releases of the cycle, the read buffer has
at least two free slots and the forward queue has at least two free places.
No quota is checked here, because the read holds its read-buffer unit.
The tracker decides a forward on the flag of the cycle before
``trk_fwd_valid``, and one more take can happen in between, so two of each
are needed. A read that finds no room when its forward would be decided
stays linked behind the write as an ordinary read and is issued to media at
the write's release point.

Home pipeline and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~

``lpc_tracker`` decides the link and forwarding of the op at P2 and registers
the replay flags and the forward. The entries themselves are held in up to
four banks, and four more modules take the parts that read the entry state.
``lpc_tracker_events`` registers the media completions, decodes each
completion, snoop-filter and BI event to the entry it names, and frees the BI
slots of eviction entries and of dirty data.

========================= ==================================================
Module                    Contents
========================= ==================================================
``lpc_tracker_bank``      entry state, chain links, pending responses and
                          forwards, snoop-filter flags and payload of a run
                          of consecutive entries, with their next-state logic
``lpc_tracker_cam``       hazard compare and free-entry pick
``lpc_tracker_rsp``       NDR, DRS and background completion picks, replay head
``lpc_tracker_events``    completion events, the entries that the completion,
                          snoop-filter and BI events name, release of a
                          predecessor in the current cycle, BI slot frees
``lpc_tracker_count``     free-entry count for the arbiter
========================= ==================================================

Every event is decoded to a one-hot vector over the entries, in
``lpc_tracker`` for allocation, link and replay and in
``lpc_tracker_events`` for the snoop-filter outcome, wake-up, completion and
release, and each bank takes its slice of every vector. A bank applies the
events to each of its entries in one fixed order of priority, so a later
update of an entry in the same cycle wins as it would in one next-state
block. A wake-up of a released entry's successor, and every other read of an
entry chosen by an index, is muxed in ``lpc_tracker`` or
``lpc_tracker_events`` from the outputs of the banks, so a bank never reads
another bank. A bank has no parameter that depends on its place, and the
banks are of equal size where the entry count allows, so synthesis and layout
see at most two bank modules. A home of 69 entries, as in the default and
reduced builds, has three banks of 18 entries and one of 15. The ports of
these modules carry the tracker's state vectors and payload arrays by name
(``bank_trk_state``, ``bank_trk_host`` and so on), and ``lpc_tracker`` keeps
its own ports and reassembles the full vectors, so the bound checkers still
bind to it.

The hazard CAM compares the line of the op in P0 with every tail entry, and
the match is reduced at P1. The predecessor is picked at P1, and an older op
still in P1 to P4 on the same line wins over the CAM tail. At P2 the tail bit
is read again together with the release and free events of the current cycle,
so an op whose tail has gone starts at once (design-review finding 5).

``pipe_wbuf`` is written at P2, and ``pipe_disp`` is registered, so a request
whose head appears in cycle k gives ``media_arvalid`` in cycle k+4. A
forwarding request (``trk_fwd``) leaves one cycle after the P2 decision, which
needs ``buf_trk_fwd_room``. A read that waits behind a full write that has not
been issued yet is forwarded when the write issues on its replay, if the read
buffer has room then, and otherwise stays an ordinary read behind the write.
The three media completion inputs are registered in ``lpc_tracker_events``. A
forwarded read is freed at its source write's release point, and the source
write stays allocated until ``buf_trk_fwd_done`` names it.

A bank loads the control state of an entry only in a cycle with an event
that names it. An entry that finishes with no response or copy pending is
freed in that same cycle, so an entry with no event keeps its state, and the
bound checker asserts that no finished entry is left with nothing pending.

The pipeline reads the flags of a replayed entry at P2: its snoop-filter turn,
dirty data to write, poison, eviction, fresh eviction and write-buffer slot.
The tracker reads them one cycle earlier, at P1, from the next-cycle state of
the entry named by ``pipe_trk_replay_entry_p1`` and registers them, so P2 sees
the state of that cycle without a mux on ``pipe_trk_replay_entry_p2`` in its
path. P2 always follows P1 by one cycle, and an op held in P1 by the
snoop-filter stall reads its flags again in every cycle it waits.

The local NDR and DRS are picked in two steps, so that only a small pick
follows ``rsp_pipe_ndr_ready`` and ``rsp_pipe_drs_ready``. One cycle ahead,
each host gets a candidate entry for each channel, chosen round robin among its
entries from the banks' pending flags of the next cycle, and the candidate is
registered. A denied request allocated in that cycle counts with the host of
its op. In the cycle of the response a round robin among the hosts that have a
candidate and room picks one, whose tag and poison come from flops. The
local NDR and DRS leave the tracker with a load level of zero, and the
response stage of the home sets the load level of every response. A host's
round robin moves past its sent entry, so while its host has room a pending
entry waits for at most one response from each other entry of that host.

A denied request holds a tracker entry until its poisoned response has been
taken, so a denial never stalls the pipeline. Denied responses carry the
home's load level like every other response of the home. Up to four release
drains can wait in a home, and a further ``CFG_RELEASE`` is held at the
configuration source while all four are waiting.

A release snapshot covers the busy request entries whose line lies in the
released extent. The firewall registers the release and its extent index, and
in the next cycle it compares the extent bits of every entry line
(``trk_fw_line``) with that index and adds the busy entries that match to the
snapshot. The release is taken only while P1 to P4 are empty, so no entry is
allocated in that cycle, every request that passed the old mask already holds
its entry, and the line of a busy entry cannot change. A drained release is
reported no earlier than the cycle after the compare. Eviction entries never
join a snapshot, and a forwarded read or a write whose dirty data is still in
a BI slot is covered by its own entry, whose line is its own.

The firewall and the quota see the tracker's entries through two vectors that
come from flops, and the firewall also reads the entry lines. ``trk_fw_busy``
is the entry state, and ``trk_fw_freed`` marks an entry in the first cycle
that it is free, one cycle after the event that freed it. The free check of a
bank sits behind the replay, forward and completion decisions of the cycle, so
it is registered in the bank to keep it off the ports of ``lpc_tracker``. A
release snapshot therefore drains one cycle after the free of its last entry.

The free-entry count lags the tracker state by two cycles because it is
summed in two stages, and P0 subtracts the claims of the ops in P1 to P4, so
it never over-counts. The eviction entries are not counted, because they
sit above the request entries (section Shared ops in the pipeline).

Media side
~~~~~~~~~~

Reads and writes share one AXI ID space, and the ID of an op is the low
``MEDIA_ID_WIDTH`` bits of its line, so two ops on one line always share an ID
and complete at media in issue order. Reads and writes keep separate order
tables, so an ID is always usable. The write table is linked over tracker
entries. The read table is linked over read-buffer slots for host reads and
over tracker entries for scrub reads, which are numbered after the slots
(node ``READ_BUF_SLOTS`` + entry). A scrub read therefore needs no slot to keep
its place in the ID order, the R beat tells the two kinds apart from the node
alone, and only ``READ_BUF_SLOTS`` limits the host reads in flight.

The dispatch keeps one side table entry per tracker entry, and each channel
keeps linked per-host and background queues. A host keeps the grant while it
has ops and has used fewer grants in a row than its weight. A read that finds
the read queues empty and a slot free (a scrub read needs none) bypasses the
queue, so ``pipe_disp_valid`` in cycle j gives ``media_arvalid`` in cycle j+1.
Writes always pass through the queue, so AW leaves in cycle j+2 at the
earliest. W data is read from the write buffer when the AW is chosen and
passes a two-deep W FIFO, so W may lead AW. Background ops wait under the rule
of section Arbiters and background ops.

R is registered, and its data goes straight into a one-entry holding register
of its host, so the DRS can leave in cycle j+2 after the R handshake. The
response stage keeps per-host ready lists of read-buffer slots, and two-deep
per-host FIFOs for the local NDRs and DRSs of the pipeline. Refills of the
holding registers are chosen from registered state only, for timing, so a host
with a backlog drains from the read buffer at one DRS every two cycles, while
the bypass path runs at one per cycle.

R and B errors can arrive in one cycle, so dispatch queues up to four error
records. Poison on a background read is logged as ``SRC_SCRUB`` with
``ERR_SCRUB_POISON``. The queued-op count (``disp_level_queued``) goes to the
level unit.

``lpc_media_dispatch`` itself holds the two ``lpc_media_queues``, the bypass
and issue decisions and the queued-op count. The rest is split along the data
paths into four modules, which ``make pnr`` lays out on their own and places
as macros in the dispatch.

======================== ===============================================================
Module                   Contents
======================== ===============================================================
``lpc_media_side``       side table (host, tag, line, poison and background of every
                         entry) with its read ports for AR and the read-buffer slot, for
                         AW, and for the R and B records
``lpc_media_read``       AR register, slot-to-entry table, read order per ID, R
                         register, read completions and the drop of scrub read data
``lpc_media_write``      AW register, W FIFO, write order per ID, B register and write
                         completions
``lpc_media_records``    error-record queue and the record register towards ``lpc_ras``
======================== ===============================================================

The read ports of the side table are AND-OR selects from a one-hot decode of
the entry rather than indexed reads, which synthesize to far more cells. In
the reduced build ``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_media_side``
gave 24,450 cells with the selects and 37,492 with indexed reads.

The linked FIFOs of the read and write order (``lpc_linked_fifos``) read the
successor of the popped head once, through one select on the popped node,
rather than once for every key. With one read per key ``lpc_media_read`` had
43,348 cells, and with one read it has 12,376 and meets the clock with
+706.7 ps alone (``make synth SYNTH_BUILD=reduced SYNTH_TOP=lpc_media_read``).

Arbiters and background ops
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lpc_home_arb`` gives P0 at most one op per cycle. Its sources, highest
first, are listed below. An op that needs a tracker entry is taken only in a
slot, which is a cycle with room beyond the claims of the ops in P1 to P4, no
held pipeline and no waiting configuration op.

=============================== ==============================================
Source                          Taken when
=============================== ==============================================
configuration op                the pipeline is empty, and it holds every other
                                source while it waits
urgent background op            its head has seen 32 picks of other sources
BIRSP                           lowest host first
replay                          the tracker offers one
host request                    an eligible FIFO head of a host with the
                                fewest recent takes, round robin among equals
background op                   no source above has an op
=============================== ==============================================

The AR and AW channels of ``lpc_media_dispatch`` each have an
``lpc_media_queues``, whose weighted round robin is given in the interface
specification (section Weighted arbitration). Its background queue ranks below
every host unless its head is urgent.

The home arbiter keeps a 9-bit take count per host, which gains one for each
request of that host taken into P0 and is halved every 128 cycles by a free
running timer. The counts of each pair of hosts are compared into a registered
matrix, and a host whose eligible head has a host with a smaller count beside
it is masked out before the round robin. The masked round robin keeps its
pointer, so among the hosts with the smallest count the order is unchanged.

Both arbiters count the wait of a background op in picks, never in cycles. A
pick of the home arbiter is an op that enters P0 (a configuration op is not a
pick). A pick of ``lpc_media_queues`` is an op loaded into the AR or AW
register, so each pick is one handshake on the port, in pick order. A read
that bypasses the queues is not a pick, and the background queue is empty
then. The rule is the same at both arbiters, with M = 32:

* The background head counts the picks given to other sources from the cycle
  it reaches the head. At the home these are BIRSPs, replays and host
  requests, and at a media channel they are host ops. The count restarts at
  zero when the head is picked or the background source has no op.
* After M picks the head is urgent and takes the next pick it can take, which
  at the home is the next slot.

Two bounds follow, whatever the rate of slots or of ``media_arready`` and
``media_awready``:

* A waiting background op is passed over by at most M = 32 picks. At the
  home only the picks made in slots count here, because BIRSPs and replays,
  which need no tracker entry, still go ahead while an urgent background op
  waits for room.
* While a host op waits, two background picks are at least M picks of other
  sources apart. A host op that waits through P picks of other sources
  therefore sees at most N = 1 + floor(P / M) background picks. At the home P
  is at most H - 1 host picks plus the BIRSPs and replays in the wait, so
  N = 1 when none of those come. At a media channel P is at most W (H - 1)
  with W = 15 the largest weight, so N = 1 + floor(15 (H - 1) / 32), which is
  2 for the four hosts of the default build and 4 for eight hosts.

A host op waits here when its FIFO head is eligible at the home (valid and not
held by a quota or reserve), or when its host's queue at a media channel holds
an op. No quota is checked at AR or AW, because ``lpc_media_dispatch`` ties
the ``host_ready`` input of both queues high. Under a saturating host load
each arbiter gives background one pick in 33.

The wait is counted in picks rather than cycles to keep the hosts' share. A
count of 32 cycles would let background take every pick once picks come less
often than once every 33 cycles, for example at a media port that accepts one
op in 51 cycles or at a home whose tracker is full of zero writes, and the
hosts there would wait without a bound.

The count and the urgent flag are flops, so the grant path reads one flop
for the rule. The grant of the cycle feeds only the enables of the count.

QoS in the home
~~~~~~~~~~~~~~~

``lpc_home_reserve`` applies the quota, reserve and pool rule of the interface
specification (section Tracker and read-buffer shares) to one resource, and
the home has one for the tracker entries and one for the read-buffer slots. It
counts the use of each host, a take at once and a free as it arrives, and the
units of background ops as one more class with a fixed reserve
(``BACKGROUND_RESERVE``, 1 for the tracker instance). Background ops take no
read-buffer slot, so the read-buffer instance has its background take and free
tied to 0. A registered flag says that background is below its reserve, and a
background take below it is not a pool draw. It keeps the applied reserve r'
of each host, which follows a lowered register at once and rises by one unit
per step. Each host has two registered flags, below its quota and below its
r', computed for both outcomes of the take from registered state, and the take
picks one. The pool is never searched or summed on the take path. Instead
max(u, r') of every host and the background use are registered, summed in
groups of four and then in total, and the capacity minus that sum is
registered as the pool base, four cycles after the events it holds. The pool
is open in the next cycle when the base exceeds the units drawn from the pool
in the last three cycles and in this one (takes above a reserve, background
takes and raise steps), so the registered ``pool_room`` flag never promises a
unit that is gone, and a free only reaches it late. A raise step and a draw on
the pool never share a cycle, because no host or background op draws while a
raise is pending. The arbiter's mask of a host is
``!(below quota && (below r' || pool open))``, an AND-OR of registered flags.

``lpc_home_quota`` feeds the tracker instance. The home builds the tracker
with ``ReqEntries`` = E + ``BgEntries`` request entries (``BgEntries`` = 1 in
the package), and the instance has the capacity E + 1 with a background
reserve of 1, so the hosts can hold E entries and background one more. The
reserve reset values, the reserve clamp of ``lpc_regs_qos`` and the load level
all use E. ``lpc_home_level`` gets the extra entry as ``SPARE_ENTRIES`` and
adds it to its registered free-entry limits, so a level is reached at the same
count of entries in use as in a home without the background entry. It adds a
request when the arbiter pops it and a background op when the arbiter takes
it, records the owner of an entry that P2 allocates to a new host request or
background op (replays and eviction entries own nothing), and subtracts freed
entries (``trk_fw_freed``, registered in the tracker) after a registered count
per owner in groups of eight and in total, so a free reaches the use four
cycles late and the pool eight cycles late.

``lpc_home_rbuf_quota`` feeds the read-buffer instance. A read takes its unit
when the arbiter pops it from a host FIFO, and the unit comes back when
``lpc_data_buf`` gives the slot back (a read-buffer read for the DRS or a
bypassed fill) or when the tracker forms the read's own DRS (a denial, or a
read whose dirty BIRSP data media refused). The frees are registered once more
before the count. A forward takes its slot inside the unit of its read, so it
is not an event here.

The arbiter does not take a head of a host whose ``quota_arb_full`` is set,
nor a read head whose ``rquota_arb_full`` is set, and it takes no background
op while ``quota_arb_bg_full`` is set (the tracker pool closed), without
resetting the background op's age. ``lpc_media_dispatch`` and ``lpc_data_buf``
check no quota at AR. The bound checkers check that the hosts and background
never hold or reserve more than the capacity, that every tracker entry of a
host request or background op and every read-buffer slot in use or host read
queued for AR is covered by a unit, that raise steps are single units and
never pass the register, and that every unit is back once the home has been
idle for eight cycles.

``lpc_regs_qos`` clamps a reserve write to the capacity minus the other hosts'
reserves. It registers the sum of each reserve bank and then the room each
host leaves to its own write, so the clamp is a compare and a select on
registered values. The APB port completes a transfer at most every third
cycle, so the room of a write already counts the write before it.

``lpc_home_level`` turns the thresholds into entry counts over three
registered steps (constant multiply, rounding, and the free-entry form of the
tracker limit), then compares the tracker's registered free count and the
dispatch queued count with one compare each and registers the level. The
dispatch also queues eviction and dirty-data writes, so its count can pass the
request entries, and the unit cuts the count to the request entries before the
compare. ``lpc_home_rsp`` puts that level on every NDR and DRS of the home.

Snoop filter rules
~~~~~~~~~~~~~~~~~~

The snoop filter and BI engine follow the rules that the protocol models
check, listed in full in the protocol models document (section Rules for the
snoop-filter RTL). Three of them shape the release points and the choice of a
victim:

* A read that received dirty BI data writes that data to media and releases
  its successor, and frees its tracker entry and write-buffer slot, only after
  the B response of that write. Otherwise the next read can issue its AR ahead
  of the AW and return the older media value.
* An eviction entry allocated at P3 becomes the tail of the victim line for
  every host op on that line still in P0 to P2, so those ops link behind it
  instead of starting unlinked.
* A victim is never taken from under older ops of its line. The eviction
  links as the tail of the victim line's chain and runs after every older
  entry of that line, as described below.

Ways, victims and the bounded wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A way holds the tag, the sharer vector, the exclusive bit, the busy bit (a BI
phase on its line is running) and the victim bit (the way is promised to an
eviction). Only RD S and RD E allocate a way. RD NC, WR, WRP, writebacks and
zero writes to a line that the filter does not track need no way, because no
host holds the line.

An op that needs a way for line L at its turn (P3) takes, in this order, the
way that already holds L, an invalid way, or a victim. A victim is any way of
the set whose victim bit is clear, preferring one that is not busy. The op
then does the following:

#. It takes an eviction entry X from the reserve (``EvictEntries`` = 4 per
   home, which no request may use) and sets the victim bit of the way, which
   keeps its tag and sharers. X records the op as the entry it hands the way
   to, and the op parks.
#. X is replayed with the victim line V and links at its own P2 exactly as a
   new op does. Every op on V that passed P2 before it (host ops, writebacks
   and zero writes alike) is older and runs first. Every op on V that passes
   P2 after it, and has no place on V's chain yet, links behind it. A replay
   keeps the place it has.
#. Ops on V ahead of X are served on the way as usual. An op that removes the
   last sharer of a way whose victim bit is set leaves the way valid with no
   sharers instead of freeing it, so no other op can take it.
#. At its turn X sends a BI to every sharer of the way. At its last BI
   response, or at once when the way has no sharer, X rewrites the way as
   {tag L, no sharers, exclusive 0, busy 0, victim 0} and wakes the parked op.
   Any dirty data is written to V through the background dispatch queue, and
   X releases its successor on V at that write's B response, or at its last
   BI response when no data came back dirty.
#. The parked op replays and finds L tracked. No other op can take the way
   first, because every later op on L is behind the parked op in L's chain,
   and a later victim choice of the way links its eviction behind the parked
   op on L.

A parked op that holds an eviction is woken only by the hand-over of that
eviction. No other event (a way becoming invalid, another eviction ending)
wakes it, so a line is never held by two ways.

At most ``EvictEntries`` ways of a home have the victim bit set, and
``EvictEntries`` is less than 16, so a victim always exists, even when every
way of the set is busy with a BI. With 8 request slots and 4 eviction entries
at most 12 ways of a set are busy or promised, so the idle way is always found
first and a busy way is taken only if the slot counts grow. The reset walk of
the snoop filter clears every way, including the victim bits, before the first
set read.

BI slots and wait queues
~~~~~~~~~~~~~~~~~~~~~~~~

One BI slot covers every target of one line, so an op in its BI phase holds
exactly one slot however many hosts it invalidates. The eight request slots
serve request ops, and eviction entry k owns slot 8 + k, so an eviction never
waits for a slot. Two wait queues keep tracker entries in arrival order, one
for request slots and one for eviction entries. An op that needs a resource
that is taken, or finds its queue not empty, joins the queue and parks. When
the resource is free, the head is woken and one unit is held for it until its
replay leaves P3, whether or not it still needs it. The next head is woken in
a later cycle. An op therefore keeps its place until its turn takes the
resource or needs none, and no younger op can take a unit that is held.

Bound on the wait
~~~~~~~~~~~~~~~~~

The bound needs three orders, which the design keeps: replays leave the
tracker round robin among the woken entries, request slots and eviction
entries are granted in queue order, and a background op that has seen 32
picks of other sources takes the next slot at P0 and the next pick at
dispatch (section Arbiters and background ops). In the terms below, N is
the number of tracker entries of the home, R = N - 4 the request entries, H
the number of hosts and S = 12 the BI slots.

* One replay, from its wake to its turn at P3, waits for at most the BIRSPs
  that can be outstanding (S + H (N - 1)), the other woken entries ahead of
  it at up to 3 cycles each (a P1 stall on a shared set), 4 cycles of its own
  and the background picks among them (at most one, then one per 32 other
  picks):
  T_rp <= S + H (N - 1) + 3 (N - 1) + 4 + 1 + floor(T_rp / 32).
* One entry ahead of the eviction on V needs T_e <= T_rp + T_slot + T_bi +
  T_med, where T_slot is its wait in the slot queue, T_bi one BI round trip and
  T_med its media time behind up to N - 1 other media ops of the home (a BI
  round trip more and a write for a read served from dirty data).
* The parked op waits T_park <= (R - 1) T_e + (T_rp + T_bi) for X + T_rp for
  itself.
* An op at position q of the eviction queue waits in addition
  q T_rp + ceil(q / 4) ((R - 1) T_e + T_rp + T_bi + T_wr), where T_wr is an
  eviction's dirty write behind up to N - 1 media ops. The first term is
  there because each queue holds one unit at a time, so the heads ahead are
  woken one replay apart even when several units are free. The slot queue is
  bounded in the same way with T_bi in place of the eviction time.

Every term is finite and none grows with the number of requests that reach
the home after the op parks, which is the property that a proof of freedom
from starvation needs. The pipeline and message models check the part of it
that they contain as a count. While an entry waits for a way, at most
``2 x REQ_ENTRIES - 1`` other entries of the model take their turn. The wait
queues, several sets and several eviction entries are not in the models.

Shared ops in the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``FEATURE_SF`` every op whose extent has the shared bit reads its
snoop-filter set at P1, except denied ops and scrub reads. The firewall gives
the shared bit for replays, BI responses and evictions as well, because it is
looked up from the op's line. An op that must wait for its set holds P1, and
while it does the P0 lookups are repeated with its line, so its firewall and
hazard results are current when it moves on. The arbiter takes no op while
P1 is held.

A shared op that starts at P2, or a shared replay that has not had its turn,
takes its turn at P3 instead of issuing at P2. The result either issues the
media op from P3, launches BIs (the entry waits in state BI), parks the entry,
or ends a stale writeback with its NDR. The tracker applies the outcome one
cycle later, at P4, and P2 sees the releases it causes in the same way as the
media completions. An op that issues at P3 and one that issues at P2 can meet
in one cycle. The P3 op goes first and the P2 op waits one cycle in a skid
register, so a conflict-free shared read reaches ``media_arvalid`` one cycle
after a private read (9 cycles from ``host_req_valid``).

At the end of its BI phase the owner entry is replayed with its turn marked
done, and the replay issues its media op at P2. A read that received dirty
data first writes that data from its write-buffer slot to media (with WUSER
poison if the BIRSP was poisoned) and, after the B response, reads the line
again, so its DRS carries the data and poison of the dirty BIRSP and its
successor is released after both. If that B response is an error, the line is
not read again, because media would return the data that the BIRSP replaced.
The entry is released at once and answered through ``pipe_rsp_drs`` with zero
data and poison. Reads behind a write on a shared line are not forwarded. A
BIRSP's dirty data is written at P2 into the write-buffer
slot of its owner when the owner is a read or an eviction, and dropped when
the owner is a full write or a zero write. Under a partial write it goes to
the write-buffer slot of its BI slot (slot ``HOME_ENTRIES + s`` for request
slot s, so the write buffer has eight slots more than the tracker). The
partial write first writes that full line to media, with WUSER poison if
the BIRSP was poisoned, and then, after its B response, its own bytes with
WUSER 0, so media ends with the partial write merged over the dirty data and
a partial write with every mask bit set clears the line's poison. The BI slot
stays taken until that first write is done.

The eviction entries are ``EvictEntries`` = 4 tracker entries per home above
the request entries, so the tracker of a home has
``home_entries(TRACKER_ENTRIES, NUM_MEDIA) + 4`` entries. Section Ways,
victims and the bounded wait describes how an eviction takes one.

Snoop filter unit
~~~~~~~~~~~~~~~~~

``lpc_snoop_filter`` holds the ways of one home in a 1R1W RAM wrapper of
``SF_SETS`` words, one word per set with its 16 ways. ``SF_SETS`` is
``SF_ENTRIES / NUM_MEDIA / 16`` rounded down to a power of two. The set index
is the low ``log2(SF_SETS)`` bits of the port-local line number, and the tag
is the rest of it.

================ ============================== ==================================================
Way field        Width                          Meaning
================ ============================== ==================================================
``valid``        1                              the way tracks a line
``tag``          ``LINE_W - log2(SF_SETS)``     line number above the set index
``sharers``      ``NUM_HOSTS``                  hosts that may hold the line
``excl``         1                              the single sharer may hold the line dirty
``busy``         1                              a BI phase on the line is running
``victim``       1                              the way is promised to an eviction
================ ============================== ==================================================

After reset the unit writes every set with zeros, one set per cycle, and
keeps ``sf_pipe_ready`` low until it has finished. While it is low every read
stalls. The set is read at P1 when ``pipe_sf_read_p1`` is high and
``sf_pipe_stall_p1`` is low, the 16 tags are compared at P2 and registered,
the decision is made at P3 from those registers, and the set is written at P4
when the turn changed a way. A turn that changes no way (a read of an
untracked line that needs no way, a stale writeback, a park or a wait for a
slot) writes nothing. A read stalls while an op that read the same set is in
P2 or P3, or while P4 writes that set, so a P4 stage that writes nothing does
not stall it. The unit keeps its own copy of which stages hold a set read,
so an op that reads at P1 must leave P1 in the same cycle and pass P2 and P3
in the two cycles that follow.

============================ ====== ================= ============================================
Port                         Dir    Type              Meaning
============================ ====== ================= ============================================
``clk``, ``rst_n``           in     logic             clock and reset
``sf_pipe_ready``            out    logic             the reset walk has finished
``pipe_sf_read_p1``          in     logic             the op in P1 is on a shared extent and needs
                                                      its set
``pipe_sf_line_p1``          in     ``LINE_W`` bits   its port-local line number
``sf_pipe_stall_p1``         out    logic             hold the op in P1 this cycle, combinational
                                                      from ``pipe_sf_read_p1`` and the line
``pipe_sf_turn_p3``          in     logic             the op in P3 takes its turn, so the result
                                                      is used and the set is written at P4
``pipe_sf_op_p3``            in     ``sf_op_t``       the kind of turn and its arguments
``sf_pipe_result_p3``        out    ``sf_result_t``   the decision, combinational from the P3
                                                      registers and ``pipe_sf_op_p3``
============================ ====== ================= ============================================

``sf_op_t`` carries ``kind`` (``sf_kind_e``), the requesting or answering
``host``, and for a BI response the ``owner_kind`` and ``owner_host`` of the
slot's owner and ``last`` (no other target of the slot is pending). For an
eviction it carries ``hand_line``, the line of the entry that waits for the
way. ``evict_ok`` and ``bi_ok`` say that the BI engine has an eviction entry
or a BI slot for this op. The table gives the decision, where h is the host of
the op, S the sharers of the way that holds the line and "tracked" means such
a way exists.

=========================== ==================================== ============================================
Kind                        Condition                            Result and way update
=========================== ==================================== ============================================
``SF_RD_NC``, ``SF_RD_S``   tracked, ``excl``, h not in S        BI to S
``SF_RD_S``                 tracked otherwise                    S gets h, ``excl`` cleared
``SF_RD_E``, ``SF_WR``      tracked, S has hosts other than h    BI to S without h
``SF_RD_E``                 tracked otherwise                    S = {h}, ``excl`` set
``SF_WR`` (WR and WRP)      tracked otherwise                    S keeps only h, ``excl`` cleared, way
                                                                 invalid if S is empty and ``victim`` clear
``SF_RD_S``, ``SF_RD_E``    not tracked, an invalid way          the way gets the line, S = {h}, ``excl``
                                                                 set for RD E
``SF_RD_S``, ``SF_RD_E``    not tracked, no invalid way,         ``evict``, ``park`` and ``victim_line``,
                            ``evict_ok``                         and the victim way (lowest way without
                                                                 ``victim`` and not busy, else lowest
                                                                 without ``victim``) gets ``victim``
``SF_RD_S``, ``SF_RD_E``    not tracked, no invalid way,         ``park``
                            no ``evict_ok``
``SF_WB``                   tracked, ``excl``, S = {h}           ``owner``, S emptied, way invalid unless
                                                                 ``victim``
``SF_WB``                   otherwise                            stale writeback, no change
``SF_ZERO``                 tracked, S not empty                 BI to S
``SF_ZERO``                 tracked, S empty                     way invalid unless ``victim``
``SF_EVICT``                S not empty                          BI to S
``SF_EVICT``                S empty                              ``handover``, and the way becomes
                                                                 {``hand_line``, S empty}
``SF_BIRSP``                always                               h leaves S, ``excl`` cleared if S is
                                                                 empty, and with ``last``, ``busy`` cleared and
                                                                 the owner's row above applied as if it had
                                                                 no BI to send
=========================== ==================================== ============================================

A result with BIs sets ``bi``, ``targets`` and the way's ``busy`` bit. When a
request op (any kind but ``SF_EVICT``) needs BIs and ``bi_ok`` is low, the
result has ``slot_wait`` instead and the way is not changed. ``SF_RD_NC``,
``SF_WR``, ``SF_WB`` and ``SF_ZERO`` on a line that is not tracked change
nothing. ``tracked`` is reported for every kind.

BI engine unit
~~~~~~~~~~~~~~

``lpc_bi_engine`` has ``BiSlots`` = 12 slots per home. Slots 0 to 7 serve
request ops in their BI phase, and slots 8 to 11 belong to the four eviction
entries of the reserve, one each. A slot holds the line, the pending and the
not yet sent targets, the owner entry with its kind and host, the dirty and
poison flags of the answers, and for an eviction the line and entry it hands
the way to. The BI id of a BIREQ is {home, slot}. The engine also keeps the
two wait queues of section BI slots and wait queues.

Only request entries wait, and an entry waits in at most one queue at a time.
Each queue is therefore ``WAIT_ENTRIES`` deep, the request entries of the home
(the host entries and the background entry). Eviction entries never queue,
because each owns its slot and needs no way. A home of the default build has
two queues of 65 x 7 bits in flops. The one-port home of 2,048 entries (the
``home2048`` test build) has two queues of 2,049 x 12 bits, and each tiles
onto 17 ``fakeregfile_128x64`` macros. The bound checker asserts that a push
never finds its queue full, that only request entries are pushed and that no
entry is pushed while it already waits.

=================================== ====== ================= =============================================
Port                                Dir    Type              Meaning
=================================== ====== ================= =============================================
``clk``, ``rst_n``                  in     logic             clock and reset
``pipe_bi_entry_p3``                in     ``ENTRY_W`` bits  tracker entry of the op in P3
``pipe_bi_turn_p3``                 in     logic             the op in P3 takes its turn
``bi_pipe_slot_ok_p3``              out    logic             a request slot may be taken by this op
``bi_pipe_evict_ok_p3``             out    logic             an eviction entry may be taken by this op
``bi_pipe_free_slot_p3``            out    slot index        the request slot to launch in
``bi_pipe_evict_slot_p3``           out    slot index        the eviction slot to reserve
``pipe_bi_evict_valid_p3``          in     logic             reserve ``bi_pipe_evict_slot_p3``
``pipe_bi_evict_line_p3``           in     ``LINE_W`` bits   victim line
``pipe_bi_evict_hand_line_p3``      in     ``LINE_W`` bits   line of the parked entry
``pipe_bi_evict_hand_entry_p3``     in     ``ENTRY_W`` bits  the parked entry
``pipe_bi_launch_valid_p3``         in     logic             start a BI phase
``pipe_bi_launch_p3``               in     ``bi_launch_t``   slot, line, targets, owner entry, kind, host,
                                                             and ``merge`` for a partial write
``pipe_bi_wait_valid_p3``           in     logic             queue the op in P3
``pipe_bi_wait_way_p3``             in     logic             1 for the eviction queue, 0 for slots
``home_xbar_bireq_valid``           out    logic             BIREQ this cycle, only to a host whose ready
                                                             flag is high
``home_xbar_bireq``                 out    ``bireq_msg_t``   the BIREQ
``xbar_home_bireq_ready[h]``        in     logic             room for one BIREQ to host h
``arb_bi_rsp_id_p0``                in     ``bi_id_t``       id of the BIRSP entering P0
``bi_arb_rsp_line_p0``              out    ``LINE_W`` bits   its slot's line, for the set read
``pipe_bi_rsp_valid_p2``            in     logic             a BIRSP is in P2
``pipe_bi_rsp_id_p2``               in     ``bi_id_t``       its id
``pipe_bi_rsp_host_p2``             in     host index        the host that answered
``pipe_bi_rsp_line_p2``             in     ``LINE_W`` bits   the line it looked up at P0
``bi_pipe_rsp_data_p2``             out    logic             keep its dirty data, because P3 will take
                                                             the BIRSP and the owner is a read, an
                                                             eviction or a partial write
``bi_pipe_rsp_wbuf_p2``             out    tracker index     write-buffer slot for that data (the owner
                                                             entry, or ``BUF_BASE`` + slot under a
                                                             partial write)
``pipe_bi_slot_p3``                 in     slot index        slot whose eviction record is looked up
``bi_pipe_hand_line_p3``            out    ``LINE_W`` bits   line the eviction hands its way to
``bi_pipe_hand_entry_p3``           out    ``ENTRY_W`` bits  the parked entry it wakes
``pipe_bi_rsp_valid_p3``            in     logic             a BIRSP is in P3
``pipe_bi_rsp_id_p3``               in     ``bi_id_t``       its id
``pipe_bi_rsp_host_p3``             in     host index        the host that answered
``pipe_bi_rsp_dirty_p3``            in     logic             it carries data
``pipe_bi_rsp_poison_p3``           in     logic             the data is poisoned
``bi_pipe_rsp_expected_p3``         out    logic             the BIRSP is taken, as decided at its P2
``bi_pipe_rsp_last_p3``             out    logic             no other target of the slot is pending
``bi_pipe_rsp_owner_kind_p3``       out    ``sf_kind_e``     owner's kind
``bi_pipe_rsp_owner_host_p3``       out    host index        owner's host
``bi_pipe_rsp_owner_p3``            out    ``ENTRY_W`` bits  owner's entry
``bi_trk_done_valid``               out    logic             a BI phase ended, one cycle after the P3 of
                                                             its last BIRSP
``bi_trk_done_entry``               out    ``ENTRY_W`` bits  its owner
``bi_trk_done_dirty``               out    logic             an answer carried data
``bi_trk_done_poison``              out    logic             that data was poisoned
``bi_trk_done_evict``               out    logic             the owner is an eviction entry
``bi_trk_done_hand_entry``          out    ``ENTRY_W`` bits  the parked entry to wake
``bi_trk_done_slot``                out    slot index        the slot that ended
``trk_bi_evict_free_valid``         in     logic             an eviction entry was freed
``trk_bi_evict_free_slot``          in     slot index        its slot
``trk_bi_data_free_valid``          in     logic             the dirty data under a partial write is
                                                             on media
``trk_bi_data_free_slot``           in     slot index        its request slot, which is freed
``bi_trk_wake_valid``               out    logic             a queued entry may replay, one per cycle
``bi_trk_wake_entry``               out    ``ENTRY_W`` bits  the entry
=================================== ====== ================= =============================================

The parameters are ``NUM_HOSTS``, ``LINE_W``, ``ENTRY_W`` (the tracker index
width of the home), ``WAIT_ENTRIES`` (the request entries of the home, set by
``lpc_home_pipe_sf``) and ``BUF_BASE`` (the first write-buffer slot above the
tracker entries). The home number arrives on the input ``top_home_index``,
tied to a constant by ``lpc_top``, so that every home of a build is one
module in a hierarchical synthesis.

The engine decides at P2 whether P3 takes a BIRSP, and registers the result. A
BIRSP is taken when its slot is running, waits on the answering host and holds
the line that the BIRSP looked up at P0. The answer at P3 in the same cycle is
counted in, because it may clear the host or end the slot. A slot launched at
P3 while the BIRSP is in P2 was not running at P2, so an answer that reaches
P2 in the cycle of its slot's launch is dropped. Deciding at P2 keeps the
write of dirty data at P2 and the take at P3 in agreement, and it keeps the P3
take to one flop. A BIRSP that is not taken is dropped. It changes no slot and
no way, writes no data, and the pipeline logs an ``ERR_BI_UNEXPECTED`` record
for it with address 0. A taken dirty BIRSP with poison set makes the pipeline
log an ``ERR_BI_POISON`` record with the slot's line. Both records leave P3
through the home's record register, one per cycle at most, because P3 holds
one op. A request slot is free again after its last BIRSP, except under a
partial write that got dirty data, where it is freed by
``trk_bi_data_free_valid``. An eviction slot stays taken until
``trk_bi_evict_free_valid`` names it, because the eviction entry may still be
writing dirty data. The dirty data itself does not pass through the engine.
The pipeline writes it into the write-buffer slot of the owner entry at P2 of
the BIRSP.
