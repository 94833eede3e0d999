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
  localparam int unsigned ReqPayloadW = MaskW + DataW;
  localparam int unsigned ReqControlW = $bits(dec_req_t) - ReqPayloadW;

  // Decoder table
  logic       [ NUM_DECODERS-1:0]             committed_q;
  dec_entry_t [ NUM_DECODERS-1:0]             entry_q;
  logic                                       commit_table_write;
  logic                                       commit_table_clear;
  logic       [    DecIndexW-1:0]             commit_table_index;
  dec_entry_t                                 commit_table_entry;

  // Stage one
  logic       [ NUM_DECODERS-1:0]             hit_d1;
  dec_entry_t                                 entry_d1;
  logic       [     HpaLineW-1:0]             sum_d1;
  logic       [         RowW-1:0]             shifted_d1;
  logic                                       valid_d1_q;
  logic                                       miss_d1_q;
  host_req_t                                  req_d1_q;
  logic       [         RowW-1:0]             row_d1_q;
  logic       [MaxChunkShift-1:0]             low_d1_q;
  gran_e                                      gran_d1_q;
  logic       [    WayShiftW-1:0]             shift_d1_q;
  logic                                       mod3_d1_q;
  logic       [      MaxWays-1:0][MediaW-1:0] targets_d1_q;
  logic                                       ready_d1;

  // Stage two
  // The quotient fits the port line width because commit bounds the DPA range
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [         RowW-1:0]             third_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [              1:0]             rem3_d2;
  logic       [    PortLineW-1:0]             row_d2;
  logic       [              1:0]             rem_d2;
  logic       [         PosW-1:0]             pos_d2;
  logic       [    PortLineW-1:0]             line_d2;
  meta_e                                      meta_d2;
  logic       [        MaskW-1:0]             mask_d2;
  logic                                       valid_d2_q;
  logic                                       miss_d2_q;
  dec_req_t                                   req_d2_next;
  dec_req_t                                   req_d2_q;
  logic       [  ReqControlW-1:0]             req_d2_control_q;
  logic       [  ReqPayloadW-1:0]             req_d2_payload_q;
  logic       [     HpaLineW-1:0]             hpa_d2_q;
  logic                                       ready_d2;
  logic                                       local_d2;
  logic                                       read_d2;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (commit_table_write) begin
      entry_q[commit_table_index] <= commit_table_entry;
    end
  end

  // Match and offset the address
  always_comb begin
    entry_d1 = '0;
    sum_d1   = '0;
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      hit_d1[d] = committed_q[d] &&
                  (port_dec_req.addr >= entry_q[d].hpa_base) &&
                  ({1'b0, port_dec_req.addr} < entry_q[d].hpa_limit);
      if (hit_d1[d]) begin
        entry_d1 = entry_d1 | entry_q[d];
        sum_d1   = sum_d1 | (port_dec_req.addr + entry_q[d].add_const);
      end
    end
    shifted_d1 = RowW'(sum_d1 >> (gran_lines_shift(entry_d1.gran) + ShiftW'(entry_d1.way_shift)));
  end

  assign ready_d2 = !valid_d2_q || (local_d2 ? (read_d2 ? port_dec_drs_ready : port_dec_ndr_ready)
                                             : !full_ext[req_d2_q.home]);
  assign ready_d1 = !valid_d1_q || ready_d2;
  assign dec_port_req_ready = ready_d1;

  // Stage one registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1_q <= 1'b0;
    end else if (ready_d1) begin
      valid_d1_q <= port_dec_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_d1 && port_dec_req_valid) begin
      miss_d1_q    <= (hit_d1 == '0) || (port_dec_req.opcode == OP_RSV);
      req_d1_q     <= port_dec_req;
      row_d1_q     <= shifted_d1;
      low_d1_q     <= sum_d1[MaxChunkShift-1:0];
      gran_d1_q    <= entry_d1.gran;
      shift_d1_q   <= entry_d1.way_shift;
      mod3_d1_q    <= entry_d1.mod3;
      targets_d1_q <= entry_d1.targets;
    end
  end

  lpc_div3 #(
    .WIDTH(RowW)
  ) u_row_div3 (
    .dividend (row_d1_q),
    .quotient (third_d2),
    .remainder(rem3_d2)
  );

  // Pick target and local line
  always_comb begin
    logic [PosW-1:0] chunk_bits;
    row_d2 = PortLineW'(mod3_d1_q ? third_d2 : row_d1_q);
    rem_d2 = mod3_d1_q ? rem3_d2 : 2'd0;
    chunk_bits = PosW'(low_d1_q >> gran_lines_shift(gran_d1_q));
    pos_d2 = (PosW'(rem_d2) << shift_d1_q) | (chunk_bits & ~({PosW{1'b1}} << shift_d1_q));
    line_d2 = (row_d2 << gran_lines_shift(gran_d1_q)) |
      (PortLineW'(low_d1_q) & ~({PortLineW{1'b1}} << gran_lines_shift(gran_d1_q)));
    meta_d2 = req_d1_q.meta;
    if ((req_d1_q.opcode == OP_RD && req_d1_q.meta == META_WB) ||
        (req_d1_q.opcode != OP_RD && (req_d1_q.meta == META_S || req_d1_q.meta == META_E))) begin
      meta_d2 = META_NC;
    end
    mask_d2 = (req_d1_q.opcode == OP_WR) ? '1 : req_d1_q.mask;
  end

  // Stage two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2_q <= 1'b0;
    end else if (ready_d2) begin
      valid_d2_q <= valid_d1_q;
    end
  end

  assign req_d2_next = '{
      host: host_id,
      tag: req_d1_q.tag,
      opcode: req_d1_q.opcode,
      meta: meta_d2,
      home: targets_d1_q[pos_d2],
      line: LocalLineW'(line_d2),
      mask: mask_d2,
      data: req_d1_q.data
    };

  // Reset the miss flag and the fields above the payload, which route the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_d2_q        <= 1'b0;
      req_d2_control_q <= '0;
    end else if (ready_d2 && valid_d1_q) begin
      miss_d2_q        <= miss_d1_q;
      req_d2_control_q <= req_d2_next[ReqPayloadW+:ReqControlW];
    end
  end

  always_ff @(posedge clk) begin
    if (ready_d2 && valid_d1_q) begin
      hpa_d2_q         <= req_d1_q.addr;
      req_d2_payload_q <= req_d2_next[ReqPayloadW-1:0];
    end
  end

  assign req_d2_q = {req_d2_control_q, req_d2_payload_q};

  // Route or answer locally
  always_comb begin
    full_ext = '0;
    full_ext[NUM_MEDIA-1:0] = xbar_dec_req_full;
  end

  assign local_d2 = miss_d2_q;
  assign read_d2 = (req_d2_q.opcode == OP_RD);
  assign dec_xbar_req_valid = valid_d2_q && !local_d2 && !full_ext[req_d2_q.home];
  assign dec_xbar_req = req_d2_q;
  assign dec_port_ndr_valid = valid_d2_q && local_d2 && !read_d2;
  assign dec_port_drs_valid = valid_d2_q && local_d2 && read_d2;
  assign dec_port_local_tag = req_d2_q.tag;

  assign local_fire = (dec_port_ndr_valid && port_dec_ndr_ready) ||
                      (dec_port_drs_valid && port_dec_drs_ready);
  assign local_err = '{
      source: SRC_DECODE,
      kind: (req_d2_q.opcode == OP_RSV) ? ERR_BAD_OPCODE : ERR_DECODE_MISS,
      host: host_id,
      tag: req_d2_q.tag,
      port: '0,
      addr: {hpa_d2_q, LineOffsetW'(0)}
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
