// Regulator cover points

module lpc_qos_regulator_cov (
  input logic clk,
  input logic rst_n,
  input logic withheld
);

  // Credit held by empty bucket
  regulator_empty : cover property (@(posedge clk) rst_n && withheld);

endmodule
