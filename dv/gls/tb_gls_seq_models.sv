// Flop models against the ASAP7 cells

`timescale 1ns / 10ps

module tb_gls_seq_models #(
  parameter int unsigned Cycles = 200000
);

  logic        clk;
  logic        data;
  logic        resetn;
  logic        setn;
  wire         cell_q;
  wire         model_q;
  wire         cell_qn;
  wire         model_qn;
  int unsigned errors;
  int unsigned checks;
  int unsigned async_changes;
  int unsigned both_low;
  int unsigned release_under_other;
  int unsigned seed;

  // Platform cells beside models
  DFFHQx4_ASAP7_75t_R u_cell_dffh (
    .Q  (cell_q),
    .D  (data),
    .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R_behavioral u_model_dffh (
    .Q  (model_q),
    .D  (data),
    .CLK(clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_cell_dffasr (
    .QN    (cell_qn),
    .D     (data),
    .RESETN(resetn),
    .SETN  (setn),
    .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R_behavioral u_model_dffasr (
    .QN    (model_qn),
    .D     (data),
    .RESETN(resetn),
    .SETN  (setn),
    .CLK   (clk)
  );

  // Compare both outputs, X included
  task automatic compare(input string when);
    checks++;
    if (cell_q !== model_q || cell_qn !== model_qn) begin
      errors++;
      if (errors <= 10) begin
        $display(
          "%0t %s: DFFHQx4 %b against %b, DFFASRHQNx1 %b against %b (D %b RESETN %b SETN %b)",
          $time, when, cell_q, model_q, cell_qn, model_qn, data, resetn, setn);
      end
    end
  endtask

  // Toggle one asynchronous pin at times, never on a clock edge
  task automatic async_step();
    if ($urandom_range(7) == 0) begin
      async_changes++;
      if ($urandom_range(1) == 0) begin
        if (!resetn && setn == 1'b0) release_under_other++;
        setn = ~setn;
      end else begin
        if (!setn && resetn == 1'b0) release_under_other++;
        resetn = ~resetn;
      end
      if (!setn && !resetn) both_low++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seq models: %0d cycles of random D, RESETN and SETN, seed %0d", Cycles, seed);
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    async_changes = 0;
    both_low = 0;
    release_under_other = 0;
    clk = 1'b0;
    data = 1'b0;
    resetn = 1'b0;
    setn = 1'b1;

    // Ten steps a cycle: edge, check, D, pin, check, and the same for the low half
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      #1 compare("after the rising edge");
      #1 data = $urandom_range(1);
      #1 async_step();
      #1 compare("high phase");
      #1 clk = 1'b0;
      #1 compare("after the falling edge");
      #1 data = $urandom_range(1);
      #1 async_step();
      #1 compare("low phase");
      #1 clk = 1'b1;
      if (cycle % 50000 == 0) $display("seq models: cycle %0d, %0d errors", cycle, errors);
    end

    $display(
      "seq models: %0d checks, %0d pin changes, %0d with both pins low, %0d releases under the other pin",
      checks, async_changes, both_low, release_under_other);
    if (errors == 0 && release_under_other > 0) $display("GLS SEQ MODELS PASSED");
    else $display("GLS SEQ MODELS FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
