// Decoder register checker

module lpc_regs_dec_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [NUM_HOSTS-1:0] regs_dec_cfg_valid,
  input logic [NUM_HOSTS-1:0] dec_regs_cfg_done,
  input logic                 regs_cap_check_valid,
  input logic                 cap_regs_check_accept,
  input logic                 cap_regs_check_done,
  input logic                 cap_regs_check_busy,
  input logic                 regs_cap_check_release
);

  logic [NUM_HOSTS-1:0] outstanding_q;
  logic                 check_running_q;
  logic                 check_hold_q;

  // Track decoder commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q   <= '0;
      check_running_q <= 1'b0;
      check_hold_q    <= 1'b0;
    end else begin
      outstanding_q <= (outstanding_q | regs_dec_cfg_valid) & ~dec_regs_cfg_done;
      if (cap_regs_check_accept) begin
        check_running_q <= 1'b1;
      end else if (cap_regs_check_done) begin
        check_running_q <= 1'b0;
      end
      if (cap_regs_check_done && !cap_regs_check_busy) begin
        check_hold_q <= 1'b1;
      end else if (regs_cap_check_release) begin
        check_hold_q <= 1'b0;
      end
    end
  end

  // One command per host
  a_dec_one :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_dec_cfg_valid & outstanding_q) == '0)
  else $error("%m: decoder command while another runs for the host");

  a_dec_done :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_regs_cfg_done & ~outstanding_q) == '0)
  else $error("%m: decoder done without a command");

  // Capacity check handshake
  a_check_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_regs_check_accept |-> regs_cap_check_valid && !check_running_q && !check_hold_q)
  else $error("%m: check accepted without a request or while one runs");

  a_check_done :
  assert property (@(posedge clk) disable iff (!rst_n) cap_regs_check_done |-> check_running_q)
  else $error("%m: check done without a running check");

  a_check_release :
  assert property (@(posedge clk) disable iff (!rst_n) regs_cap_check_release |-> check_hold_q)
  else $error("%m: check release without a held check");

endmodule
