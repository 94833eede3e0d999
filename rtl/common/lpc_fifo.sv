// Synchronous FIFO

module lpc_fifo #(
  parameter  int unsigned WIDTH  = 8,
  parameter  int unsigned DEPTH  = 2,
  localparam int unsigned LevelW = $clog2(DEPTH + 1),
  localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              push,
  input  logic [ WIDTH-1:0] push_data,
  input  logic              pop,
  output logic [ WIDTH-1:0] pop_data,
  output logic              full,
  output logic              empty,
  output logic [LevelW-1:0] level
);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [ PtrW-1:0] wr_ptr_q;
  logic [ PtrW-1:0] rd_ptr_q;

  // Push only while not full and pop only while not empty, which the bound
  // checker asserts, so no guard logic is spent here.
  assign full     = (level == LevelW'(DEPTH));
  assign empty    = (level == '0);
  assign pop_data = storage_q[rd_ptr_q];

  // Advance pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level    <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != pop) begin
        level <= push ? level + 1'b1 : level - 1'b1;
      end
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[wr_ptr_q] <= push_data;
    end
  end

endmodule
