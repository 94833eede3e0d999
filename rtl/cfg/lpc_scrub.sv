// Patrol scrub and background-op merge

module lpc_scrub
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned MEDIA_EXTENTS   = 256,
  parameter  int unsigned EXTENT_SHIFT    = 28,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  localparam int unsigned IntervalW       = 24
) (
  input logic clk,
  input logic rst_n,

  // Settings and state
  input  logic                 regs_scrub_enable,
  input  logic [IntervalW-1:0] regs_scrub_interval,
  input  logic                 regs_scrub_restart,
  output logic                 scrub_regs_busy,
  output logic [ ApbDataW-1:0] scrub_regs_line,
  output logic [ ApbDataW-1:0] scrub_regs_passes,
  output logic                 scrub_regs_wrap,

  // Sanitize zero writes
  input  logic   [NUM_MEDIA-1:0] san_scrub_bg_valid,
  input  bg_op_t [NUM_MEDIA-1:0] san_scrub_bg,
  output logic   [NUM_MEDIA-1:0] scrub_san_bg_ready,

  // Background channel of every home
  output logic     [NUM_MEDIA-1:0] scrub_home_bg_valid,
  output bg_op_t   [NUM_MEDIA-1:0] scrub_home_bg,
  input  logic     [NUM_MEDIA-1:0] home_scrub_bg_ready,
  input  logic     [NUM_MEDIA-1:0] home_scrub_done_valid,
  input  bg_done_t [NUM_MEDIA-1:0] home_scrub_done
);

  localparam int unsigned LineW = EXTENT_SHIFT - LineOffsetW + $clog2(MEDIA_EXTENTS);
  localparam int unsigned HomeEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned OutstandingW = $clog2(HomeEntries + BgEntries + 1);

  logic [IntervalW-1:0] limit_q;
  logic [IntervalW-1:0] timer_q;
  logic                 expired;
  logic                 tick;
  logic [    LineW-1:0] line_q;
  logic [    LineW-1:0] issue_line_q;
  logic                 last_line;
  logic [ ApbDataW-1:0] passes_q;
  logic                 wrap_q;
  logic [NUM_MEDIA-1:0] pending_q;
  logic [NUM_MEDIA-1:0] lane_busy;

  // Time the line reads
  // An interval below 2 counts as 2, because a lane frees its read only in the
  // cycle after the tick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= IntervalW'(1);
    end else begin
      limit_q <= (regs_scrub_interval < IntervalW'(2)) ? IntervalW'(1) : regs_scrub_interval - 1'b1;
    end
  end

  assign expired   = (timer_q >= limit_q);
  assign tick      = regs_scrub_enable && expired && (pending_q == '0);
  assign last_line = (line_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!regs_scrub_enable || tick) begin
      timer_q <= '0;
    end else if (!expired) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Step through the lines
  // Every port reads the same line at each tick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q       <= '0;
      issue_line_q <= '0;
      passes_q     <= '0;
      wrap_q       <= 1'b0;
    end else begin
      wrap_q <= tick && last_line;
      if (tick) begin
        issue_line_q <= line_q;
      end
      if (regs_scrub_restart) begin
        line_q <= '0;
      end else if (tick) begin
        line_q <= line_q + 1'b1;
      end
      if (tick && last_line && passes_q != '1) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

  assign scrub_regs_line   = ApbDataW'(line_q);
  assign scrub_regs_passes = passes_q;
  assign scrub_regs_wrap   = wrap_q;

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_lane
    logic                    select_scrub;
    logic                    hold_q;
    logic                    hold_scrub_q;
    logic                    turn_scrub_q;
    logic                    handshake;
    logic                    scrub_done;
    logic [OutstandingW-1:0] outstanding_q;

    // Alternate zero writes and reads
    // The choice is held while the home waits.
    assign select_scrub  = hold_q ? hold_scrub_q :
                                    (pending_q[m] && (!san_scrub_bg_valid[m] || turn_scrub_q));
    assign handshake = scrub_home_bg_valid[m] && home_scrub_bg_ready[m];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q       <= 1'b0;
        hold_scrub_q <= 1'b0;
        turn_scrub_q <= 1'b0;
      end else begin
        hold_q       <= scrub_home_bg_valid[m] && !home_scrub_bg_ready[m];
        hold_scrub_q <= select_scrub;
        if (handshake) begin
          turn_scrub_q <= !select_scrub;
        end
      end
    end

    assign scrub_home_bg_valid[m] = san_scrub_bg_valid[m] || pending_q[m];
    assign scrub_home_bg[m].kind  = select_scrub ? BG_SCRUB_READ : san_scrub_bg[m].kind;
    assign scrub_home_bg[m].line  = select_scrub ? LocalLineW'(issue_line_q) : san_scrub_bg[m].line;
    assign scrub_san_bg_ready[m]  = home_scrub_bg_ready[m] && !select_scrub;

    // Hold the lane read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[m] <= 1'b0;
      end else if (tick || (handshake && select_scrub)) begin
        pending_q[m] <= tick;
      end
    end

    // Count reads in flight
    assign scrub_done = home_scrub_done_valid[m] && (home_scrub_done[m].kind == BG_SCRUB_READ);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= '0;
      end else if ((handshake && select_scrub) != scrub_done) begin
        outstanding_q <= scrub_done ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
      end
    end

    assign lane_busy[m] = pending_q[m] || (outstanding_q != '0);
  end

  assign scrub_regs_busy = (lane_busy != '0);

  logic unused_done;
  assign unused_done = ^home_scrub_done;

endmodule
