// RAM wrapper, one shared read-write port

module lpc_ram_1rw #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 64,
  parameter  bit          READ_HOLD = 1'b1,
  localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             en,
  input  logic             wr,
  input  logic [AddrW-1:0] addr,
  input  logic [WIDTH-1:0] wr_data,
  output logic [WIDTH-1:0] rd_data
);

  // Tile large arrays from macros
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH) > FlopBits;

  // SRAM macro shapes
  localparam int unsigned DeepDepth = 2048;
  localparam int unsigned DeepWidth = 39;
  localparam int unsigned ShallowDepth = 256;
  localparam int unsigned ShallowWidth = 32;
  localparam int unsigned DeepFromDepth = 1024;

  // Pick the macro
  localparam int unsigned MacroDepth = (DEPTH >= DeepFromDepth) ? DeepDepth : ShallowDepth;
  localparam int unsigned MacroWidth = (MacroDepth == DeepDepth) ? DeepWidth : ShallowWidth;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned TileW = Columns * MacroWidth;

  if (!UseMacros) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // Access the array
    always_ff @(posedge clk) begin
      if (en) begin
        if (wr) begin
          mem_q[addr] <= wr_data;
        end else begin
          rd_data_q <= mem_q[addr];
        end
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros
    logic [MacroAddrW-1:0]            word;
    logic [      RowW-1:0]            row_sel;
    logic [      RowW-1:0]            rd_row_q;
    logic [     WIDTH-1:0]            macro_rd_data;
    logic [     TileW-1:0]            wr_data_tile;
    logic [      Rows-1:0][TileW-1:0] row_rd_data;
    // Unread last-column padding
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     TileW-1:0]            rd_data_tile;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split row and word
    assign word         = MacroAddrW'(addr);
    assign wr_data_tile = TileW'(wr_data);

    if (Rows > 1) begin : g_rows
      assign row_sel = RowW'(addr >> MacroAddrW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Track the row accessed last
    always_ff @(posedge clk) begin
      rd_row_q <= row_sel;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_en;

      assign row_en = en && (row_sel == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == DeepDepth) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk),
            .rd_out (row_rd_data[row][column*MacroWidth+:MacroWidth]),
            .we_in  (wr),
            .ce_in  (row_en),
            .addr_in(word),
            .wd_in  (wr_data_tile[column*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .rd_out (row_rd_data[row][column*MacroWidth+:MacroWidth]),
            .we_in  (wr),
            .ce_in  (row_en),
            .addr_in(word),
            .wd_in  (wr_data_tile[column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row read last
    assign rd_data_tile  = row_rd_data[rd_row_q];
    assign macro_rd_data = rd_data_tile[WIDTH-1:0];

    if (READ_HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      // Track the last access
      // The wrapper has no reset. read_q follows en from the first clock edge,
      // and rd_data is undefined until the first read in any case.
      always_ff @(posedge clk) begin
        read_q <= en && !wr;
      end

      // Hold the word past the cycle after the read
      // The macro output is valid only in that cycle and changes on a write.
      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= macro_rd_data;
        end
      end

      assign rd_data = read_q ? macro_rd_data : hold_q;
    end else begin : g_direct
      // Pass the macro word
      assign rd_data = macro_rd_data;
    end
  end

endmodule
