// Register file checker

module lpc_regs_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 apb_psel,
  input logic                 apb_penable,
  input logic                 apb_pwrite,
  input logic [         31:0] apb_prdata,
  input logic                 apb_pready,
  input logic                 apb_pslverr,
  input logic                 irq,
  input logic [          3:0] irq_status_q,
  input logic [          3:0] irq_enable_q,
  input logic [NUM_HOSTS-1:0] regs_dec_cfg_valid,
  input logic [NUM_HOSTS-1:0] dec_regs_cfg_done,
  input logic                 regs_mb_doorbell,
  input logic                 mb_regs_busy,
  input logic                 cap_regs_ready,
  input logic                 regs_cap_check_valid,
  input logic                 cap_regs_check_accept,
  input logic                 cap_regs_check_done,
  input logic                 cap_regs_check_busy,
  input logic                 regs_cap_check_release
);

  logic [NUM_HOSTS-1:0] outstanding_q;
  logic                 check_running_q;
  logic                 check_hold_q;

  // Track decoder commands and the capacity check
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

  // APB completer
  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready)
  else $error("%m: PREADY low");

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable)
  else $error("%m: PSLVERR outside an access phase");

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_psel && apb_penable && !apb_pwrite) |-> apb_prdata == '0)
  else $error("%m: PRDATA driven outside a read access");

  // Interrupt follows status and enable
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (irq_status_q & irq_enable_q) != '0
  ))
  else $error("%m: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // One decoder command per host at a time
  a_dec_one :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_dec_cfg_valid & outstanding_q) == '0)
  else $error("%m: decoder command while another runs for the host");

  a_dec_done :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_regs_cfg_done & ~outstanding_q) == '0)
  else $error("%m: decoder done without a command");

  // Mailbox doorbell only when idle and ready
  a_doorbell :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_mb_doorbell |-> !mb_regs_busy && cap_regs_ready)
  else $error("%m: doorbell passed while busy or not ready");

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
