// Outstanding-tag table checker

module lpc_tag_table_chk #(
  parameter int unsigned NUM_TAGS = 4096,
  localparam int unsigned TagIndexW = $clog2(NUM_TAGS)
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [NUM_TAGS-1:0]  outstanding_q,
  input logic                 set_valid,
  input logic [TagIndexW-1:0] set_tag,
  input logic                 clear_ndr_valid,
  input logic [TagIndexW-1:0] clear_ndr_tag,
  input logic                 clear_drs_valid,
  input logic [TagIndexW-1:0] clear_drs_tag
);

  // Mark only a free tag
  a_set_free : assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> !outstanding_q[set_tag])
  else $error("%m: tag %0h marked while outstanding", set_tag);

  // Outstanding tags only
  a_ndr_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
    clear_ndr_valid |-> outstanding_q[clear_ndr_tag])
  else $error("%m: NDR for tag %0h, which is not outstanding", clear_ndr_tag);

  a_drs_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
    clear_drs_valid |-> outstanding_q[clear_drs_tag])
  else $error("%m: DRS for tag %0h, which is not outstanding", clear_drs_tag);

  // Complete a tag once
  a_single_completion : assert property (@(posedge clk) disable iff (!rst_n)
    (clear_ndr_valid && clear_drs_valid) |-> (clear_ndr_tag != clear_drs_tag))
  else $error("%m: NDR and DRS for tag %0h in one cycle", clear_ndr_tag);

  // Follow set and clear
  a_set_visible : assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |=> outstanding_q[$past(set_tag)])
  else $error("%m: tag not marked after set");

  a_ndr_visible : assert property (@(posedge clk) disable iff (!rst_n)
    clear_ndr_valid |=> !outstanding_q[$past(clear_ndr_tag)])
  else $error("%m: tag still marked after NDR");

  a_drs_visible : assert property (@(posedge clk) disable iff (!rst_n)
    clear_drs_valid |=> !outstanding_q[$past(clear_drs_tag)])
  else $error("%m: tag still marked after DRS");

endmodule
