// Weighted media arbiter proof

module lpc_media_queues_formal #(
  parameter  int unsigned NUM_HOSTS       = 2,
  parameter  int unsigned HOME_ENTRIES    = 8,
  localparam int unsigned ClassW          = $clog2(NUM_HOSTS + 1),
  localparam int unsigned EntryW          = $clog2(HOME_ENTRIES),
  localparam int unsigned CountW          = $clog2(HOME_ENTRIES + 1),
  parameter  int unsigned MAX_WEIGHT      = 15,
  localparam int unsigned PickLimit       = 32,
  localparam int unsigned HostPicks       = MAX_WEIGHT * (NUM_HOSTS - 1),
  localparam int unsigned BackgroundPicks = 1 + HostPicks / PickLimit,
  localparam int unsigned HostCycles      = HostPicks + BackgroundPicks,
  localparam int unsigned WaitW           = 8
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic [NUM_HOSTS-1:0][3:0] regs_home_weight,
  input logic [NUM_HOSTS-1:0]      host_ready,
  input logic                      push_valid,
  input logic [ClassW-1:0]         push_class,
  input logic [EntryW-1:0]         push_entry,
  input logic                      pick_take,
  input logic                      bypass_take,
  input logic [ClassW-1:0]         bypass_class,
  input logic                      eager
);

  logic                    pick_valid;
  logic [EntryW-1:0]       pick_entry;
  logic                    pick_background;
  logic                    empty;
  logic                    first_q = 1'b1;
  logic [HOME_ENTRIES-1:0] live_q;
  logic [CountW-1:0]       count_q      [NUM_HOSTS + 1];
  logic [ClassW-1:0]       picked_class;
  logic                    eager_q;
  logic [NUM_HOSTS-1:0]    host_ready_queued;

  lpc_media_queues #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HOME_ENTRIES)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_home_weight(regs_home_weight),
    .host_ready      (host_ready),
    .push_valid      (push_valid),
    .push_class      (push_class),
    .push_entry      (push_entry),
    .pick_valid      (pick_valid),
    .pick_entry      (pick_entry),
    .pick_background (pick_background),
    .pick_take       (pick_take),
    .bypass_take     (bypass_take),
    .bypass_class    (bypass_class),
    .empty           (empty)
  );

  // Reset, then run
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Constrain weights, pushes and bypass
  // Each class has its own entries, so the class of a pick is seen in its entry number.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      assume (regs_home_weight[h] <= 4'(MAX_WEIGHT));
    end
    assume (push_class <= ClassW'(NUM_HOSTS));
    assume (bypass_class <= ClassW'(NUM_HOSTS));
    assume (!push_valid || (!live_q[push_entry] && (push_entry[EntryW-1-:ClassW] == push_class)));
    assume (!pick_take || pick_valid);
    assume (!bypass_take || (empty && !pick_take && !push_valid));
  end

  // Picks are free inputs, and eager runs take a pick in every cycle that has one
  always_ff @(posedge clk) begin
    if (first_q) begin
      eager_q <= eager;
    end
  end

  always_comb begin
    if (!first_q && eager_q) begin
      assume (pick_take == pick_valid);
    end
  end

  // Count queued entries
  assign picked_class = pick_entry[EntryW-1-:ClassW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      for (int unsigned c = 0; c <= NUM_HOSTS; c++) begin
        count_q[c] <= '0;
      end
    end else begin
      if (push_valid) begin
        live_q[push_entry] <= 1'b1;
      end
      if (pick_take) begin
        live_q[pick_entry] <= 1'b0;
      end
      for (int unsigned c = 0; c <= NUM_HOSTS; c++) begin
        count_q[c] <= count_q[c] + CountW'(push_valid && (push_class == ClassW'(c)))
                                 - CountW'(pick_take && (picked_class == ClassW'(c)));
      end
    end
  end

  // Hosts ready to pick
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_ready
    assign host_ready_queued[h] = host_ready[h] && (count_q[h] != '0);
  end

  // Pick of a ready class
  always_comb begin
    if (rst_n && pick_take) begin
      assert (live_q[pick_entry]);
      assert (count_q[picked_class] != '0);
      assert ((picked_class == ClassW'(NUM_HOSTS)) || host_ready[picked_class]);
    end
    if (rst_n) begin
      assert (pick_valid == ((count_q[NUM_HOSTS] != '0) || (host_ready_queued != '0)));
    end
    if (rst_n && pick_valid) begin
      assert (pick_background == (picked_class == ClassW'(NUM_HOSTS)));
    end
  end

  // Count picks of other hosts, background picks and cycles while a host
  // waits, two background picks in one wait being 32 host picks apart
  logic background_pick;
  logic host_pick;

  assign background_pick = pick_take && (picked_class == ClassW'(NUM_HOSTS));
  assign host_pick       = pick_take && (picked_class != ClassW'(NUM_HOSTS));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic             waiting;
    logic             served;
    logic [WaitW-1:0] passed_q;
    logic [WaitW-1:0] cycles_q;
    logic             background_seen_q;
    logic [WaitW-1:0] since_background_q;
    logic [WaitW-1:0] background_picks_q;

    assign waiting = host_ready_queued[h];
    assign served  = pick_take && (picked_class == ClassW'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        background_seen_q  <= 1'b0;
        since_background_q <= '0;
      end else if (!waiting || served) begin
        background_seen_q  <= 1'b0;
        since_background_q <= '0;
      end else if (background_pick) begin
        background_seen_q  <= 1'b1;
        since_background_q <= '0;
      end else if (host_pick && (since_background_q < WaitW'(PickLimit))) begin
        since_background_q <= since_background_q + 1'b1;
      end
    end

    // Count the background picks of the wait, at most 1 + W x (NUM_HOSTS - 1) / 32
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        background_picks_q <= '0;
      end else if (!waiting || served) begin
        background_picks_q <= '0;
      end else if (background_pick) begin
        background_picks_q <= background_picks_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && waiting && background_pick) begin
        assert (!background_seen_q || (since_background_q == WaitW'(PickLimit)));
      end
      if (rst_n) begin
        assert (background_picks_q <= WaitW'(BackgroundPicks));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
        cycles_q <= '0;
      end else if (!waiting || served) begin
        passed_q <= '0;
        cycles_q <= '0;
      end else begin
        passed_q <= passed_q + WaitW'(pick_take && (picked_class != ClassW'(NUM_HOSTS)));
        cycles_q <= cycles_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (passed_q <= WaitW'(HostPicks));
        if (eager_q) begin
          assert (cycles_q <= WaitW'(HostCycles));
        end
      end
    end
  end

  // Count host picks
  logic [WaitW-1:0] background_passed_q;
  logic [WaitW-1:0] background_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_passed_q <= '0;
      background_cycles_q <= '0;
    end else if ((count_q[NUM_HOSTS] == '0) || background_pick) begin
      background_passed_q <= '0;
      background_cycles_q <= '0;
    end else begin
      background_passed_q <= background_passed_q + WaitW'(host_pick);
      background_cycles_q <= background_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (background_passed_q <= WaitW'(PickLimit));
      if (eager_q) begin
        assert (background_cycles_q <= WaitW'(PickLimit));
      end
    end
  end

endmodule
