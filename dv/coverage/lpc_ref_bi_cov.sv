// Back-invalidate cases of the reference model

module lpc_ref_bi_cov (
  input logic clk,
  input logic rst_n,
  input int   dirty_poison_or_count,
  input int   refused_read_count,
  input int   poison_holder_bi_count
);

  int dirty_poison_or_q;
  int refused_read_q;
  int poison_holder_bi_q;

  // Register the model's counts
  always_ff @(posedge clk) begin
    dirty_poison_or_q <= dirty_poison_or_count;
    refused_read_q <= refused_read_count;
    poison_holder_bi_q <= poison_holder_bi_count;
  end

  // Mixed-poison dirty answers
  bi_dirty_poison_or : cover property (@(posedge clk)
    rst_n && dirty_poison_or_count > dirty_poison_or_q);

  // Zero DRS after refused write
  bi_dirty_write_refused_read : cover property (@(posedge clk)
    rst_n && refused_read_count > refused_read_q);

  // BIREQ to a poisoned holder
  holder_after_poison_drs : cover property (@(posedge clk)
    rst_n && poison_holder_bi_count > poison_holder_bi_q);

endmodule
