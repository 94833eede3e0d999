// Reverse decode from DPA to HPA

module lpc_dec_reverse
  import lpc_pkg::*;
  import lpc_host_pkg::*;
#(
  parameter int unsigned NUM_DECODERS  = 8,
  parameter int unsigned MEDIA_EXTENTS = 256,
  parameter int unsigned EXTENT_SHIFT  = 28
) (
  input logic             clk,
  input logic             rst_n,
  input logic [HostW-1:0] host_id,

  input logic       [NUM_DECODERS-1:0] table_committed,
  input dec_entry_t [NUM_DECODERS-1:0] table_entry,

  input  logic       port_dec_bireq_valid,
  input  bireq_msg_t port_dec_bireq,
  output logic       dec_port_bireq_ready,

  output logic        dec_port_bireq_valid,
  output host_bireq_t dec_port_bireq,
  input  logic        port_dec_bireq_ready,

  output logic       dec_port_birsp_valid,
  output birsp_msg_t dec_port_birsp,
  input  logic       port_dec_birsp_ready,

  input  logic     record_busy,
  output logic     reverse_err_valid,
  output err_rec_t reverse_err
);

  localparam int unsigned PortLineW = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS) - LineOffsetW;
  localparam int unsigned RowW = PortLineW + 2;
  localparam int unsigned PosW = $clog2(MaxWays);
  localparam int unsigned GranLineW = 8;

  // Stage one, match and position
  logic       [NUM_DECODERS-1:0]           match_hit;
  logic       [NUM_DECODERS-1:0][PosW-1:0] match_pos;
  dec_entry_t                              match_entry;
  logic       [        PosW-1:0]           match_pos_sel;
  logic       [   PortLineW-1:0]           match_rel;

  logic                                    r1_valid_q;
  logic                                    r1_hit_q;
  bireq_msg_t                              r1_msg_q;
  logic       [   PortLineW-1:0]           r1_rel_q;
  logic       [        PosW-1:0]           r1_pos_q;
  gran_e                                   r1_gran_q;
  logic       [   WayShiftW-1:0]           r1_shift_q;
  logic                                    r1_mod3_q;
  logic       [    HpaLineW-1:0]           r1_base_q;
  logic                                    r1_ready;

  // Stage two, row times ways
  logic       [        RowW-1:0]           row_lines;
  logic       [        RowW-1:0]           row_scaled;
  logic                                    r2_valid_q;
  logic                                    r2_hit_q;
  bireq_msg_t                              r2_msg_q;
  logic       [        RowW-1:0]           r2_row_q;
  logic       [        PosW-1:0]           r2_low_pos_q;
  logic       [   GranLineW-1:0]           r2_low_line_q;
  gran_e                                   r2_gran_q;
  logic       [   WayShiftW-1:0]           r2_shift_q;
  logic       [    HpaLineW-1:0]           r2_base_q;
  logic                                    r2_ready;

  // Stage three, HPA
  logic       [    HpaLineW-1:0]           offset_lines;
  logic                                    r3_valid_q;
  logic                                    r3_hit_q;
  // The host field names this host
  /* verilator lint_off UNUSEDSIGNAL */
  bireq_msg_t                              r3_msg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    HpaLineW-1:0]           r3_hpa_q;
  logic                                    r3_ready;

  // Match home and line
  always_comb begin
    match_entry   = '0;
    match_pos_sel = '0;
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      match_pos[d] = '0;
      for (int unsigned p = 0; p < MaxWays; p++) begin
        if (table_entry[d].used[p] && table_entry[d].targets[p] == port_dec_bireq.home) begin
          match_pos[d] = PosW'(p);
        end
      end
      match_hit[d] = table_committed[d] &&
                     ((table_entry[d].port_mask & (MaxMedia'(1) << port_dec_bireq.home)) != '0) &&
                     ({1'b0, port_dec_bireq.line} >= {1'b0, table_entry[d].dpa_base}) &&
                     ({1'b0, port_dec_bireq.line} < table_entry[d].dpa_limit);
      if (match_hit[d]) begin
        match_entry   = match_entry | table_entry[d];
        match_pos_sel = match_pos_sel | match_pos[d];
      end
    end
    match_rel = PortLineW'(port_dec_bireq.line - match_entry.dpa_base);
  end

  assign r3_ready = !r3_valid_q ||
                    (r3_hit_q ? port_dec_bireq_ready : (port_dec_birsp_ready && !record_busy));
  assign r2_ready = !r2_valid_q || r3_ready;
  assign r1_ready = !r1_valid_q || r2_ready;
  assign dec_port_bireq_ready = r1_ready;

  // Stage one registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else if (r1_ready) begin
      r1_valid_q <= port_dec_bireq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_ready && port_dec_bireq_valid) begin
      r1_hit_q   <= |match_hit;
      r1_msg_q   <= port_dec_bireq;
      r1_rel_q   <= match_rel;
      r1_pos_q   <= match_pos_sel;
      r1_gran_q  <= match_entry.gran;
      r1_shift_q <= match_entry.way_shift;
      r1_mod3_q  <= match_entry.mod3;
      r1_base_q  <= match_entry.hpa_base;
    end
  end

  // Scale row by ways
  always_comb begin
    row_lines  = RowW'(r1_rel_q >> gran_lines_shift(r1_gran_q));
    row_scaled = row_lines + RowW'(r1_pos_q >> r1_shift_q);
    if (r1_mod3_q) begin
      row_scaled = row_scaled + (row_lines << 1);
    end
  end

  // Stage two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else if (r2_ready) begin
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_ready && r1_valid_q) begin
      r2_hit_q      <= r1_hit_q;
      r2_msg_q      <= r1_msg_q;
      r2_row_q      <= row_scaled;
      r2_low_pos_q  <= r1_pos_q & ~({PosW{1'b1}} << r1_shift_q);
      r2_low_line_q <= GranLineW'(r1_rel_q) & ~({GranLineW{1'b1}} << gran_lines_shift(r1_gran_q));
      r2_gran_q     <= r1_gran_q;
      r2_shift_q    <= r1_shift_q;
      r2_base_q     <= r1_base_q;
    end
  end

  // Add chunk and line offset
  always_comb begin
    offset_lines = (HpaLineW'(r2_row_q) << (ShiftW'(r2_shift_q) + gran_lines_shift(r2_gran_q))) |
      (HpaLineW'(r2_low_pos_q) << gran_lines_shift(r2_gran_q)) | HpaLineW'(r2_low_line_q);
  end

  // Stage three registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid_q <= 1'b0;
    end else if (r3_ready) begin
      r3_valid_q <= r2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r3_ready && r2_valid_q) begin
      r3_hit_q <= r2_hit_q;
      r3_msg_q <= r2_msg_q;
      r3_hpa_q <= r2_base_q + offset_lines;
    end
  end

  // Send BIREQ or clean BIRSP
  assign dec_port_bireq_valid = r3_valid_q && r3_hit_q;
  assign dec_port_bireq = '{addr: r3_hpa_q, id: r3_msg_q.id};
  assign dec_port_birsp_valid = r3_valid_q && !r3_hit_q && !record_busy;
  assign dec_port_birsp = '{
      host: host_id,
      id: r3_msg_q.id,
      dirty: 1'b0,
      poison: 1'b0,
      data: '0
    };

  assign reverse_err_valid = dec_port_birsp_valid && port_dec_birsp_ready;
  assign reverse_err = '{
      source: SRC_DECODE,
      kind: ERR_DECODE_MISS,
      host: host_id,
      tag: TagW'(r3_msg_q.id),
      port: r3_msg_q.home,
      addr: HpaW'({r3_msg_q.line, LineOffsetW'(0)})
    };

endmodule
