// Address decode checker

module lpc_addr_decode_chk
  import lpc_pkg::*;
  import lpc_host_pkg::*;
#(
  parameter int unsigned NUM_MEDIA     = 8,
  parameter int unsigned NUM_DECODERS  = 8,
  parameter int unsigned MEDIA_EXTENTS = 256,
  parameter int unsigned EXTENT_SHIFT  = 28,
  localparam int unsigned PortLineW    = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS) - LineOffsetW
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          regs_dec_cfg_valid,
  input logic                          dec_regs_cfg_done,
  input logic       [NUM_DECODERS-1:0] committed_q,
  input dec_entry_t [NUM_DECODERS-1:0] entry_q,
  input logic                          port_dec_req_valid,
  input logic       [NUM_DECODERS-1:0] d1_hit,
  input logic                          d1_valid_q,
  input logic                          d1_ready,
  input logic                          d2_valid_q,
  input logic                          d2_ready,
  input logic                          d2_miss_q,
  input dec_req_t                      d2_req_q,
  input logic                          dec_xbar_req_valid,
  input logic       [NUM_MEDIA-1:0]    xbar_dec_req_full,
  input logic                          dec_port_ndr_valid,
  input logic                          dec_port_drs_valid,
  input logic                          port_dec_bireq_valid,
  input logic                          dec_port_bireq_ready
);

  logic                busy_q;
  logic                pair_overlap;
  logic [MaxMedia-1:0] full_ext;

  // Track the running command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (regs_dec_cfg_valid) begin
      busy_q <= 1'b1;
    end else if (dec_regs_cfg_done) begin
      busy_q <= 1'b0;
    end
  end

  a_one_command : assert property (@(posedge clk) disable iff (!rst_n)
    regs_dec_cfg_valid |-> !busy_q)
  else $error("%m: decoder command while another runs");

  a_done_for_command : assert property (@(posedge clk) disable iff (!rst_n)
    dec_regs_cfg_done |-> busy_q)
  else $error("%m: done without a command");

  // Committed decoders kept apart
  always_comb begin
    pair_overlap = 1'b0;
    for (int unsigned i = 0; i < NUM_DECODERS; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        if (committed_q[i] && committed_q[j]) begin
          if (({1'b0, entry_q[i].hpa_base} < entry_q[j].hpa_limit) &&
              ({1'b0, entry_q[j].hpa_base} < entry_q[i].hpa_limit)) begin
            pair_overlap = 1'b1;
          end
          if (((entry_q[i].port_mask & entry_q[j].port_mask) != '0) &&
              ({1'b0, entry_q[i].dpa_base} < entry_q[j].dpa_limit) &&
              ({1'b0, entry_q[j].dpa_base} < entry_q[i].dpa_limit)) begin
            pair_overlap = 1'b1;
          end
        end
      end
    end
  end

  a_no_overlap : assert property (@(posedge clk) disable iff (!rst_n) !pair_overlap)
  else $error("%m: two committed decoders overlap");

  // Match at most one decoder
  a_one_hit : assert property (@(posedge clk) disable iff (!rst_n)
    port_dec_req_valid |-> $onehot0(d1_hit))
  else $error("%m: several decoders hit, %b", d1_hit);

  // Hold stalled stages
  a_d1_hold : assert property (@(posedge clk) disable iff (!rst_n)
    (d1_valid_q && !d1_ready) |=> d1_valid_q)
  else $error("%m: stage one lost a request");

  a_d2_hold : assert property (@(posedge clk) disable iff (!rst_n)
    (d2_valid_q && !d2_ready) |=> (d2_valid_q && $stable(d2_req_q) && $stable(d2_miss_q)))
  else $error("%m: stage two changed while stalled");

  // Decoded ports inside the build
  always_comb begin
    full_ext = '0;
    full_ext[NUM_MEDIA-1:0] = xbar_dec_req_full;
  end

  a_push_room : assert property (@(posedge clk) disable iff (!rst_n)
    dec_xbar_req_valid |-> ((32'(d2_req_q.home) < NUM_MEDIA) && !full_ext[d2_req_q.home]))
  else $error("%m: push to home %0d without room", d2_req_q.home);

  a_line_in_port : assert property (@(posedge clk) disable iff (!rst_n)
    (d2_valid_q && !d2_miss_q) |-> ((d2_req_q.line >> PortLineW) == '0))
  else $error("%m: line %0h outside the port", d2_req_q.line);

  a_local_kind : assert property (@(posedge clk) disable iff (!rst_n)
    !(dec_port_ndr_valid && dec_port_drs_valid) && !(dec_xbar_req_valid && d2_miss_q))
  else $error("%m: local and crossbar outputs disagree");

  a_bireq_offer : assert property (@(posedge clk) disable iff (!rst_n)
    (port_dec_bireq_valid && !dec_port_bireq_ready) |=> port_dec_bireq_valid)
  else $error("%m: BIREQ withdrawn from reverse decode");

endmodule
