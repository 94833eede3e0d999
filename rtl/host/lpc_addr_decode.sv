// Host address decode

module lpc_addr_decode
  import lpc_pkg::*;
  import lpc_host_pkg::*;
#(
  parameter int unsigned NUM_MEDIA     = 8,
  parameter int unsigned NUM_DECODERS  = 8,
  parameter int unsigned MEDIA_EXTENTS = 256,
  parameter int unsigned EXTENT_SHIFT  = 28
) (
  input logic             clk,
  input logic             rst_n,
  input logic [HostW-1:0] host_id,

  // Decoder commands
  input  logic        regs_dec_cfg_valid,
  input  dec_cfg_t    regs_dec_cfg,
  output logic        dec_regs_cfg_done,
  output dec_status_e dec_regs_cfg_status,

  // Requests from the host port
  input  logic      port_dec_req_valid,
  input  host_req_t port_dec_req,
  output logic      dec_port_req_ready,

  // Decoded requests to the crossbar
  output logic                     dec_xbar_req_valid,
  output dec_req_t                 dec_xbar_req,
  input  logic     [NUM_MEDIA-1:0] xbar_dec_req_full,

  // Local responses for misses
  output logic            dec_port_ndr_valid,
  output logic            dec_port_drs_valid,
  output logic [TagW-1:0] dec_port_local_tag,
  input  logic            port_dec_ndr_ready,
  input  logic            port_dec_drs_ready,

  // Reverse decode
  input  logic        port_dec_bireq_valid,
  input  bireq_msg_t  port_dec_bireq,
  output logic        dec_port_bireq_ready,
  output logic        dec_port_bireq_valid,
  output host_bireq_t dec_port_bireq,
  input  logic        port_dec_bireq_ready,
  output logic        dec_port_birsp_valid,
  output birsp_msg_t  dec_port_birsp,
  input  logic        port_dec_birsp_ready,

  // Error records
  output logic     dec_ras_err_valid,
  output err_rec_t dec_ras_err
);

  // Simulate apart from the parent to keep the generated code short
  /*verilator no_inline_module*/

  localparam int unsigned DecIndexW = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1;
  localparam int unsigned PortLineW = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS) - LineOffsetW;
  localparam int unsigned RowW = PortLineW + 2;
  localparam int unsigned PosW = $clog2(MaxWays);

  // Decoder table
  logic       [ NUM_DECODERS-1:0]             committed_q;
  dec_entry_t [ NUM_DECODERS-1:0]             entry_q;
  logic                                       commit_table_write;
  logic                                       commit_table_clear;
  logic       [    DecIndexW-1:0]             commit_table_index;
  dec_entry_t                                 commit_table_entry;

  // Stage one
  logic       [ NUM_DECODERS-1:0]             d1_hit;
  dec_entry_t                                 d1_entry;
  logic       [     HpaLineW-1:0]             d1_sum;
  logic       [         RowW-1:0]             d1_shifted;
  logic                                       d1_valid_q;
  logic                                       d1_miss_q;
  host_req_t                                  d1_req_q;
  logic       [         RowW-1:0]             d1_row_q;
  logic       [MaxChunkShift-1:0]             d1_low_q;
  gran_e                                      d1_gran_q;
  logic       [    WayShiftW-1:0]             d1_shift_q;
  logic                                       d1_mod3_q;
  logic       [      MaxWays-1:0][MediaW-1:0] d1_targets_q;
  logic                                       d1_ready;

  // Stage two
  // The quotient fits the port line width because commit bounds the DPA range
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [         RowW-1:0]             d2_third;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [              1:0]             d2_rem3;
  logic       [    PortLineW-1:0]             d2_row;
  logic       [              1:0]             d2_rem;
  logic       [         PosW-1:0]             d2_pos;
  logic       [    PortLineW-1:0]             d2_line;
  meta_e                                      d2_meta;
  logic       [        MaskW-1:0]             d2_mask;
  logic                                       d2_valid_q;
  logic                                       d2_miss_q;
  dec_req_t                                   d2_req_q;
  logic       [     HpaLineW-1:0]             d2_hpa_q;
  logic                                       d2_ready;
  logic                                       d2_local;
  logic                                       d2_read;
  logic       [     MaxMedia-1:0]             full_ext;

  // Error records
  logic                                       local_fire;
  err_rec_t                                   local_err;
  logic                                       reverse_err_valid;
  err_rec_t                                   reverse_err;
  logic                                       err_valid_q;
  err_rec_t                                   err_q;

  lpc_dec_commit #(
    .NUM_MEDIA    (NUM_MEDIA),
    .NUM_DECODERS (NUM_DECODERS),
    .MEDIA_EXTENTS(MEDIA_EXTENTS),
    .EXTENT_SHIFT (EXTENT_SHIFT)
  ) u_commit (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dec_cfg_valid (regs_dec_cfg_valid),
    .regs_dec_cfg       (regs_dec_cfg),
    .dec_regs_cfg_done  (dec_regs_cfg_done),
    .dec_regs_cfg_status(dec_regs_cfg_status),
    .table_committed    (committed_q),
    .table_entry        (entry_q),
    .commit_table_write (commit_table_write),
    .commit_table_clear (commit_table_clear),
    .commit_table_index (commit_table_index),
    .commit_table_entry (commit_table_entry)
  );

  // Commit and uncommit decoders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
    end else if (commit_table_write || commit_table_clear) begin
      committed_q[commit_table_index] <= commit_table_write;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_table_write) begin
      entry_q[commit_table_index] <= commit_table_entry;
    end
  end

  // Match and offset the address
  always_comb begin
    d1_entry = '0;
    d1_sum   = '0;
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      d1_hit[d] = committed_q[d] &&
                  (port_dec_req.addr >= entry_q[d].hpa_base) &&
                  ({1'b0, port_dec_req.addr} < entry_q[d].hpa_limit);
      if (d1_hit[d]) begin
        d1_entry = d1_entry | entry_q[d];
        d1_sum   = d1_sum | (port_dec_req.addr + entry_q[d].add_const);
      end
    end
    d1_shifted = RowW'(d1_sum >> (gran_lines_shift(d1_entry.gran) + ShiftW'(d1_entry.way_shift)));
  end

  assign d2_ready = !d2_valid_q || (d2_local ? (d2_read ? port_dec_drs_ready : port_dec_ndr_ready)
                                             : !full_ext[d2_req_q.home]);
  assign d1_ready = !d1_valid_q || d2_ready;
  assign dec_port_req_ready = d1_ready;

  // Stage one registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else if (d1_ready) begin
      d1_valid_q <= port_dec_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_ready && port_dec_req_valid) begin
      d1_miss_q    <= (d1_hit == '0) || (port_dec_req.opcode == OP_RSV);
      d1_req_q     <= port_dec_req;
      d1_row_q     <= d1_shifted;
      d1_low_q     <= d1_sum[MaxChunkShift-1:0];
      d1_gran_q    <= d1_entry.gran;
      d1_shift_q   <= d1_entry.way_shift;
      d1_mod3_q    <= d1_entry.mod3;
      d1_targets_q <= d1_entry.targets;
    end
  end

  lpc_div3 #(
    .WIDTH(RowW)
  ) u_row_div3 (
    .dividend (d1_row_q),
    .quotient (d2_third),
    .remainder(d2_rem3)
  );

  // Pick target and local line
  always_comb begin
    logic [PosW-1:0] chunk_bits;
    d2_row = PortLineW'(d1_mod3_q ? d2_third : d1_row_q);
    d2_rem = d1_mod3_q ? d2_rem3 : 2'd0;
    chunk_bits = PosW'(d1_low_q >> gran_lines_shift(d1_gran_q));
    d2_pos = (PosW'(d2_rem) << d1_shift_q) | (chunk_bits & ~({PosW{1'b1}} << d1_shift_q));
    d2_line = (d2_row << gran_lines_shift(d1_gran_q)) |
      (PortLineW'(d1_low_q) & ~({PortLineW{1'b1}} << gran_lines_shift(d1_gran_q)));
    d2_meta = d1_req_q.meta;
    if ((d1_req_q.opcode == OP_RD && d1_req_q.meta == META_WB) ||
        (d1_req_q.opcode != OP_RD && (d1_req_q.meta == META_S || d1_req_q.meta == META_E))) begin
      d2_meta = META_NC;
    end
    d2_mask = (d1_req_q.opcode == OP_WR) ? '1 : d1_req_q.mask;
  end

  // Stage two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
    end else if (d2_ready) begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_ready && d1_valid_q) begin
      d2_miss_q <= d1_miss_q;
      d2_hpa_q <= d1_req_q.addr;
      d2_req_q <= '{
        host: host_id,
        tag: d1_req_q.tag,
        opcode: d1_req_q.opcode,
        meta: d2_meta,
        home: d1_targets_q[d2_pos],
        line: LocalLineW'(d2_line),
        mask: d2_mask,
        data: d1_req_q.data
      };
    end
  end

  // Route or answer locally
  always_comb begin
    full_ext = '0;
    full_ext[NUM_MEDIA-1:0] = xbar_dec_req_full;
  end

  assign d2_local = d2_miss_q;
  assign d2_read = (d2_req_q.opcode == OP_RD);
  assign dec_xbar_req_valid = d2_valid_q && !d2_local && !full_ext[d2_req_q.home];
  assign dec_xbar_req = d2_req_q;
  assign dec_port_ndr_valid = d2_valid_q && d2_local && !d2_read;
  assign dec_port_drs_valid = d2_valid_q && d2_local && d2_read;
  assign dec_port_local_tag = d2_req_q.tag;

  assign local_fire = (dec_port_ndr_valid && port_dec_ndr_ready) ||
                      (dec_port_drs_valid && port_dec_drs_ready);
  assign local_err = '{
      source: SRC_DECODE,
      kind: (d2_req_q.opcode == OP_RSV) ? ERR_BAD_OPCODE : ERR_DECODE_MISS,
      host: host_id,
      tag: d2_req_q.tag,
      port: '0,
      addr: {d2_hpa_q, LineOffsetW'(0)}
    };

  lpc_dec_reverse #(
    .NUM_DECODERS (NUM_DECODERS),
    .MEDIA_EXTENTS(MEDIA_EXTENTS),
    .EXTENT_SHIFT (EXTENT_SHIFT)
  ) u_reverse (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_id             (host_id),
    .table_committed     (committed_q),
    .table_entry         (entry_q),
    .port_dec_bireq_valid(port_dec_bireq_valid),
    .port_dec_bireq      (port_dec_bireq),
    .dec_port_bireq_ready(dec_port_bireq_ready),
    .dec_port_bireq_valid(dec_port_bireq_valid),
    .dec_port_bireq      (dec_port_bireq),
    .port_dec_bireq_ready(port_dec_bireq_ready),
    .dec_port_birsp_valid(dec_port_birsp_valid),
    .dec_port_birsp      (dec_port_birsp),
    .port_dec_birsp_ready(port_dec_birsp_ready),
    .record_busy         (local_fire),
    .reverse_err_valid   (reverse_err_valid),
    .reverse_err         (reverse_err)
  );

  // Register the error record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= local_fire || reverse_err_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (local_fire || reverse_err_valid) begin
      err_q <= local_fire ? local_err : reverse_err;
    end
  end

  assign dec_ras_err_valid = err_valid_q;
  assign dec_ras_err       = err_q;

endmodule
