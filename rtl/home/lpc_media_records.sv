// Media error-record queue

module lpc_media_records
  import lpc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Home number for records
  input logic [MediaW-1:0] top_home_index,

  // Poisoned read completion
  input logic                  read_disp_error,
  input logic [     HostW-1:0] side_rd_host,
  input logic [      TagW-1:0] side_rd_tag,
  input logic [LocalLineW-1:0] side_rd_line,
  input logic                  side_rd_background,

  // Write completion, and its op
  input logic                  write_disp_done_valid,
  input logic                  write_disp_done_error,
  input logic [     HostW-1:0] side_wr_host,
  input logic [      TagW-1:0] side_wr_tag,
  input logic [LocalLineW-1:0] side_wr_line,
  input logic                  side_wr_background,

  // Records to RAS
  output logic     disp_ras_err_valid,
  output err_rec_t disp_ras_err,
  output logic     disp_ras_drop
);

  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordPtrW = $clog2(RecordDepth);
  localparam int unsigned RecordLevelW = $clog2(RecordDepth + 1);
  localparam int unsigned RecordSources = 2;
  localparam int unsigned ReadRecord = 0;
  localparam int unsigned WriteRecord = 1;

  // Media error record
  function automatic err_rec_t media_record(err_type_e kind, logic [HostW-1:0] host,
                                            logic [TagW-1:0] tag, logic [LocalLineW-1:0] line,
                                            logic background);
    err_rec_t record;
    record.source = (background && (kind == ERR_MEDIA_POISON)) ? SRC_SCRUB : SRC_MEDIA;
    record.kind   = (background && (kind == ERR_MEDIA_POISON)) ? ERR_SCRUB_POISON : kind;
    record.host   = host;
    record.tag    = tag;
    record.port   = top_home_index;
    record.addr   = HpaW'({line, {LineOffsetW{1'b0}}});
    return record;
  endfunction

  err_rec_t                     rd_record;
  err_rec_t                     wr_record;
  logic                         wr_error;
  logic                         err_valid_q;
  err_rec_t                     err_q;
  err_rec_t                     record_q       [RecordDepth];
  logic     [ RecordLevelW-1:0] record_level_q;
  logic     [   RecordPtrW-1:0] record_head_q;
  logic     [   RecordPtrW-1:0] record_tail_q;
  logic     [RecordSources-1:0] record_push;
  logic     [RecordSources-1:0] record_keep;
  logic                         record_pop;
  logic                         record_drop_q;

  // Build records from live entries
  assign rd_record = media_record(
    ERR_MEDIA_POISON, side_rd_host, side_rd_tag, side_rd_line, side_rd_background
  );
  assign wr_record = media_record(
    ERR_MEDIA_WRITE, side_wr_host, side_wr_tag, side_wr_line, side_wr_background
  );
  assign wr_error = write_disp_done_valid && write_disp_done_error;

  // Queue records from R and B
  // Both can arrive in one cycle. A full queue also pops in that cycle, so it
  // keeps the R record and drops only the B record.
  assign record_push = {wr_error, read_disp_error};
  assign record_pop = (record_level_q != '0);
  assign record_keep = {
    record_push[WriteRecord] &&
      !(record_push[ReadRecord] && record_level_q == RecordLevelW'(RecordDepth)),
    record_push[ReadRecord]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_level_q <= '0;
      record_head_q  <= '0;
      record_tail_q  <= '0;
    end else if ((record_keep != '0) || record_pop) begin
      record_level_q <= record_level_q + RecordLevelW'(record_keep[ReadRecord]) +
                        RecordLevelW'(record_keep[WriteRecord]) - RecordLevelW'(record_pop);
      record_head_q <= record_head_q + RecordPtrW'(record_pop);
      record_tail_q <= record_tail_q + RecordPtrW'(record_keep[ReadRecord]) +
                       RecordPtrW'(record_keep[WriteRecord]);
    end
  end

  always_ff @(posedge clk) begin
    if (record_keep[ReadRecord]) begin
      record_q[record_tail_q] <= rd_record;
    end
    if (record_keep[WriteRecord]) begin
      record_q[record_tail_q+RecordPtrW'(record_keep[ReadRecord])] <= wr_record;
    end
  end

  // Send records, count drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q   <= 1'b0;
      record_drop_q <= 1'b0;
    end else begin
      err_valid_q   <= record_pop;
      record_drop_q <= record_push[WriteRecord] && !record_keep[WriteRecord];
    end
  end

  always_ff @(posedge clk) begin
    if (record_pop) begin
      err_q <= record_q[record_head_q];
    end
  end

  assign disp_ras_err_valid = err_valid_q;
  assign disp_ras_err       = err_q;
  assign disp_ras_drop      = record_drop_q;

endmodule
