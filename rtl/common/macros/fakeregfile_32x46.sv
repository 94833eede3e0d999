// Simulation model of the ASAP7 fakeregfile_32x46 macro

module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        wclk,
  output logic [45:0] rdata_out,
  input  logic        wen_in,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);

  logic [45:0] mem_q       [32];
  logic [45:0] random_word;
  logic        collision;

  // Draw a new word every cycle
`ifdef SYNTHESIS
  // Yosys has no random source. The x word becomes a free input in the proofs.
  assign random_word = 'x;
`else
  always_ff @(posedge rclk) begin
    random_word <= 46'({$urandom, $urandom});
  end
`endif

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is valid only after a read of another address than the one
  // written, and random otherwise, as the platform states no value there.
  // Both clocks are the same net in every use.
  assign collision = wen_in && (waddr_in == raddr_in);

  always_ff @(posedge rclk) begin
    if (ren_in && !collision) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= random_word;
    end
  end

endmodule
