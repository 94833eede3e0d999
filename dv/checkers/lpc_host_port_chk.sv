// Host port checker

module lpc_host_port_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA   = 8,
  parameter int unsigned REQ_CREDITS = 16,
  localparam int unsigned ReqCountW  = $clog2(REQ_CREDITS + 1),
  localparam int unsigned BirspDepth = 4,
  localparam int unsigned BirspLevelW = $clog2(BirspDepth + 1)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [HostW-1:0]       host_id,
  input logic                   cap_port_init_done,
  input logic                   host_req_valid,
  input host_req_t              host_req,
  input logic                   host_ndr_valid,
  input host_ndr_t              host_ndr,
  input logic                   host_drs_valid,
  input host_drs_t              host_drs,
  input logic                   port_ras_err_valid,
  input err_rec_t               port_ras_err,
  input logic                   host_req_credit,
  input logic                   host_birsp_valid,
  input logic                   host_birsp_credit,
  input logic                   in_valid_q,
  input logic [ReqCountW-1:0]   req_fifo_level,
  input logic [ReqCountW-1:0]   req_owed_q,
  input logic [BirspLevelW-1:0] birsp_fifo_level,
  input logic [BirspLevelW-1:0] birsp_owed,
  input logic                   port_dec_req_valid,
  input logic                   dec_port_req_ready,
  input logic                   dec_port_ndr_valid,
  input logic                   dec_port_drs_valid,
  input logic                   ndr_send,
  input logic                   drs_send,
  input ndr_msg_t               ndr_pick,
  input drs_msg_t               drs_pick,
  input logic [NUM_MEDIA-1:0]   port_xbar_ndr_pop,
  input logic [NUM_MEDIA-1:0]   port_xbar_drs_pop,
  input logic [NUM_MEDIA-1:0]   xbar_port_ndr_valid,
  input logic [NUM_MEDIA-1:0]   xbar_port_drs_valid,
  input logic                   port_xbar_birsp_valid,
  input birsp_msg_t             port_xbar_birsp,
  input logic [NUM_MEDIA-1:0]   xbar_port_birsp_full,
  input logic                   host_bireq_valid,
  input host_bireq_t            host_bireq,
  input logic                   dec_port_birsp_valid,
  input logic                   birsp_drop_stray
);

  logic [ReqCountW-1:0]   host_req_credits_q;
  logic [BirspLevelW-1:0] host_birsp_credits_q;
  logic [MaxMedia-1:0]    birsp_full_ext;

  // Track host credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_req_credits_q   <= '0;
      host_birsp_credits_q <= '0;
    end else begin
      host_req_credits_q   <= host_req_credits_q + ReqCountW'(host_req_credit) -
                              ReqCountW'(host_req_valid);
      host_birsp_credits_q <= host_birsp_credits_q + BirspLevelW'(host_birsp_credit) -
                              BirspLevelW'(host_birsp_valid);
    end
  end

  // Host credit range
  // A REQ may spend the credit whose wire is high in its own cycle.
  a_req_credit_used : assert property (@(posedge clk) disable iff (!rst_n)
    host_req_valid |-> (host_req_credits_q != '0) || host_req_credit)
  else $error("%m: REQ without a credit");

  a_req_credit_range : assert property (@(posedge clk) disable iff (!rst_n)
    host_req_credits_q <= ReqCountW'(REQ_CREDITS))
  else $error("%m: host holds %0d REQ credits", host_req_credits_q);

  a_birsp_credit_used : assert property (@(posedge clk) disable iff (!rst_n)
    host_birsp_valid |-> (host_birsp_credits_q != '0))
  else $error("%m: BIRSP without a credit");

  a_birsp_credit_range : assert property (@(posedge clk) disable iff (!rst_n)
    host_birsp_credits_q <= BirspLevelW'(BirspDepth))
  else $error("%m: host holds %0d BIRSP credits", host_birsp_credits_q);

  // Account for every REQ slot
  a_req_slots : assert property (@(posedge clk) disable iff (!rst_n)
    (32'(req_owed_q) + 32'(host_req_credits_q) + 32'(in_valid_q) + 32'(req_fifo_level)) ==
    REQ_CREDITS)
  else $error("%m: REQ slots lost, owed %0d held %0d buffered %0d", req_owed_q,
              host_req_credits_q, 32'(in_valid_q) + 32'(req_fifo_level));

  a_birsp_slots : assert property (@(posedge clk) disable iff (!rst_n)
    (32'(birsp_owed) + 32'(host_birsp_credits_q) + 32'(birsp_fifo_level)) == BirspDepth)
  else $error("%m: BIRSP slots lost");

  // No credit before ready
  a_req_credit_init : assert property (@(posedge clk) disable iff (!rst_n)
    host_req_credit |-> cap_port_init_done)
  else $error("%m: REQ credit before init done");

  a_birsp_credit_init : assert property (@(posedge clk) disable iff (!rst_n)
    host_birsp_credit |-> cap_port_init_done)
  else $error("%m: BIRSP credit before init done");

  // Hold the decode request
  a_req_hold : assert property (@(posedge clk) disable iff (!rst_n)
    (port_dec_req_valid && !dec_port_req_ready) |=> port_dec_req_valid)
  else $error("%m: request withdrawn from decode");

  // Own responses, one source
  a_ndr_host : assert property (@(posedge clk) disable iff (!rst_n)
    ndr_send |-> (ndr_pick.host == host_id))
  else $error("%m: NDR for host %0d", ndr_pick.host);

  a_drs_host : assert property (@(posedge clk) disable iff (!rst_n)
    drs_send |-> (drs_pick.host == host_id))
  else $error("%m: DRS for host %0d", drs_pick.host);

  a_ndr_pop : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(port_xbar_ndr_pop) && ((port_xbar_ndr_pop & ~xbar_port_ndr_valid) == '0))
  else $error("%m: bad NDR pop %b", port_xbar_ndr_pop);

  a_drs_pop : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(port_xbar_drs_pop) && ((port_xbar_drs_pop & ~xbar_port_drs_valid) == '0))
  else $error("%m: bad DRS pop %b", port_xbar_drs_pop);

  a_local_kind : assert property (@(posedge clk) disable iff (!rst_n)
    !(dec_port_ndr_valid && dec_port_drs_valid))
  else $error("%m: local NDR and DRS together");

  // Send BIRSPs only into room
  always_comb begin
    birsp_full_ext = '0;
    birsp_full_ext[NUM_MEDIA-1:0] = xbar_port_birsp_full;
  end

  a_birsp_room : assert property (@(posedge clk) disable iff (!rst_n)
    port_xbar_birsp_valid |->
    ((32'(port_xbar_birsp.id[BiIdW-1-:MediaW]) < NUM_MEDIA) &&
     !birsp_full_ext[port_xbar_birsp.id[BiIdW-1-:MediaW]]))
  else $error("%m: BIRSP sent to a full or absent home");

  // Tag accounting
  // A tag is free again in the cycle that its response is on the wires.
  logic [NumTags-1:0] outstanding_q;
  logic [NumTags-1:0] seen;
  logic               request_duplicate;
  logic [1:0]         duplicate_q;
  logic [TagW-1:0]    duplicate_tag_q[2];

  always_comb begin
    seen = '0;
    if (host_ndr_valid) begin
      seen[host_ndr.tag] = 1'b1;
    end
    if (host_drs_valid) begin
      seen[host_drs.tag] = 1'b1;
    end
  end

  assign request_duplicate = host_req_valid && outstanding_q[host_req.tag] && !seen[host_req.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      duplicate_q   <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~seen) |
                       (host_req_valid ? (NumTags'(1) << host_req.tag) : '0);
      duplicate_q   <= {duplicate_q[0], request_duplicate};
    end
  end

  always_ff @(posedge clk) begin
    duplicate_tag_q[0] <= host_req.tag;
    duplicate_tag_q[1] <= duplicate_tag_q[0];
  end

  a_ndr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ndr_valid |-> outstanding_q[host_ndr.tag])
  else $error("%m: NDR for tag %0h that is not outstanding", host_ndr.tag);

  a_drs_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_drs_valid |-> outstanding_q[host_drs.tag])
  else $error("%m: DRS for tag %0h that is not outstanding", host_drs.tag);

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(host_ndr_valid && host_drs_valid && (host_ndr.tag == host_drs.tag)))
  else $error("%m: NDR and DRS together for tag %0h", host_ndr.tag);

  a_duplicate_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    (duplicate_q[1] == (port_ras_err_valid && (port_ras_err.kind == ERR_TAG_DUPLICATE))) &&
    (!duplicate_q[1] || (port_ras_err.tag == duplicate_tag_q[1])))
  else $error("%m: duplicate-tag record does not match the duplicate requests");

  // BIRSP check
  // A BIRSP from the host reaches a home only while a BIREQ of its id is outstanding
  // at the host, as seen on the host wires.
  logic [(1 << BiIdW)-1:0] asked_q;
  logic                    host_birsp_pass;
  logic                    stray_record;
  logic [1:0]              stray_pending_q;

  assign host_birsp_pass = port_xbar_birsp_valid && !dec_port_birsp_valid;
  assign stray_record    = port_ras_err_valid && (port_ras_err.kind == ERR_BI_UNEXPECTED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q         <= '0;
      stray_pending_q <= '0;
    end else begin
      if (host_birsp_pass) begin
        asked_q[port_xbar_birsp.id] <= 1'b0;
      end
      if (host_bireq_valid) begin
        asked_q[host_bireq.id] <= 1'b1;
      end
      stray_pending_q <= stray_pending_q + 2'(birsp_drop_stray) - 2'(stray_record);
    end
  end

  a_birsp_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_birsp_pass |-> asked_q[port_xbar_birsp.id])
  else $error("%m: BIRSP id 0x%02h passed with no BIREQ of that id outstanding",
              port_xbar_birsp.id);

  a_bireq_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_bireq_valid |-> !asked_q[host_bireq.id])
  else $error("%m: BIREQ id 0x%02h sent while one of that id is outstanding", host_bireq.id);

  // Every BIRSP dropped at the port gives one record, held at most while
  // duplicate-tag records go first
  a_stray_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stray_pending_q <= 2'd1) && (!stray_record || (stray_pending_q == 2'd1)))
  else $error("%m: BIRSP drop records out of step with the drops");

  a_stray_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    stray_record |-> (port_ras_err.source == SRC_HOME) && (port_ras_err.host == host_id) &&
                     (port_ras_err.addr == '0) &&
                     (port_ras_err.port == port_ras_err.tag[BiIdW-1-:MediaW]) &&
                     (32'(port_ras_err.port) < NUM_MEDIA))
  else $error("%m: bad record for a dropped BIRSP");

endmodule
