// 1RW wrapper at one shape

module tb_ram_1rw_shape
  import tb_ram_pkg::*;
#(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned CYCLES = 8000
) (
  input  logic        clk,
  output logic        done,
  output int unsigned checked,
  output int unsigned mismatches
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned MacroDepth = macro_depth(1'b0, DEPTH);
  localparam int unsigned WindowSize = 16;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [AddrW-1:0] address_t;

  // Device under test
  logic     en;
  logic     wr;
  address_t addr;
  word_t    wr_data;
  word_t    rd_data;

  lpc_ram_1rw #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk    (clk),
    .en     (en),
    .wr     (wr),
    .addr   (addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
  );

  // Model and pending read
  word_t        memory             [address_t];
  address_t     written            [        $];
  address_t     hot                [        $];
  word_t        expected;
  bit           expected_valid;
  int unsigned  read_cycle;
  address_t     read_address;
  int unsigned  writes_since;
  int unsigned  same_writes_since;
  int unsigned  idles_since;
  check_count_t check_counts;
  check_count_t mismatch_counts;
  int unsigned  cycle;
  string        shape;

  // Stimulus state
  mode_e        mode;
  int unsigned  phase_left;
  int unsigned  phase_start;
  int unsigned  window_base;
  bit           last_write_valid;
  address_t     last_write_address;

  function automatic word_t random_word();
    word_t word;
    if (chance(5)) begin
      return '1;
    end
    if (chance(5)) begin
      return '0;
    end
    word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Pick addresses
  function automatic address_t pick_address();
    if (chance(30)) begin
      return hot[$urandom_range(hot.size()-1)];
    end
    if (chance(55)) begin
      return address_t'((window_base + $urandom_range(WindowSize - 1)) % DEPTH);
    end
    return address_t'($urandom_range(DEPTH - 1));
  endfunction

  function automatic address_t pick_read_address();
    address_t address;
    address = pick_address();
    if (!memory.exists(address) && written.size() != 0) begin
      address = written[$urandom_range(written.size()-1)];
    end
    return address;
  endfunction

  task automatic drive_idle();
    en      = 1'b0;
    wr      = 1'b0;
    addr    = '0;
    wr_data = '0;
  endtask

  // Start a stimulus stage
  task automatic next_phase();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 30) begin
      mode       = MODE_MIXED;
      phase_left = $urandom_range(100, 400);
    end else if (pick < 50) begin
      mode       = MODE_STREAM;
      phase_left = $urandom_range(50, 200);
    end else if (pick < 70) begin
      mode       = MODE_HOLD;
      phase_left = $urandom_range(20, 300);
    end else if (pick < 80) begin
      mode       = MODE_IDLE;
      phase_left = $urandom_range(50, 500);
    end else begin
      mode       = MODE_AFTER_WRITE;
      phase_left = $urandom_range(50, 200);
    end
    phase_start = cycle;
    window_base = $urandom_range(DEPTH - 1);
  endtask

  // Drive the inputs of one cycle, with a random address and write flag behind
  // a low enable
  task automatic drive();
    bit first;
    bit read;
    first   = (cycle == phase_start);
    en      = 1'b0;
    wr      = chance(50);
    addr    = pick_address();
    wr_data = random_word();
    read    = 1'b0;
    case (mode)
      MODE_MIXED: begin
        en   = chance(75);
        read = chance(60);
      end
      MODE_STREAM: begin
        en   = 1'b1;
        read = chance(90);
      end
      MODE_HOLD: begin
        en   = first || chance(60);
        read = first;
        if (!first && chance(50)) begin
          addr = read_address;
        end
      end
      MODE_IDLE: begin
        en   = first;
        read = first;
      end
      default: begin
        en   = 1'b1;
        read = last_write_valid || chance(20);
        if (last_write_valid) begin
          addr = last_write_address;
        end
      end
    endcase

    // Read written words only
    if (en && read && !memory.exists(addr)) begin
      addr = pick_read_address();
    end
    if (en) begin
      wr = !read || written.size() == 0;
    end
  endtask

  // Describe the read
  function automatic string stimulus();
    return $sformatf(
      "read of address %0d in cycle %0d, then %0d writes (%0d to that address) and %0d idle %s",
      read_address,
      read_cycle,
      writes_since,
      same_writes_since,
      idles_since,
      $sformatf(
        "cycles, this cycle en %b wr %b addr %0d", en, wr, addr
      )
    );
  endfunction

  // Compare the read data
  task automatic check();
    check_e kind;
    if (!expected_valid) begin
      return;
    end
    if (cycle == read_cycle + 1) begin
      kind = CHECK_READ;
    end else if (same_writes_since != 0) begin
      kind = CHECK_HELD_SAME;
    end else if (writes_since != 0) begin
      kind = CHECK_HELD_WRITE;
    end else begin
      kind = CHECK_HELD_IDLE;
    end
    check_counts[kind]++;
    checked++;
    if (rd_data == expected) begin
      return;
    end
    mismatch_counts[kind]++;
    mismatches++;
    if (mismatch_counts[kind] <= MessageLimit) begin
      $display("ERROR cycle %0d: %s, %s: %s: expected %h, seen %h", cycle, shape, check_name(kind),
               stimulus(), expected, rd_data);
    end
  endtask

  // Step the model
  task automatic step_model();
    if (en && !wr) begin
      read_cycle        = cycle;
      read_address      = addr;
      writes_since      = 0;
      same_writes_since = 0;
      idles_since       = 0;
      expected_valid    = memory.exists(addr);
      if (expected_valid) begin
        expected = memory[addr];
      end
    end else if (en) begin
      writes_since++;
      if (addr == read_address) begin
        same_writes_since++;
      end
      if (!memory.exists(addr)) begin
        written.push_back(addr);
      end
      memory[addr] = wr_data;
    end else begin
      idles_since++;
    end
    last_write_valid   = en && wr;
    last_write_address = addr;
  endtask

  function automatic string count_text();
    return $sformatf(
      "%0d read, %0d held idle, %0d held write, %0d held same address",
      check_counts[CHECK_READ],
      check_counts[CHECK_HELD_IDLE],
      check_counts[CHECK_HELD_WRITE],
      check_counts[CHECK_HELD_SAME]
    );
  endfunction

  initial begin
    int unsigned rows;
    done           = 1'b0;
    checked        = 0;
    mismatches     = 0;
    expected_valid = 1'b0;
    read_address   = '0;
    cycle          = 0;
    for (int unsigned kind = 0; kind < NumChecks; kind++) begin
      check_counts[kind]    = 0;
      mismatch_counts[kind] = 0;
    end
    shape = shape_name(1'b0, WIDTH, DEPTH);

    // Collect row edges
    rows  = ceil_div(DEPTH, MacroDepth);
    hot.push_back(address_t'(0));
    hot.push_back(address_t'(DEPTH - 1));
    for (int unsigned row = 1; row < rows; row++) begin
      hot.push_back(address_t'(row * MacroDepth - 1));
      hot.push_back(address_t'(row * MacroDepth));
    end
    last_write_valid = 1'b0;
    drive_idle();
    next_phase();

    // Run random phases
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (phase_left == 0) begin
        next_phase();
      end
      phase_left--;
      drive();
      #1;
      check();
      step_model();
    end

    // Check the last read
    @(negedge clk);
    drive_idle();
    #1;
    check();
    $display("%s: %0d words checked (%s), %0d mismatches", shape, checked, count_text(),
             mismatches);
    for (int unsigned kind = CHECK_READ; kind <= CHECK_HELD_SAME; kind++) begin
      if (check_counts[kind] == 0 && kind != CHECK_COLLISION && kind != CHECK_HELD_COLLISION) begin
        mismatches++;
        $display("ERROR %s: no check of kind %s", shape, check_name(check_e'(kind)));
      end
      if (mismatch_counts[kind] != 0) begin
        $display("%s: %0d of %0d words wrong, %s", shape, mismatch_counts[kind],
                 check_counts[kind], check_name(check_e'(kind)));
      end
    end
    done = 1'b1;
  end

endmodule
