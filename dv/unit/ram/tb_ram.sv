// RAM wrapper testbench

module tb_ram #(
  parameter int unsigned CYCLES = 8000
);

  // 1R1W shapes
  localparam int unsigned DualShapes = 13;
  localparam int unsigned DualDepth[DualShapes] = '{
    16,  // host REQ FIFO, fakeregfile_32x46
    64,  // read buffer, fakeregfile_64x64 without padding
    45,  // write buffer of h2m16, part of each fakeregfile_64x64
    64,  // snoop filter of h8m3
    77,  // write buffer, one row of fakeregfile_128x64
    512,  // snoop filter of the test builds, 4 rows
    183,  // write buffer of h8m3, a partial second row
    4096,  // home2048, 32 rows of one column
    512,  // snoop filter at 256 MB extents, 4 rows of 8 columns
    64,  // just above the flop limit, two columns
    64,  // at the flop limit
    32,  // error FIFO in flops
    16  // flops
  };
  localparam int unsigned DualWidth[DualShapes] = '{
    638,
    512,
    576,
    304,
    576,
    176,
    576,
    12,
    464,
    65,
    64,
    79,
    4
  };

  // Shapes of lpc_ram_1rw
  localparam int unsigned SingleShapes = 6;
  localparam int unsigned SingleDepth[SingleShapes] = '{
    2048,  // extent table at 256 MB extents, fakeram7_2048x39
    512,  // extent table of the layout build, 2 rows of fakeram7_256x32
    300,  // 2 rows of 3 columns of fakeram7_256x32
    2600,  // 2 rows of 2 columns of fakeram7_2048x39
    128,  // extent table of the test builds in flops
    256  // at the flop limit
  };
  localparam int unsigned SingleWidth[SingleShapes] = '{11, 11, 80, 40, 11, 16};

  // Shapes of lpc_fifo
  localparam int unsigned FifoShapes = 6;
  localparam int unsigned FifoDepth[FifoShapes] = '{
    16,  // host REQ FIFO on fakeregfile_32x46
    16,
    3,  // shallow FIFO on a RAM
    2,  // crossbar queue in flops
    128,
    1
  };
  localparam int unsigned FifoWidth[FifoShapes] = '{638, 300, 1500, 631, 7, 8};

  localparam int unsigned Shapes = DualShapes + SingleShapes + FifoShapes;
  localparam int unsigned WatchdogCycles = 2 * CYCLES + 10000;

  logic clk;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR watchdog: no end after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // Shapes under test
  logic        [Shapes-1:0] shape_done;
  int unsigned              shape_checked   [Shapes];
  int unsigned              shape_mismatches[Shapes];

  for (genvar index = 0; index < DualShapes; index++) begin : g_dual
    tb_ram_1r1w_shape #(
      .WIDTH (DualWidth[index]),
      .DEPTH (DualDepth[index]),
      .CYCLES(CYCLES)
    ) u_shape (
      .clk       (clk),
      .done      (shape_done[index]),
      .checked   (shape_checked[index]),
      .mismatches(shape_mismatches[index])
    );
  end

  for (genvar index = 0; index < SingleShapes; index++) begin : g_single
    tb_ram_1rw_shape #(
      .WIDTH (SingleWidth[index]),
      .DEPTH (SingleDepth[index]),
      .CYCLES(CYCLES)
    ) u_shape (
      .clk       (clk),
      .done      (shape_done[DualShapes+index]),
      .checked   (shape_checked[DualShapes+index]),
      .mismatches(shape_mismatches[DualShapes+index])
    );
  end

  for (genvar index = 0; index < FifoShapes; index++) begin : g_fifo
    tb_ram_fifo_shape #(
      .WIDTH (FifoWidth[index]),
      .DEPTH (FifoDepth[index]),
      .CYCLES(CYCLES)
    ) u_shape (
      .clk       (clk),
      .done      (shape_done[DualShapes+SingleShapes+index]),
      .checked   (shape_checked[DualShapes+SingleShapes+index]),
      .mismatches(shape_mismatches[DualShapes+SingleShapes+index])
    );
  end

  // Report progress and the result
  initial begin
    int unsigned checked;
    int unsigned mismatches;
    $display("tb_ram: %0d shapes of lpc_ram_1r1w, %0d of lpc_ram_1rw, %0d of lpc_fifo, %0d cycles",
             DualShapes, SingleShapes, FifoShapes, CYCLES);
    for (int unsigned step = 1; step <= 4; step++) begin
      repeat (CYCLES / 4) @(posedge clk);
      checked    = 0;
      mismatches = 0;
      for (int unsigned index = 0; index < Shapes; index++) begin
        checked += shape_checked[index];
        mismatches += shape_mismatches[index];
      end
      $display("tb_ram: cycle %0d, %0d words checked, %0d mismatches", step * CYCLES / 4, checked,
               mismatches);
    end
    wait (&shape_done);
    checked    = 0;
    mismatches = 0;
    for (int unsigned index = 0; index < Shapes; index++) begin
      checked += shape_checked[index];
      mismatches += shape_mismatches[index];
    end
    $display("tb_ram: %0d shapes, %0d words checked, %0d mismatches", Shapes, checked, mismatches);
    if (mismatches == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", mismatches);
    end
  end

endmodule
