// Gate-level run progress

module lpc_gls_progress #(
  parameter longint unsigned PERIOD = 1000
) (
  input logic   clk,
  input longint cycle
);

  // Print the cycle and flush the log, so a run that stops shows how far it got
  always @(posedge clk) begin
    if (cycle > 0 && cycle % PERIOD == 0) begin
      $display("[%0d] gls: cycle reached", cycle);
      $fflush();
    end
  end

endmodule

bind tb_top lpc_gls_progress u_gls_progress (
  .clk  (clk),
  .cycle(cycle)
);
