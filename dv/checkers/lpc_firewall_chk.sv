// Firewall checker

module lpc_firewall_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS     = 4,
  parameter int unsigned HOME_ENTRIES  = 64,
  parameter int unsigned MEDIA_EXTENTS = 256,
  parameter int unsigned EXTENT_SHIFT  = 28,
  parameter int unsigned LINE_W        = 32,
  parameter bit          FEATURE_DC    = 1'b1
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          arb_fw_cfg_valid,
  input cfg_op_t                       arb_fw_cfg,
  input logic                          fw_arb_cfg_ready,
  input logic    [      NUM_HOSTS-1:0] fw_pipe_mask_p1,
  input logic    [   HOME_ENTRIES-1:0] trk_fw_busy,
  input logic    [   HOME_ENTRIES-1:0] trk_fw_freed,
  input logic    [   HOME_ENTRIES-1:0][LINE_W-1:0] trk_fw_line,
  input logic                          home_cap_drain_valid,
  input logic    [ExtentIndexW-1:0]    home_cap_drain_extent
);

  // Room for every release
  localparam int unsigned Pending = 8;
  localparam int unsigned LinesPerExtent = 1 << (EXTENT_SHIFT - LineOffsetW);

  logic [HOME_ENTRIES-1:0] pending_snapshot_q[Pending];
  logic [ExtentIndexW-1:0] pending_extent_q  [Pending];
  int unsigned             pending_count_q;
  logic                    release_op;
  logic                    release_q;
  logic [HOME_ENTRIES-1:0] busy_q;

  assign release_op = arb_fw_cfg_valid && arb_fw_cfg.kind == CFG_RELEASE;

  // Release needs drain room
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) arb_fw_cfg_valid |-> fw_arb_cfg_ready)
  else $error("%m: configuration op applied without room");

  // No capacity, every host allowed
  a_no_bank_allows :
  assert property (@(posedge clk) disable iff (!rst_n) !FEATURE_DC |-> fw_pipe_mask_p1 == '1)
  else $error("%m: firewall denies with dynamic capacity off");

  a_no_bank_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !FEATURE_DC |-> !home_cap_drain_valid)
  else $error("%m: drain reported with dynamic capacity off");

  // Extent of a line
  function automatic int unsigned extent_of(logic [LINE_W-1:0] line);
    return int'((64'(line) / 64'(LinesPerExtent)) % 64'(MEDIA_EXTENTS));
  endfunction

  // Follow each release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < Pending; p++) begin
        pending_snapshot_q[p] <= '0;
        pending_extent_q[p]   <= '0;
      end
      pending_count_q <= 0;
    end else begin
      logic        [HOME_ENTRIES-1:0] snapshot    [Pending];
      logic        [ExtentIndexW-1:0] extent      [Pending];
      int unsigned                    count;
      logic        [HOME_ENTRIES-1:0] release_busy;
      count = pending_count_q;
      for (int unsigned p = 0; p < Pending; p++) begin
        snapshot[p] = pending_snapshot_q[p];
        extent[p]   = pending_extent_q[p];
      end
      if (home_cap_drain_valid && count > 0) begin
        for (int unsigned p = 0; p + 1 < Pending; p++) begin
          snapshot[p] = snapshot[p+1];
          extent[p]   = extent[p+1];
        end
        count--;
      end
      if (release_op && count < Pending) begin
        for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
          release_busy[e] = trk_fw_busy[e] &&
                            extent_of(trk_fw_line[e]) == int'(arb_fw_cfg.extent) % MEDIA_EXTENTS;
        end
        snapshot[count] = release_busy;
        extent[count]   = arb_fw_cfg.extent;
        count++;
      end
      for (int unsigned p = 0; p < Pending; p++) begin
        pending_snapshot_q[p] <= snapshot[p] & ~trk_fw_freed;
        pending_extent_q[p]   <= extent[p];
      end
      pending_count_q <= count;
    end
  end

  // Drain of the oldest release
  a_drain_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) home_cap_drain_valid |-> pending_count_q > 0)
  else $error("%m: drain reported with no release");

  a_drain_extent :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_cap_drain_valid && pending_count_q > 0 |-> home_cap_drain_extent == pending_extent_q[0])
  else $error("%m: drain of extent %0d reported, oldest release is of extent %0d",
              home_cap_drain_extent, pending_extent_q[0]);

  // Drain after busy entries free
  a_drain_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_cap_drain_valid && pending_count_q > 0 |-> pending_snapshot_q[0] == '0)
  else $error("%m: drain of extent %0d reported while entries of the extent are busy",
              home_cap_drain_extent);

  // The firewall compares entry lines one cycle after a release, so no entry
  // may become busy in that cycle and a busy entry keeps its line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
      busy_q    <= '0;
    end else begin
      release_q <= release_op;
      busy_q    <= trk_fw_busy;
    end
  end

  a_no_alloc_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_q |-> (trk_fw_busy & ~busy_q) == '0)
  else $error("%m: tracker entry allocated in the cycle after a release");

  // Previous entry lines
  for (genvar e = 0; e < HOME_ENTRIES; e++) begin : g_entry
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] line_q;

    assign line = trk_fw_line[e];

    always_ff @(posedge clk) begin
      line_q <= line;
    end

    a_line_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_fw_busy[e] && busy_q[e] |-> line == line_q)
    else $error("%m: line of busy entry %0d changed", e);
  end

endmodule
