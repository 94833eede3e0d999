// Mailbox checker

module lpc_mailbox_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    regs_mb_doorbell,
  input logic          [      MbCodeW-1:0]       regs_mb_command,
  input logic                                    mb_regs_busy,
  input logic                                    mb_regs_done,
  input mb_rc_e                                  mb_regs_rc,
  input logic                                    mb_cap_valid,
  input mb_command_e                             mb_cap_command,
  input logic          [GlobalExtentW-1:0]       mb_cap_first,
  input logic          [GlobalExtentW-1:0]       mb_cap_last,
  input logic          [     MaxHosts-1:0]       mb_cap_hosts,
  input logic                                    mb_cap_shared,
  input logic                                    cap_mb_accept,
  input logic                                    cap_mb_done
);

  logic in_flight_q;

  // Track the command at the capacity unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (mb_cap_valid && cap_mb_accept) begin
      in_flight_q <= 1'b1;
    end else if (cap_mb_done) begin
      in_flight_q <= 1'b0;
    end
  end

  // Busy from the cycle after the doorbell
  a_busy_after_doorbell :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mb_doorbell |=> mb_regs_busy)
  else $error("%m: BUSY not set after the doorbell");

  // NOP busy for exactly two cycles
  a_nop_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_mb_doorbell && regs_mb_command == MbCodeW'(MB_NOP) |=>
      mb_regs_busy ##1 mb_regs_busy ##1 !mb_regs_busy)
  else $error("%m: NOP not busy for exactly the two cycles after its doorbell");

  // Done in the last busy cycle
  a_done_last :
  assert property (@(posedge clk) disable iff (!rst_n) mb_regs_done |-> mb_regs_busy ##1 !mb_regs_busy)
  else $error("%m: done flag outside the last busy cycle");

  a_busy_ends_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    mb_regs_busy ##1 !mb_regs_busy |-> $past(mb_regs_done))
  else $error("%m: BUSY fell without a done cycle");

  a_rc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mb_regs_done |=> $stable(mb_regs_rc))
  else $error("%m: return code changed as BUSY fell");

  // Command handshake with the capacity unit
  a_cap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mb_cap_valid && !cap_mb_accept |=>
      mb_cap_valid && $stable(mb_cap_command) && $stable(mb_cap_first) &&
      $stable(mb_cap_last) && $stable(mb_cap_hosts) && $stable(mb_cap_shared))
  else $error("%m: command withdrawn or changed before it was accepted");

  a_cap_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mb_cap_valid |-> mb_regs_busy)
  else $error("%m: command sent while the mailbox is idle");

  a_cap_one :
  assert property (@(posedge clk) disable iff (!rst_n) mb_cap_valid |-> !in_flight_q)
  else $error("%m: second command sent before the first one finished");

  a_cap_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cap_mb_done |-> in_flight_q)
  else $error("%m: capacity unit finished a command that was never sent");

  a_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    mb_cap_valid && mb_cap_command != MB_GET_EXTENT |-> mb_cap_first <= mb_cap_last)
  else $error("%m: range from extent %0d to %0d passed the checks", mb_cap_first, mb_cap_last);

  a_cap_hosts :
  assert property (@(posedge clk) disable iff (!rst_n)
    mb_cap_valid && mb_cap_command == MB_ADD_EXTENT |->
      mb_cap_hosts != '0 && (mb_cap_hosts >> NUM_HOSTS) == '0 &&
      (mb_cap_shared || $onehot(mb_cap_hosts)))
  else $error("%m: ADD_EXTENT with host mask 0x%0h passed the checks", mb_cap_hosts);

endmodule
