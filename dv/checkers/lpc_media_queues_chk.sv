// Weighted media arbiter checker

module lpc_media_queues_chk #(
  parameter  int unsigned NUM_HOSTS  = 4,
  localparam int unsigned ClassW     = $clog2(NUM_HOSTS + 1),
  localparam int unsigned MaxWeight  = 15,
  localparam int unsigned PickLimit  = 32,
  localparam int unsigned WaitW      = 8
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [NUM_HOSTS-1:0] host_req,
  input logic                 background_req,
  input logic                 pick_take,
  input logic [ ClassW-1:0]   pick_class,
  input logic                 bypass_take,
  input logic                 empty
);

  logic             background_pick;
  logic             host_pick;
  logic [WaitW-1:0] background_passed_q;

  assign background_pick = pick_take && (pick_class == ClassW'(NUM_HOSTS));
  assign host_pick       = pick_take && (pick_class != ClassW'(NUM_HOSTS));

  // Bypass with empty queues
  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_take |-> empty && !pick_take)
  else $error("%m: bypass beside queued ops");

  // Weighted host wait bound
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic [WaitW-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!host_req[h] || (pick_take && (pick_class == ClassW'(h)))) begin
        passed_q <= '0;
      end else if (pick_take && (pick_class != ClassW'(NUM_HOSTS))) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_host_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
      passed_q <= WaitW'(MaxWeight * (NUM_HOSTS - 1)))
    else $error("%m: host %0d passed over %0d times", h, passed_q);

    // Background pick spacing
    logic             background_seen_q;
    logic [WaitW-1:0] since_background_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        background_seen_q  <= 1'b0;
        since_background_q <= '0;
      end else if (!host_req[h] || (pick_take && (pick_class == ClassW'(h)))) begin
        background_seen_q  <= 1'b0;
        since_background_q <= '0;
      end else if (background_pick) begin
        background_seen_q  <= 1'b1;
        since_background_q <= '0;
      end else if (host_pick && (since_background_q < WaitW'(PickLimit))) begin
        since_background_q <= since_background_q + 1'b1;
      end
    end

    a_host_background_picks :
    assert property (@(posedge clk) disable iff (!rst_n)
      host_req[h] && background_pick |->
        !background_seen_q || (since_background_q == WaitW'(PickLimit)))
    else $error("%m: host %0d passed by background after %0d host picks", h, since_background_q);
  end

  // Background after 32 picks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_passed_q <= '0;
    end else if (!background_req || background_pick) begin
      background_passed_q <= '0;
    end else if (host_pick) begin
      background_passed_q <= background_passed_q + 1'b1;
    end
  end

  a_background_picks :
  assert property (@(posedge clk) disable iff (!rst_n) background_passed_q <= WaitW'(PickLimit))
  else $error("%m: background passed over by %0d host picks", background_passed_q);

endmodule
