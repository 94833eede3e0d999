// Register and interrupt cover points

module lpc_regs_cov (
  input logic       clk,
  input logic       rst_n,
  input logic [5:0] irq_status_q,
  input logic [5:0] irq_enable_q,
  input logic       irq,
  input logic       apb_psel
);

  logic [5:0] raise;

  assign raise = irq_status_q & irq_enable_q;

  // Interrupt sources
  irq_mailbox_done : cover property (@(posedge clk) rst_n && raise[0]);
  irq_sanitize_done : cover property (@(posedge clk) rst_n && raise[1]);
  irq_record : cover property (@(posedge clk) rst_n && raise[2]);
  irq_record_drop : cover property (@(posedge clk) rst_n && raise[3]);
  irq_scrub_wrap : cover property (@(posedge clk) rst_n && raise[4]);
  irq_corrected : cover property (@(posedge clk) rst_n && raise[5]);
  irq_line : cover property (@(posedge clk) rst_n && irq);

  // Reset in an APB transfer
  reset_apb : cover property (@(posedge clk) rst_n && apb_psel ##1 !rst_n);

  // APB access after reset
  apb_first_cycle : cover property (@(posedge clk) !rst_n ##1 rst_n && apb_psel);

endmodule
