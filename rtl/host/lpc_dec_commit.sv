// Decoder commit checks

module lpc_dec_commit
  import lpc_pkg::*;
  import lpc_host_pkg::*;
#(
  parameter  int unsigned NUM_MEDIA     = 8,
  parameter  int unsigned NUM_DECODERS  = 8,
  parameter  int unsigned MEDIA_EXTENTS = 256,
  parameter  int unsigned EXTENT_SHIFT  = 28,
  localparam int unsigned DecIndexW     = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1
) (
  input logic clk,
  input logic rst_n,

  input  logic        regs_dec_cfg_valid,
  input  dec_cfg_t    regs_dec_cfg,
  output logic        dec_regs_cfg_done,
  output dec_status_e dec_regs_cfg_status,

  input  logic       [NUM_DECODERS-1:0] table_committed,
  input  dec_entry_t [NUM_DECODERS-1:0] table_entry,
  output logic                          commit_table_write,
  output logic                          commit_table_clear,
  output logic       [   DecIndexW-1:0] commit_table_index,
  output dec_entry_t                    commit_table_entry
);

  localparam int unsigned ExtentCountW = HpaW - EXTENT_SHIFT;
  localparam int unsigned ExtentLineShift = EXTENT_SHIFT - LineOffsetW;
  localparam int unsigned DecoderCountW = $clog2(MaxDecoders + 1);
  localparam int unsigned MediaCountW = $clog2(MaxMedia + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FIELDS,
    ST_SUMS,
    ST_SCAN,
    ST_FINISH
  } state_e;

  state_e                         state_q;
  dec_cfg_t                       cmd_q;
  logic        [   DecIndexW-1:0] scan_index_q;

  // Field results
  logic                           fields_locked;
  logic                           fields_align;
  logic                           fields_size;
  logic                           fields_target;
  logic                           fields_repeat;
  logic        [     MaxWays-1:0] fields_used;
  logic        [    MaxMedia-1:0] fields_port_mask;
  logic        [ExtentCountW-1:0] fields_port_extents;
  logic        [    HpaLineW-1:0] fields_dpa_scaled;
  logic        [ExtentCountW-1:0] extent_count;
  logic        [ExtentCountW-1:0] extent_shifted;
  logic        [ExtentCountW-1:0] extent_third;
  logic        [             1:0] extent_rem;
  logic        [   WayShiftW-1:0] cmd_way_shift;
  logic                           cmd_mod3;
  logic        [  LocalLineW-1:0] cmd_dpa_line;
  logic        [    HpaLineW-1:0] cmd_hpa_base_line;

  logic                           locked_q;
  logic                           align_q;
  logic                           size_q;
  logic                           target_q;
  logic                           repeat_q;
  logic        [     MaxWays-1:0] used_q;
  logic        [    MaxMedia-1:0] port_mask_q;
  logic        [ExtentCountW-1:0] port_extents_q;
  logic        [    HpaLineW-1:0] dpa_scaled_q;

  // Sum results
  logic        [      HpaLineW:0] hpa_limit_q;
  logic        [  ExtentCountW:0] dpa_end_extent_q;
  logic        [    HpaLineW-1:0] add_const_q;
  logic        [    LocalLineW:0] dpa_limit_line;

  // Scan results
  logic                           overlap_hpa_q;
  logic                           overlap_dpa_q;
  logic                           scan_hpa_hit;
  logic                           scan_dpa_hit;

  // Finish
  logic                           hpa_fit;
  logic                           dpa_fit;
  dec_status_e                    finish_status;
  logic                           finish_commit;
  logic                           done_q;
  dec_status_e                    status_q;

  assign extent_count      = cmd_q.hpa_size[HpaW-1:EXTENT_SHIFT];
  assign cmd_way_shift     = ways_shift(cmd_q.ways);
  assign cmd_mod3          = ways_mod3(cmd_q.ways);
  assign cmd_dpa_line      = cmd_q.dpa_base[MaxLocalAddrW-1:LineOffsetW];
  assign cmd_hpa_base_line = cmd_q.hpa_base[HpaW-1:LineOffsetW];
  assign extent_shifted    = extent_count >> cmd_way_shift;

  lpc_div3 #(
    .WIDTH(ExtentCountW)
  ) u_extent_div3 (
    .dividend (extent_shifted),
    .quotient (extent_third),
    .remainder(extent_rem)
  );

  // Check the command fields
  always_comb begin
    int unsigned way_count;
    way_count = ways_count(cmd_q.ways);
    fields_locked    = (DecoderCountW'(cmd_q.index) >= DecoderCountW'(NUM_DECODERS)) ||
                       table_committed[DecIndexW'(cmd_q.index)];
    fields_align     = (cmd_q.hpa_base[EXTENT_SHIFT-1:0] != '0) ||
                       (cmd_q.hpa_size[EXTENT_SHIFT-1:0] != '0) ||
                       (cmd_q.dpa_base[EXTENT_SHIFT-1:0] != '0);
    fields_size      = (extent_count == '0) ||
                       ((extent_count & ~({ExtentCountW{1'b1}} << cmd_way_shift)) != '0) ||
                       (cmd_mod3 && (extent_rem != 2'd0));
    fields_port_extents = cmd_mod3 ? extent_third : extent_shifted;
    fields_used = '0;
    fields_port_mask = '0;
    fields_target = 1'b0;
    fields_repeat = 1'b0;
    for (int unsigned p = 0; p < MaxWays; p++) begin
      if (p < way_count) begin
        fields_used[p] = 1'b1;
        fields_port_mask[cmd_q.targets[p]] = 1'b1;
        if (MediaCountW'(cmd_q.targets[p]) >= MediaCountW'(NUM_MEDIA)) begin
          fields_target = 1'b1;
        end
        for (int unsigned o = 0; o < p; o++) begin
          if (cmd_q.targets[o] == cmd_q.targets[p]) begin
            fields_repeat = 1'b1;
          end
        end
      end
    end
    fields_dpa_scaled = HpaLineW'(cmd_dpa_line) << cmd_way_shift;
    if (cmd_mod3) begin
      fields_dpa_scaled = fields_dpa_scaled + (fields_dpa_scaled << 1);
    end
  end

  // Scan one decoder per cycle
  assign scan_hpa_hit = ({1'b0, cmd_hpa_base_line} < table_entry[scan_index_q].hpa_limit) &&
                        ({1'b0, table_entry[scan_index_q].hpa_base} < hpa_limit_q);
  assign dpa_limit_line = (LocalLineW + 1)'(dpa_end_extent_q) << ExtentLineShift;
  assign scan_dpa_hit = ((table_entry[scan_index_q].port_mask & port_mask_q) != '0) &&
                        ({1'b0, cmd_dpa_line} < table_entry[scan_index_q].dpa_limit) &&
                        ({1'b0, table_entry[scan_index_q].dpa_base} < dpa_limit_line);

  // Rank the results
  assign hpa_fit = !hpa_limit_q[HpaLineW] || (hpa_limit_q[HpaLineW-1:0] == '0);
  assign dpa_fit = (dpa_end_extent_q <= (ExtentCountW + 1)'(MEDIA_EXTENTS)) &&
                   (ExtentCountW'(cmd_q.dpa_base[MaxLocalAddrW-1:EXTENT_SHIFT]) <
                    ExtentCountW'(MEDIA_EXTENTS));
  always_comb begin
    finish_status = DEC_ST_OK;
    if (locked_q) begin
      finish_status = DEC_ST_LOCKED;
    end else if (align_q) begin
      finish_status = DEC_ST_ALIGN;
    end else if (!ways_legal(cmd_q.ways)) begin
      finish_status = DEC_ST_WAYS;
    end else if (!gran_legal(cmd_q.gran)) begin
      finish_status = DEC_ST_GRAN;
    end else if (size_q || !hpa_fit || !dpa_fit) begin
      finish_status = DEC_ST_SIZE;
    end else if (target_q) begin
      finish_status = DEC_ST_TARGET;
    end else if (repeat_q) begin
      finish_status = DEC_ST_REPEAT;
    end else if (overlap_hpa_q) begin
      finish_status = DEC_ST_OVERLAP_HPA;
    end else if (overlap_dpa_q) begin
      finish_status = DEC_ST_OVERLAP_DPA;
    end
    finish_commit = (cmd_q.op == DEC_OP_COMMIT) && (finish_status == DEC_ST_OK);
  end

  // Sequence the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      scan_index_q <= '0;
      done_q       <= 1'b0;
      status_q     <= DEC_ST_OK;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (regs_dec_cfg_valid) begin
            state_q <= (regs_dec_cfg.op == DEC_OP_COMMIT) ? ST_FIELDS : ST_FINISH;
          end
        end
        ST_FIELDS: begin
          state_q <= ST_SUMS;
        end
        ST_SUMS: begin
          state_q      <= ST_SCAN;
          scan_index_q <= '0;
        end
        ST_SCAN: begin
          if (scan_index_q == DecIndexW'(NUM_DECODERS - 1)) begin
            state_q <= ST_FINISH;
          end else begin
            scan_index_q <= scan_index_q + 1'b1;
          end
        end
        ST_FINISH: begin
          state_q  <= ST_IDLE;
          done_q   <= 1'b1;
          status_q <= (cmd_q.op == DEC_OP_COMMIT) ? finish_status : DEC_ST_OK;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Hold the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (state_q == ST_IDLE && regs_dec_cfg_valid) begin
      cmd_q <= regs_dec_cfg;
    end
  end

  // Register field results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q       <= 1'b0;
      align_q        <= 1'b0;
      size_q         <= 1'b0;
      target_q       <= 1'b0;
      repeat_q       <= 1'b0;
      used_q         <= '0;
      port_mask_q    <= '0;
      port_extents_q <= '0;
      dpa_scaled_q   <= '0;
    end else if (state_q == ST_FIELDS) begin
      locked_q       <= fields_locked;
      align_q        <= fields_align;
      size_q         <= fields_size;
      target_q       <= fields_target;
      repeat_q       <= fields_repeat;
      used_q         <= fields_used;
      port_mask_q    <= fields_port_mask;
      port_extents_q <= fields_port_extents;
      dpa_scaled_q   <= fields_dpa_scaled;
    end
  end

  // Register sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hpa_limit_q      <= '0;
      dpa_end_extent_q <= '0;
      add_const_q      <= '0;
    end else if (state_q == ST_SUMS) begin
      hpa_limit_q <= {1'b0, cmd_hpa_base_line} + {1'b0, cmd_q.hpa_size[HpaW-1:LineOffsetW]};
      dpa_end_extent_q <= (ExtentCountW + 1)'(cmd_q.dpa_base[MaxLocalAddrW-1:EXTENT_SHIFT]) +
                          (ExtentCountW + 1)'(port_extents_q);
      add_const_q <= dpa_scaled_q - cmd_hpa_base_line;
    end
  end

  // Accumulate overlaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_hpa_q <= 1'b0;
      overlap_dpa_q <= 1'b0;
    end else if (state_q == ST_SUMS) begin
      overlap_hpa_q <= 1'b0;
      overlap_dpa_q <= 1'b0;
    end else if (state_q == ST_SCAN && table_committed[scan_index_q]) begin
      overlap_hpa_q <= overlap_hpa_q || scan_hpa_hit;
      overlap_dpa_q <= overlap_dpa_q || scan_dpa_hit;
    end
  end

  // Write the table
  always_comb begin
    commit_table_write = (state_q == ST_FINISH) && finish_commit;
    commit_table_clear = (state_q == ST_FINISH) && (cmd_q.op == DEC_OP_UNCOMMIT) &&
                         (DecoderCountW'(cmd_q.index) < DecoderCountW'(NUM_DECODERS));
    commit_table_index = DecIndexW'(cmd_q.index);
    commit_table_entry = '{
      hpa_base: cmd_hpa_base_line,
      hpa_limit: hpa_limit_q,
      dpa_base: cmd_dpa_line,
      dpa_limit: dpa_limit_line,
      add_const: add_const_q,
      gran: cmd_q.gran,
      way_shift: cmd_way_shift,
      mod3: cmd_mod3,
      used: used_q,
      targets: cmd_q.targets,
      port_mask: port_mask_q
    };
  end

  assign dec_regs_cfg_done   = done_q;
  assign dec_regs_cfg_status = status_q;

endmodule
