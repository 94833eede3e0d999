// Address decode cover points

module lpc_addr_decode_cov
  import lpc_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       take,
  input logic       hit,
  input logic [2:0] way_shift,
  input logic       mod3,
  input gran_e      gran,
  input logic       window_top,
  input logic       miss,
  input logic       stage_valid,
  input logic       commit_done,
  input dec_status_e status
);

  logic decode;

  assign decode = rst_n && take && hit;

  // Way counts used
  ways_1 : cover property (@(posedge clk) decode && !mod3 && (way_shift == 3'd0));
  ways_2 : cover property (@(posedge clk) decode && !mod3 && (way_shift == 3'd1));
  ways_3 : cover property (@(posedge clk) decode && mod3 && (way_shift == 3'd0));
  ways_4 : cover property (@(posedge clk) decode && !mod3 && (way_shift == 3'd2));
  ways_6 : cover property (@(posedge clk) decode && mod3 && (way_shift == 3'd1));
  ways_8 : cover property (@(posedge clk) decode && !mod3 && (way_shift == 3'd3));
  ways_12 : cover property (@(posedge clk) decode && mod3 && (way_shift == 3'd2));
  ways_16 : cover property (@(posedge clk) decode && !mod3 && (way_shift == 3'd4));

  // Granularities
  gran_256 : cover property (@(posedge clk) decode && (gran == GRAN_256B));
  gran_512 : cover property (@(posedge clk) decode && (gran == GRAN_512B));
  gran_1k : cover property (@(posedge clk) decode && (gran == GRAN_1K));
  gran_2k : cover property (@(posedge clk) decode && (gran == GRAN_2K));
  gran_4k : cover property (@(posedge clk) decode && (gran == GRAN_4K));
  gran_8k : cover property (@(posedge clk) decode && (gran == GRAN_8K));
  gran_16k : cover property (@(posedge clk) decode && (gran == GRAN_16K));

  // Last line of a 3-way window
  corner_ways_3_top : cover property (@(posedge clk)
    decode && mod3 && (way_shift == 3'd0) && window_top);

  // Decoder command status
  decoder_ok : cover property (@(posedge clk) commit_done && (status == DEC_ST_OK));
  decoder_align : cover property (@(posedge clk) commit_done && (status == DEC_ST_ALIGN));
  decoder_size : cover property (@(posedge clk) commit_done && (status == DEC_ST_SIZE));
  decoder_ways : cover property (@(posedge clk) commit_done && (status == DEC_ST_WAYS));
  decoder_gran : cover property (@(posedge clk) commit_done && (status == DEC_ST_GRAN));
  decoder_target : cover property (@(posedge clk) commit_done && (status == DEC_ST_TARGET));
  decoder_repeat : cover property (@(posedge clk) commit_done && (status == DEC_ST_REPEAT));
  decoder_overlap_hpa : cover property (@(posedge clk)
    commit_done && (status == DEC_ST_OVERLAP_HPA));
  decoder_overlap_dpa : cover property (@(posedge clk)
    commit_done && (status == DEC_ST_OVERLAP_DPA));
  decoder_locked : cover property (@(posedge clk) commit_done && (status == DEC_ST_LOCKED));
  decoder_shared_busy : cover property (@(posedge clk)
    commit_done && (status == DEC_ST_SHARED_BUSY));

  // Decode miss
  decode_miss : cover property (@(posedge clk) rst_n && take && miss);

  // Reset in decode
  reset_decode : cover property (@(posedge clk) rst_n && stage_valid ##1 !rst_n);

endmodule
