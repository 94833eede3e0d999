// Firewall checker

module lpc_firewall_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS    = 4,
  parameter int unsigned HOME_ENTRIES = 64,
  parameter bit          FEATURE_DC   = 1'b1
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       arb_fw_cfg_valid,
  input cfg_op_t                    arb_fw_cfg,
  input logic                       fw_arb_cfg_ready,
  input logic    [   NUM_HOSTS-1:0] fw_pipe_mask_p1,
  input logic    [HOME_ENTRIES-1:0] trk_fw_busy,
  input logic    [HOME_ENTRIES-1:0] trk_fw_freed,
  input logic                       home_cap_drain_valid
);

  logic [HOME_ENTRIES-1:0] snapshot_q;
  logic                    release_seen_q;

  // A release is taken only with room to record its drain
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) arb_fw_cfg_valid |-> fw_arb_cfg_ready)
  else $error("%m: configuration op applied without room");

  // Without dynamic capacity every host is allowed
  a_no_bank_allows :
  assert property (@(posedge clk) disable iff (!rst_n) !FEATURE_DC |-> fw_pipe_mask_p1 == '1)
  else $error("%m: firewall denies with dynamic capacity off");

  a_no_bank_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !FEATURE_DC |-> !home_cap_drain_valid)
  else $error("%m: drain reported with dynamic capacity off");

  // Follow the entries busy at the latest release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q     <= '0;
      release_seen_q <= 1'b0;
    end else begin
      if (arb_fw_cfg_valid && arb_fw_cfg.kind == CFG_RELEASE) begin
        snapshot_q     <= (snapshot_q | trk_fw_busy) & ~trk_fw_freed;
        release_seen_q <= 1'b1;
      end else begin
        snapshot_q <= snapshot_q & ~trk_fw_freed;
      end
    end
  end

  // A drain is reported only after a release and never while its entries are busy
  a_drain_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) home_cap_drain_valid |-> release_seen_q)
  else $error("%m: drain reported with no release");

  // A run of drains starts only when every snapshot entry has been freed
  a_drain_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) home_cap_drain_valid && !$past(
    home_cap_drain_valid
  ) |-> snapshot_q == '0)
  else $error("%m: drain reported while snapshot entries are busy");

endmodule
