// FIFO at one shape

module tb_ram_fifo_shape
  import tb_ram_pkg::*;
#(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 16,
  parameter int unsigned CYCLES = 8000
) (
  input  logic        clk,
  output logic        done,
  output int unsigned checked,
  output int unsigned mismatches
);

  localparam int unsigned LevelW = $clog2(DEPTH + 1);
  localparam int unsigned Resets = 3;

  typedef logic [WIDTH-1:0] word_t;

  // Device under test
  logic               rst_n;
  logic               push;
  word_t              push_data;
  logic               pop;
  word_t              pop_data;
  logic               full;
  logic               empty;
  logic  [LevelW-1:0] level;

  lpc_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .full     (full),
    .empty    (empty),
    .level    (level)
  );

  // Queue model
  word_t        model           [     $];
  int unsigned  pushes;
  int unsigned  pops;
  int unsigned  full_cycles;
  int unsigned  head_age;
  int unsigned  resets_done;
  check_count_t check_counts;
  check_count_t mismatch_counts;
  int unsigned  cycle;
  string        shape;

  // Stimulus state
  int unsigned  push_percent;
  int unsigned  pop_percent;
  int unsigned  phase_left;
  int unsigned  reset_cycle     [Resets];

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

  task automatic drive_idle();
    push      = 1'b0;
    push_data = random_word();
    pop       = 1'b0;
  endtask

  // Start a stimulus stage
  task automatic next_phase();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 20) begin
      push_percent = 90;
      pop_percent  = 10;
    end else if (pick < 40) begin
      push_percent = 10;
      pop_percent  = 90;
    end else if (pick < 60) begin
      push_percent = 50;
      pop_percent  = 50;
    end else if (pick < 75) begin
      push_percent = 40;
      pop_percent  = 0;
    end else if (pick < 85) begin
      push_percent = 0;
      pop_percent  = 0;
    end else begin
      push_percent = 100;
      pop_percent  = 100;
    end
    phase_left = $urandom_range(20, 300);
  endtask

  task automatic report_mismatch(check_e kind, string text);
    mismatch_counts[kind]++;
    mismatches++;
    if (mismatch_counts[kind] <= MessageLimit) begin
      $display("ERROR cycle %0d: %s, %s: %s: %s", cycle, shape, check_name(kind),
               $sformatf(
                 "after %0d pushes and %0d pops, %0d entries, head %0d cycles old, push %b pop %b",
                 pushes, pops, model.size(), head_age, push, pop), text);
    end
  endtask

  // Compare flags, level and head
  task automatic check();
    int unsigned size;
    size = model.size();
    check_counts[CHECK_FIFO_STATE]++;
    checked++;
    if (level != LevelW'(size) || full != (size == DEPTH) || empty != (size == 0)) begin
      report_mismatch(CHECK_FIFO_STATE, $sformatf(
                      "expected level %0d full %b empty %b, seen level %0d full %b empty %b",
                      size,
                      size == DEPTH,
                      size == 0,
                      level,
                      full,
                      empty
                      ));
    end
    if (size == 0) begin
      return;
    end
    check_counts[CHECK_FIFO_HEAD]++;
    checked++;
    if (pop_data != model[0]) begin
      report_mismatch(CHECK_FIFO_HEAD, $sformatf("expected head %h, seen %h", model[0], pop_data));
    end
  endtask

  // Step the model
  task automatic step_model();
    head_age++;
    if (pop) begin
      void'(model.pop_front());
      pops++;
      head_age = 0;
    end
    if (push) begin
      if (model.size() == 0) begin
        head_age = 0;
      end
      model.push_back(push_data);
      pushes++;
    end
    if (model.size() == DEPTH) begin
      full_cycles++;
    end
  endtask

  // Reset, then push at once
  task automatic reset_in_traffic();
    $display("%s: reset at cycle %0d with %0d entries", shape, cycle, model.size());
    drive_idle();
    #2;
    rst_n = 1'b0;
    model.delete();
    #1;
    check();
    repeat ($urandom_range(
      1, 3
    )) begin
      @(negedge clk);
      check();
    end
    @(negedge clk);
    rst_n     = 1'b1;
    push      = 1'b1;
    push_data = random_word();
    #1;
    check();
    step_model();
    resets_done++;
  endtask

  initial begin
    done        = 1'b0;
    checked     = 0;
    mismatches  = 0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    head_age    = 0;
    resets_done = 0;
    cycle       = 0;
    for (int unsigned kind = 0; kind < NumChecks; kind++) begin
      check_counts[kind]    = 0;
      mismatch_counts[kind] = 0;
    end
    shape = $sformatf("fifo %0dx%0d (1r1w behind a head stage)", DEPTH, WIDTH);
    if (uses_flops(WIDTH, DEPTH)) begin
      shape = $sformatf("fifo %0dx%0d (flops)", DEPTH, WIDTH);
    end
    for (int unsigned index = 0; index < Resets; index++) begin
      reset_cycle[index] = (index + 1) * CYCLES / (Resets + 1) + $urandom_range(100);
    end

    // Hold reset for two cycles
    rst_n = 1'b0;
    drive_idle();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    next_phase();

    // Run random phases with resets
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (resets_done < Resets && cycle == reset_cycle[resets_done]) begin
        reset_in_traffic();
        continue;
      end
      if (phase_left == 0) begin
        next_phase();
      end
      phase_left--;
      push      = (model.size() < DEPTH) && chance(push_percent);
      push_data = random_word();
      pop       = (model.size() != 0) && chance(pop_percent);
      #1;
      check();
      step_model();
    end

    // Drain the queue and report
    while (model.size() != 0) begin
      @(negedge clk);
      drive_idle();
      pop = 1'b1;
      #1;
      check();
      step_model();
      cycle++;
    end
    @(negedge clk);
    drive_idle();
    #1;
    check();
    $display("%s: %0d words checked (%0d head, %0d level and flags), %s, %0d mismatches", shape,
             checked, check_counts[CHECK_FIFO_HEAD], check_counts[CHECK_FIFO_STATE],
             $sformatf("%0d pushes, %0d full cycles, %0d resets", pushes, full_cycles, resets_done),
             mismatches);
    if (full_cycles == 0 || resets_done != Resets) begin
      mismatches++;
      $display("ERROR %s: weak stimulus, %0d full cycles and %0d resets", shape, full_cycles,
               resets_done);
    end
    done = 1'b1;
  end

endmodule
