// Host port cover points

module lpc_host_port_cov (
  input logic clk,
  input logic rst_n,

  // Queues and credits
  input logic req_fifo_full,
  input logic local_ndr_full,
  input logic local_drs_full,
  input logic birsp_fifo_full,
  input logic ndr_credit_wait,
  input logic drs_credit_wait,
  input logic bireq_credit_wait,
  input logic duplicate_drop,

  // Boundaries
  input logic request_valid,
  input logic response_valid,
  input logic bi_valid
);

  // Queues and credits at full
  port_request_full : cover property (@(posedge clk) rst_n && req_fifo_full);
  port_local_ndr_full : cover property (@(posedge clk) rst_n && local_ndr_full);
  port_local_drs_full : cover property (@(posedge clk) rst_n && local_drs_full);
  port_birsp_full : cover property (@(posedge clk) rst_n && birsp_fifo_full);
  port_ndr_credit_wait : cover property (@(posedge clk) rst_n && ndr_credit_wait);
  port_drs_credit_wait : cover property (@(posedge clk) rst_n && drs_credit_wait);
  port_bireq_credit_wait : cover property (@(posedge clk) rst_n && bireq_credit_wait);
  port_duplicate_tag : cover property (@(posedge clk) rst_n && duplicate_drop);

  // Reset at the host port
  reset_port_request : cover property (@(posedge clk) rst_n && request_valid ##1 !rst_n);
  reset_port_response : cover property (@(posedge clk) rst_n && response_valid ##1 !rst_n);
  reset_port_bi : cover property (@(posedge clk) rst_n && bi_valid ##1 !rst_n);

endmodule
