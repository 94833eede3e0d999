// Synchronous FIFO

module lpc_fifo #(
  parameter  int unsigned WIDTH     = 8,
  parameter  int unsigned DEPTH     = 2,
  // Low entry bits that the user reads only as data, kept without reset
  parameter  int unsigned PAYLOAD_W = 0,
  localparam int unsigned LevelW    = $clog2(DEPTH + 1),
  localparam int unsigned PtrW      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              push,
  input  logic [ WIDTH-1:0] push_data,
  input  logic              pop,
  output logic [ WIDTH-1:0] pop_data,
  output logic              full,
  output logic              empty,
  output logic [LevelW-1:0] level
);

  // Put large arrays in RAM
  localparam int unsigned FlopBits = 4096;
  localparam bit UseRam = (WIDTH * DEPTH) > FlopBits;

  logic              store_write;
  logic              store_read;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] level_q;

  // Push only while not full and pop only while not empty, which the bound
  // checker asserts, so no guard logic is spent here.
  assign full  = (level_q == LevelW'(DEPTH));
  assign empty = (level_q == '0);
  assign level = level_q;

  // Count every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (push != pop) begin
      level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (store_write) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (store_read) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  if (!UseRam) begin : g_flops
    assign store_write = push;
    assign store_read  = pop;

    // Store control fields
    // A user decodes the head before it looks at empty, so every bit above
    // the payload is reset to keep an unwritten entry known.
    if (PAYLOAD_W < WIDTH) begin : g_control
      logic [WIDTH-1:PAYLOAD_W] control_q[DEPTH];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int unsigned i = 0; i < DEPTH; i++) begin
            control_q[i] <= '0;
          end
        end else if (push) begin
          control_q[wr_ptr_q] <= push_data[WIDTH-1:PAYLOAD_W];
        end
      end

      assign pop_data[WIDTH-1:PAYLOAD_W] = control_q[rd_ptr_q];
    end

    // Store payload
    if (PAYLOAD_W > 0) begin : g_payload
      logic [PAYLOAD_W-1:0] payload_q[DEPTH];

      always_ff @(posedge clk) begin
        if (push) begin
          payload_q[wr_ptr_q] <= push_data[PAYLOAD_W-1:0];
        end
      end

      assign pop_data[PAYLOAD_W-1:0] = payload_q[rd_ptr_q];
    end

  end else begin : g_ram
    // The head entry sits in a register or on the RAM output, and the rest
    // wait in the RAM. A push into an empty FIFO goes straight to the head
    // register, so an entry can still be popped in the cycle after its push.
    // The RAM output stays valid while it is the head, because the wrapper
    // holds it until the next read and the next read is issued only on a pop.
    logic [ WIDTH-1:0] head;
    logic              head_valid_q;
    logic              head_from_ram_q;
    logic [ WIDTH-1:0] ram_rd_data;
    logic [LevelW-1:0] ram_count_q;
    logic              need_head;
    logic              ram_read;
    logic              bypass;
    logic              ram_write;

    assign need_head = !head_valid_q || pop;
    assign ram_read  = need_head && (ram_count_q != '0);
    assign bypass    = need_head && (ram_count_q == '0) && push;
    assign ram_write = push && !bypass;
    assign pop_data  = head_from_ram_q ? ram_rd_data : head;

    assign store_write = ram_write;
    assign store_read  = ram_read;

    lpc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
    );

    // Count RAM entries and track the head
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q     <= '0;
        head_valid_q    <= 1'b0;
        head_from_ram_q <= 1'b0;
      end else begin
        if (ram_write != ram_read) begin
          ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        if (need_head) begin
          head_valid_q    <= ram_read || bypass;
          head_from_ram_q <= ram_read;
        end
      end
    end

    // Load the bypassed head
    // The RAM output is taken only after a read of a written entry, so the
    // head register alone needs the reset of the control fields.
    if (PAYLOAD_W < WIDTH) begin : g_head_control
      logic [WIDTH-1:PAYLOAD_W] head_control_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_control_q <= '0;
        end else if (bypass) begin
          head_control_q <= push_data[WIDTH-1:PAYLOAD_W];
        end
      end

      assign head[WIDTH-1:PAYLOAD_W] = head_control_q;
    end

    if (PAYLOAD_W > 0) begin : g_head_payload
      logic [PAYLOAD_W-1:0] head_payload_q;

      always_ff @(posedge clk) begin
        if (bypass) begin
          head_payload_q <= push_data[PAYLOAD_W-1:0];
        end
      end

      assign head[PAYLOAD_W-1:0] = head_payload_q;
    end
  end

endmodule
