// Home arbiter cover points

module lpc_home_arb_cov (
  input logic clk,
  input logic rst_n,
  input logic take_aged,
  input logic host_waiting,
  input logic host_held
);

  // Age-rule background pick
  home_background_aged : cover property (@(posedge clk) rst_n && take_aged && host_waiting);

  // Host held at its share
  home_tracker_full : cover property (@(posedge clk) rst_n && host_held);

endmodule
