// Home level checker

module lpc_home_level_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES  = 64,
  parameter  int unsigned QUEUE_ENTRIES = HOME_ENTRIES,
  parameter  int unsigned SPARE_ENTRIES = 0,
  localparam int unsigned CountW        = $clog2(HOME_ENTRIES + SPARE_ENTRIES + 1),
  localparam int unsigned QueuedW       = $clog2(QUEUE_ENTRIES + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [ CountW-1:0] trk_level_free_count,
  input logic [QueuedW-1:0] disp_level_queued,
  input logic [  LoadW-1:0] level_rsp_load
);

  // Occupancy within capacity
  a_counts_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(trk_level_free_count) <= HOME_ENTRIES + SPARE_ENTRIES &&
    32'(disp_level_queued) <= QUEUE_ENTRIES)
  else $error("%m: occupancy out of range, free %0d queued %0d", trk_level_free_count,
              disp_level_queued);

  // Level follows occupancy
  a_level_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(level_rsp_load))
  else $error("%m: load level unknown");

endmodule
