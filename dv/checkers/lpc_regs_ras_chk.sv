// RAS register checker

module lpc_regs_ras_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA   = 8,
  parameter int unsigned CORRECTED_W = 16
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [NUM_MEDIA-1:0]                  home_regs_corrected,
  input logic [NUM_MEDIA-1:0]                  clear,
  input logic [NUM_MEDIA-1:0][CORRECTED_W-1:0] count_q,
  input logic [NUM_MEDIA-1:0][CORRECTED_W-1:0] threshold_q,
  input logic [NUM_MEDIA-1:0]                  crossing,
  input logic [NUM_MEDIA-1:0]                  rras_ras_err_valid,
  input logic                                  rras_regs_ce_event
);

  // Event one cycle after crossing
  a_event :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rras_regs_ce_event == ($past(
      crossing
  ) != '0) && rras_ras_err_valid == $past(
      crossing
  ))
  else $error("%m: threshold event or record does not follow its crossing");

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_port
    // Count up by the corrected reads, saturating, unless cleared
    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) !clear[m] |=> count_q[m] == (($past(
        count_q[m]
    ) == '1) ? '1 : $past(
        count_q[m]
    ) + CORRECTED_W'($past(
        home_regs_corrected[m]
    ))))
    else $error("%m: port %0d count %0d after %0d", m, count_q[m], $past(count_q[m]));

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear[m] |=> count_q[m] == CORRECTED_W'($past(
        home_regs_corrected[m]
    )))
    else $error("%m: port %0d count %0d after a clear", m, count_q[m]);

    // One crossing per arming
    // A crossing disarms the port, and a clear or a new threshold above the
    // count arms it again. A new threshold is compared in the cycle after its
    // write, with the count that the write's cycle left.
    logic [CORRECTED_W-1:0] threshold_seen_q;
    logic                   armed_q;
    logic                   armed;

    assign armed = (threshold_q[m] != threshold_seen_q) ? (threshold_q[m] > count_q[m]) : armed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        threshold_seen_q <= '0;
        armed_q          <= 1'b1;
      end else begin
        threshold_seen_q <= threshold_q[m];
        armed_q          <= !crossing[m] && (armed || clear[m]);
      end
    end

    a_cross_once :
    assert property (@(posedge clk) disable iff (!rst_n) crossing[m] && !clear[m] |-> armed)
    else $error("%m: port %0d crossed its threshold twice", m);

    a_cross_value :
    assert property (@(posedge clk) disable iff (!rst_n) crossing[m] |=> count_q[m] == $past(
        threshold_q[m]
    ) && $past(
        threshold_q[m]
    ) != '0)
    else $error("%m: port %0d crossing at count %0d", m, count_q[m]);

  end

endmodule
