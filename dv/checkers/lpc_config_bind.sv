// Configuration unit checker bindings

bind lpc_regs lpc_regs_chk #(
  .IRQ_W(IrqW)
) u_lpc_regs_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .apb_psel        (apb_psel),
  .apb_penable     (apb_penable),
  .apb_pwrite      (apb_pwrite),
  .apb_paddr       (apb_paddr),
  .apb_pwdata      (apb_pwdata),
  .apb_pstrb       (apb_pstrb),
  .apb_prdata      (apb_prdata),
  .apb_pready      (apb_pready),
  .apb_pslverr     (apb_pslverr),
  .irq             (irq),
  .irq_status_q    (irq_status_q),
  .irq_enable_q    (irq_enable_q),
  .irq_set         (irq_set),
  .regs_mb_doorbell(regs_mb_doorbell),
  .mb_regs_busy    (mb_regs_busy),
  .cap_regs_ready  (cap_regs_ready),
  .regs_rdec_req   (regs_rdec_req),
  .regs_qos_req    (regs_qos_req),
  .regs_rras_req   (regs_rras_req),
  .regs_sf_req     (regs_sf_req)
);

bind lpc_regs_dec lpc_regs_dec_chk #(
  .NUM_HOSTS(NUM_HOSTS)
) u_lpc_regs_dec_chk (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .regs_dec_cfg_valid    (regs_dec_cfg_valid),
  .dec_regs_cfg_done     (dec_regs_cfg_done),
  .regs_cap_check_valid  (regs_cap_check_valid),
  .cap_regs_check_accept (cap_regs_check_accept),
  .cap_regs_check_done   (cap_regs_check_done),
  .cap_regs_check_busy   (cap_regs_check_busy),
  .regs_cap_check_release(regs_cap_check_release)
);

bind lpc_capacity lpc_capacity_chk #(
  .NUM_MEDIA(NUM_MEDIA)
) u_lpc_capacity_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .mb_cap_valid         (mb_cap_valid),
  .cap_mb_accept        (cap_mb_accept),
  .cap_mb_done          (cap_mb_done),
  .regs_cap_check_valid (regs_cap_check_valid),
  .cap_regs_check_accept(cap_regs_check_accept),
  .cap_home_cfg_valid   (cap_home_cfg_valid),
  .cap_home_cfg         (cap_home_cfg),
  .home_cap_cfg_ready   (home_cap_cfg_ready),
  .cap_san_push_valid   (cap_san_push_valid),
  .san_cap_req_valid    (san_cap_req_valid),
  .cap_san_req_ack      (cap_san_req_ack),
  .cap_port_init_done   (cap_port_init_done),
  .cap_regs_san_done    (cap_regs_san_done)
);

bind lpc_sanitize lpc_sanitize_chk #(
  .NUM_MEDIA    (NUM_MEDIA),
  .MEDIA_EXTENTS(MEDIA_EXTENTS)
) u_lpc_sanitize_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .cap_san_push_valid (cap_san_push_valid),
  .san_cap_req_valid  (san_cap_req_valid),
  .san_cap_req_done   (san_cap_req_done),
  .san_cap_req_extent (san_cap_req_extent),
  .cap_san_req_ack    (cap_san_req_ack),
  .san_home_bg_valid  (san_home_bg_valid),
  .san_home_bg        (san_home_bg),
  .home_san_bg_ready  (home_san_bg_ready),
  .home_san_done_valid(home_san_done_valid),
  .home_san_done      (home_san_done)
);

bind lpc_ras lpc_ras_chk #(
  .NUM_PRODUCERS(NUM_PRODUCERS),
  .NUM_MEDIA    (NUM_MEDIA),
  .FIFO_DEPTH   (FIFO_DEPTH)
) u_lpc_ras_chk (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .producer_ras_err_valid(producer_ras_err_valid),
  .home_ras_drop         (home_ras_drop),
  .slot_valid_q          (slot_valid_q),
  .slot_drop             (slot_drop),
  .drain_valid_q         (drain_valid_q),
  .drain_write           (drain_write),
  .drain_drop            (drain_drop),
  .rd_issue              (rd_issue),
  .regs_ras_pop          (regs_ras_pop),
  .ras_regs_head_valid   (ras_regs_head_valid),
  .ras_regs_level        (ras_regs_level),
  .ras_regs_drops        (ras_regs_drops)
);

bind lpc_regs_ras lpc_regs_ras_chk #(
  .NUM_MEDIA  (NUM_MEDIA),
  .CORRECTED_W(CorrectedW)
) u_lpc_regs_ras_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .home_regs_corrected(home_regs_corrected),
  .clear              (clear),
  .count_q            (count_q),
  .threshold_q        (threshold_q),
  .crossing           (crossing),
  .rras_ras_err_valid (rras_ras_err_valid),
  .rras_regs_ce_event (rras_regs_ce_event)
);

bind lpc_scrub lpc_scrub_chk #(
  .NUM_MEDIA (NUM_MEDIA),
  .LINES     (1 << LineW),
  .INTERVAL_W(IntervalW)
) u_lpc_scrub_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .tick                 (tick),
  .limit_q              (limit_q),
  .pending_q            (pending_q),
  .san_scrub_bg_valid   (san_scrub_bg_valid),
  .scrub_san_bg_ready   (scrub_san_bg_ready),
  .scrub_home_bg_valid  (scrub_home_bg_valid),
  .scrub_home_bg        (scrub_home_bg),
  .home_scrub_bg_ready  (home_scrub_bg_ready),
  .home_scrub_done_valid(home_scrub_done_valid),
  .home_scrub_done      (home_scrub_done)
);

bind lpc_mailbox lpc_mailbox_chk #(
  .NUM_HOSTS(NUM_HOSTS)
) u_lpc_mailbox_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .regs_mb_doorbell(regs_mb_doorbell),
  .regs_mb_command (regs_mb_command),
  .mb_regs_busy    (mb_regs_busy),
  .mb_regs_done    (mb_regs_done),
  .mb_regs_rc      (mb_regs_rc),
  .mb_cap_valid    (mb_cap_valid),
  .mb_cap_command  (mb_cap_command),
  .mb_cap_first    (mb_cap_first),
  .mb_cap_last     (mb_cap_last),
  .mb_cap_hosts    (mb_cap_hosts),
  .mb_cap_shared   (mb_cap_shared),
  .cap_mb_accept   (cap_mb_accept),
  .cap_mb_done     (cap_mb_done)
);
