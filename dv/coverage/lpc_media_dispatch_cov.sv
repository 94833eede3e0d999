// Media dispatch cover points

module lpc_media_dispatch_cov
  import lpc_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       record_valid,
  input err_type_e  kind,
  input logic       record_drop,
  input logic       rvalid,
  input logic       rready,
  input logic [1:0] rresp,
  input logic [1:0] ruser,
  input logic       bvalid,
  input logic       bready,
  input logic       write_error
);

  logic r_take;
  logic b_take;

  assign r_take = rst_n && rvalid && rready;
  assign b_take = rst_n && bvalid && bready;

  // Scrub finds poison
  corner_scrub_poison : cover property (@(posedge clk)
    rst_n && record_valid && (kind == ERR_SCRUB_POISON));

  // Media responses with errors
  media_read_poison : cover property (@(posedge clk) r_take && ruser[0]);
  media_read_corrected : cover property (@(posedge clk) r_take && ruser[1]);
  media_read_slverr : cover property (@(posedge clk) r_take && (rresp == 2'b10));
  media_read_decerr : cover property (@(posedge clk) r_take && (rresp == 2'b11));
  media_write_error : cover property (@(posedge clk) b_take && write_error);

  // Media record queue full
  media_record_drop : cover property (@(posedge clk) rst_n && record_drop);

endmodule
