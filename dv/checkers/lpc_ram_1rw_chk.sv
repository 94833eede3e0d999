// 1RW RAM wrapper checker

module lpc_ram_1rw_chk #(
  parameter int unsigned WIDTH     = 32,
  parameter bit          READ_HOLD = 1'b1
) (
  input logic             clk,
  input logic             en,
  input logic             wr,
  input logic [WIDTH-1:0] rd_data
);

  logic read;

  assign read = en && !wr;

  // Mark the first read
  // The wrapper has no reset, and its read data is undefined until then.
  logic read_started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (read) begin
      read_started_q <= 1'b1;
    end
  end

  // Hold through writes and idle cycles
  // Without the hold the word is defined only in the cycle after the read,
  // which leaves no port rule to check here.
  if (READ_HOLD) begin : g_hold
    a_hold :
    assert property (@(posedge clk) read_started_q && !read |=> $stable(rd_data))
    else $error("%m: read data changed without a read");
  end

endmodule
