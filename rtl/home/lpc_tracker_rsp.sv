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
  input logic     [HomeEntries-1:0]             ndr_pending_next,
  input logic     [HomeEntries-1:0]             drs_pending_next,
  input logic     [HomeEntries-1:0]             alloc_sel,
  input logic     [      HostW-1:0]             alloc_host,
  input logic     [HomeEntries-1:0]             bank_trk_san_pending,
  input logic     [HomeEntries-1:0]             ready_vec,
  input logic     [HomeEntries-1:0]             bank_trk_error,
  input logic     [HomeEntries-1:0]             bank_trk_background,
  input logic     [HomeEntries-1:0][ HostW-1:0] bank_trk_host,
  input logic     [HomeEntries-1:0][  TagW-1:0] bank_trk_tag,
  input opcode_e  [HomeEntries-1:0]             bank_trk_opcode,
  input meta_e    [HomeEntries-1:0]             bank_trk_meta,
  input logic     [HomeEntries-1:0][LINE_W-1:0] bank_trk_line,
  input bg_kind_e [HomeEntries-1:0]             bank_trk_bg_kind,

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

  localparam int unsigned Channels = 2;
  localparam int unsigned ChannelNdr = 0;
  localparam int unsigned ChannelDrs = 1;
  localparam int unsigned HostIndexW = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;

  logic     [HomeEntries-1:0][      HostW-1:0] host_next;
  logic     [   Channels-1:0][HomeEntries-1:0] pending_next;
  logic     [   Channels-1:0][  NUM_HOSTS-1:0] channel_ready;
  logic     [   Channels-1:0][HomeEntries-1:0] channel_grant;
  logic     [   Channels-1:0]                  channel_valid;
  logic     [   Channels-1:0][      HostW-1:0] channel_host;
  logic     [   Channels-1:0][       TagW-1:0] channel_tag;
  logic     [   Channels-1:0]                  channel_error;
  logic                                        san_any;
  bg_done_t                                    san_done_next;
  logic                                        san_done_valid_q;
  bg_done_t                                    san_done_q;
  logic     [     EntryW-1:0]                  san_arb_index;
  logic     [     EntryW-1:0]                  replay_arb_index;
  logic     [HomeEntries-1:0]                  replay_grant;
  logic                                        replay_any;
  logic                                        head_valid_q;
  home_op_t                                    head_op_q;
  logic                                        head_background_q;

  // Keep the lowest set bit, in log depth
  function automatic logic [HomeEntries-1:0] lowest_one(logic [HomeEntries-1:0] bits);
    logic [HomeEntries-1:0] above;
    above = bits;
    for (int unsigned span = 1; span < HomeEntries; span = span * 2) begin
      above = above | (above << span);
    end
    return bits & ~(above << 1);
  endfunction

  // Take the host of a denied request allocated in this cycle
  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      host_next[e] = alloc_sel[e] ? alloc_host : bank_trk_host[e];
    end
  end

  assign pending_next[ChannelNdr]  = ndr_pending_next;
  assign pending_next[ChannelDrs]  = drs_pending_next;
  assign channel_ready[ChannelNdr] = rsp_pipe_ndr_ready;
  assign channel_ready[ChannelDrs] = rsp_pipe_drs_ready;

  // Pick NDR and DRS in two steps
  // Each host's candidate is chosen a cycle ahead from the next pending flags,
  // so only the pick among hosts with room follows the ready flags.
  for (genvar c = 0; c < Channels; c++) begin : g_channel
    logic [ NUM_HOSTS-1:0]                  cand_valid;
    logic [ NUM_HOSTS-1:0][HomeEntries-1:0] cand_select;
    logic [ NUM_HOSTS-1:0][       TagW-1:0] cand_tag;
    logic [ NUM_HOSTS-1:0]                  cand_error;
    logic [ NUM_HOSTS-1:0]                  host_req;
    logic [ NUM_HOSTS-1:0]                  host_grant;
    logic                                   host_any;
    logic [HostIndexW-1:0]                  host_index;

    // Pick a host with room and a candidate
    assign host_req = cand_valid & channel_ready[c];

    lpc_rr_arb #(
      .N(NUM_HOSTS)
    ) u_host_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (host_req),
      .advance    (1'b1),
      .grant      (host_grant),
      .grant_valid(host_any),
      .grant_index(host_index)
    );

    // Send the candidate of that host
    always_comb begin
      channel_grant[c] = '0;
      channel_tag[c]   = '0;
      channel_error[c] = 1'b0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        channel_grant[c] |= host_grant[h] ? cand_select[h] : '0;
        channel_tag[c] |= host_grant[h] ? cand_tag[h] : '0;
        channel_error[c] |= host_grant[h] && cand_error[h];
      end
    end

    assign channel_valid[c] = host_any;
    assign channel_host[c]  = HostW'(host_index);

    // Choose each host's candidate for the next cycle, round robin over its
    // entries from the one after its last sent entry
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      logic                   valid_q;
      logic [     EntryW-1:0] entry_q;
      logic [HomeEntries-1:0] mask_q;
      logic [HomeEntries-1:0] mask_d;
      logic [HomeEntries-1:0] request;
      logic [HomeEntries-1:0] masked;
      logic [HomeEntries-1:0] pick;
      logic [     EntryW-1:0] pick_entry;

      always_comb begin
        for (int unsigned e = 0; e < HomeEntries; e++) begin
          request[e] = pending_next[c][e] && (host_next[e] == HostW'(h));
          mask_d[e]  = host_grant[h] ? (EntryW'(e) > entry_q) : mask_q[e];
        end
        masked     = request & mask_d;
        pick       = lowest_one((masked != '0) ? masked : request);
        pick_entry = '0;
        for (int unsigned e = 0; e < HomeEntries; e++) begin
          pick_entry |= pick[e] ? EntryW'(e) : '0;
        end
      end

      // Register the candidate
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= (request != '0);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q <= '0;
        end else if (request != '0) begin
          entry_q <= pick_entry;
        end
      end

      // Move past the sent entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= '1;
        end else if (host_grant[h]) begin
          mask_q <= mask_d;
        end
      end

      // Read the candidate's fields from flops
      always_comb begin
        for (int unsigned e = 0; e < HomeEntries; e++) begin
          cand_select[h][e] = valid_q && (entry_q == EntryW'(e));
        end
      end

      assign cand_valid[h] = valid_q;
      assign cand_tag[h]   = bank_trk_tag[entry_q];
      assign cand_error[h] = bank_trk_error[entry_q];
    end
  end

  assign ndr_grant           = channel_grant[ChannelNdr];
  assign drs_grant           = channel_grant[ChannelDrs];

  // Send the responses, whose load level the home response stage sets
  assign pipe_rsp_ndr_valid  = channel_valid[ChannelNdr];
  assign pipe_rsp_ndr.host   = channel_host[ChannelNdr];
  assign pipe_rsp_ndr.tag    = channel_tag[ChannelNdr];
  assign pipe_rsp_ndr.poison = channel_error[ChannelNdr];
  assign pipe_rsp_ndr.load   = '0;

  assign pipe_rsp_drs_valid  = channel_valid[ChannelDrs];
  assign pipe_rsp_drs.host   = channel_host[ChannelDrs];
  assign pipe_rsp_drs.tag    = channel_tag[ChannelDrs];
  assign pipe_rsp_drs.poison = 1'b1;
  assign pipe_rsp_drs.load   = '0;
  assign pipe_rsp_drs.data   = '0;

  lpc_rr_arb #(
    .N(HomeEntries)
  ) u_san_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (bank_trk_san_pending),
    .advance    (1'b1),
    .grant      (san_grant),
    .grant_valid(san_any),
    .grant_index(san_arb_index)
  );

  // Select the zero-write and scrub result and the replay entry with AND-OR
  // trees on the one-hot grants
  always_comb begin
    logic              san_kind;
    logic [LINE_W-1:0] san_line;
    logic              san_error;
    san_kind     = 1'b0;
    san_line     = '0;
    san_error    = 1'b0;
    replay_index = '0;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      san_kind |= san_grant[e] && (bank_trk_bg_kind[e] == BG_SCRUB_READ);
      san_line |= san_grant[e] ? bank_trk_line[e] : '0;
      san_error |= san_grant[e] && bank_trk_error[e];
      replay_index |= replay_grant[e] ? EntryW'(e) : '0;
    end

    san_done_next.kind  = san_kind ? BG_SCRUB_READ : BG_ZERO_WRITE;
    san_done_next.line  = LocalLineW'(san_line);
    san_done_next.error = san_error;
  end

  // Register the background result, which crosses to the configuration block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      san_done_valid_q <= 1'b0;
    end else begin
      san_done_valid_q <= san_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      san_done_q <= '0;
    end else if (san_any) begin
      san_done_q <= san_done_next;
    end
  end

  assign home_san_done_valid = san_done_valid_q;
  assign home_san_done       = san_done_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_op_q         <= '0;
      head_background_q <= 1'b0;
    end else if (replay_load) begin
      head_op_q.source  <= SRC_OP_REPLAY;
      head_op_q.opcode  <= bank_trk_opcode[replay_index];
      head_op_q.meta    <= bank_trk_meta[replay_index];
      head_op_q.host    <= bank_trk_host[replay_index];
      head_op_q.tag     <= bank_trk_tag[replay_index];
      head_op_q.line    <= LocalLineW'(bank_trk_line[replay_index]);
      head_op_q.entry   <= TrackerIndexW'(replay_index);
      head_op_q.bg_kind <= bank_trk_bg_kind[replay_index];
      head_background_q <= bank_trk_background[replay_index];
    end
  end

  assign trk_arb_replay_valid      = head_valid_q;
  assign trk_arb_replay            = head_op_q;
  assign trk_arb_replay_background = head_background_q;

  // Unused arbiter indices and DRS error
  // The grants select through AND-OR trees, and every DRS sent from here is poisoned.
  logic unused_index;
  assign unused_index = ^{san_arb_index, replay_arb_index, channel_error[ChannelDrs]};

endmodule
