// Gate-level flop ring case

`timescale 1ns / 10ps

module tb_gls_ring;

  localparam int unsigned Edges = 8;

  logic        clk;
  logic        rst_n;
  wire         ring_a_q;
  wire         ring_b_qn;
  logic        expected_a;
  logic        expected_b_qn;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Twisted ring of two flops
  DFFHQx4_ASAP7_75t_R u_ring_a (
    .Q  (ring_a_q),
    .D  (ring_b_qn),
    .CLK(clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_ring_b (
    .QN    (ring_b_qn),
    .D     (ring_a_q),
    .RESETN(rst_n),
    .SETN  (1'b1),
    .CLK   (clk)
  );

  initial begin
    errors = 0;
    rst_n  = 1'b0;

    // Reset the second flop
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    expected_a    = 1'b1;
    expected_b_qn = 1'b1;

    // Compare with the ring model
    for (int unsigned edge_index = 0; edge_index <= Edges; edge_index++) begin
      $display("after edge %0d: a %b b_qn %b, expected %b %b", edge_index, ring_a_q, ring_b_qn,
               expected_a, expected_b_qn);
      if (ring_a_q !== expected_a || ring_b_qn !== expected_b_qn) errors++;
      @(negedge clk);
      {expected_a, expected_b_qn} = {expected_b_qn, ~expected_a};
    end

    if (errors == 0) $display("GLS RING PASSED");
    else $display("GLS RING FAILED: %0d of %0d states differ", errors, Edges + 1);
    $finish;
  end

endmodule
