// Home slice cover points

module lpc_home_cov #(
  parameter int unsigned READ_BUF_SLOTS = 64
) (
  input logic clk,
  input logic rst_n,

  // Queues and quotas
  input logic quota_full,
  input logic read_quota_full,
  input logic read_slot_valid,
  input logic release_refused,

  // Boundaries
  input logic request_valid,
  input logic birsp_valid,
  input logic response_valid,
  input logic config_valid,
  input logic background_valid,

  // Media port
  input logic media_arvalid,
  input logic media_arready,
  input logic media_awvalid,
  input logic media_awready,
  input logic media_wvalid,
  input logic media_wready,
  input logic media_rvalid,
  input logic media_rready
);

  localparam int unsigned ReadsW = $clog2(READ_BUF_SLOTS + 2);

  logic              slots_seen_q;
  logic [ReadsW-1:0] reads_q;
  logic              ar_take;
  logic              r_take;

  // Note the first free read slot, so the walk after reset is not counted as full
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_seen_q <= 1'b0;
    end else if (read_slot_valid) begin
      slots_seen_q <= 1'b1;
    end
  end

  // Count reads outstanding at the media port
  assign ar_take = media_arvalid && media_arready;
  assign r_take  = media_rvalid && media_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (ar_take != r_take) begin
      reads_q <= ar_take ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  // Queues and quotas at full
  home_quota_full : cover property (@(posedge clk) rst_n && quota_full);
  home_read_quota_full : cover property (@(posedge clk) rst_n && read_quota_full);
  home_read_buffer_full : cover property (@(posedge clk)
    rst_n && slots_seen_q && !read_slot_valid);
  home_drain_full : cover property (@(posedge clk) rst_n && release_refused);
  media_reads_full : cover property (@(posedge clk) reads_q == ReadsW'(READ_BUF_SLOTS));

  // Media channels stalled
  media_ar_stall : cover property (@(posedge clk) rst_n && media_arvalid && !media_arready);
  media_aw_stall : cover property (@(posedge clk) rst_n && media_awvalid && !media_awready);
  media_w_stall : cover property (@(posedge clk) rst_n && media_wvalid && !media_wready);

  // Reset in mid-traffic at each boundary of the home
  reset_home_request : cover property (@(posedge clk) rst_n && request_valid ##1 !rst_n);
  reset_home_birsp : cover property (@(posedge clk) rst_n && birsp_valid ##1 !rst_n);
  reset_home_response : cover property (@(posedge clk) rst_n && response_valid ##1 !rst_n);
  reset_home_config : cover property (@(posedge clk) rst_n && config_valid ##1 !rst_n);
  reset_home_background : cover property (@(posedge clk) rst_n && background_valid ##1 !rst_n);
  reset_media_reads : cover property (@(posedge clk) rst_n && (reads_q != '0) ##1 !rst_n);
  reset_media_write : cover property (@(posedge clk)
    rst_n && (media_awvalid || media_wvalid) ##1 !rst_n);

endmodule
