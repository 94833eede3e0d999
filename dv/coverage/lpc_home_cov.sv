// Home slice cover points

module lpc_home_cov
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  parameter  int unsigned MEDIA_EXTENTS  = 256,
  localparam int unsigned ExtentW        = $clog2(MEDIA_EXTENTS),
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS),
  localparam int unsigned NodeW          = 16
) (
  input logic clk,
  input logic rst_n,

  // Firewall extent ops
  input logic    config_op_valid,
  input cfg_op_t config_op,

  // Host reads at media
  input logic                 slot_take,
  input logic [    SlotW-1:0] slot_take_index,
  input logic [    HostW-1:0] slot_take_host,
  input logic [    NodeW-1:0] ar_node,
  input logic [  ExtentW-1:0] ar_extent,
  input logic                 slot_fill_valid,
  input logic [    SlotW-1:0] slot_fill_index,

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

  // Count media reads
  assign ar_take = media_arvalid && media_arready;
  assign r_take  = media_rvalid && media_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (ar_take != r_take) begin
      reads_q <= ar_take ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  // Mirror the host masks
  logic [NUM_HOSTS-1:0] mask_q         [MEDIA_EXTENTS];
  logic [ MaxHosts-1:0] old_mask;
  logic [  ExtentW-1:0] config_extent;
  logic                 release_op;

  assign config_extent = config_op.extent[ExtentW-1:0];
  assign release_op    = config_op_valid && (config_op.kind == CFG_RELEASE);
  assign old_mask      = MaxHosts'(mask_q[config_extent]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned x = 0; x < MEDIA_EXTENTS; x++) mask_q[x] <= '0;
    end else if (config_op_valid && (config_op.kind == CFG_ALLOCATE)) begin
      mask_q[config_extent] <= config_op.hosts[NUM_HOSTS-1:0];
    end else if (release_op) begin
      mask_q[config_extent] <= '0;
    end
  end

  // Mask without the shared bit
  logic unused_config;
  assign unused_config = config_op.shared;

  // Track host reads between their AR and R handshakes by read-buffer slot
  // A scrub read has no slot, and its node lies above the slots. The slot of an
  // R is known one cycle after its handshake, so a slot filled in this cycle is
  // left out below.
  logic [READ_BUF_SLOTS-1:0] slot_read_q;
  logic [     HostW-1:0]     slot_host_q  [READ_BUF_SLOTS];
  logic [     HostW-1:0]     read_host_q  [READ_BUF_SLOTS];
  logic [   ExtentW-1:0]     read_extent_q[READ_BUF_SLOTS];
  logic                      host_ar_take;
  logic [READ_BUF_SLOTS-1:0] release_reads;

  assign host_ar_take = ar_take && (ar_node < NodeW'(READ_BUF_SLOTS));

  always_ff @(posedge clk) begin
    if (slot_take) slot_host_q[slot_take_index] <= slot_take_host;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read_q <= '0;
    end else begin
      for (int unsigned s = 0; s < READ_BUF_SLOTS; s++) begin
        if (host_ar_take && (ar_node == NodeW'(s))) begin
          slot_read_q[s] <= 1'b1;
        end else if (slot_fill_valid && (slot_fill_index == SlotW'(s))) begin
          slot_read_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_ar_take) begin
      read_host_q[ar_node[SlotW-1:0]]   <= slot_host_q[ar_node[SlotW-1:0]];
      read_extent_q[ar_node[SlotW-1:0]] <= ar_extent;
    end
  end

  // Match old owners' reads
  always_comb begin
    for (int unsigned s = 0; s < READ_BUF_SLOTS; s++) begin
      release_reads[s] = slot_read_q[s] &&
                         !(slot_fill_valid && (slot_fill_index == SlotW'(s))) &&
                         (read_extent_q[s] == config_extent) &&
                         old_mask[read_host_q[s]];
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

  // Release with reads in flight
  corner_release_reads : cover property (@(posedge clk)
    rst_n && release_op && (release_reads != '0));

  // Reset at each boundary
  reset_home_request : cover property (@(posedge clk) rst_n && request_valid ##1 !rst_n);
  reset_home_birsp : cover property (@(posedge clk) rst_n && birsp_valid ##1 !rst_n);
  reset_home_response : cover property (@(posedge clk) rst_n && response_valid ##1 !rst_n);
  reset_home_config : cover property (@(posedge clk) rst_n && config_valid ##1 !rst_n);
  reset_home_background : cover property (@(posedge clk) rst_n && background_valid ##1 !rst_n);
  reset_media_reads : cover property (@(posedge clk) rst_n && (reads_q != '0) ##1 !rst_n);
  reset_media_write : cover property (@(posedge clk)
    rst_n && (media_awvalid || media_wvalid) ##1 !rst_n);

endmodule
