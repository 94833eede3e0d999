// Configuration units

module lpc_config
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned NUM_DECODERS    = 8,
  parameter int unsigned MEDIA_EXTENTS   = 256,
  parameter int unsigned EXTENT_SHIFT    = 28,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned SF_ENTRIES      = 65536,
  parameter int unsigned MEDIA_ID_WIDTH  = 4,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_SF      = 1'b1,
  parameter bit          FEATURE_DC      = 1'b1,
  parameter bit          FEATURE_SCRUB   = 1'b1,
  parameter bit          FEATURE_QOS_REG = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // APB4 completer
  input  logic                apb_psel,
  input  logic                apb_penable,
  input  logic                apb_pwrite,
  input  logic [ApbAddrW-1:0] apb_paddr,
  input  logic [ApbDataW-1:0] apb_pwdata,
  input  logic [ApbStrbW-1:0] apb_pstrb,
  input  logic [ApbProtW-1:0] apb_pprot,
  output logic [ApbDataW-1:0] apb_prdata,
  output logic                apb_pready,
  output logic                apb_pslverr,
  output logic                irq,

  // Host side
  output logic                        cap_port_init_done,
  output logic        [NUM_HOSTS-1:0] regs_dec_cfg_valid,
  output dec_cfg_t    [NUM_HOSTS-1:0] regs_dec_cfg,
  input  logic        [NUM_HOSTS-1:0] dec_regs_cfg_done,
  input  dec_status_e [NUM_HOSTS-1:0] dec_regs_cfg_status,
  input  logic        [NUM_HOSTS-1:0] port_ras_err_valid,
  input  err_rec_t    [NUM_HOSTS-1:0] port_ras_err,
  input  logic        [NUM_HOSTS-1:0] dec_ras_err_valid,
  input  err_rec_t    [NUM_HOSTS-1:0] dec_ras_err,

  // Home interfaces
  output logic           [NUM_MEDIA-1:0]                       cap_home_cfg_valid,
  output cfg_op_t        [NUM_MEDIA-1:0]                       cap_home_cfg,
  input  logic           [NUM_MEDIA-1:0]                       home_cap_cfg_ready,
  input  logic           [NUM_MEDIA-1:0]                       home_cap_drain_valid,
  input  logic           [NUM_MEDIA-1:0][    ExtentIndexW-1:0] home_cap_drain_extent,
  output logic           [NUM_MEDIA-1:0]                       san_home_bg_valid,
  output bg_op_t         [NUM_MEDIA-1:0]                       san_home_bg,
  input  logic           [NUM_MEDIA-1:0]                       home_san_bg_ready,
  input  logic           [NUM_MEDIA-1:0]                       home_san_done_valid,
  input  bg_done_t       [NUM_MEDIA-1:0]                       home_san_done,
  output qos_host_cfg_t  [NUM_HOSTS-1:0]                       regs_home_qos,
  output qos_level_cfg_t                                       regs_home_level,
  output qos_reg_cfg_t   [NUM_HOSTS-1:0]                       regs_host_reg,
  input  logic           [NUM_MEDIA-1:0]                       home_ras_drop,
  input  logic           [NUM_MEDIA-1:0][HomeErrProducers-1:0] home_ras_err_valid,
  input  err_rec_t       [NUM_MEDIA-1:0][HomeErrProducers-1:0] home_ras_err,
  input  logic           [NUM_MEDIA-1:0]                       home_regs_corrected
);

  localparam int unsigned NumProducers = 2 * NUM_HOSTS + 3 * NUM_MEDIA;

  // Error record producers of a home
  localparam int unsigned HomePipeProducer = 0;
  localparam int unsigned HomeDispatchProducer = 1;

  // First producer index of each group
  localparam int unsigned DecodeProducerBase = NUM_HOSTS;
  localparam int unsigned PipeProducerBase = 2 * NUM_HOSTS;
  localparam int unsigned DispatchProducerBase = 2 * NUM_HOSTS + NUM_MEDIA;
  localparam int unsigned CorrectedProducerBase = 2 * NUM_HOSTS + 2 * NUM_MEDIA;

  localparam int unsigned CheckExtW = MaxLocalAddrW - MinExtentShift;
  localparam int unsigned CheckSizeW = HpaW - MinExtentShift;
  localparam int unsigned ErrLevelW = 6;
  localparam int unsigned CorrectedW = 16;
  localparam int unsigned IntervalW = 24;

  logic                                              regs_mb_doorbell;
  logic          [      MbCodeW-1:0]                 regs_mb_command;
  logic          [       MbArgs-1:0][  ApbDataW-1:0] regs_mb_args;
  logic                                              mb_regs_busy;
  logic                                              mb_regs_done;
  mb_rc_e                                            mb_regs_rc;
  extent_state_e                                     mb_regs_state;
  logic          [     MaxHosts-1:0]                 mb_regs_hosts;
  logic                                              mb_regs_shared;

  logic                                              mb_cap_valid;
  mb_command_e                                       mb_cap_command;
  logic          [GlobalExtentW-1:0]                 mb_cap_first;
  logic          [GlobalExtentW-1:0]                 mb_cap_last;
  logic          [     MaxHosts-1:0]                 mb_cap_hosts;
  logic                                              mb_cap_shared;
  logic                                              cap_mb_accept;
  logic                                              cap_mb_done;
  mb_rc_e                                            cap_mb_rc;
  extent_state_e                                     cap_mb_state;
  logic          [     MaxHosts-1:0]                 cap_mb_hosts;
  logic                                              cap_mb_shared;

  logic                                              cap_regs_ready;
  logic                                              san_regs_busy;
  logic                                              cap_regs_san_done;
  logic                                              regs_cap_check_valid;
  logic          [      MaxWays-1:0][    MediaW-1:0] regs_cap_check_targets;
  logic          [    WayCountW-1:0]                 regs_cap_check_ways;
  logic          [    CheckExtW-1:0]                 regs_cap_check_dpa_extent;
  logic          [   CheckSizeW-1:0]                 regs_cap_check_size;
  logic                                              cap_regs_check_accept;
  logic                                              cap_regs_check_done;
  logic                                              cap_regs_check_busy;
  logic                                              regs_cap_check_release;

  logic                                              regs_ras_pop;
  logic          [    ErrLevelW-1:0]                 ras_regs_level;
  logic                                              ras_regs_head_valid;
  err_rec_t                                          ras_regs_head;
  logic          [     ApbDataW-1:0]                 ras_regs_drops;
  logic                                              ras_regs_drop;

  logic          [ NumProducers-1:0]                 producer_ras_err_valid;
  err_rec_t      [ NumProducers-1:0]                 producer_ras_err;

  reg_req_t                                          regs_rdec_req;
  reg_rsp_t                                          rdec_regs_rsp;
  reg_req_t                                          regs_qos_req;
  reg_rsp_t                                          qos_regs_rsp;
  reg_req_t                                          regs_rras_req;
  reg_rsp_t                                          rras_regs_rsp;
  reg_req_t                                          regs_sf_req;
  reg_rsp_t                                          sf_regs_rsp;

  logic          [    NUM_MEDIA-1:0][CorrectedW-1:0] rras_regs_corrected;
  logic                                              rras_regs_ce_event;
  logic          [    NUM_MEDIA-1:0]                 rras_ras_err_valid;
  err_rec_t      [    NUM_MEDIA-1:0]                 rras_ras_err;
  logic                                              regs_scrub_enable;
  logic          [    IntervalW-1:0]                 regs_scrub_interval;
  logic                                              regs_scrub_restart;
  logic                                              scrub_regs_busy;
  logic          [     ApbDataW-1:0]                 scrub_regs_line;
  logic          [     ApbDataW-1:0]                 scrub_regs_passes;
  logic                                              scrub_regs_wrap;
  logic                                              regs_port_init_done;

  logic          [    NUM_MEDIA-1:0]                 san_scrub_bg_valid;
  bg_op_t        [    NUM_MEDIA-1:0]                 san_scrub_bg;
  logic          [    NUM_MEDIA-1:0]                 scrub_san_bg_ready;

  // Register file
  lpc_regs #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .NUM_DECODERS   (NUM_DECODERS),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .SF_ENTRIES     (SF_ENTRIES),
    .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
    .FEATURE_SF     (FEATURE_SF),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SCRUB  (FEATURE_SCRUB),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_regs (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .irq                (irq),
    .regs_rdec_req      (regs_rdec_req),
    .rdec_regs_rsp      (rdec_regs_rsp),
    .regs_qos_req       (regs_qos_req),
    .qos_regs_rsp       (qos_regs_rsp),
    .regs_rras_req      (regs_rras_req),
    .rras_regs_rsp      (rras_regs_rsp),
    .regs_sf_req        (regs_sf_req),
    .sf_regs_rsp        (sf_regs_rsp),
    .regs_mb_doorbell   (regs_mb_doorbell),
    .regs_mb_command    (regs_mb_command),
    .regs_mb_args       (regs_mb_args),
    .mb_regs_busy       (mb_regs_busy),
    .mb_regs_done       (mb_regs_done),
    .mb_regs_rc         (mb_regs_rc),
    .mb_regs_state      (mb_regs_state),
    .mb_regs_hosts      (mb_regs_hosts),
    .mb_regs_shared     (mb_regs_shared),
    .cap_regs_ready     (cap_regs_ready),
    .san_regs_busy      (san_regs_busy),
    .cap_regs_san_done  (cap_regs_san_done),
    .regs_port_init_done(regs_port_init_done),
    .regs_ras_pop       (regs_ras_pop),
    .ras_regs_level     (ras_regs_level),
    .ras_regs_head_valid(ras_regs_head_valid),
    .ras_regs_head      (ras_regs_head),
    .ras_regs_drops     (ras_regs_drops),
    .ras_regs_drop      (ras_regs_drop),
    .rras_regs_corrected(rras_regs_corrected),
    .rras_regs_ce_event (rras_regs_ce_event),
    .scrub_regs_wrap    (scrub_regs_wrap)
  );

  // Decoder registers
  lpc_regs_dec #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_DECODERS(NUM_DECODERS),
    .EXTENT_SHIFT(EXTENT_SHIFT),
    .FEATURE_DC  (FEATURE_DC)
  ) u_regs_dec (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_rdec_req            (regs_rdec_req),
    .rdec_regs_rsp            (rdec_regs_rsp),
    .regs_dec_cfg_valid       (regs_dec_cfg_valid),
    .regs_dec_cfg             (regs_dec_cfg),
    .dec_regs_cfg_done        (dec_regs_cfg_done),
    .dec_regs_cfg_status      (dec_regs_cfg_status),
    .regs_cap_check_valid     (regs_cap_check_valid),
    .regs_cap_check_targets   (regs_cap_check_targets),
    .regs_cap_check_ways      (regs_cap_check_ways),
    .regs_cap_check_dpa_extent(regs_cap_check_dpa_extent),
    .regs_cap_check_size      (regs_cap_check_size),
    .cap_regs_check_accept    (cap_regs_check_accept),
    .cap_regs_check_done      (cap_regs_check_done),
    .cap_regs_check_busy      (cap_regs_check_busy),
    .regs_cap_check_release   (regs_cap_check_release)
  );

  // QoS registers
  lpc_regs_qos #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_regs_qos (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_qos_req   (regs_qos_req),
    .qos_regs_rsp   (qos_regs_rsp),
    .regs_home_qos  (regs_home_qos),
    .regs_home_level(regs_home_level),
    .regs_host_reg  (regs_host_reg)
  );

  // RAS registers and corrected-error counts
  lpc_regs_ras #(
    .NUM_MEDIA    (NUM_MEDIA),
    .FEATURE_SCRUB(FEATURE_SCRUB)
  ) u_regs_ras (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_rras_req      (regs_rras_req),
    .rras_regs_rsp      (rras_regs_rsp),
    .home_regs_corrected(home_regs_corrected),
    .rras_regs_corrected(rras_regs_corrected),
    .rras_regs_ce_event (rras_regs_ce_event),
    .rras_ras_err_valid (rras_ras_err_valid),
    .rras_ras_err       (rras_ras_err),
    .regs_scrub_enable  (regs_scrub_enable),
    .regs_scrub_interval(regs_scrub_interval),
    .regs_scrub_restart (regs_scrub_restart),
    .scrub_regs_busy    (scrub_regs_busy),
    .scrub_regs_line    (scrub_regs_line),
    .scrub_regs_passes  (scrub_regs_passes)
  );

  // Answer the empty snoop-filter window
  logic unused_sf_req;
  assign sf_regs_rsp   = '0;
  assign unused_sf_req = ^regs_sf_req;

  // Mailbox sequencer
  lpc_mailbox #(
    .NUM_HOSTS    (NUM_HOSTS),
    .NUM_MEDIA    (NUM_MEDIA),
    .MEDIA_EXTENTS(MEDIA_EXTENTS),
    .FEATURE_DC   (FEATURE_DC),
    .FEATURE_SF   (FEATURE_SF)
  ) u_mailbox (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_mb_doorbell(regs_mb_doorbell),
    .regs_mb_command (regs_mb_command),
    .regs_mb_args    (regs_mb_args),
    .mb_regs_busy    (mb_regs_busy),
    .mb_regs_done    (mb_regs_done),
    .mb_regs_rc      (mb_regs_rc),
    .mb_regs_state   (mb_regs_state),
    .mb_regs_hosts   (mb_regs_hosts),
    .mb_regs_shared  (mb_regs_shared),
    .mb_cap_valid    (mb_cap_valid),
    .mb_cap_command  (mb_cap_command),
    .mb_cap_first    (mb_cap_first),
    .mb_cap_last     (mb_cap_last),
    .mb_cap_hosts    (mb_cap_hosts),
    .mb_cap_shared   (mb_cap_shared),
    .cap_mb_accept   (cap_mb_accept),
    .cap_mb_done     (cap_mb_done),
    .cap_mb_rc       (cap_mb_rc),
    .cap_mb_state    (cap_mb_state),
    .cap_mb_hosts    (cap_mb_hosts),
    .cap_mb_shared   (cap_mb_shared)
  );

  // Error records in producer order
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_producers
    assign producer_ras_err_valid[h]                    = port_ras_err_valid[h];
    assign producer_ras_err[h]                          = port_ras_err[h];
    assign producer_ras_err_valid[DecodeProducerBase+h] = dec_ras_err_valid[h];
    assign producer_ras_err[DecodeProducerBase+h]       = dec_ras_err[h];
  end

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home_producers
    assign producer_ras_err_valid[PipeProducerBase+m] = home_ras_err_valid[m][HomePipeProducer];
    assign producer_ras_err[PipeProducerBase+m] = home_ras_err[m][HomePipeProducer];
    assign producer_ras_err_valid[DispatchProducerBase+m] =
      home_ras_err_valid[m][HomeDispatchProducer];
    assign producer_ras_err[DispatchProducerBase+m] = home_ras_err[m][HomeDispatchProducer];
    assign producer_ras_err_valid[CorrectedProducerBase+m] = rras_ras_err_valid[m];
    assign producer_ras_err[CorrectedProducerBase+m] = rras_ras_err[m];
  end

  // Error record queue
  lpc_ras #(
    .NUM_PRODUCERS(NumProducers),
    .NUM_MEDIA    (NUM_MEDIA)
  ) u_ras (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .producer_ras_err_valid(producer_ras_err_valid),
    .producer_ras_err      (producer_ras_err),
    .home_ras_drop         (home_ras_drop),
    .regs_ras_pop          (regs_ras_pop),
    .ras_regs_level        (ras_regs_level),
    .ras_regs_head_valid   (ras_regs_head_valid),
    .ras_regs_head         (ras_regs_head),
    .ras_regs_drops        (ras_regs_drops),
    .ras_regs_drop         (ras_regs_drop)
  );

  if (FEATURE_DC) begin : g_dc
    logic [NUM_MEDIA-1:0]                   cap_san_push_valid;
    logic [NUM_MEDIA-1:0]                   cap_san_push_marked;
    logic [NUM_MEDIA-1:0][ExtentIndexW-1:0] cap_san_push_extent;
    logic [NUM_MEDIA-1:0]                   san_cap_req_valid;
    logic [NUM_MEDIA-1:0]                   san_cap_req_done;
    logic [NUM_MEDIA-1:0][ExtentIndexW-1:0] san_cap_req_extent;
    logic [NUM_MEDIA-1:0]                   cap_san_req_ack;

    // Extent table
    lpc_capacity #(
      .NUM_MEDIA    (NUM_MEDIA),
      .MEDIA_EXTENTS(MEDIA_EXTENTS)
    ) u_capacity (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mb_cap_valid             (mb_cap_valid),
      .mb_cap_command           (mb_cap_command),
      .mb_cap_first             (mb_cap_first),
      .mb_cap_last              (mb_cap_last),
      .mb_cap_hosts             (mb_cap_hosts),
      .mb_cap_shared            (mb_cap_shared),
      .cap_mb_accept            (cap_mb_accept),
      .cap_mb_done              (cap_mb_done),
      .cap_mb_rc                (cap_mb_rc),
      .cap_mb_state             (cap_mb_state),
      .cap_mb_hosts             (cap_mb_hosts),
      .cap_mb_shared            (cap_mb_shared),
      .regs_cap_check_valid     (regs_cap_check_valid),
      .regs_cap_check_targets   (regs_cap_check_targets),
      .regs_cap_check_ways      (regs_cap_check_ways),
      .regs_cap_check_dpa_extent(regs_cap_check_dpa_extent),
      .regs_cap_check_size      (regs_cap_check_size),
      .cap_regs_check_accept    (cap_regs_check_accept),
      .cap_regs_check_done      (cap_regs_check_done),
      .cap_regs_check_busy      (cap_regs_check_busy),
      .regs_cap_check_release   (regs_cap_check_release),
      .cap_home_cfg_valid       (cap_home_cfg_valid),
      .cap_home_cfg             (cap_home_cfg),
      .home_cap_cfg_ready       (home_cap_cfg_ready),
      .home_cap_drain_valid     (home_cap_drain_valid),
      .home_cap_drain_extent    (home_cap_drain_extent),
      .cap_san_push_valid       (cap_san_push_valid),
      .cap_san_push_marked      (cap_san_push_marked),
      .cap_san_push_extent      (cap_san_push_extent),
      .san_cap_req_valid        (san_cap_req_valid),
      .san_cap_req_done         (san_cap_req_done),
      .san_cap_req_extent       (san_cap_req_extent),
      .cap_san_req_ack          (cap_san_req_ack),
      .cap_port_init_done       (cap_port_init_done),
      .cap_regs_san_done        (cap_regs_san_done)
    );

    // Zeroing lanes
    lpc_sanitize #(
      .NUM_MEDIA    (NUM_MEDIA),
      .MEDIA_EXTENTS(MEDIA_EXTENTS),
      .EXTENT_SHIFT (EXTENT_SHIFT)
    ) u_sanitize (
      .clk                (clk),
      .rst_n              (rst_n),
      .cap_san_push_valid (cap_san_push_valid),
      .cap_san_push_marked(cap_san_push_marked),
      .cap_san_push_extent(cap_san_push_extent),
      .san_cap_req_valid  (san_cap_req_valid),
      .san_cap_req_done   (san_cap_req_done),
      .san_cap_req_extent (san_cap_req_extent),
      .cap_san_req_ack    (cap_san_req_ack),
      .san_home_bg_valid  (san_scrub_bg_valid),
      .san_home_bg        (san_scrub_bg),
      .home_san_bg_ready  (scrub_san_bg_ready),
      .home_san_done_valid(home_san_done_valid),
      .home_san_done      (home_san_done),
      .san_regs_busy      (san_regs_busy)
    );

    logic unused_regs_init_done;
    assign cap_regs_ready        = cap_port_init_done;
    assign unused_regs_init_done = regs_port_init_done;
  end else begin : g_no_dc
    logic unused_dc;

    // Refuse extent commands without capacity
    assign unused_dc = ^{home_cap_cfg_ready, home_cap_drain_valid, home_cap_drain_extent,
                         scrub_san_bg_ready, home_san_done_valid, home_san_done,
                         mb_cap_valid, mb_cap_command, mb_cap_first, mb_cap_last,
                         mb_cap_hosts, mb_cap_shared, regs_cap_check_valid,
                         regs_cap_check_targets, regs_cap_check_ways,
                         regs_cap_check_dpa_extent, regs_cap_check_size,
                         regs_cap_check_release};

    assign cap_port_init_done = regs_port_init_done;
    assign cap_regs_ready = regs_port_init_done;
    assign cap_home_cfg_valid = '0;
    assign cap_home_cfg = '0;
    assign san_scrub_bg_valid = '0;
    assign san_scrub_bg = '0;
    assign san_regs_busy = 1'b0;
    assign cap_regs_san_done = 1'b0;
    assign cap_mb_accept = 1'b0;
    assign cap_mb_done = 1'b0;
    assign cap_mb_rc = MB_RC_UNSUPPORTED;
    assign cap_mb_state = EXT_FREE;
    assign cap_mb_hosts = '0;
    assign cap_mb_shared = 1'b0;
    assign cap_regs_check_accept = 1'b0;
    assign cap_regs_check_done = 1'b0;
    assign cap_regs_check_busy = 1'b0;
  end

  if (FEATURE_SCRUB) begin : g_scrub
    // Patrol scrub and zero writes
    lpc_scrub #(
      .NUM_MEDIA      (NUM_MEDIA),
      .MEDIA_EXTENTS  (MEDIA_EXTENTS),
      .EXTENT_SHIFT   (EXTENT_SHIFT),
      .TRACKER_ENTRIES(TRACKER_ENTRIES)
    ) u_scrub (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_scrub_enable    (regs_scrub_enable),
      .regs_scrub_interval  (regs_scrub_interval),
      .regs_scrub_restart   (regs_scrub_restart),
      .scrub_regs_busy      (scrub_regs_busy),
      .scrub_regs_line      (scrub_regs_line),
      .scrub_regs_passes    (scrub_regs_passes),
      .scrub_regs_wrap      (scrub_regs_wrap),
      .san_scrub_bg_valid   (san_scrub_bg_valid),
      .san_scrub_bg         (san_scrub_bg),
      .scrub_san_bg_ready   (scrub_san_bg_ready),
      .scrub_home_bg_valid  (san_home_bg_valid),
      .scrub_home_bg        (san_home_bg),
      .home_scrub_bg_ready  (home_san_bg_ready),
      .home_scrub_done_valid(home_san_done_valid),
      .home_scrub_done      (home_san_done)
    );
  end else begin : g_no_scrub
    logic unused_scrub;

    // Without the scrub the zero writes own the background channel
    assign unused_scrub       = ^{regs_scrub_enable, regs_scrub_interval, regs_scrub_restart};
    assign san_home_bg_valid  = san_scrub_bg_valid;
    assign san_home_bg        = san_scrub_bg;
    assign scrub_san_bg_ready = home_san_bg_ready;
    assign scrub_regs_busy    = 1'b0;
    assign scrub_regs_line    = '0;
    assign scrub_regs_passes  = '0;
    assign scrub_regs_wrap    = 1'b0;
  end

endmodule

