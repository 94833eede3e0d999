// Flop cells of ASAP7 for Verilator

`timescale 1ns / 10ps

// The sequential UDPs of the ASAP7 models become clocked blocks with blocking
// assignments in Verilator, so a flop can take the value that another flop
// takes at the same edge. These models use nonblocking assignments instead.

module DFFHQx4_ASAP7_75t_R (
  Q,
  D,
  CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// SETN wins over RESETN, as in altos_dff_sr_0. Releasing SETN while RESETN is
// still low resets the flop, so the reset term is formed with SETN and its
// rising edge covers that case.
module DFFASRHQNx1_ASAP7_75t_R (
  QN,
  D,
  RESETN,
  SETN,
  CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  wire set_active;
  wire reset_active;

  assign set_active   = ~SETN;
  assign reset_active = ~RESETN & SETN;

  always @(posedge CLK or posedge set_active or posedge reset_active) begin
    if (set_active) begin
      QN <= 1'b0;
    end else if (reset_active) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
