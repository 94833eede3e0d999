// Response stage checker

module lpc_home_rsp_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    pipe_rsp_ndr_valid,
  input ndr_msg_t                pipe_rsp_ndr,
  input logic [NUM_HOSTS-1:0]    rsp_pipe_ndr_ready,
  input logic                    pipe_rsp_drs_valid,
  input drs_msg_t                pipe_rsp_drs,
  input logic [NUM_HOSTS-1:0]    rsp_pipe_drs_ready,
  input logic [LoadW-1:0]        level_rsp_load,
  input logic                    home_xbar_ndr_valid,
  input ndr_msg_t                home_xbar_ndr,
  input logic [NUM_HOSTS-1:0]    xbar_home_ndr_ready,
  input logic                    home_xbar_drs_valid,
  input drs_msg_t                home_xbar_drs,
  input logic [NUM_HOSTS-1:0]    xbar_home_drs_ready,
  input logic                    rsp_buf_rread_valid,
  input logic [NUM_HOSTS-1:0]    bypass_load,
  input logic [NUM_HOSTS-1:0]    read_load,
  input logic [NUM_HOSTS-1:0]    pipe_load,
  input logic [NUM_HOSTS-1:0]    stage_busy,
  input logic [NUM_HOSTS-1:0]    drs_pop
);

  // Skip the first edge, before which an asynchronous reset may not have been seen
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Nothing leaves in reset
  a_reset_quiet : assert property (@(posedge clk)
    started_q && !rst_n |-> !home_xbar_ndr_valid && !home_xbar_drs_valid &&
                            rsp_pipe_ndr_ready == '0 && rsp_pipe_drs_ready == '0)
  else $error("%m: response stage active in reset");

  // Responses need room
  a_ndr_room : assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_ndr_valid |-> int'(home_xbar_ndr.host) < NUM_HOSTS &&
    xbar_home_ndr_ready[int'(home_xbar_ndr.host)])
  else $error("%m: NDR to host %0d without room", home_xbar_ndr.host);

  a_drs_room : assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_drs_valid |-> int'(home_xbar_drs.host) < NUM_HOSTS &&
    xbar_home_drs_ready[int'(home_xbar_drs.host)])
  else $error("%m: DRS to host %0d without room", home_xbar_drs.host);

  // Home level on every response
  a_ndr_load : assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_ndr_valid |-> home_xbar_ndr.load == level_rsp_load)
  else $error("%m: NDR load level differs from the home's");

  a_drs_load : assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_drs_valid |-> home_xbar_drs.load == level_rsp_load)
  else $error("%m: DRS load level differs from the home's");

  // Pushes only into room
  a_pipe_ndr_room : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_rsp_ndr_valid |-> int'(pipe_rsp_ndr.host) < NUM_HOSTS &&
    rsp_pipe_ndr_ready[int'(pipe_rsp_ndr.host)])
  else $error("%m: local NDR to host %0d without room", pipe_rsp_ndr.host);

  a_pipe_drs_room : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_rsp_drs_valid |-> int'(pipe_rsp_drs.host) < NUM_HOSTS &&
    rsp_pipe_drs_ready[int'(pipe_rsp_drs.host)])
  else $error("%m: local DRS to host %0d without room", pipe_rsp_drs.host);

  // One response per free stage
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_stage
    a_one_load : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({bypass_load[h], read_load[h], pipe_load[h]}))
    else $error("%m: stage %0d loaded twice", h);

    a_refill_empty : assert property (@(posedge clk) disable iff (!rst_n)
      (read_load[h] || pipe_load[h]) |-> !stage_busy[h])
    else $error("%m: stage %0d refilled while busy", h);

    a_bypass_free : assert property (@(posedge clk) disable iff (!rst_n)
      bypass_load[h] |-> (!stage_busy[h] || drs_pop[h]))
    else $error("%m: stage %0d bypassed while busy", h);
  end

  // One RAM read per cycle
  a_read_one : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(read_load) && (rsp_buf_rread_valid == (read_load != '0)))
  else $error("%m: read-buffer reads disagree with stage loads");

  a_bypass_one : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(bypass_load))
  else $error("%m: more than one bypass in a cycle");

endmodule
