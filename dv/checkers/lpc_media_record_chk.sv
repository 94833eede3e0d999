// Media-side error-record queue checker

module lpc_media_record_chk
  import lpc_pkg::*;
#(
  parameter int unsigned DEPTH = 4
) (
  input logic       clk,
  input logic       rst_n,
  input logic [1:0] record_push,
  input logic [2:0] record_level_q,
  input logic       disp_ras_err_valid,
  input logic       disp_ras_drop
);

  longint pushed_q;
  longint sent_q;
  longint dropped_q;

  // Count record flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q  <= 0;
      sent_q    <= 0;
      dropped_q <= 0;
    end else begin
      pushed_q  <= pushed_q + longint'($countones(record_push));
      sent_q    <= sent_q + longint'(disp_ras_err_valid);
      dropped_q <= dropped_q + longint'(disp_ras_drop);
    end
  end

  // Every record accounted
  a_record_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    pushed_q == longint'(record_level_q) + sent_q + longint'(disp_ras_err_valid) + dropped_q +
                longint'(disp_ras_drop))
  else
    $error(
        "%m: %0d records in, %0d queued, %0d sent, %0d dropped",
        pushed_q,
        record_level_q,
        sent_q,
        dropped_q
    );

  // Drop only when full
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) disp_ras_drop |-> $past(
      record_level_q == 3'(DEPTH) && record_push == 2'b11
  ))
  else $error("%m: record dropped with room in the queue");

endmodule
