// Host port proof

module lpc_host_port_formal
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_MEDIA   = 2,
  parameter  int unsigned REQ_CREDITS = 8,
  localparam int unsigned ReqCountW   = $clog2(REQ_CREDITS + 1),
  localparam int unsigned CreditW     = $clog2(MaxHostCredits + 1),
  localparam int unsigned RspBound    = 2 * (NUM_MEDIA + 1) + 1,
  localparam int unsigned WaitW       = 6
) (
  input logic clk,
  input logic rst_n,

  input logic                             cap_port_init_done,
  input logic        [       LoadW-1:0]   regs_port_load,
  input logic                             reg_port_allow,
  input logic                             host_req_valid,
  input host_req_t                        host_req,
  input logic                             host_ndr_credit,
  input logic                             host_drs_credit,
  input logic                             host_bireq_credit,
  input logic                             host_birsp_valid,
  input host_birsp_t                      host_birsp,
  input logic                             dec_port_req_ready,
  input logic                             dec_port_ndr_valid,
  input logic                             dec_port_drs_valid,
  input logic        [        TagW-1:0]   dec_port_local_tag,
  input logic        [   NUM_MEDIA-1:0]   xbar_port_ndr_valid,
  input ndr_msg_t    [   NUM_MEDIA-1:0]   xbar_port_ndr,
  input logic        [   NUM_MEDIA-1:0]   xbar_port_drs_valid,
  input drs_msg_t    [   NUM_MEDIA-1:0]   xbar_port_drs,
  input logic        [   NUM_MEDIA-1:0]   xbar_port_bireq_valid,
  input bireq_msg_t  [   NUM_MEDIA-1:0]   xbar_port_bireq,
  input logic                             dec_port_bireq_ready,
  input logic                             dec_port_bireq_valid,
  input host_bireq_t                      dec_port_bireq,
  input logic                             dec_port_birsp_valid,
  input birsp_msg_t                       dec_port_birsp,
  input logic        [   NUM_MEDIA-1:0]   xbar_port_birsp_full,
  input logic        [        TagW-1:0]   watched_tag,
  input logic                             eager
);

  logic                     host_req_credit;
  logic                     host_ndr_valid;
  host_ndr_t                host_ndr;
  logic                     host_drs_valid;
  host_drs_t                host_drs;
  logic                     host_bireq_valid;
  host_bireq_t              host_bireq;
  logic                     host_birsp_credit;
  logic [ReqCountW-1:0]     port_reg_owed;
  logic                     port_dec_req_valid;
  host_req_t                port_dec_req;
  logic                     port_dec_ndr_ready;
  logic                     port_dec_drs_ready;
  logic [NUM_MEDIA-1:0]     port_xbar_ndr_pop;
  logic [NUM_MEDIA-1:0]     port_xbar_drs_pop;
  logic [NUM_MEDIA-1:0]     port_xbar_bireq_pop;
  logic                     port_dec_bireq_valid;
  bireq_msg_t               port_dec_bireq;
  logic                     port_dec_bireq_ready;
  logic                     port_dec_birsp_ready;
  logic                     port_xbar_birsp_valid;
  birsp_msg_t               port_xbar_birsp;
  logic                     port_ras_err_valid;
  err_rec_t                 port_ras_err;

  lpc_host_port #(
    .NUM_MEDIA  (NUM_MEDIA),
    .REQ_CREDITS(REQ_CREDITS)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_id              (HostW'(0)),
    .cap_port_init_done   (cap_port_init_done),
    .regs_port_load       (regs_port_load),
    .reg_port_allow       (reg_port_allow),
    .port_reg_owed        (port_reg_owed),
    .host_req_valid       (host_req_valid),
    .host_req             (host_req),
    .host_req_credit      (host_req_credit),
    .host_ndr_valid       (host_ndr_valid),
    .host_ndr             (host_ndr),
    .host_ndr_credit      (host_ndr_credit),
    .host_drs_valid       (host_drs_valid),
    .host_drs             (host_drs),
    .host_drs_credit      (host_drs_credit),
    .host_bireq_valid     (host_bireq_valid),
    .host_bireq           (host_bireq),
    .host_bireq_credit    (host_bireq_credit),
    .host_birsp_valid     (host_birsp_valid),
    .host_birsp           (host_birsp),
    .host_birsp_credit    (host_birsp_credit),
    .port_dec_req_valid   (port_dec_req_valid),
    .port_dec_req         (port_dec_req),
    .dec_port_req_ready   (dec_port_req_ready),
    .dec_port_ndr_valid   (dec_port_ndr_valid),
    .dec_port_drs_valid   (dec_port_drs_valid),
    .dec_port_local_tag   (dec_port_local_tag),
    .port_dec_ndr_ready   (port_dec_ndr_ready),
    .port_dec_drs_ready   (port_dec_drs_ready),
    .xbar_port_ndr_valid  (xbar_port_ndr_valid),
    .xbar_port_ndr        (xbar_port_ndr),
    .port_xbar_ndr_pop    (port_xbar_ndr_pop),
    .xbar_port_drs_valid  (xbar_port_drs_valid),
    .xbar_port_drs        (xbar_port_drs),
    .port_xbar_drs_pop    (port_xbar_drs_pop),
    .xbar_port_bireq_valid(xbar_port_bireq_valid),
    .xbar_port_bireq      (xbar_port_bireq),
    .port_xbar_bireq_pop  (port_xbar_bireq_pop),
    .port_dec_bireq_valid (port_dec_bireq_valid),
    .port_dec_bireq       (port_dec_bireq),
    .dec_port_bireq_ready (dec_port_bireq_ready),
    .dec_port_bireq_valid (dec_port_bireq_valid),
    .dec_port_bireq       (dec_port_bireq),
    .port_dec_bireq_ready (port_dec_bireq_ready),
    .dec_port_birsp_valid (dec_port_birsp_valid),
    .dec_port_birsp       (dec_port_birsp),
    .port_dec_birsp_ready (port_dec_birsp_ready),
    .port_xbar_birsp_valid(port_xbar_birsp_valid),
    .port_xbar_birsp      (port_xbar_birsp),
    .xbar_port_birsp_full (xbar_port_birsp_full),
    .port_ras_err_valid   (port_ras_err_valid),
    .port_ras_err         (port_ras_err)
  );

  // Response sources
  typedef enum logic [1:0] {
    SIDE_IDLE      = 2'd0,
    SIDE_PENDING   = 2'd1,
    SIDE_PRESENTED = 2'd2
  } side_state_e;

  logic                 first_q = 1'b1;
  logic                 eager_q;
  logic [TagW-1:0]      tag_q;
  logic [ReqCountW-1:0] host_credits_q;
  logic [CreditW-1:0]   ndr_credits_q;
  logic [CreditW-1:0]   drs_credits_q;
  logic                 outstanding_q;
  logic                 request_new;
  logic                 request_duplicate;
  logic [1:0]           duplicate_q;
  logic                 host_sees;
  logic                 decode_takes;
  side_state_e          side_q;
  logic [NUM_MEDIA+1:0] offer;
  logic [NUM_MEDIA+1:0] offer_q;
  logic                 offer_taken;
  logic [WaitW-1:0]     offered_cycles_q;

  // Reset, then run
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (first_q) begin
      tag_q   <= watched_tag;
      eager_q <= eager;
    end
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Use a few tags at this size, so the tag table stays small for the solver
  localparam int unsigned UsedTagW = 2;

  always_comb begin
    assume (host_req.tag[TagW-1:UsedTagW] == '0);
    assume (dec_port_local_tag[TagW-1:UsedTagW] == '0);
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      assume (xbar_port_ndr[m].tag[TagW-1:UsedTagW] == '0);
      assume (xbar_port_drs[m].tag[TagW-1:UsedTagW] == '0);
    end
  end

  // Follow the credits of the host, which sends only with a REQ credit and
  // never gives the device more than 64 response credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_credits_q <= '0;
      ndr_credits_q  <= '0;
      drs_credits_q  <= '0;
    end else begin
      host_credits_q <= host_credits_q + ReqCountW'(host_req_credit) - ReqCountW'(host_req_valid);
      ndr_credits_q  <= ndr_credits_q + CreditW'(host_ndr_credit) - CreditW'(host_ndr_valid);
      drs_credits_q  <= drs_credits_q + CreditW'(host_drs_credit) - CreditW'(host_drs_valid);
    end
  end

  always_comb begin
    if (!first_q) begin
      assume (!host_req_valid || (host_credits_q != '0));
      assume (!host_ndr_credit || (ndr_credits_q < CreditW'(MaxHostCredits)));
      assume (!host_drs_credit || (drs_credits_q < CreditW'(MaxHostCredits)));
    end
    if (!first_q && eager_q) begin
      assume (host_ndr_credit == (ndr_credits_q < CreditW'(MaxHostCredits)));
      assume (host_drs_credit == (drs_credits_q < CreditW'(MaxHostCredits)));
    end
  end

  // Follow the watched tag as the host sees it. The tag is free again in the
  // cycle its response is on the wires, so a request in that cycle is new.
  assign host_sees         = (host_ndr_valid && (host_ndr.tag == tag_q)) ||
                             (host_drs_valid && (host_drs.tag == tag_q));
  assign request_new       = host_req_valid && (host_req.tag == tag_q) &&
                             (!outstanding_q || host_sees);
  assign request_duplicate = host_req_valid && (host_req.tag == tag_q) && outstanding_q &&
                             !host_sees;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      duplicate_q   <= '0;
    end else begin
      outstanding_q <= request_new || (outstanding_q && !host_sees);
      duplicate_q   <= {duplicate_q[0], request_duplicate};
    end
  end

  // Model the device side
  // It answers the watched tag once per request that decode takes, and holds the
  // answer at its source until the port takes it.
  assign decode_takes = port_dec_req_valid && dec_port_req_ready && (port_dec_req.tag == tag_q);

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      offer[m] = xbar_port_ndr_valid[m] && (xbar_port_ndr[m].tag == tag_q);
    end
    offer[NUM_MEDIA]   = 1'b0;
    offer[NUM_MEDIA+1] = 1'b0;
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      offer[NUM_MEDIA] |= xbar_port_drs_valid[m] && (xbar_port_drs[m].tag == tag_q);
    end
    offer[NUM_MEDIA+1] = (dec_port_ndr_valid || dec_port_drs_valid) &&
                         (dec_port_local_tag == tag_q);
  end

  always_comb begin
    offer_taken = 1'b0;
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      offer_taken |= port_xbar_ndr_pop[m] && (xbar_port_ndr[m].tag == tag_q);
      offer_taken |= port_xbar_drs_pop[m] && (xbar_port_drs[m].tag == tag_q);
    end
    offer_taken |= dec_port_ndr_valid && port_dec_ndr_ready && (dec_port_local_tag == tag_q);
    offer_taken |= dec_port_drs_valid && port_dec_drs_ready && (dec_port_local_tag == tag_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q  <= SIDE_IDLE;
      offer_q <= '0;
    end else begin
      case (side_q)
        SIDE_IDLE: begin
          if (decode_takes) begin
            side_q <= SIDE_PENDING;
          end
        end
        SIDE_PENDING: begin
          if (offer != '0) begin
            side_q  <= offer_taken ? SIDE_IDLE : SIDE_PRESENTED;
            offer_q <= offer;
          end
        end
        default: begin
          if (offer_taken) begin
            side_q <= SIDE_IDLE;
          end
        end
      endcase
    end
  end

  // Offer the watched tag once
  always_comb begin
    if (!first_q) begin
      assume ((offer & (offer - 1'b1)) == '0);
      assume (!(dec_port_ndr_valid && dec_port_drs_valid));
      for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
        assume (!(xbar_port_drs_valid[m] && (xbar_port_drs[m].tag == tag_q) &&
                  xbar_port_ndr_valid[m] && (xbar_port_ndr[m].tag == tag_q)));
        for (int unsigned n = 0; n < NUM_MEDIA; n++) begin
          if (m != n) begin
            assume (!(xbar_port_drs_valid[m] && (xbar_port_drs[m].tag == tag_q) &&
                      xbar_port_drs_valid[n] && (xbar_port_drs[n].tag == tag_q)));
          end
        end
      end
      if (side_q == SIDE_IDLE) begin
        assume (offer == '0);
      end
      if (side_q == SIDE_PRESENTED) begin
        assume (offer == offer_q);
      end
    end
  end

  logic [NUM_MEDIA-1:0] held_ndr_q;
  logic [NUM_MEDIA-1:0] held_drs_q;
  logic                 held_local_ndr_q;
  logic                 held_local_drs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_ndr_q       <= '0;
      held_drs_q       <= '0;
      held_local_ndr_q <= 1'b0;
      held_local_drs_q <= 1'b0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
        held_ndr_q[m] <= xbar_port_ndr_valid[m] && (xbar_port_ndr[m].tag == tag_q) &&
                         !port_xbar_ndr_pop[m];
        held_drs_q[m] <= xbar_port_drs_valid[m] && (xbar_port_drs[m].tag == tag_q) &&
                         !port_xbar_drs_pop[m];
      end
      held_local_ndr_q <= dec_port_ndr_valid && (dec_port_local_tag == tag_q) && !port_dec_ndr_ready;
      held_local_drs_q <= dec_port_drs_valid && (dec_port_local_tag == tag_q) && !port_dec_drs_ready;
    end
  end

  always_comb begin
    if (!first_q) begin
      for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
        if (held_ndr_q[m]) begin
          assume (xbar_port_ndr_valid[m] && (xbar_port_ndr[m].tag == tag_q));
        end
        if (held_drs_q[m]) begin
          assume (xbar_port_drs_valid[m] && (xbar_port_drs[m].tag == tag_q));
        end
      end
      if (held_local_ndr_q) begin
        assume (dec_port_ndr_valid && (dec_port_local_tag == tag_q));
      end
      if (held_local_drs_q) begin
        assume (dec_port_drs_valid && (dec_port_local_tag == tag_q));
      end
    end
  end

  // Responses and duplicates
  always_comb begin
    if (rst_n) begin
      assert (!host_sees || outstanding_q);
      assert (!decode_takes || (side_q == SIDE_IDLE));
      assert ((port_ras_err_valid && (port_ras_err.kind == ERR_TAG_DUPLICATE) &&
               (port_ras_err.tag == tag_q)) == duplicate_q[1]);
      assert (!port_ras_err_valid || (port_ras_err.kind == ERR_TAG_DUPLICATE) ||
              (port_ras_err.kind == ERR_BI_UNEXPECTED));
    end
  end

  // Count response delay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_cycles_q <= '0;
    end else if (host_sees) begin
      offered_cycles_q <= '0;
    end else if ((offer != '0) || (offered_cycles_q != '0)) begin
      offered_cycles_q <= offered_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && eager_q) begin
      assert (offered_cycles_q <= WaitW'(RspBound));
    end
  end

endmodule
