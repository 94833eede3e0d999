// Error-record cover points

module lpc_ras_cov
  import lpc_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input logic      write,
  input err_type_e kind,
  input logic      fifo_full,
  input logic      slot_drop,
  input logic      fifo_drop,
  input logic      media_drop,
  input logic      two_records
);

  logic record;

  assign record = rst_n && write;

  // Record types written
  record_tag_duplicate : cover property (@(posedge clk) record && (kind == ERR_TAG_DUPLICATE));
  record_decode_miss : cover property (@(posedge clk) record && (kind == ERR_DECODE_MISS));
  record_denied : cover property (@(posedge clk) record && (kind == ERR_DENIED));
  record_media_poison : cover property (@(posedge clk) record && (kind == ERR_MEDIA_POISON));
  record_media_write : cover property (@(posedge clk) record && (kind == ERR_MEDIA_WRITE));
  record_corrected : cover property (@(posedge clk) record && (kind == ERR_CORRECTED));
  record_bi_poison : cover property (@(posedge clk) record && (kind == ERR_BI_POISON));
  record_bad_opcode : cover property (@(posedge clk) record && (kind == ERR_BAD_OPCODE));
  record_scrub_poison : cover property (@(posedge clk) record && (kind == ERR_SCRUB_POISON));
  record_bi_unexpected : cover property (@(posedge clk) record && (kind == ERR_BI_UNEXPECTED));

  // FIFO full and lost records
  record_fifo_full : cover property (@(posedge clk) rst_n && fifo_full);
  record_register_drop : cover property (@(posedge clk) rst_n && slot_drop);
  record_fifo_drop : cover property (@(posedge clk) rst_n && fifo_drop);
  record_media_drop : cover property (@(posedge clk) rst_n && media_drop);
  record_two_in_cycle : cover property (@(posedge clk) rst_n && two_records);

endmodule
