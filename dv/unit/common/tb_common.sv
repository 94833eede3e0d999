// Common cells testbench

module tb_common #(
  parameter int unsigned FIFO_DEPTH   = 2,
  parameter int unsigned FIFO_WIDTH   = 16,
  parameter int unsigned ARB_N        = 4,
  parameter int unsigned RAM_DEPTH    = 64,
  parameter int unsigned RAM_WIDTH    = 32,
  parameter int unsigned CREDIT_DEPTH = 16,
  parameter int unsigned CYCLES       = 100000
);

  localparam int unsigned FifoWidth = FIFO_WIDTH;
  localparam int unsigned RamWidth = RAM_WIDTH;
  localparam int unsigned FifoLevelW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ArbIndexW = (ARB_N > 1) ? $clog2(ARB_N) : 1;
  localparam int unsigned RamAddrW = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned CreditW = $clog2(CREDIT_DEPTH + 1);
  localparam int unsigned WatchdogCycles = 4 * CYCLES + 10000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned SyncStages = 2;

  logic clk;
  logic rst_n;
  logic rst_sync_n;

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

  // Devices under test
  logic                  fifo_push;
  logic [ FifoWidth-1:0] fifo_push_data;
  logic                  fifo_pop;
  logic [ FifoWidth-1:0] fifo_pop_data;
  logic                  fifo_full;
  logic                  fifo_empty;
  logic [FifoLevelW-1:0] fifo_level;

  logic [     ARB_N-1:0] arb_req;
  logic                  arb_advance;
  logic [     ARB_N-1:0] arb_grant;
  logic                  arb_grant_valid;
  logic [ ArbIndexW-1:0] arb_grant_index;

  logic                  ram_en;
  logic                  ram_wr;
  logic [  RamAddrW-1:0] ram_addr;
  logic [  RamWidth-1:0] ram_wr_data;
  logic [  RamWidth-1:0] ram_rd_data;

  logic                  dual_wr_en;
  logic [  RamAddrW-1:0] dual_wr_addr;
  logic [  RamWidth-1:0] dual_wr_data;
  logic                  dual_rd_en;
  logic [  RamAddrW-1:0] dual_rd_addr;
  logic [  RamWidth-1:0] dual_rd_data;

  logic                  credit_enable;
  logic                  credit_release;
  logic                  credit_wire;
  logic [   CreditW-1:0] credit_pending;
  logic                  credit_consume;
  logic                  credit_available;
  logic [   CreditW-1:0] credit_count;

  lpc_reset_sync #(
    .STAGES(SyncStages)
  ) u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_sync_n)
  );

  lpc_fifo #(
    .WIDTH(FifoWidth),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .push     (fifo_push),
    .push_data(fifo_push_data),
    .pop      (fifo_pop),
    .pop_data (fifo_pop_data),
    .full     (fifo_full),
    .empty    (fifo_empty),
    .level    (fifo_level)
  );

  lpc_rr_arb #(
    .N(ARB_N)
  ) u_arb (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .req        (arb_req),
    .advance    (arb_advance),
    .grant      (arb_grant),
    .grant_valid(arb_grant_valid),
    .grant_index(arb_grant_index)
  );

  lpc_ram_1rw #(
    .WIDTH(RamWidth),
    .DEPTH(RAM_DEPTH)
  ) u_ram_1rw (
    .clk    (clk),
    .en     (ram_en),
    .wr     (ram_wr),
    .addr   (ram_addr),
    .wr_data(ram_wr_data),
    .rd_data(ram_rd_data)
  );

  lpc_ram_1r1w #(
    .WIDTH(RamWidth),
    .DEPTH(RAM_DEPTH)
  ) u_ram_1r1w (
    .clk    (clk),
    .wr_en  (dual_wr_en),
    .wr_addr(dual_wr_addr),
    .wr_data(dual_wr_data),
    .rd_en  (dual_rd_en),
    .rd_addr(dual_rd_addr),
    .rd_data(dual_rd_data)
  );

  lpc_credit_tx #(
    .MAX_CREDITS(CREDIT_DEPTH)
  ) u_credit_tx (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .credit_in(credit_wire),
    .consume  (credit_consume),
    .available(credit_available),
    .count_q  (credit_count)
  );

  lpc_credit_rx #(
    .DEPTH(CREDIT_DEPTH)
  ) u_credit_rx (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .enable      (credit_enable),
    .release_slot(credit_release),
    .credit_out  (credit_wire),
    .pending_q   (credit_pending)
  );

  // Reference models
  int unsigned                 errors;
  int unsigned                 cycle;
  logic        [FifoWidth-1:0] fifo_model        [        $];
  int unsigned                 fifo_bias;
  int unsigned                 fifo_pushes;
  int unsigned                 fifo_full_cycles;
  int unsigned                 arb_pointer;
  int unsigned                 arb_grants;
  logic        [ RamWidth-1:0] ram_model         [RAM_DEPTH];
  bit                          ram_known         [RAM_DEPTH];
  logic        [ RamWidth-1:0] ram_expect;
  bit                          ram_expect_known;
  int unsigned                 ram_reads;
  logic        [ RamWidth-1:0] dual_model        [RAM_DEPTH];
  bit                          dual_known        [RAM_DEPTH];
  logic        [ RamWidth-1:0] dual_expect;
  bit                          dual_expect_known;
  int unsigned                 dual_reads;
  int unsigned                 sender_credits;
  int unsigned                 owed_credits;
  int unsigned                 occupied_slots;
  int unsigned                 enable_delay;
  int unsigned                 credit_sends;
  bit                          draining;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Fill a data word
  localparam int unsigned WordW = (RamWidth > FifoWidth) ? RamWidth : FifoWidth;

  function automatic logic [WordW-1:0] random_word();
    logic [WordW-1:0] word = '0;
    for (int bit_index = 0; bit_index < WordW; bit_index += 32) begin
      word = (word << 32) | WordW'($urandom);
    end
    return word;
  endfunction

  // Clear the reset cell models
  task automatic reset_models();
    fifo_model.delete();
    arb_pointer    = 0;
    sender_credits = 0;
    owed_credits   = CREDIT_DEPTH;
    occupied_slots = 0;
    enable_delay   = $urandom_range(20);
  endtask

  // Drive idle inputs
  task automatic drive_idle();
    fifo_push      = 1'b0;
    fifo_push_data = '0;
    fifo_pop       = 1'b0;
    arb_req        = '0;
    arb_advance    = 1'b0;
    ram_en         = 1'b0;
    ram_wr         = 1'b0;
    ram_addr       = '0;
    ram_wr_data    = '0;
    dual_wr_en     = 1'b0;
    dual_wr_addr   = '0;
    dual_wr_data   = '0;
    dual_rd_en     = 1'b0;
    dual_rd_addr   = '0;
    credit_enable  = 1'b0;
    credit_release = 1'b0;
    credit_consume = 1'b0;
  endtask

  // Compare registered outputs
  task automatic check_state();
    int unsigned size;
    size = fifo_model.size();
    if (fifo_level != FifoLevelW'(size)) begin
      fail($sformatf("fifo level %0d, model %0d", fifo_level, size));
    end
    if (fifo_full != (size == FIFO_DEPTH) || fifo_empty != (size == 0)) begin
      fail($sformatf("fifo full %b empty %b with %0d entries", fifo_full, fifo_empty, size));
    end
    if (size != 0 && fifo_pop_data != fifo_model[0]) begin
      fail($sformatf("fifo head %h, model %h", fifo_pop_data, fifo_model[0]));
    end
    if (ram_expect_known && ram_rd_data != ram_expect) begin
      fail($sformatf("1rw read data %h, model %h", ram_rd_data, ram_expect));
    end
    if (dual_expect_known && dual_rd_data != dual_expect) begin
      fail($sformatf("1r1w read data %h, model %h", dual_rd_data, dual_expect));
    end
    if (credit_count != CreditW'(sender_credits)) begin
      fail($sformatf("sender credits %0d, model %0d", credit_count, sender_credits));
    end
    if (credit_available != (sender_credits != 0)) begin
      fail($sformatf("sender available %b with %0d credits", credit_available, sender_credits));
    end
    if (credit_pending != CreditW'(owed_credits)) begin
      fail($sformatf("receiver owes %0d, model %0d", credit_pending, owed_credits));
    end
  endtask

  // Pick random legal inputs
  task automatic drive_random();
    int unsigned size;
    logic [RamAddrW-1:0] address;
    size = fifo_model.size();
    if (cycle % 64 == 0) begin
      fifo_bias = $urandom_range(10, 90);
    end
    fifo_push      = (size < FIFO_DEPTH) && chance(fifo_bias);
    fifo_push_data = FifoWidth'(random_word());
    fifo_pop       = (size > 0) && chance(100 - fifo_bias);

    for (int unsigned i = 0; i < ARB_N; i++) begin
      arb_req[i] = chance((cycle % 512 < 256) ? 80 : 30);
    end
    arb_advance    = chance(75);

    address        = RamAddrW'($urandom_range(RAM_DEPTH - 1));
    ram_en         = chance(75);
    ram_wr         = !ram_known[address] || chance(40);
    ram_addr       = address;
    ram_wr_data    = RamWidth'(random_word());

    dual_wr_en     = chance(50);
    dual_wr_addr   = RamAddrW'($urandom_range(RAM_DEPTH - 1));
    dual_wr_data   = RamWidth'(random_word());
    address        = RamAddrW'($urandom_range(RAM_DEPTH - 1));
    dual_rd_en     = dual_known[address] && chance(60);
    dual_rd_addr   = address;

    credit_enable  = (enable_delay == 0);
    credit_consume = !draining && (sender_credits != 0) && chance(60);
    credit_release = (occupied_slots != 0) && chance(draining ? 90 : 45);
  endtask

  // Compare direct outputs
  task automatic check_comb();
    int unsigned winner;
    bit          found;
    found  = 1'b0;
    winner = 0;
    for (int unsigned k = 0; k < ARB_N; k++) begin
      int unsigned candidate;
      candidate = arb_pointer + k;
      if (candidate >= ARB_N) begin
        candidate = candidate - ARB_N;
      end
      if (!found && arb_req[candidate]) begin
        found  = 1'b1;
        winner = candidate;
      end
    end
    if (arb_grant_valid != found) begin
      fail($sformatf("arb grant_valid %b for request %b", arb_grant_valid, arb_req));
    end else if (found && (arb_grant != ARB_N'(1) << winner ||
                           arb_grant_index != ArbIndexW'(winner))) begin
      fail($sformatf(
           "arb grant %b index %0d, model %0d, request %b, pointer %0d",
           arb_grant,
           arb_grant_index,
           winner,
           arb_req,
           arb_pointer
           ));
    end
    if (credit_wire != (credit_enable && owed_credits != 0)) begin
      fail($sformatf("receiver credit %b with %0d owed", credit_wire, owed_credits));
    end
    if (found && arb_advance) begin
      arb_pointer = winner + 1;
      if (arb_pointer == ARB_N) begin
        arb_pointer = 0;
      end
      arb_grants++;
    end
  endtask

  // Step the models
  task automatic step_models();
    if (fifo_pop) begin
      void'(fifo_model.pop_front());
    end
    if (fifo_push) begin
      fifo_model.push_back(fifo_push_data);
      fifo_pushes++;
    end
    if (fifo_model.size() == FIFO_DEPTH) begin
      fifo_full_cycles++;
    end

    if (ram_en && ram_wr) begin
      ram_model[ram_addr] = ram_wr_data;
      ram_known[ram_addr] = 1'b1;
    end else if (ram_en) begin
      ram_expect       = ram_model[ram_addr];
      ram_expect_known = 1'b1;
      ram_reads++;
    end

    // Write first, so a same-address read sees the new word
    if (dual_wr_en) begin
      dual_model[dual_wr_addr] = dual_wr_data;
      dual_known[dual_wr_addr] = 1'b1;
    end
    if (dual_rd_en) begin
      dual_expect       = dual_model[dual_rd_addr];
      dual_expect_known = 1'b1;
      dual_reads++;
    end

    if (credit_wire) begin
      owed_credits--;
      sender_credits++;
    end
    if (credit_consume) begin
      sender_credits--;
      occupied_slots++;
      credit_sends++;
    end
    if (credit_release) begin
      occupied_slots--;
      owed_credits++;
    end
    if (sender_credits + owed_credits + occupied_slots != CREDIT_DEPTH) begin
      fail("credit model lost a credit");
    end
    if (enable_delay != 0) begin
      enable_delay--;
    end
  endtask

  // Reset in mid-traffic
  task automatic reset_in_traffic();
    int unsigned hold;
    hold = $urandom_range(1, 3);
    #2;
    rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      fail("synchronized reset did not assert at once");
    end
    drive_idle();
    reset_models();
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned edge_count = 0; edge_count <= SyncStages; edge_count++) begin
      if (rst_sync_n !== (edge_count >= SyncStages)) begin
        fail($sformatf("synchronized reset %b after %0d edges", rst_sync_n, edge_count));
      end
      check_state();
      if (edge_count < SyncStages) begin
        @(negedge clk);
      end
    end
  endtask

  initial begin
    int unsigned next_reset;
    errors            = 0;
    cycle             = 0;
    fifo_pushes       = 0;
    fifo_full_cycles  = 0;
    fifo_bias         = 50;
    arb_grants        = 0;
    ram_reads         = 0;
    dual_reads        = 0;
    credit_sends      = 0;
    draining          = 1'b0;
    ram_expect_known  = 1'b0;
    dual_expect_known = 1'b0;
    for (int unsigned i = 0; i < RAM_DEPTH; i++) begin
      ram_known[i]  = 1'b0;
      dual_known[i] = 1'b0;
    end
    $display("tb_common: fifo depth %0d, arbiter %0d, ram depth %0d, credit depth %0d", FIFO_DEPTH,
             ARB_N, RAM_DEPTH, CREDIT_DEPTH);

    // Reset
    rst_n = 1'b0;
    drive_idle();
    reset_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (SyncStages) @(negedge clk);
    if (rst_sync_n !== 1'b1) begin
      fail("synchronized reset still asserted");
    end

    // Random traffic with resets
    next_reset = $urandom_range(CYCLES / 4, CYCLES / 2);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == next_reset) begin
        $display("cycle %0d: reset in traffic", cycle);
        reset_in_traffic();
        next_reset = cycle + $urandom_range(CYCLES / 4, CYCLES / 2);
      end
      check_state();
      drive_random();
      #1;
      check_comb();
      step_models();
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d fifo pushes, %0d grants, %0d credit sends", cycle, fifo_pushes,
                 arb_grants, credit_sends);
      end
    end

    // Drain the credit channel
    $display("cycle %0d: draining credits", cycle);
    draining = 1'b1;
    while (sender_credits != CREDIT_DEPTH) begin
      @(negedge clk);
      check_state();
      drive_random();
      #1;
      check_comb();
      step_models();
      cycle++;
    end
    @(negedge clk);
    check_state();

    // Coverage of the interesting states
    if (fifo_full_cycles == 0 || ram_reads == 0 || dual_reads == 0 || arb_grants == 0 ||
        credit_sends < CREDIT_DEPTH) begin
      fail($sformatf(
           "weak stimulus: %0d full cycles, %0d and %0d reads, %0d grants, %0d sends",
           fifo_full_cycles,
           ram_reads,
           dual_reads,
           arb_grants,
           credit_sends
           ));
    end
    $display("done after %0d cycles: %0d fifo pushes, %0d full cycles, %0d grants, %0d+%0d reads",
             cycle, fifo_pushes, fifo_full_cycles, arb_grants, ram_reads, dual_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
