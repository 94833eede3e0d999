// Gate-level X pessimism case

`timescale 1ps / 1ps

module tb_gls_xprop;

  localparam int unsigned Cases = 3;
  localparam int unsigned RunCycles = 8;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1389 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Payload load, never for case 0, with 0 and 1 for cases 1 and 2
  logic [Cases-1:0] load;
  logic [Cases-1:0] load_value;
  logic             ready;

  // Cells of each case
  wire  [Cases-1:0] load_n;
  wire  [Cases-1:0] payload_d;
  wire  [Cases-1:0] payload_q;
  wire  [Cases-1:0] payload_n;
  wire  [Cases-1:0] term_high;
  wire  [Cases-1:0] term_low;
  wire  [Cases-1:0] both_terms;
  wire  [Cases-1:0] state_d;
  wire  [Cases-1:0] state_qn;
  wire  [Cases-1:0] state_q;

  for (genvar c = 0; c < Cases; c++) begin : g_case
    // Hold the payload flop without reset unless it is loaded
    INVx1_ASAP7_75t_R u_load_inv (
      .Y(load_n[c]),
      .A(load[c])
    );

    AO22x1_ASAP7_75t_R u_payload_mux (
      .Y (payload_d[c]),
      .A1(load[c]),
      .A2(load_value[c]),
      .B1(load_n[c]),
      .B2(payload_q[c])
    );

    DFFHQx4_ASAP7_75t_R u_payload (
      .Q  (payload_q[c]),
      .D  (payload_d[c]),
      .CLK(clk)
    );

    // Form two terms that are never both high, as a mux on the payload does
    INVx1_ASAP7_75t_R u_payload_inv (
      .Y(payload_n[c]),
      .A(payload_q[c])
    );

    AND2x2_ASAP7_75t_R u_term_high (
      .Y(term_high[c]),
      .A(payload_q[c]),
      .B(ready)
    );

    AND2x2_ASAP7_75t_R u_term_low (
      .Y(term_low[c]),
      .A(payload_n[c]),
      .B(ready)
    );

    AND2x2_ASAP7_75t_R u_both (
      .Y(both_terms[c]),
      .A(term_high[c]),
      .B(term_low[c])
    );

    // Set the control flop only when both terms are high, which never happens
    OR2x2_ASAP7_75t_R u_state_or (
      .Y(state_d[c]),
      .A(state_q[c]),
      .B(both_terms[c])
    );

    DFFASRHQNx1_ASAP7_75t_R u_state (
      .QN    (state_qn[c]),
      .D     (state_d[c]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
    );

    INVx1_ASAP7_75t_R u_state_inv (
      .Y(state_q[c]),
      .A(state_qn[c])
    );
  end

  // Expected control state, X only where the payload was never loaded
  function automatic bit state_as_expected(input int unsigned c, input logic value);
    if (c == 0) begin
      return value === 1'bx;
    end
    return value === 1'b0;
  endfunction

  int unsigned mismatches;

  initial begin
    cycle = 0;
    mismatches = 0;
    rst_n = 1'b0;
    ready = 1'b1;
    load = '0;
    load_value = 3'b100;
    $display("[%0d] reset asserted, payload flops start at X", cycle);

    // Load cases 1 and 2
    @(negedge clk);
    load = 3'b110;
    @(negedge clk);
    load = '0;
    $display("[%0d] payload %b (case 0 never loaded)", cycle, payload_q);

    // Release reset between edges
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, control state %b", cycle, state_q);

    // Check control state
    repeat (RunCycles) begin
      @(negedge clk);
      for (int unsigned c = 0; c < Cases; c++) begin
        if (!state_as_expected(c, state_q[c])) begin
          mismatches++;
          $display("[%0d] case %0d: control state %b", cycle, c, state_q[c]);
        end
      end
    end

    // Report
    $display("[%0d] control state %b, payload %b", cycle, state_q, payload_q);
    if (mismatches != 0) begin
      $display("GLS XPROP FAILED: %0d unexpected control states", mismatches);
      $fatal(1);
    end
    $display("GLS XPROP PASSED: X only in case 0, whose payload was never loaded");
    $finish;
  end

endmodule
