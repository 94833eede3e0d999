// Reference model cover points

module lpc_model_cov (
  input logic clk,
  input logic rst_n,
  input logic race_inside
);

  // Decode race answered
  decode_race_inside : cover property (@(posedge clk) rst_n && race_inside);

endmodule
