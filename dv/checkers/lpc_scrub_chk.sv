// Patrol scrub checker

module lpc_scrub_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA  = 8,
  parameter int unsigned LINES      = 4096,
  parameter int unsigned INTERVAL_W = 24
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      tick,
  input logic     [INTERVAL_W-1:0] limit_q,
  input logic     [ NUM_MEDIA-1:0] pending_q,
  input logic     [ NUM_MEDIA-1:0] san_scrub_bg_valid,
  input logic     [ NUM_MEDIA-1:0] scrub_san_bg_ready,
  input logic     [ NUM_MEDIA-1:0] scrub_home_bg_valid,
  input bg_op_t   [ NUM_MEDIA-1:0] scrub_home_bg,
  input logic     [ NUM_MEDIA-1:0] home_scrub_bg_ready,
  input logic     [ NUM_MEDIA-1:0] home_scrub_done_valid,
  input bg_done_t [ NUM_MEDIA-1:0] home_scrub_done
);

  longint since_tick_q;
  longint ticks_q;

  // Tick spacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q <= 0;
      ticks_q      <= 0;
    end else begin
      since_tick_q <= tick ? 1 : since_tick_q + 1;
      ticks_q      <= ticks_q + longint'(tick);
    end
  end

  // Tick spacing, lanes empty
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    tick && ticks_q != 0 |-> since_tick_q >= longint'(limit_q) + 1)
  else $error("%m: scrub tick %0d cycles after the last one, limit %0d", since_tick_q, limit_q);

  a_tick_lanes_empty :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> pending_q == '0)
  else $error("%m: scrub tick while a lane still holds a read");

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_lane
    longint issued_q;
    longint done_q;
    logic   scrub_take;
    logic   scrub_done;

    assign scrub_take = scrub_home_bg_valid[m] && home_scrub_bg_ready[m] &&
                        scrub_home_bg[m].kind == BG_SCRUB_READ;
    assign scrub_done = home_scrub_done_valid[m] && home_scrub_done[m].kind == BG_SCRUB_READ;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q <= 0;
        done_q   <= 0;
      end else begin
        issued_q <= issued_q + longint'(scrub_take);
        done_q   <= done_q + longint'(scrub_done);
      end
    end

    // Background op held
    a_bg_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      scrub_home_bg_valid[m] && !home_scrub_bg_ready[m] |=>
      scrub_home_bg_valid[m] && $stable(scrub_home_bg[m]))
    else $error("%m: background op of home %0d changed while waiting", m);

    // Zero write when scrub idle
    a_san_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      scrub_san_bg_ready[m] |-> home_scrub_bg_ready[m])
    else $error("%m: zero write of home %0d taken without the home", m);

    a_san_op :
    assert property (@(posedge clk) disable iff (!rst_n)
      san_scrub_bg_valid[m] && scrub_san_bg_ready[m] |->
      scrub_home_bg_valid[m] && scrub_home_bg[m].kind == BG_ZERO_WRITE)
    else $error("%m: zero write of home %0d taken while a scrub read was offered", m);

    // One read per lane per tick
    a_read_per_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
      issued_q + longint'(pending_q[m]) == ticks_q)
    else $error("%m: home %0d took %0d scrub reads for %0d ticks", m, issued_q, ticks_q);

    a_line_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      scrub_take |-> 64'(scrub_home_bg[m].line) < 64'(LINES))
    else $error("%m: scrub read of line %0d past the port", scrub_home_bg[m].line);

    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) done_q <= issued_q)
    else $error("%m: home %0d completed more scrub reads than it took", m);

    // Passed zero write next
    logic owe_zero_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owe_zero_q <= 1'b0;
      end else if (scrub_san_bg_ready[m] && san_scrub_bg_valid[m]) begin
        owe_zero_q <= 1'b0;
      end else if (scrub_take && san_scrub_bg_valid[m]) begin
        owe_zero_q <= 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
      owe_zero_q && san_scrub_bg_valid[m] |-> !scrub_take)
    else $error("%m: home %0d took two scrub reads while a zero write waited", m);
  end

endmodule
