// QoS checkers: regulator, tracker quota, read-buffer quota and home level

module lpc_qos_regulator_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned REQ_CREDITS = 16,
  localparam int unsigned ReqCountW   = $clog2(REQ_CREDITS + 1),
  localparam int unsigned TokenW      = QosBurstW + 16
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 enable_q,
  input logic [TokenW-1:0]    tokens_q,
  input logic [TokenW-1:0]    capacity_q,
  input logic [ReqCountW-1:0] port_reg_owed,
  input logic                 port_reg_credit,
  input logic                 reg_port_allow,
  input logic [LoadW-1:0]     reg_port_load
);

  localparam logic [TokenW-1:0] TwoLines = TokenW'(2) << 16;

  // A credit is returned only when owed and allowed
  a_credit_allowed : assert property (@(posedge clk) disable iff (!rst_n)
    port_reg_credit |-> reg_port_allow && port_reg_owed != '0)
  else $error("%m: REQ credit returned without a token");

  // The bucket grows only up to its capacity, or below two lines while a host
  // waits. A bucket above a lowered capacity may only shrink.
  a_bucket_growth : assert property (@(posedge clk) disable iff (!rst_n)
    enable_q && $past(enable_q) && tokens_q > $past(tokens_q) |->
      tokens_q <= $past(capacity_q) || tokens_q < TwoLines)
  else $error("%m: bucket grew to %0h tokens, capacity %0h", tokens_q, $past(capacity_q));

  // A disabled regulator reports level 0 and holds nothing back
  a_disabled_level : assert property (@(posedge clk) disable iff (!rst_n)
    !enable_q |=> reg_port_load == '0)
  else $error("%m: disabled regulator reports level %0d", reg_port_load);

  a_disabled_allow : assert property (@(posedge clk) disable iff (!rst_n)
    !enable_q |-> reg_port_allow)
  else $error("%m: disabled regulator withholds credits");

endmodule

module lpc_home_quota_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned HOME_ENTRIES = 64,
  localparam int unsigned UseW         = QuotaW + 1
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic [NUM_HOSTS-1:0]            arb_quota_take,
  input logic [NUM_HOSTS-1:0]            quota_arb_full,
  input logic [NUM_HOSTS-1:0][UseW-1:0]  use_q
);

  // One host request per cycle, never from a host at its quota
  a_take_onehot : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(arb_quota_take))
  else $error("%m: more than one host request taken in a cycle");

  a_take_below_quota : assert property (@(posedge clk) disable iff (!rst_n)
    (arb_quota_take & quota_arb_full) == '0)
  else $error("%m: request taken from a host at its tracker quota");

  // The use counts never pass the entries of the home and the pipeline
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_use_bound : assert property (@(posedge clk) disable iff (!rst_n)
      32'(use_q[h]) <= HOME_ENTRIES + 8)
    else $error("%m: host %0d use %0d out of range", h, use_q[h]);
  end

endmodule

module lpc_rbuf_quota_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned UseW           = RbufQuotaW + 1
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           disp_buf_slot_take,
  input logic [HostW-1:0]               disp_buf_slot_host,
  input logic                           disp_buf_slot_background,
  input logic [NUM_HOSTS-1:0]           host_full_q,
  input logic [NUM_HOSTS-1:0][UseW-1:0] host_used_q
);

  // A host read takes a slot only below the host's quota
  a_take_below_quota : assert property (@(posedge clk) disable iff (!rst_n)
    disp_buf_slot_take && !disp_buf_slot_background |->
      32'(disp_buf_slot_host) < NUM_HOSTS && !host_full_q[32'(disp_buf_slot_host) % NUM_HOSTS])
  else $error("%m: read of host %0d took a slot at its quota", disp_buf_slot_host);

  // The per-host counts never pass the slots
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_used_bound : assert property (@(posedge clk) disable iff (!rst_n)
      32'(host_used_q[h]) <= READ_BUF_SLOTS)
    else $error("%m: host %0d holds %0d slots", h, host_used_q[h]);
  end

endmodule

module lpc_home_level_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES  = 64,
  parameter  int unsigned QUEUE_ENTRIES = HOME_ENTRIES,
  localparam int unsigned CountW        = $clog2(HOME_ENTRIES + 1),
  localparam int unsigned QueuedW       = $clog2(QUEUE_ENTRIES + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [ CountW-1:0] trk_level_free_count,
  input logic [QueuedW-1:0] disp_level_queued,
  input logic [  LoadW-1:0] level_rsp_load
);

  // Occupancies stay within the entries that can hold them
  a_counts_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(trk_level_free_count) <= HOME_ENTRIES && 32'(disp_level_queued) <= QUEUE_ENTRIES)
  else $error("%m: occupancy out of range, free %0d queued %0d", trk_level_free_count,
              disp_level_queued);

  // The level follows the occupancies it was given
  a_level_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(level_rsp_load))
  else $error("%m: load level unknown");

endmodule

module lpc_rbuf_reserve_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned HeldW          = $clog2(READ_BUF_SLOTS + 1),
  localparam int unsigned PendingW       = $clog2(HOME_ENTRIES + 8 + 1),
  localparam int unsigned UseW           = RbufQuotaW + 1
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic [NUM_HOSTS-1:0]               read_take,
  input logic [NUM_HOSTS-1:0]               slot_take,
  input logic [NUM_HOSTS-1:0]               buf_rquota_fill_free,
  input logic [NUM_HOSTS-1:0]               buf_rquota_read_free,
  input logic [NUM_HOSTS-1:0]               read_drop,
  input logic [NUM_HOSTS-1:0][HeldW-1:0]    held_q,
  input logic [NUM_HOSTS-1:0][PendingW-1:0] pending_q,
  input logic [NUM_HOSTS-1:0][UseW-1:0]     host_used_q,
  input logic                               pipe_arb_busy,
  input logic                               tracker_busy
);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // Every taken read gives its reservation back exactly once
    a_pending_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending_q[h]) >= 32'(slot_take[h]) + 32'(read_drop[h]))
    else $error("%m: host %0d gave back a read reservation it did not hold", h);

    a_pending_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending_q[h]) <= HOME_ENTRIES + 4)
    else $error("%m: host %0d holds %0d read reservations", h, pending_q[h]);

    a_pending_idle : assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_arb_busy && !tracker_busy && !read_take[h] |-> pending_q[h] == '0)
    else $error("%m: host %0d keeps %0d read reservations in an idle home", h, pending_q[h]);

    // The slots held match the read buffer's own count
    a_held_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      32'(held_q[h]) >= 32'(buf_rquota_fill_free[h]) + 32'(buf_rquota_read_free[h]))
    else $error("%m: host %0d gave back a slot it did not hold", h);

    a_held_match : assert property (@(posedge clk) disable iff (!rst_n)
      32'(held_q[h]) == 32'(host_used_q[h]))
    else $error("%m: host %0d holds %0d slots, the read buffer counts %0d", h, held_q[h],
                host_used_q[h]);
  end

endmodule
