// Host port

module lpc_host_port
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_MEDIA   = 8,
  parameter  int unsigned REQ_CREDITS = 16,
  localparam int unsigned ReqCountW   = $clog2(REQ_CREDITS + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic [HostW-1:0] host_id,
  input logic             cap_port_init_done,
  input logic [LoadW-1:0] regs_port_load,

  // REQ credit regulator
  input  logic                 reg_port_allow,
  output logic [ReqCountW-1:0] port_reg_owed,

  // Host channels
  input  logic        host_req_valid,
  input  host_req_t   host_req,
  output logic        host_req_credit,
  output logic        host_ndr_valid,
  output host_ndr_t   host_ndr,
  input  logic        host_ndr_credit,
  output logic        host_drs_valid,
  output host_drs_t   host_drs,
  input  logic        host_drs_credit,
  output logic        host_bireq_valid,
  output host_bireq_t host_bireq,
  input  logic        host_bireq_credit,
  input  logic        host_birsp_valid,
  input  host_birsp_t host_birsp,
  output logic        host_birsp_credit,

  // Requests to decode
  output logic      port_dec_req_valid,
  output host_req_t port_dec_req,
  input  logic      dec_port_req_ready,

  // Local responses from decode
  input  logic            dec_port_ndr_valid,
  input  logic            dec_port_drs_valid,
  input  logic [TagW-1:0] dec_port_local_tag,
  output logic            port_dec_ndr_ready,
  output logic            port_dec_drs_ready,

  // Response heads from the homes
  input  logic       [NUM_MEDIA-1:0] xbar_port_ndr_valid,
  input  ndr_msg_t   [NUM_MEDIA-1:0] xbar_port_ndr,
  output logic       [NUM_MEDIA-1:0] port_xbar_ndr_pop,
  input  logic       [NUM_MEDIA-1:0] xbar_port_drs_valid,
  input  drs_msg_t   [NUM_MEDIA-1:0] xbar_port_drs,
  output logic       [NUM_MEDIA-1:0] port_xbar_drs_pop,
  input  logic       [NUM_MEDIA-1:0] xbar_port_bireq_valid,
  input  bireq_msg_t [NUM_MEDIA-1:0] xbar_port_bireq,
  output logic       [NUM_MEDIA-1:0] port_xbar_bireq_pop,

  // Reverse decode
  output logic        port_dec_bireq_valid,
  output bireq_msg_t  port_dec_bireq,
  input  logic        dec_port_bireq_ready,
  input  logic        dec_port_bireq_valid,
  input  host_bireq_t dec_port_bireq,
  output logic        port_dec_bireq_ready,
  input  logic        dec_port_birsp_valid,
  input  birsp_msg_t  dec_port_birsp,
  output logic        port_dec_birsp_ready,

  // BIRSP to the homes
  output logic                       port_xbar_birsp_valid,
  output birsp_msg_t                 port_xbar_birsp,
  input  logic       [NUM_MEDIA-1:0] xbar_port_birsp_full,

  // Error records
  output logic     port_ras_err_valid,
  output err_rec_t port_ras_err
);

  // Simulate apart from the parent to keep the generated code short
  /*verilator no_inline_module*/

  localparam int unsigned BirspDepth = 4;
  localparam int unsigned LocalDepth = 2;
  localparam int unsigned ReqLevelW = $clog2(REQ_CREDITS + 1);
  localparam int unsigned BirspLevelW = $clog2(BirspDepth + 1);
  localparam int unsigned LocalLevelW = $clog2(LocalDepth + 1);
  localparam int unsigned CreditCountW = $clog2(MaxHostCredits + 1);
  localparam int unsigned RspSources = NUM_MEDIA + 1;
  localparam int unsigned RspIndexW = $clog2(RspSources);
  localparam int unsigned MediaIndexW = (NUM_MEDIA > 1) ? $clog2(NUM_MEDIA) : 1;
  localparam int unsigned MediaCountW = $clog2(MaxMedia + 1);
  localparam int unsigned BiSlotIds = 1 << BiSlotW;
  localparam int unsigned DrsControlW = $bits(host_drs_t) - DataW;

  // REQ ingress
  logic                                          in_valid_q;
  host_req_t                                     in_req_q;
  logic        [        TagW-1:0]                in_tag_q;
  logic                                          in_outstanding;
  logic                                          in_in_table;
  logic                                          in_pass;
  logic                                          in_drop;
  logic                                          req_fifo_push;
  logic                                          req_fifo_pop;
  host_req_t                                     req_fifo_head;
  logic                                          req_fifo_empty;
  logic                                          req_taken;
  logic        [   ReqCountW-1:0]                req_owed_q;
  logic        [   ReqCountW-1:0]                req_owed_next;
  logic                                          dup_err_valid_q;
  err_rec_t                                      dup_err_q;

  // NDR egress
  logic                                          local_ndr_empty;
  logic                                          local_ndr_full;
  logic        [        TagW-1:0]                local_ndr_tag;
  logic        [  RspSources-1:0]                ndr_req;
  logic        [  RspSources-1:0]                ndr_grant;
  logic                                          ndr_grant_valid;
  logic                                          ndr_credit_available;
  logic                                          ndr_send;
  logic                                          ndr_valid_q;
  host_ndr_t                                     ndr_q;

  // DRS egress
  logic                                          local_drs_empty;
  logic                                          local_drs_full;
  logic        [        TagW-1:0]                local_drs_tag;
  logic        [  RspSources-1:0]                drs_req;
  logic        [  RspSources-1:0]                drs_grant;
  logic                                          drs_grant_valid;
  logic                                          drs_credit_available;
  logic                                          drs_send;
  logic                                          drs_valid_q;
  host_drs_t                                     drs_q;
  logic        [ DrsControlW-1:0]                drs_control_q;
  logic        [       DataW-1:0]                drs_data_q;

  // BIREQ egress
  logic        [   NUM_MEDIA-1:0]                bireq_grant;
  logic                                          bireq_grant_valid;
  logic        [ MediaIndexW-1:0]                bireq_grant_index;
  logic                                          bireq_credit_available;
  logic                                          bireq_send;
  logic                                          bireq_valid_q;
  host_bireq_t                                   bireq_q;

  // BIRSP ingress
  logic                                          birsp_fifo_pop;
  host_birsp_t                                   birsp_head;
  logic                                          birsp_fifo_empty;
  logic        [      MediaW-1:0]                birsp_head_home;
  logic        [     BiSlotW-1:0]                birsp_head_slot;
  logic                                          birsp_head_known;
  logic                                          birsp_head_bit;
  logic                                          birsp_head_asked;
  logic                                          birsp_head_ready;
  logic                                          birsp_pass;
  logic                                          birsp_drop_unknown;
  logic                                          birsp_drop_stray;
  logic        [    MaxMedia-1:0]                birsp_full_ext;

  // BI ids asked of the host and not yet answered
  logic        [   NUM_MEDIA-1:0][BiSlotIds-1:0] bi_asked_q;
  logic        [      MediaW-1:0]                bireq_home;
  logic        [     BiSlotW-1:0]                bireq_slot;

  // Record of a BIRSP dropped at the port
  logic                                          stray_err_valid_q;
  err_rec_t                                      stray_err_q;
  logic                                          stray_err_emit;
  logic                                          stray_err_room;

  // Checker-only and fixed fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          req_fifo_full;
  logic        [   ReqLevelW-1:0]                req_fifo_level;
  logic        [ LocalLevelW-1:0]                local_ndr_level;
  logic        [   RspIndexW-1:0]                ndr_grant_index;
  logic        [CreditCountW-1:0]                ndr_credit_count;
  ndr_msg_t                                      ndr_pick;
  logic        [ LocalLevelW-1:0]                local_drs_level;
  logic        [   RspIndexW-1:0]                drs_grant_index;
  logic        [CreditCountW-1:0]                drs_credit_count;
  drs_msg_t                                      drs_pick;
  logic        [CreditCountW-1:0]                bireq_credit_count;
  logic                                          birsp_fifo_full;
  logic        [ BirspLevelW-1:0]                birsp_fifo_level;
  logic        [ BirspLevelW-1:0]                birsp_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= host_req_valid;
    end
  end

  // Keep a reset copy of the tag for the table lookup and compares
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tag_q <= '0;
    end else if (host_req_valid) begin
      in_tag_q <= host_req.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (host_req_valid) begin
      in_req_q <= host_req;
    end
  end

  lpc_tag_table #(
    .NUM_TAGS(NumTags)
  ) u_tag_table (
    .clk              (clk),
    .rst_n            (rst_n),
    .check_tag        (in_tag_q),
    .check_outstanding(in_in_table),
    .set_valid        (in_pass),
    .set_tag          (in_tag_q),
    .clear_ndr_valid  (ndr_send),
    .clear_ndr_tag    (ndr_pick.tag),
    .clear_drs_valid  (drs_send),
    .clear_drs_tag    (drs_pick.tag)
  );

  // Drop duplicate tags
  // A tag whose response is on the host wires this cycle still counts, so a
  // request sent before the host saw the response is always a duplicate.
  assign in_outstanding = in_in_table ||
                          (ndr_valid_q && (ndr_q.tag == in_tag_q)) ||
                          (drs_valid_q && (drs_q.tag == in_tag_q));
  assign in_pass = in_valid_q && !in_outstanding;
  assign in_drop = in_valid_q && in_outstanding;

  // Bypass an empty buffer
  assign port_dec_req_valid = !req_fifo_empty || in_pass;
  assign port_dec_req = req_fifo_empty ? in_req_q : req_fifo_head;
  assign req_taken = port_dec_req_valid && dec_port_req_ready;
  assign req_fifo_pop = !req_fifo_empty && dec_port_req_ready;
  assign req_fifo_push = in_pass && !(req_fifo_empty && dec_port_req_ready);

  lpc_fifo #(
    .WIDTH    ($bits(host_req_t)),
    .DEPTH    (REQ_CREDITS),
    .PAYLOAD_W(MaskW + DataW)
  ) u_req_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (req_fifo_push),
    .push_data(in_req_q),
    .pop      (req_fifo_pop),
    .pop_data (req_fifo_head),
    .full     (req_fifo_full),
    .empty    (req_fifo_empty),
    .level    (req_fifo_level)
  );

  // Return REQ credits
  // One credit per cycle is returned once the tables are ready and while the
  // regulator has a token.
  assign host_req_credit = cap_port_init_done && (req_owed_q != '0) && reg_port_allow;
  assign port_reg_owed   = req_owed_q;

  always_comb begin
    req_owed_next = req_owed_q + ReqCountW'(req_taken) + ReqCountW'(in_drop);
    if (host_req_credit) begin
      req_owed_next = req_owed_next - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_owed_q <= ReqCountW'(REQ_CREDITS);
    end else if (req_taken || in_drop || host_req_credit) begin
      req_owed_q <= req_owed_next;
    end
  end

  // Log a duplicate tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_err_valid_q <= 1'b0;
    end else begin
      dup_err_valid_q <= in_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (in_drop) begin
      dup_err_q <= '{
        source: SRC_HOST_PORT,
        kind: ERR_TAG_DUPLICATE,
        host: host_id,
        tag: in_req_q.tag,
        port: '0,
        addr: {in_req_q.addr, LineOffsetW'(0)}
      };
    end
  end

  // Share the record output
  // A duplicate-tag record goes ahead of a stray one.
  assign port_ras_err_valid = dup_err_valid_q || stray_err_valid_q;
  assign port_ras_err       = dup_err_valid_q ? dup_err_q : stray_err_q;

  // Queue local NDRs and DRSs
  assign port_dec_ndr_ready = !local_ndr_full;
  assign port_dec_drs_ready = !local_drs_full;

  lpc_fifo #(
    .WIDTH(TagW),
    .DEPTH(LocalDepth)
  ) u_local_ndr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (dec_port_ndr_valid && !local_ndr_full),
    .push_data(dec_port_local_tag),
    .pop      (ndr_send && ndr_grant[NUM_MEDIA]),
    .pop_data (local_ndr_tag),
    .full     (local_ndr_full),
    .empty    (local_ndr_empty),
    .level    (local_ndr_level)
  );

  lpc_fifo #(
    .WIDTH(TagW),
    .DEPTH(LocalDepth)
  ) u_local_drs_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (dec_port_drs_valid && !local_drs_full),
    .push_data(dec_port_local_tag),
    .pop      (drs_send && drs_grant[NUM_MEDIA]),
    .pop_data (local_drs_tag),
    .full     (local_drs_full),
    .empty    (local_drs_empty),
    .level    (local_drs_level)
  );

  // Arbitrate NDRs
  assign ndr_req = {!local_ndr_empty, xbar_port_ndr_valid};

  lpc_rr_arb #(
    .N(RspSources)
  ) u_ndr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (ndr_req),
    .advance    (ndr_send),
    .grant      (ndr_grant),
    .grant_valid(ndr_grant_valid),
    .grant_index(ndr_grant_index)
  );

  lpc_credit_tx #(
    .MAX_CREDITS(MaxHostCredits)
  ) u_ndr_credit (
    .clk      (clk),
    .rst_n    (rst_n),
    .credit_in(host_ndr_credit),
    .consume  (ndr_send),
    .available(ndr_credit_available),
    .count_q  (ndr_credit_count)
  );

  assign ndr_send          = ndr_grant_valid && ndr_credit_available;
  assign port_xbar_ndr_pop = ndr_send ? ndr_grant[NUM_MEDIA-1:0] : '0;

  // Pick the granted NDR
  always_comb begin
    ndr_pick = '{host: host_id, tag: local_ndr_tag, poison: 1'b1, load: LoadLight};
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      if (ndr_grant[m]) begin
        ndr_pick = xbar_port_ndr[m];
      end
    end
  end

  // Register the NDR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_valid_q <= 1'b0;
    end else begin
      ndr_valid_q <= ndr_send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_q <= '0;
    end else if (ndr_send) begin
      ndr_q <= '{
        tag: ndr_pick.tag,
        poison: ndr_pick.poison,
        load: (ndr_pick.load > regs_port_load) ? ndr_pick.load : regs_port_load
      };
    end
  end

  assign host_ndr_valid = ndr_valid_q;
  assign host_ndr       = ndr_q;

  // Arbitrate DRSs
  assign drs_req        = {!local_drs_empty, xbar_port_drs_valid};

  lpc_rr_arb #(
    .N(RspSources)
  ) u_drs_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (drs_req),
    .advance    (drs_send),
    .grant      (drs_grant),
    .grant_valid(drs_grant_valid),
    .grant_index(drs_grant_index)
  );

  lpc_credit_tx #(
    .MAX_CREDITS(MaxHostCredits)
  ) u_drs_credit (
    .clk      (clk),
    .rst_n    (rst_n),
    .credit_in(host_drs_credit),
    .consume  (drs_send),
    .available(drs_credit_available),
    .count_q  (drs_credit_count)
  );

  assign drs_send          = drs_grant_valid && drs_credit_available;
  assign port_xbar_drs_pop = drs_send ? drs_grant[NUM_MEDIA-1:0] : '0;

  // Pick the granted DRS
  always_comb begin
    drs_pick = '{host: host_id, tag: local_drs_tag, poison: 1'b1, load: LoadLight, data: '0};
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      if (drs_grant[m]) begin
        drs_pick = xbar_port_drs[m];
      end
    end
  end

  // Register the DRS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_valid_q <= 1'b0;
    end else begin
      drs_valid_q <= drs_send;
    end
  end

  // Reset the fields above the data, because the tag is compared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_control_q <= '0;
    end else if (drs_send) begin
      drs_control_q <= {
        drs_pick.tag,
        drs_pick.poison,
        (drs_pick.load > regs_port_load) ? drs_pick.load : regs_port_load
      };
    end
  end

  always_ff @(posedge clk) begin
    if (drs_send) begin
      drs_data_q <= drs_pick.data;
    end
  end

  assign drs_q          = {drs_control_q, drs_data_q};
  assign host_drs_valid = drs_valid_q;
  assign host_drs       = drs_q;

  // Pick a BIREQ head
  if (NUM_MEDIA > 1) begin : g_bireq_arb
    lpc_rr_arb #(
      .N(NUM_MEDIA)
    ) u_bireq_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (xbar_port_bireq_valid),
      .advance    (dec_port_bireq_ready),
      .grant      (bireq_grant),
      .grant_valid(bireq_grant_valid),
      .grant_index(bireq_grant_index)
    );
  end else begin : g_bireq_single
    assign bireq_grant       = xbar_port_bireq_valid;
    assign bireq_grant_valid = xbar_port_bireq_valid[0];
    assign bireq_grant_index = '0;
  end

  assign port_dec_bireq_valid = bireq_grant_valid;
  assign port_dec_bireq       = xbar_port_bireq[bireq_grant_index];
  assign port_xbar_bireq_pop  = dec_port_bireq_ready ? bireq_grant : '0;

  // Send BIREQs on host credits
  lpc_credit_tx #(
    .MAX_CREDITS(MaxHostCredits)
  ) u_bireq_credit (
    .clk      (clk),
    .rst_n    (rst_n),
    .credit_in(host_bireq_credit),
    .consume  (bireq_send),
    .available(bireq_credit_available),
    .count_q  (bireq_credit_count)
  );

  assign port_dec_bireq_ready = bireq_credit_available;
  assign bireq_send           = dec_port_bireq_valid && bireq_credit_available;

  // Register the BIREQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bireq_valid_q <= 1'b0;
    end else begin
      bireq_valid_q <= bireq_send;
    end
  end

  always_ff @(posedge clk) begin
    if (bireq_send) begin
      bireq_q <= dec_port_bireq;
    end
  end

  assign host_bireq_valid = bireq_valid_q;
  assign host_bireq       = bireq_q;

  // Buffer BIRSPs from the host
  lpc_fifo #(
    .WIDTH    ($bits(host_birsp_t)),
    .DEPTH    (BirspDepth),
    .PAYLOAD_W(DataW)
  ) u_birsp_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (host_birsp_valid),
    .push_data(host_birsp),
    .pop      (birsp_fifo_pop),
    .pop_data (birsp_head),
    .full     (birsp_fifo_full),
    .empty    (birsp_fifo_empty),
    .level    (birsp_fifo_level)
  );

  lpc_credit_rx #(
    .DEPTH(BirspDepth)
  ) u_birsp_credit (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (cap_port_init_done),
    .release_slot(birsp_fifo_pop),
    .credit_out  (host_birsp_credit),
    .pending_q   (birsp_owed)
  );

  // Check BIRSP ids
  // A BIRSP passes to the home named in its BI id only while a BIREQ of that
  // id is outstanding at this host, and a miss answer goes first. One whose id
  // names no home is dropped silently, and one that no BIREQ asked for is
  // dropped with a record.
  always_comb begin
    birsp_full_ext = '0;
    birsp_full_ext[NUM_MEDIA-1:0] = xbar_port_birsp_full;
  end

  assign birsp_head_home = birsp_head.id[BiIdW-1-:MediaW];
  assign birsp_head_slot = birsp_head.id[BiSlotW-1:0];
  assign birsp_head_known = (MediaCountW'(birsp_head_home) < MediaCountW'(NUM_MEDIA));
  assign birsp_head_bit = bi_asked_q[birsp_head_home[MediaIndexW-1:0]][birsp_head_slot];
  assign birsp_head_asked = birsp_head_known && birsp_head_bit;
  assign birsp_head_ready = !birsp_fifo_empty && !dec_port_birsp_valid;

  assign birsp_pass = birsp_head_ready && birsp_head_asked && !birsp_full_ext[birsp_head_home];
  assign birsp_drop_unknown = birsp_head_ready && !birsp_head_known;
  assign birsp_drop_stray   = birsp_head_ready && birsp_head_known && !birsp_head_asked &&
                              stray_err_room;
  assign birsp_fifo_pop = birsp_pass || birsp_drop_unknown || birsp_drop_stray;

  assign port_dec_birsp_ready = !birsp_full_ext[dec_port_birsp.id[BiIdW-1-:MediaW]];

  // Track asked BI ids
  assign bireq_home = dec_port_bireq.id[BiIdW-1-:MediaW];
  assign bireq_slot = dec_port_bireq.id[BiSlotW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_asked_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
        for (int unsigned k = 0; k < BiSlotIds; k++) begin
          if (bireq_send && (bireq_home == MediaW'(m)) && (bireq_slot == BiSlotW'(k))) begin
            bi_asked_q[m][k] <= 1'b1;
          end else if (birsp_pass && (birsp_head_home == MediaW'(m)) &&
                       (birsp_head_slot == BiSlotW'(k))) begin
            bi_asked_q[m][k] <= 1'b0;
          end
        end
      end
    end
  end

  // Hold the stray record
  // The next drop waits at the head until the record output is free, so no
  // record is lost here.
  assign stray_err_emit = stray_err_valid_q && !dup_err_valid_q;
  assign stray_err_room = !stray_err_valid_q || stray_err_emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_err_valid_q <= 1'b0;
    end else if (stray_err_room) begin
      stray_err_valid_q <= birsp_drop_stray;
    end
  end

  always_ff @(posedge clk) begin
    if (birsp_drop_stray) begin
      stray_err_q <= '{
        source: SRC_HOME,
        kind: ERR_BI_UNEXPECTED,
        host: host_id,
        tag: TagW'(birsp_head.id),
        port: birsp_head_home,
        addr: '0
      };
    end
  end

  // Send a miss answer ahead of the buffered BIRSP
  always_comb begin
    if (dec_port_birsp_valid) begin
      port_xbar_birsp_valid = port_dec_birsp_ready;
      port_xbar_birsp       = dec_port_birsp;
    end else begin
      port_xbar_birsp_valid = birsp_pass;
      port_xbar_birsp = '{
        host: host_id,
        id: birsp_head.id,
        dirty: birsp_head.dirty,
        poison: birsp_head.poison,
        data: birsp_head.data
      };
    end
  end

endmodule
