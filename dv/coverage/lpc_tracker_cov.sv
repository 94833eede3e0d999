// Tracker cover points

module lpc_tracker_cov (
  input logic clk,
  input logic rst_n,
  input logic forward,
  input logic chain,
  input logic chain_other_host
);

  // Write-to-read forwarding
  tracker_forward : cover property (@(posedge clk) rst_n && forward);

  // Op linked behind its line
  tracker_chain : cover property (@(posedge clk) rst_n && chain);
  tracker_chain_other_host : cover property (@(posedge clk) rst_n && chain_other_host);

endmodule
