// Error-record checker

module lpc_ras_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_PRODUCERS = 4,
  parameter  int unsigned NUM_MEDIA     = 1,
  parameter  int unsigned FIFO_DEPTH    = 32,
  localparam int unsigned LevelW        = $clog2(FIFO_DEPTH + 1)
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic [NUM_PRODUCERS-1:0] producer_ras_err_valid,
  input logic [    NUM_MEDIA-1:0] home_ras_drop,
  input logic [NUM_PRODUCERS-1:0] slot_valid_q,
  input logic [NUM_PRODUCERS-1:0] slot_drop,
  input logic                     drain_valid_q,
  input logic                     drain_write,
  input logic                     drain_drop,
  input logic                     rd_issue,
  input logic                     regs_ras_pop,
  input logic                     ras_regs_head_valid,
  input logic [       LevelW-1:0] ras_regs_level,
  input logic [             31:0] ras_regs_drops
);

  longint produced_q;
  longint dropped_q;
  longint written_q;
  longint home_dropped_q;

  // Count record flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      produced_q <= 0;
      dropped_q <= 0;
      written_q <= 0;
      home_dropped_q <= 0;
    end else begin
      home_dropped_q <= home_dropped_q + longint'($countones(home_ras_drop));
      produced_q <= produced_q + longint'($countones(producer_ras_err_valid));
      dropped_q <= dropped_q + longint'($countones(
          slot_drop
      )) + longint'(drain_drop) + longint'($countones(
          home_ras_drop
      ));
      written_q <= written_q + longint'(drain_write);
    end
  end

  // Record conservation
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    produced_q + home_dropped_q == written_q + dropped_q + longint'($countones(
      slot_valid_q
  )) + longint'(drain_valid_q))
  else
    $error("%m: %0d records produced, %0d written, %0d dropped", produced_q, written_q, dropped_q);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) ras_regs_level <= LevelW'(FIFO_DEPTH))
  else $error("%m: level %0d above depth", ras_regs_level);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_write |-> ras_regs_level < LevelW'(FIFO_DEPTH))
  else $error("%m: write into a full FIFO");

  // Head holds a record
  a_head_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_regs_level != '0 |-> ras_regs_head_valid || rd_issue)
  else $error("%m: no head with %0d records stored", ras_regs_level);

  a_head_level :
  assert property (@(posedge clk) disable iff (!rst_n) ras_regs_head_valid |-> ras_regs_level != '0)
  else $error("%m: head valid with an empty FIFO");

  // A pop removes the head
  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ras_pop && ras_regs_head_valid |=>
      ras_regs_level == $past(
      ras_regs_level
  ) - 1'b1 + LevelW'($past(
      drain_write
  )))
  else $error("%m: pop did not remove one record");

  a_drops_grow :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ras_regs_drops >= $past(ras_regs_drops))
  else $error("%m: drop counter went down");

  a_drops_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 ras_regs_drops == (($past(
      dropped_q, 2
  ) > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'($past(
      dropped_q, 2
  ))))
  else $error("%m: drop counter %0d disagrees with %0d drops", ras_regs_drops, $past(dropped_q, 2));

endmodule
