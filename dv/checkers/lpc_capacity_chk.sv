// Capacity engine checker

module lpc_capacity_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA = 8
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    mb_cap_valid,
  input logic                    cap_mb_accept,
  input logic                    cap_mb_done,
  input logic                    regs_cap_check_valid,
  input logic                    cap_regs_check_accept,
  input logic    [NUM_MEDIA-1:0] cap_home_cfg_valid,
  input cfg_op_t [NUM_MEDIA-1:0] cap_home_cfg,
  input logic    [NUM_MEDIA-1:0] home_cap_cfg_ready,
  input logic    [NUM_MEDIA-1:0] cap_san_push_valid,
  input logic    [NUM_MEDIA-1:0] san_cap_req_valid,
  input logic    [NUM_MEDIA-1:0] cap_san_req_ack,
  input logic                    cap_port_init_done,
  input logic                    cap_regs_san_done
);

  logic mb_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_running_q <= 1'b0;
    end else if (cap_mb_accept) begin
      mb_running_q <= 1'b1;
    end else if (cap_mb_done) begin
      mb_running_q <= 1'b0;
    end
  end

  // Table walk first
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cap_port_init_done |=> cap_port_init_done)
  else $error("%m: cap_port_init_done fell");

  a_no_op_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cap_port_init_done |-> cap_home_cfg_valid == '0 && !cap_mb_accept && !cap_regs_check_accept)
  else $error("%m: op before the table walk finished");

  // One command, one done
  a_mb_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_mb_accept |-> mb_cap_valid && !mb_running_q)
  else $error("%m: command accepted without a request or while one runs");

  a_check_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_regs_check_accept |-> regs_cap_check_valid)
  else $error("%m: check accepted without a request");

  // Walk of one extent per cycle
  a_walk_push :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_port_init_done |-> $onehot(
      cap_san_push_valid
  ))
  else $error("%m: walk did not queue exactly one extent");

  a_mb_done :
  assert property (@(posedge clk) disable iff (!rst_n) cap_mb_done |-> mb_running_q)
  else $error("%m: command done without a running command");

  a_accept_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_mb_accept && cap_regs_check_accept))
  else $error("%m: command and check accepted together");

  // Configuration op handshake
  a_cfg_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cap_home_cfg_valid))
  else $error("%m: configuration op offered to two homes");

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    a_cfg_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      cap_home_cfg_valid[m] && !home_cap_cfg_ready[m] |=>
        cap_home_cfg_valid[m] && $stable(
        cap_home_cfg[m]
    ))
    else $error("%m: configuration op to home %0d withdrawn or changed", m);

    a_ack_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      cap_san_req_ack[m] |-> san_cap_req_valid[m])
    else $error("%m: lane %0d acknowledged without a request", m);
  end

  a_san_done_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_regs_san_done |-> (cap_home_cfg_valid & home_cap_cfg_ready) != '0 &&
                          cap_home_cfg[0].kind == CFG_FREE)
  else $error("%m: sanitize done without a CFG_FREE");

  a_ack_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cap_san_req_ack))
  else $error("%m: two lanes acknowledged together");

endmodule
