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

  logic                                    valid_r1_q;
  logic                                    hit_r1_q;
  bireq_msg_t                              msg_r1_q;
  logic       [   PortLineW-1:0]           rel_r1_q;
  logic       [        PosW-1:0]           pos_r1_q;
  gran_e                                   gran_r1_q;
  logic       [   WayShiftW-1:0]           shift_r1_q;
  logic                                    mod3_r1_q;
  logic       [    HpaLineW-1:0]           base_r1_q;
  logic                                    ready_r1;

  // Stage two, row times ways
  logic       [        RowW-1:0]           row_lines;
  logic       [        RowW-1:0]           row_scaled;
  logic                                    valid_r2_q;
  logic                                    hit_r2_q;
  bireq_msg_t                              msg_r2_q;
  logic       [        RowW-1:0]           row_r2_q;
  logic       [        PosW-1:0]           low_pos_r2_q;
  logic       [   GranLineW-1:0]           low_line_r2_q;
  gran_e                                   gran_r2_q;
  logic       [   WayShiftW-1:0]           shift_r2_q;
  logic       [    HpaLineW-1:0]           base_r2_q;
  logic                                    ready_r2;

  // Stage three, HPA
  logic       [    HpaLineW-1:0]           offset_lines;
  logic                                    valid_r3_q;
  logic                                    hit_r3_q;
  // The host field names this host
  /* verilator lint_off UNUSEDSIGNAL */
  bireq_msg_t                              msg_r3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    HpaLineW-1:0]           hpa_r3_q;
  logic                                    ready_r3;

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

  assign ready_r3 = !valid_r3_q ||
                    (hit_r3_q ? port_dec_bireq_ready : (port_dec_birsp_ready && !record_busy));
  assign ready_r2 = !valid_r2_q || ready_r3;
  assign ready_r1 = !valid_r1_q || ready_r2;
  assign dec_port_bireq_ready = ready_r1;

  // Stage one registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= 1'b0;
    end else if (ready_r1) begin
      valid_r1_q <= port_dec_bireq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_r1 && port_dec_bireq_valid) begin
      hit_r1_q   <= |match_hit;
      msg_r1_q   <= port_dec_bireq;
      rel_r1_q   <= match_rel;
      pos_r1_q   <= match_pos_sel;
      gran_r1_q  <= match_entry.gran;
      shift_r1_q <= match_entry.way_shift;
      mod3_r1_q  <= match_entry.mod3;
      base_r1_q  <= match_entry.hpa_base;
    end
  end

  // Scale row by ways
  always_comb begin
    row_lines  = RowW'(rel_r1_q >> gran_lines_shift(gran_r1_q));
    row_scaled = row_lines + RowW'(pos_r1_q >> shift_r1_q);
    if (mod3_r1_q) begin
      row_scaled = row_scaled + (row_lines << 1);
    end
  end

  // Stage two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r2_q <= 1'b0;
    end else if (ready_r2) begin
      valid_r2_q <= valid_r1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_r2 && valid_r1_q) begin
      hit_r2_q      <= hit_r1_q;
      msg_r2_q      <= msg_r1_q;
      row_r2_q      <= row_scaled;
      low_pos_r2_q  <= pos_r1_q & ~({PosW{1'b1}} << shift_r1_q);
      low_line_r2_q <= GranLineW'(rel_r1_q) & ~({GranLineW{1'b1}} << gran_lines_shift(gran_r1_q));
      gran_r2_q     <= gran_r1_q;
      shift_r2_q    <= shift_r1_q;
      base_r2_q     <= base_r1_q;
    end
  end

  // Add chunk and line offset
  always_comb begin
    offset_lines = (HpaLineW'(row_r2_q) << (ShiftW'(shift_r2_q) + gran_lines_shift(gran_r2_q))) |
      (HpaLineW'(low_pos_r2_q) << gran_lines_shift(gran_r2_q)) | HpaLineW'(low_line_r2_q);
  end

  // Stage three registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r3_q <= 1'b0;
    end else if (ready_r3) begin
      valid_r3_q <= valid_r2_q;
    end
  end

  // Reset the hit and the BI id, which pick the output and its home
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_r3_q <= 1'b0;
      msg_r3_q <= '0;
    end else if (ready_r3 && valid_r2_q) begin
      hit_r3_q <= hit_r2_q;
      msg_r3_q <= msg_r2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_r3 && valid_r2_q) begin
      hpa_r3_q <= base_r2_q + offset_lines;
    end
  end

  // Send BIREQ or clean BIRSP
  assign dec_port_bireq_valid = valid_r3_q && hit_r3_q;
  assign dec_port_bireq = '{addr: hpa_r3_q, id: msg_r3_q.id};
  assign dec_port_birsp_valid = valid_r3_q && !hit_r3_q && !record_busy;
  assign dec_port_birsp = '{
      host: host_id,
      id: msg_r3_q.id,
      dirty: 1'b0,
      poison: 1'b0,
      data: '0
    };

  assign reverse_err_valid = dec_port_birsp_valid && port_dec_birsp_ready;
  assign reverse_err = '{
      source: SRC_DECODE,
      kind: ERR_DECODE_MISS,
      host: host_id,
      tag: TagW'(msg_r3_q.id),
      port: msg_r3_q.home,
      addr: HpaW'({msg_r3_q.line, LineOffsetW'(0)})
    };

endmodule
