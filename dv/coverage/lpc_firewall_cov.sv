// Firewall cover points

module lpc_firewall_cov
  import lpc_pkg::*;
#(
  parameter bit FEATURE_DC = 1'b1
) (
  input logic clk,
  input logic rst_n,
  input logic release_op,
  input logic entries_busy
);

  if (FEATURE_DC) begin : g_dc
    // Release with busy entries
    corner_release_busy : cover property (@(posedge clk) rst_n && release_op && entries_busy);
  end

endmodule
