// Home firewall bank

module lpc_firewall
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned MEDIA_EXTENTS   = 256,
  parameter  int unsigned EXTENT_SHIFT    = 28,
  parameter  int unsigned LINE_W          = 32,
  parameter  bit          FEATURE_DC      = 1'b1,
  localparam int unsigned HomeEntries     = home_entries(TRACKER_ENTRIES, NUM_MEDIA)
) (
  input logic clk,
  input logic rst_n,

  // Bank read
  input  logic [   LINE_W-1:0] pipe_fw_line_p0,
  output logic [NUM_HOSTS-1:0] fw_pipe_mask_p1,
  output logic                 fw_pipe_shared_p1,

  // Configuration ops
  input  logic    arb_fw_cfg_valid,
  input  cfg_op_t arb_fw_cfg,
  input  cfg_op_t cap_home_cfg,
  output logic    fw_arb_cfg_ready,

  // Release snapshot
  input  logic [ HomeEntries-1:0]             trk_fw_busy,
  input  logic [ HomeEntries-1:0]             trk_fw_freed,
  input  logic [ HomeEntries-1:0][LINE_W-1:0] trk_fw_line,
  output logic                                home_cap_drain_valid,
  output logic [ExtentIndexW-1:0]             home_cap_drain_extent
);

  localparam int unsigned ExtentW = $clog2(MEDIA_EXTENTS);
  localparam int unsigned ExtentLow = EXTENT_SHIFT - LineOffsetW;
  localparam int unsigned DrainDepth = 4;
  localparam int unsigned DrainLevelW = $clog2(DrainDepth + 1);

  // Only the extent bits of an entry line are compared
  logic unused_line;
  assign unused_line = ^trk_fw_line;

  if (FEATURE_DC) begin : g_bank
    logic [    NUM_HOSTS-1:0] mask_q           [MEDIA_EXTENTS];
    logic [MEDIA_EXTENTS-1:0] shared_q;
    logic [      ExtentW-1:0] read_extent;
    logic [      ExtentW-1:0] cfg_extent;
    logic [  HomeEntries-1:0] snapshot_q;
    logic [  HomeEntries-1:0] snapshot_d;
    logic [  HomeEntries-1:0] release_match;
    logic                     release_op;
    logic                     release_q;
    logic [      ExtentW-1:0] release_extent_q;
    logic                     drain_full;
    logic                     drain_empty;
    logic [  DrainLevelW-1:0] drain_level;
    logic [  DrainLevelW-1:0] eligible_q;
    logic [  DrainLevelW-1:0] eligible_base;
    logic                     drain_pop;
    logic [ ExtentIndexW-1:0] drain_head;

    assign read_extent = pipe_fw_line_p0[ExtentLow+:ExtentW];
    assign cfg_extent  = arb_fw_cfg.extent[ExtentW-1:0];
    assign release_op  = arb_fw_cfg_valid && (arb_fw_cfg.kind == CFG_RELEASE);

    // Write the bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned x = 0; x < MEDIA_EXTENTS; x++) begin
          mask_q[x] <= '0;
        end
        shared_q <= '0;
      end else if (arb_fw_cfg_valid) begin
        case (arb_fw_cfg.kind)
          CFG_ALLOCATE: begin
            mask_q[cfg_extent]   <= arb_fw_cfg.hosts[NUM_HOSTS-1:0];
            shared_q[cfg_extent] <= arb_fw_cfg.shared;
          end
          CFG_RELEASE: begin
            mask_q[cfg_extent] <= '0;
          end
          CFG_FREE: begin
            shared_q[cfg_extent] <= 1'b0;
          end
          default: begin
          end
        endcase
      end
    end

    // Read the bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fw_pipe_mask_p1   <= '0;
        fw_pipe_shared_p1 <= 1'b0;
      end else begin
        fw_pipe_mask_p1   <= mask_q[read_extent];
        fw_pipe_shared_p1 <= shared_q[read_extent];
      end
    end

    // Refuse a release when full
    assign fw_arb_cfg_ready = !(cap_home_cfg.kind == CFG_RELEASE && drain_full);

    // Register the release
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_q <= 1'b0;
      end else begin
        release_q <= release_op;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_extent_q <= '0;
      end else if (release_op) begin
        release_extent_q <= cfg_extent;
      end
    end

    // Snapshot busy entries
    // Take the snapshot one cycle after the release, which is accepted only with
    // P1 to P4 empty, so that no busy line changes meanwhile.
    always_comb begin
      for (int unsigned e = 0; e < HomeEntries; e++) begin
        release_match[e] = (trk_fw_line[e][ExtentLow+:ExtentW] == release_extent_q);
      end
    end

    always_comb begin
      snapshot_d = snapshot_q;
      if (release_q) begin
        snapshot_d = snapshot_d | (trk_fw_busy & release_match);
      end
      snapshot_d = snapshot_d & ~trk_fw_freed;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snapshot_q <= '0;
      end else if (release_q || (trk_fw_freed != '0)) begin
        snapshot_q <= snapshot_d;
      end
    end

    // Report drained extents
    // Leave out the newest release until its entries reach the snapshot
    assign eligible_base = (snapshot_q == '0) ? drain_level - DrainLevelW'(release_q) : eligible_q;
    assign drain_pop     = (eligible_base != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eligible_q <= '0;
      end else if ((snapshot_q == '0) || drain_pop) begin
        eligible_q <= eligible_base - DrainLevelW'(drain_pop);
      end
    end

    lpc_fifo #(
      .WIDTH(ExtentIndexW),
      .DEPTH(DrainDepth)
    ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (release_op),
      .push_data(arb_fw_cfg.extent),
      .pop      (drain_pop),
      .pop_data (drain_head),
      .full     (drain_full),
      .empty    (drain_empty),
      .level    (drain_level)
    );

    assign home_cap_drain_valid  = drain_pop;
    assign home_cap_drain_extent = drain_head;

    logic unused_bank;
    assign unused_bank = ^{drain_empty, arb_fw_cfg.hosts, arb_fw_cfg.shared,
                           cap_home_cfg.extent, cap_home_cfg.hosts, cap_home_cfg.shared,
                           pipe_fw_line_p0};
  end else begin : g_no_bank
    assign fw_pipe_mask_p1       = '1;
    assign fw_pipe_shared_p1     = 1'b0;
    assign fw_arb_cfg_ready      = 1'b1;
    assign home_cap_drain_valid  = 1'b0;
    assign home_cap_drain_extent = '0;

    logic unused_bank;
    assign unused_bank = ^{clk, rst_n, pipe_fw_line_p0, arb_fw_cfg_valid, arb_fw_cfg,
                           cap_home_cfg, trk_fw_busy, trk_fw_freed};
  end

endmodule
