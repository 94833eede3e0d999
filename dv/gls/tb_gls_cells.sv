// Gate-level flop chain check

`timescale 1ns / 10ps

module tb_gls_cells;

  localparam int unsigned Stages = 4;

  logic              clk;
  logic              rst_n;
  logic              data;
  wire  [Stages-1:0] stage_q;
  wire  [Stages-1:0] stage_qn;
  int unsigned       errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Flop cell chain
  DFFHQx4_ASAP7_75t_R u_stage0 (
    .Q  (stage_q[0]),
    .D  (data),
    .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_stage1 (
    .Q  (stage_q[1]),
    .D  (stage_q[0]),
    .CLK(clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_stage2 (
    .QN    (stage_qn[2]),
    .D     (stage_q[1]),
    .RESETN(rst_n),
    .SETN  (1'b1),
    .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_stage3 (
    .QN    (stage_qn[3]),
    .D     (stage_q[2]),
    .RESETN(rst_n),
    .SETN  (1'b1),
    .CLK   (clk)
  );
  assign stage_qn[1:0] = ~stage_q[1:0];
  assign stage_q[3:2]  = ~stage_qn[3:2];

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    data   = 1'b0;

    // Flush the chain with zeros
    repeat (Stages + 2) @(negedge clk);
    rst_n = 1'b1;
    repeat (Stages + 2) @(negedge clk);

    // Walk a one-cycle pulse
    data = 1'b1;
    @(negedge clk);
    data = 1'b0;
    for (int unsigned edge_index = 0; edge_index < Stages + 1; edge_index++) begin
      $display("after edge %0d: stages %b", edge_index + 1, stage_q);
      if (stage_q !== Stages'(1 << edge_index)) begin
        $display("stage pattern %b, expected %b", stage_q, Stages'(1 << edge_index));
        errors++;
      end
      @(negedge clk);
    end

    if (errors == 0) $display("GLS CELLS PASSED");
    else $display("GLS CELLS FAILED: %0d edges with a wrong pattern", errors);
    $finish;
  end

endmodule
