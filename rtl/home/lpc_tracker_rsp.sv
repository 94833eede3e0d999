// Tracker response pick and replay head

module lpc_tracker_rsp
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned HOME_ENTRIES = 68,
  parameter  int unsigned LINE_W       = 32,
  localparam int unsigned HomeEntries  = HOME_ENTRIES,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES)
) (
  input logic clk,
  input logic rst_n,

  // Entry state and payload of the tracker
  input logic     [HomeEntries-1:0] ndr_pending_q,
  input logic     [HomeEntries-1:0] drs_pending_q,
  input logic     [HomeEntries-1:0] san_pending_q,
  input logic     [HomeEntries-1:0] ready_vec,
  input logic     [HomeEntries-1:0] denied_vec,
  input logic     [HomeEntries-1:0] error_q,
  input logic     [HomeEntries-1:0] background_q,
  input logic     [      HostW-1:0] host_q       [HomeEntries],
  input logic     [       TagW-1:0] tag_q        [HomeEntries],
  input opcode_e                    opcode_q     [HomeEntries],
  input meta_e                      meta_q       [HomeEntries],
  input logic     [     LINE_W-1:0] line_q       [HomeEntries],
  input bg_kind_e                   bg_kind_q    [HomeEntries],
  input logic     [      LoadW-1:0] load_q,

  // Responses picked this cycle
  output logic [HomeEntries-1:0] ndr_grant,
  output logic [HomeEntries-1:0] drs_grant,
  output logic [HomeEntries-1:0] san_grant,

  // Local responses
  output logic                     pipe_rsp_ndr_valid,
  output ndr_msg_t                 pipe_rsp_ndr,
  input  logic     [NUM_HOSTS-1:0] rsp_pipe_ndr_ready,
  output logic                     pipe_rsp_drs_valid,
  output drs_msg_t                 pipe_rsp_drs,
  input  logic     [NUM_HOSTS-1:0] rsp_pipe_drs_ready,
  output logic                     home_san_done_valid,
  output bg_done_t                 home_san_done,

  // Replay source, loaded with the picked entry
  output logic                  replay_load,
  output logic     [EntryW-1:0] replay_index,
  output logic                  trk_arb_replay_valid,
  output home_op_t              trk_arb_replay,
  output logic                  trk_arb_replay_background,
  input  logic                  arb_trk_replay_pop
);

  logic     [   MaxHosts-1:0] ndr_ready_all;
  logic     [   MaxHosts-1:0] drs_ready_all;
  logic     [HomeEntries-1:0] ndr_req;
  logic     [HomeEntries-1:0] drs_req;
  logic                       ndr_any;
  logic                       drs_any;
  logic                       san_any;
  logic     [     EntryW-1:0] ndr_arb_index;
  logic     [     EntryW-1:0] drs_arb_index;
  logic     [     EntryW-1:0] san_arb_index;
  logic     [     EntryW-1:0] replay_arb_index;
  logic     [HomeEntries-1:0] replay_grant;
  logic                       replay_any;
  logic                       head_valid_q;
  home_op_t                   head_op_q;
  logic                       head_background_q;

  // Pick responses for hosts with room
  always_comb begin
    ndr_ready_all                = '0;
    drs_ready_all                = '0;
    ndr_ready_all[NUM_HOSTS-1:0] = rsp_pipe_ndr_ready;
    drs_ready_all[NUM_HOSTS-1:0] = rsp_pipe_drs_ready;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      ndr_req[e] = ndr_pending_q[e] && ndr_ready_all[host_q[e]];
      drs_req[e] = drs_pending_q[e] && drs_ready_all[host_q[e]];
    end
  end

  lpc_rr_arb #(
    .N(HomeEntries)
  ) u_ndr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (ndr_req),
    .advance    (1'b1),
    .grant      (ndr_grant),
    .grant_valid(ndr_any),
    .grant_index(ndr_arb_index)
  );

  lpc_rr_arb #(
    .N(HomeEntries)
  ) u_drs_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (drs_req),
    .advance    (1'b1),
    .grant      (drs_grant),
    .grant_valid(drs_any),
    .grant_index(drs_arb_index)
  );

  lpc_rr_arb #(
    .N(HomeEntries)
  ) u_san_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (san_pending_q),
    .advance    (1'b1),
    .grant      (san_grant),
    .grant_valid(san_any),
    .grant_index(san_arb_index)
  );

  // Select response fields with AND-OR trees on the one-hot grants, which
  // keeps the path from the ready flags short
  always_comb begin
    logic [ HostW-1:0] ndr_host;
    logic [  TagW-1:0] ndr_tag;
    logic              ndr_poison;
    logic              ndr_denied;
    logic [ HostW-1:0] drs_host;
    logic [  TagW-1:0] drs_tag;
    logic              san_kind;
    logic [LINE_W-1:0] san_line;
    logic              san_error;
    ndr_host     = '0;
    ndr_tag      = '0;
    ndr_poison   = 1'b0;
    ndr_denied   = 1'b0;
    drs_host     = '0;
    drs_tag      = '0;
    san_kind     = 1'b0;
    san_line     = '0;
    san_error    = 1'b0;
    replay_index = '0;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      ndr_host |= ndr_grant[e] ? host_q[e] : '0;
      ndr_tag |= ndr_grant[e] ? tag_q[e] : '0;
      ndr_poison |= ndr_grant[e] && error_q[e];
      ndr_denied |= ndr_grant[e] && denied_vec[e];
      drs_host |= drs_grant[e] ? host_q[e] : '0;
      drs_tag |= drs_grant[e] ? tag_q[e] : '0;
      san_kind |= san_grant[e] && (bg_kind_q[e] == BG_SCRUB_READ);
      san_line |= san_grant[e] ? line_q[e] : '0;
      san_error |= san_grant[e] && error_q[e];
      replay_index |= replay_grant[e] ? EntryW'(e) : '0;
    end

    pipe_rsp_ndr.host   = ndr_host;
    pipe_rsp_ndr.tag    = ndr_tag;
    pipe_rsp_ndr.poison = ndr_poison;
    pipe_rsp_ndr.load   = ndr_denied ? '0 : load_q;

    pipe_rsp_drs.host   = drs_host;
    pipe_rsp_drs.tag    = drs_tag;
    pipe_rsp_drs.poison = 1'b1;
    pipe_rsp_drs.load   = '0;
    pipe_rsp_drs.data   = '0;

    home_san_done.kind  = san_kind ? BG_SCRUB_READ : BG_ZERO_WRITE;
    home_san_done.line  = LocalLineW'(san_line);
    home_san_done.error = san_error;
  end

  assign pipe_rsp_ndr_valid  = ndr_any;
  assign pipe_rsp_drs_valid  = drs_any;
  assign home_san_done_valid = san_any;

  // Pick the next woken entry for the replay head
  assign replay_load         = replay_any && (!head_valid_q || arb_trk_replay_pop);

  lpc_rr_arb #(
    .N(HomeEntries)
  ) u_replay_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (ready_vec),
    .advance    (replay_load),
    .grant      (replay_grant),
    .grant_valid(replay_any),
    .grant_index(replay_arb_index)
  );

  // Hold the replay head until the arbiter takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (replay_load) begin
      head_valid_q <= 1'b1;
    end else if (arb_trk_replay_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_load) begin
      head_op_q.source  <= SRC_OP_REPLAY;
      head_op_q.opcode  <= opcode_q[replay_index];
      head_op_q.meta    <= meta_q[replay_index];
      head_op_q.host    <= host_q[replay_index];
      head_op_q.tag     <= tag_q[replay_index];
      head_op_q.line    <= LocalLineW'(line_q[replay_index]);
      head_op_q.entry   <= TrackerIndexW'(replay_index);
      head_op_q.bg_kind <= bg_kind_q[replay_index];
      head_background_q <= background_q[replay_index];
    end
  end

  assign trk_arb_replay_valid      = head_valid_q;
  assign trk_arb_replay            = head_op_q;
  assign trk_arb_replay_background = head_background_q;

  // The arbiters' index outputs are not used, the grants select with AND-OR trees
  logic unused_index;
  assign unused_index = ^{ndr_arb_index, drs_arb_index, san_arb_index, replay_arb_index};

endmodule
