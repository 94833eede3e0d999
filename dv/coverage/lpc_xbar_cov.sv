// Crossbar cover points

module lpc_xbar_cov (
  input logic clk,
  input logic rst_n,
  input logic request_full,
  input logic birsp_full,
  input logic ndr_full,
  input logic drs_full,
  input logic bireq_full,
  input logic request_valid,
  input logic response_valid
);

  // Crossbar queues at full
  xbar_request_full : cover property (@(posedge clk) rst_n && request_full);
  xbar_birsp_full : cover property (@(posedge clk) rst_n && birsp_full);
  xbar_ndr_full : cover property (@(posedge clk) rst_n && ndr_full);
  xbar_drs_full : cover property (@(posedge clk) rst_n && drs_full);
  xbar_bireq_full : cover property (@(posedge clk) rst_n && bireq_full);

  // Reset with crossbar entries
  reset_xbar_request : cover property (@(posedge clk) rst_n && request_valid ##1 !rst_n);
  reset_xbar_response : cover property (@(posedge clk) rst_n && response_valid ##1 !rst_n);

endmodule
