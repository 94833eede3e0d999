// Sanitize engine checker

module lpc_sanitize_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA     = 8,
  parameter int unsigned MEDIA_EXTENTS = 256
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic     [NUM_MEDIA-1:0]                   cap_san_push_valid,
  input logic     [NUM_MEDIA-1:0]                   san_cap_req_valid,
  input logic     [NUM_MEDIA-1:0]                   san_cap_req_done,
  input logic     [NUM_MEDIA-1:0][ExtentIndexW-1:0] san_cap_req_extent,
  input logic     [NUM_MEDIA-1:0]                   cap_san_req_ack,
  input logic     [NUM_MEDIA-1:0]                   san_home_bg_valid,
  input bg_op_t   [NUM_MEDIA-1:0]                   san_home_bg,
  input logic     [NUM_MEDIA-1:0]                   home_san_bg_ready,
  input logic     [NUM_MEDIA-1:0]                   home_san_done_valid,
  input bg_done_t [NUM_MEDIA-1:0]                   home_san_done
);

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_lane
    int unsigned held_q;
    int unsigned inflight_q;
    logic        issue;
    logic        done;

    assign issue = san_home_bg_valid[m] && home_san_bg_ready[m];
    assign done  = home_san_done_valid[m] && home_san_done[m].kind == BG_ZERO_WRITE;

    // Lane extents and writes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q     <= 0;
        inflight_q <= 0;
      end else begin
        held_q     <= held_q + 32'(cap_san_push_valid[m]) -
                      32'(cap_san_req_ack[m] && san_cap_req_done[m]);
        inflight_q <= inflight_q + 32'(issue) - 32'(done);
      end
    end

    // Every extent is held at most once, so the queue never overflows
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) held_q <= MEDIA_EXTENTS)
    else $error("%m: lane %0d holds %0d extents", m, held_q);

    a_no_stray_done :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> inflight_q != 0)
    else $error("%m: lane %0d got a completion without a zero write", m);

    // Hold until taken
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      san_cap_req_valid[m] && !cap_san_req_ack[m] |=>
        san_cap_req_valid[m] && $stable(
        san_cap_req_done[m]
    ) && $stable(
        san_cap_req_extent[m]
    ))
    else $error("%m: lane %0d request withdrawn or changed", m);

    a_bg_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      san_home_bg_valid[m] && !home_san_bg_ready[m] |=>
        san_home_bg_valid[m] && $stable(
        san_home_bg[m]
    ))
    else $error("%m: lane %0d zero write withdrawn or changed", m);

    // Done after every zero write
    a_done_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
      san_cap_req_valid[m] && san_cap_req_done[m] |-> inflight_q == 0 && !san_home_bg_valid[m])
    else $error("%m: lane %0d reports done with zero writes outstanding", m);

    a_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      san_home_bg_valid[m] |-> san_home_bg[m].kind == BG_ZERO_WRITE)
    else $error("%m: lane %0d issues a background op that is not a zero write", m);

  end

endmodule
