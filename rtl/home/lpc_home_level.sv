// Home load level

module lpc_home_level
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES  = 64,
  parameter  int unsigned QUEUE_ENTRIES = HOME_ENTRIES,
  parameter  int unsigned SPARE_ENTRIES = 0,
  localparam int unsigned CountW        = $clog2(HOME_ENTRIES + SPARE_ENTRIES + 1),
  localparam int unsigned QueuedW       = $clog2(QUEUE_ENTRIES + 1)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  qos_level_cfg_t               regs_home_level,
  input  logic           [ CountW-1:0] trk_level_free_count,
  input  logic           [QueuedW-1:0] disp_level_queued,
  output logic           [  LoadW-1:0] level_rsp_load
);

  localparam int unsigned ProductW = LevelThresholdW + CountW;
  localparam int unsigned ThresholdMax = (1 << LevelThresholdW) - 1;
  localparam int unsigned ResetRounded = (ThresholdMax * HOME_ENTRIES + ThresholdMax) >>
                                         LevelThresholdW;

  qos_level_cfg_t                                thresholds_q;
  logic           [LoadLevels-1:0][ProductW-1:0] tracker_product_q;
  logic           [LoadLevels-1:0][ProductW-1:0] queue_product_q;
  logic           [LoadLevels-1:0][  CountW-1:0] free_limit_q;
  logic           [LoadLevels-1:0][  CountW-1:0] queue_limit_q;
  logic           [LoadLevels-1:0][ProductW-1:0] tracker_rounded;
  logic           [LoadLevels-1:0][ProductW-1:0] queue_rounded;
  logic           [LoadLevels-1:0]               reached;
  logic           [     LoadW-1:0]               level_q;
  logic           [    CountW-1:0]               queued;

  if (QUEUE_ENTRIES < HOME_ENTRIES) begin : g_bad_queue_entries
    $error("QUEUE_ENTRIES must be at least HOME_ENTRIES");
  end

  // Cut the queued count to the entries, because evictions and dirty writes
  // queue at dispatch too
  assign queued = (disp_level_queued > QueuedW'(HOME_ENTRIES)) ? CountW'(HOME_ENTRIES)
                                                               : CountW'(disp_level_queued);

  // Scale the thresholds to entries in three registered steps
  // Level n is reached when count * 256 >= threshold * entries, with a tracker
  // count taken as free entries, spares included. Out of reset every step holds
  // the value of a threshold of 255.
  always_comb begin
    for (int unsigned n = 0; n < LoadLevels; n++) begin
      tracker_rounded[n] = (tracker_product_q[n] + ProductW'(ThresholdMax)) >> LevelThresholdW;
      queue_rounded[n]   = (queue_product_q[n] + ProductW'(ThresholdMax)) >> LevelThresholdW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresholds_q      <= '1;
      tracker_product_q <= {LoadLevels{ProductW'(ThresholdMax * HOME_ENTRIES)}};
      queue_product_q   <= {LoadLevels{ProductW'(ThresholdMax * HOME_ENTRIES)}};
      free_limit_q      <= {LoadLevels{CountW'(HOME_ENTRIES + SPARE_ENTRIES - ResetRounded)}};
      queue_limit_q     <= {LoadLevels{CountW'(ResetRounded)}};
    end else begin
      thresholds_q <= regs_home_level;
      for (int unsigned n = 0; n < LoadLevels; n++) begin
        tracker_product_q[n] <= ProductW'(thresholds_q.tracker[n]) * ProductW'(HOME_ENTRIES);
        queue_product_q[n]   <= ProductW'(thresholds_q.media_queue[n]) * ProductW'(HOME_ENTRIES);
        free_limit_q[n]      <= CountW'(HOME_ENTRIES + SPARE_ENTRIES) - CountW'(tracker_rounded[n]);
        queue_limit_q[n]     <= CountW'(queue_rounded[n]);
      end
    end
  end

  // Take the highest level
  for (genvar n = 0; n < LoadLevels; n++) begin : g_level
    assign reached[n] = (trk_level_free_count <= free_limit_q[n]) || (queued >= queue_limit_q[n]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (reached[2]) begin
      level_q <= LoadHeavy;
    end else if (reached[1]) begin
      level_q <= LoadHigh;
    end else if (reached[0]) begin
      level_q <= LoadModerate;
    end else begin
      level_q <= LoadLight;
    end
  end

  assign level_rsp_load = level_q;

endmodule
