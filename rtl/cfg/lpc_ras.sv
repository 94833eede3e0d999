// Error-record collection

module lpc_ras
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_PRODUCERS = 4,
  parameter  int unsigned NUM_MEDIA     = 1,
  parameter  int unsigned FIFO_DEPTH    = 32,
  localparam int unsigned LevelW        = $clog2(FIFO_DEPTH + 1),
  localparam int unsigned PtrW          = $clog2(FIFO_DEPTH),
  localparam int unsigned CountW        = 32
) (
  input logic clk,
  input logic rst_n,

  // Producer records
  input logic     [NUM_PRODUCERS-1:0] producer_ras_err_valid,
  input err_rec_t [NUM_PRODUCERS-1:0] producer_ras_err,

  // Records lost at the homes
  input logic [NUM_MEDIA-1:0] home_ras_drop,

  // Register access
  input  logic                  regs_ras_pop,
  output logic     [LevelW-1:0] ras_regs_level,
  output logic                  ras_regs_head_valid,
  output err_rec_t              ras_regs_head,
  output logic     [CountW-1:0] ras_regs_drops,
  output logic                  ras_regs_drop
);

  localparam int unsigned RecW = $bits(err_rec_t);
  localparam int unsigned DropsW = NUM_PRODUCERS + 1 + NUM_MEDIA;
  localparam int unsigned SumW = $clog2(DropsW + 1);
  localparam int unsigned ArbW = (NUM_PRODUCERS > 1) ? $clog2(NUM_PRODUCERS) : 1;

  logic     [NUM_PRODUCERS-1:0] slot_valid_q;
  err_rec_t [NUM_PRODUCERS-1:0] slot_rec_q;
  logic     [NUM_PRODUCERS-1:0] arb_grant;
  logic                         arb_grant_valid;
  logic     [         ArbW-1:0] arb_grant_index;
  logic     [NUM_PRODUCERS-1:0] slot_drop;
  err_rec_t                     pick_rec;

  logic                         drain_valid_q;
  err_rec_t                     drain_rec_q;
  logic                         drain_write;
  logic                         drain_drop;

  logic     [       DropsW-1:0] drop_vec_q;
  logic     [         SumW-1:0] drop_sum;
  logic     [         SumW-1:0] drop_sum_q;
  logic     [         CountW:0] drops_next;
  logic     [       CountW-1:0] drops_q;

  logic     [         PtrW-1:0] wr_ptr_q;
  logic     [         PtrW-1:0] rd_ptr_q;
  logic     [       LevelW-1:0] ram_count_q;
  logic                         rd_pending_q;
  logic                         head_valid_q;
  err_rec_t                     head_rec_q;
  logic                         rd_issue;
  logic                         head_pop;
  logic     [         RecW-1:0] ram_rd_data;

  // Pick a full register
  lpc_rr_arb #(
    .N(NUM_PRODUCERS)
  ) u_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (slot_valid_q),
    .advance    (1'b1),
    .grant      (arb_grant),
    .grant_valid(arb_grant_valid),
    .grant_index(arb_grant_index)
  );

  assign pick_rec  = slot_rec_q[arb_grant_index];

  // Fill producer registers
  // A record that meets a full register is dropped.
  assign slot_drop = producer_ras_err_valid & slot_valid_q & ~arb_grant;

  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[p] <= 1'b0;
      end else if (producer_ras_err_valid[p] || arb_grant[p]) begin
        slot_valid_q[p] <= producer_ras_err_valid[p] || (slot_valid_q[p] && !arb_grant[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (producer_ras_err_valid[p] && (!slot_valid_q[p] || arb_grant[p])) begin
        slot_rec_q[p] <= producer_ras_err[p];
      end
    end
  end

  // Drain stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q <= 1'b0;
    end else begin
      drain_valid_q <= arb_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_grant_valid) begin
      drain_rec_q <= pick_rec;
    end
  end

  assign drain_write = drain_valid_q && (ras_regs_level != LevelW'(FIFO_DEPTH));
  assign drain_drop  = drain_valid_q && !drain_write;

  // Count drops over two stages
  always_comb begin
    drop_sum = '0;
    for (int unsigned i = 0; i < DropsW; i++) begin
      drop_sum = drop_sum + SumW'(drop_vec_q[i]);
    end
  end

  assign drops_next = {1'b0, drops_q} + (CountW + 1)'(drop_sum_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_vec_q <= '0;
      drop_sum_q <= '0;
      drops_q    <= '0;
    end else begin
      drop_vec_q <= {home_ras_drop, drain_drop, slot_drop};
      drop_sum_q <= drop_sum;
      if (drop_sum_q != '0) begin
        drops_q <= drops_next[CountW] ? '1 : drops_next[CountW-1:0];
      end
    end
  end

  assign ras_regs_drops = drops_q;
  assign ras_regs_drop  = (drop_vec_q != '0);

  // Record FIFO
  lpc_ram_1r1w #(
    .WIDTH(RecW),
    .DEPTH(FIFO_DEPTH)
  ) u_ram (
    .clk    (clk),
    .wr_en  (drain_write),
    .wr_addr(wr_ptr_q),
    .wr_data(drain_rec_q),
    .rd_en  (rd_issue),
    .rd_addr(rd_ptr_q),
    .rd_data(ram_rd_data)
  );

  // Refill the head
  // The read is issued in the cycle of a pop, so a read right after the pop sees the next record.
  assign rd_issue = (ram_count_q != '0) && !rd_pending_q && (!head_valid_q || head_pop);
  assign head_pop = regs_ras_pop && head_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      rd_pending_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (drain_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (drain_write != rd_issue) begin
        ram_count_q <= drain_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      rd_pending_q <= rd_issue;
      if (rd_pending_q || head_pop) begin
        head_valid_q <= rd_pending_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending_q) begin
      head_rec_q <= ram_rd_data;
    end
  end

  assign ras_regs_level      = ram_count_q + LevelW'(rd_pending_q) + LevelW'(head_valid_q);
  assign ras_regs_head_valid = head_valid_q || rd_pending_q;

  // Show the head record
  always_comb begin
    ras_regs_head = '0;
    if (head_valid_q) begin
      ras_regs_head = head_rec_q;
    end else if (rd_pending_q) begin
      ras_regs_head = ram_rd_data;
    end
  end

  if (FIFO_DEPTH != (1 << PtrW)) begin : g_bad_depth
    $error("FIFO_DEPTH must be a power of two");
  end

endmodule
