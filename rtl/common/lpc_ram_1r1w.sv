// RAM wrapper, one read and one write port

module lpc_ram_1r1w #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 64,
  parameter  bit          READ_HOLD = 1'b1,
  localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             wr_en,
  input  logic [AddrW-1:0] wr_addr,
  input  logic [WIDTH-1:0] wr_data,
  input  logic             rd_en,
  input  logic [AddrW-1:0] rd_addr,
  output logic [WIDTH-1:0] rd_data
);

  // Tile large arrays from macros
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH) > FlopBits;

  // Register file macro shapes
  localparam int unsigned ShallowDepth = 32;
  localparam int unsigned ShallowWidth = 46;
  localparam int unsigned MediumDepth = 64;
  localparam int unsigned DeepDepth = 128;
  localparam int unsigned WideWidth = 64;

  // Pick the macro
  localparam int unsigned MacroDepth = (DEPTH <= ShallowDepth) ? ShallowDepth :
      ((DEPTH <= MediumDepth) ? MediumDepth : DeepDepth);
  localparam int unsigned MacroWidth = (MacroDepth == ShallowDepth) ? ShallowWidth : WideWidth;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned TileW = Columns * MacroWidth;

  if (!UseMacros) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    if (READ_HOLD) begin : g_bypass
      // Read port, new data on a same-address write
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= (wr_en && (wr_addr == rd_addr)) ? wr_data : mem_q[rd_addr];
        end
      end
    end else begin : g_direct
      // Read port
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem_q[rd_addr];
        end
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros
    logic [MacroAddrW-1:0]            wr_word;
    logic [MacroAddrW-1:0]            rd_word;
    logic [      RowW-1:0]            wr_row;
    logic [      RowW-1:0]            rd_row;
    logic [      RowW-1:0]            rd_row_q;
    logic [     WIDTH-1:0]            macro_rd_data;
    logic [     TileW-1:0]            wr_data_tile;
    logic [      Rows-1:0][TileW-1:0] row_rd_data;
    // Unread last-column padding
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     TileW-1:0]            rd_data_tile;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split row and word
    assign wr_word      = MacroAddrW'(wr_addr);
    assign rd_word      = MacroAddrW'(rd_addr);
    assign wr_data_tile = TileW'(wr_data);

    if (Rows > 1) begin : g_rows
      assign wr_row = RowW'(wr_addr >> MacroAddrW);
      assign rd_row = RowW'(rd_addr >> MacroAddrW);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Track the row read last
    always_ff @(posedge clk) begin
      rd_row_q <= rd_row;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == RowW'(row));
      assign row_rd_en = rd_en && (rd_row == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == ShallowDepth) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(row_rd_data[row][column*MacroWidth+:MacroWidth]),
            .wen_in   (row_wr_en),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .waddr_in (wr_word),
            .wdata_in (wr_data_tile[column*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
          );
        end else if (MacroDepth == MediumDepth) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(row_rd_data[row][column*MacroWidth+:MacroWidth]),
            .wen_in   (row_wr_en),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .waddr_in (wr_word),
            .wdata_in (wr_data_tile[column*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(row_rd_data[row][column*MacroWidth+:MacroWidth]),
            .wen_in   (row_wr_en),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .waddr_in (wr_word),
            .wdata_in (wr_data_tile[column*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
          );
        end
      end
    end

    // Select the row read last
    assign rd_data_tile  = row_rd_data[rd_row_q];
    assign macro_rd_data = rd_data_tile[WIDTH-1:0];

    if (READ_HOLD) begin : g_hold
      logic             collision;
      logic             read_q;
      logic             collision_q;
      logic             macro_valid;
      logic [WIDTH-1:0] hold_q;

      // Track the last read
      // The wrapper has no reset. read_q follows rd_en from the first clock
      // edge, and rd_data is undefined until the first read in any case.
      assign collision = rd_en && wr_en && (rd_addr == wr_addr);

      always_ff @(posedge clk) begin
        read_q      <= rd_en;
        collision_q <= collision;
      end

      // Hold the word past the cycle after the read
      // The macro returns no defined word for a read of the address written in
      // the same cycle, so the written word is taken here instead.
      assign macro_valid = read_q && !collision_q;

      always_ff @(posedge clk) begin
        if (collision) begin
          hold_q <= wr_data;
        end else if (macro_valid) begin
          hold_q <= macro_rd_data;
        end
      end

      assign rd_data = macro_valid ? macro_rd_data : hold_q;
    end else begin : g_direct
      // Pass the macro word
      assign rd_data = macro_rd_data;
    end
  end

endmodule
