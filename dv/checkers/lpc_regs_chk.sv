// Register file checker

module lpc_regs_chk
  import lpc_pkg::*;
#(
  parameter int unsigned IRQ_W = 6
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 apb_psel,
  input logic                 apb_penable,
  input logic                 apb_pwrite,
  input logic     [     15:0] apb_paddr,
  input logic     [     31:0] apb_pwdata,
  input logic     [      3:0] apb_pstrb,
  input logic     [     31:0] apb_prdata,
  input logic                 apb_pready,
  input logic                 apb_pslverr,
  input logic                 irq,
  input logic     [IRQ_W-1:0] irq_status_q,
  input logic     [IRQ_W-1:0] irq_enable_q,
  input logic     [IRQ_W-1:0] irq_set,
  input logic                 regs_mb_doorbell,
  input logic                 mb_regs_busy,
  input logic                 cap_regs_ready,
  input reg_req_t             regs_rdec_req,
  input reg_req_t             regs_qos_req,
  input reg_req_t             regs_rras_req,
  input reg_req_t             regs_sf_req
);

  logic [3:0] bus_active;

  assign bus_active = {
    regs_rdec_req.read || regs_rdec_req.write,
    regs_qos_req.read || regs_qos_req.write,
    regs_rras_req.read || regs_rras_req.write,
    regs_sf_req.read || regs_sf_req.write
  };

  // Stable transfer, captured at setup
  a_requester_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable |-> $stable(apb_paddr) && $stable(apb_pwrite) &&
        $stable(apb_pwdata) && $stable(apb_pstrb))
  else $error("%m: APB requester changed the transfer in its access phase");

  // PREADY in access phase
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("%m: PREADY outside an access phase");

  a_pready_single :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
  else $error("%m: PREADY high in two cycles in a row");

  // One wait state
  a_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> !apb_pready)
  else $error("%m: PREADY high in the first access cycle");

  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable ##1 apb_psel && apb_penable |=> apb_pready)
  else $error("%m: no PREADY in the second access cycle");

  // Two wait states after reset
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready ##1 apb_psel && apb_penable && !apb_pready
        |=> apb_pready)
  else $error("%m: more than two wait states");

  // PSLVERR and PRDATA timing
  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("%m: PSLVERR outside the last access cycle");

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_pready && !apb_pwrite) |-> apb_prdata == '0)
  else $error("%m: PRDATA driven outside the completion of a read");

  // One window per access
  a_bus_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bus_active))
  else $error("%m: more than one register window selected");

  a_bus_access :
  assert property (@(posedge clk) disable iff (!rst_n) bus_active != '0 |-> apb_psel && apb_penable)
  else $error("%m: register bus active outside an access phase");

  a_bus_single :
  assert property (@(posedge clk) disable iff (!rst_n) bus_active != '0 |=> bus_active == '0)
  else $error("%m: register bus active in two cycles in a row");

  a_bus_ready :
  assert property (@(posedge clk) disable iff (!rst_n) bus_active != '0 |=> apb_pready)
  else $error("%m: no PREADY in the cycle after the register bus access");

  a_bus_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(regs_rras_req.read && regs_rras_req.write) && !(regs_qos_req.read && regs_qos_req.write))
  else $error("%m: read and write in one access");

  // Interrupt status and irq
  a_irq_set :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(irq_set) & ~irq_status_q) == '0))
  else $error("%m: an interrupt event was not recorded in IRQ_STATUS");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (irq_status_q & irq_enable_q) != '0
  ))
  else $error("%m: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // Doorbell when idle
  a_doorbell :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_mb_doorbell |-> !mb_regs_busy && cap_regs_ready)
  else $error("%m: doorbell passed while busy or not ready");

endmodule
