// Cover module bindings

bind lpc_snoop_filter lpc_snoop_filter_cov u_lpc_snoop_filter_cov (
  .clk             (clk),
  .rst_n           (rst_n),
  .init_q          (init_q),
  .sf_pipe_stall_p1(sf_pipe_stall_p1),
  .decide          (pipe_sf_turn_p3 && valid_p3_q),
  .kind            (pipe_sf_op_p3.kind),
  .hit_any         (hit_any),
  .free_any        (free_any),
  .slots_in_set    ($countones(open_p3_q & ~idle_p3_q) >= lpc_pkg::BiReqSlots),
  .evict           (result.evict),
  .park            (result.park),
  .handover        (result.handover),
  .bi              (result.bi),
  .slot_wait       (result.slot_wait),
  .owner           (result.owner)
);

bind lpc_bi_engine lpc_bi_engine_cov u_lpc_bi_engine_cov (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .valid_q                (valid_q),
  .pipe_bi_launch_valid_p3(pipe_bi_launch_valid_p3),
  .pipe_bi_evict_valid_p3 (pipe_bi_evict_valid_p3),
  .queue_push             (queue_push),
  .pipe_bi_rsp_valid_p3   (pipe_bi_rsp_valid_p3),
  .bi_pipe_rsp_expected_p3(bi_pipe_rsp_expected_p3),
  .pipe_bi_rsp_dirty_p3   (pipe_bi_rsp_dirty_p3),
  .pipe_bi_rsp_poison_p3  (pipe_bi_rsp_poison_p3)
);

bind lpc_home lpc_home_cov #(
  .NUM_HOSTS     (NUM_HOSTS),
  .READ_BUF_SLOTS(READ_BUF_SLOTS),
  .MEDIA_EXTENTS (MEDIA_EXTENTS)
) u_lpc_home_cov (
  .clk             (clk),
  .rst_n           (rst_n),
  .config_op_valid (arb_fw_cfg_valid),
  .config_op       (arb_fw_cfg),
  .slot_take       (u_media.disp_buf_slot_take),
  .slot_take_index (u_media.buf_disp_slot),
  .slot_take_host  (u_media.disp_buf_slot_host),
  .ar_node         (16'(u_media.u_dispatch.u_read.ar_node_q)),
  .ar_extent       (media_araddr[EXTENT_SHIFT+:$clog2(MEDIA_EXTENTS)]),
  .slot_fill_valid (u_media.disp_buf_rdata_valid),
  .slot_fill_index (u_media.disp_buf_rdata_slot),
  .quota_full      (quota_arb_full != '0),
  .read_quota_full (rquota_arb_full != '0),
  .read_slot_valid (u_media.buf_disp_slot_valid),
  .release_refused (cap_home_cfg_valid && (cap_home_cfg.kind == lpc_pkg::CFG_RELEASE) &&
                    !fw_arb_cfg_ready),
  .request_valid   (xbar_home_req_valid != '0),
  .birsp_valid     (xbar_home_birsp_valid != '0),
  .response_valid  (home_xbar_ndr_valid || home_xbar_drs_valid || home_xbar_bireq_valid),
  .config_valid    (cap_home_cfg_valid),
  .background_valid(san_home_bg_valid),
  .media_arvalid   (media_arvalid),
  .media_arready   (media_arready),
  .media_awvalid   (media_awvalid),
  .media_awready   (media_awready),
  .media_wvalid    (media_wvalid),
  .media_wready    (media_wready),
  .media_rvalid    (media_rvalid),
  .media_rready    (media_rready)
);

bind lpc_media_dispatch lpc_media_dispatch_cov u_lpc_media_dispatch_cov (
  .clk         (clk),
  .rst_n       (rst_n),
  .record_valid(disp_ras_err_valid),
  .kind        (disp_ras_err.kind),
  .record_drop (disp_ras_drop),
  .rvalid      (media_rvalid),
  .rready      (media_rready),
  .rresp       (media_rresp),
  .ruser       (media_ruser),
  .bvalid      (media_bvalid),
  .bready      (media_bready),
  .write_error (media_bresp[1])
);

bind lpc_home_arb lpc_home_arb_cov u_lpc_home_arb_cov (
  .clk         (clk),
  .rst_n       (rst_n),
  .take_aged   (take_aged_bg),
  .host_waiting(host_eligible != '0),
  .host_held   ((xbar_home_req_valid & quota_arb_full) != '0)
);

bind lpc_tracker lpc_tracker_cov u_lpc_tracker_cov (
  .clk             (clk),
  .rst_n           (rst_n),
  .forward         (trk_fwd_valid),
  .chain           (pipe_trk_alloc_valid_p2 && pred_live),
  .chain_other_host(pipe_trk_alloc_valid_p2 && pred_live &&
                    (bank_trk_host[pipe_trk_pred_entry_p2] != pipe_trk_op_p2.host))
);

bind lpc_firewall lpc_firewall_cov #(
  .FEATURE_DC(FEATURE_DC)
) u_lpc_firewall_cov (
  .clk         (clk),
  .rst_n       (rst_n),
  .release_op  (arb_fw_cfg_valid && (arb_fw_cfg.kind == lpc_pkg::CFG_RELEASE)),
  .entries_busy(trk_fw_busy != '0)
);

bind lpc_host_port lpc_host_port_cov u_lpc_host_port_cov (
  .clk              (clk),
  .rst_n            (rst_n),
  .req_fifo_full    (req_fifo_full),
  .local_ndr_full   (local_ndr_full),
  .local_drs_full   (local_drs_full),
  .birsp_fifo_full  (birsp_fifo_full),
  .ndr_credit_wait  (ndr_grant_valid && !ndr_credit_available),
  .drs_credit_wait  (drs_grant_valid && !drs_credit_available),
  .bireq_credit_wait(dec_port_bireq_valid && !bireq_credit_available),
  .duplicate_drop   (in_drop),
  .request_valid    (host_req_valid || !req_fifo_empty),
  .response_valid   (ndr_grant_valid || drs_grant_valid),
  .bi_valid         (dec_port_bireq_valid || !birsp_fifo_empty)
);

bind lpc_addr_decode lpc_addr_decode_cov u_lpc_addr_decode_cov (
  .clk        (clk),
  .rst_n      (rst_n),
  .take       (ready_d1 && port_dec_req_valid),
  .hit        ((hit_d1 != '0) && (port_dec_req.opcode != lpc_pkg::OP_RSV)),
  .way_shift  (entry_d1.way_shift),
  .mod3       (entry_d1.mod3),
  .gran       (entry_d1.gran),
  .window_top (({1'b0, port_dec_req.addr} + 1'b1) == entry_d1.hpa_limit),
  .miss       (hit_d1 == '0),
  .stage_valid(valid_d1_q || valid_d2_q),
  .commit_done(dec_regs_cfg_done),
  .status     (dec_regs_cfg_status)
);

bind lpc_req_xbar_row lpc_xbar_cov u_lpc_xbar_cov (
  .clk           (clk),
  .rst_n         (rst_n),
  .request_full  (xbar_dec_req_full != '0),
  .birsp_full    (xbar_port_birsp_full != '0),
  .ndr_full      (1'b0),
  .drs_full      (1'b0),
  .bireq_full    (1'b0),
  .request_valid (xbar_home_req_valid != '0),
  .response_valid(1'b0)
);

bind lpc_rsp_xbar_column lpc_xbar_cov u_lpc_xbar_cov (
  .clk           (clk),
  .rst_n         (rst_n),
  .request_full  (1'b0),
  .birsp_full    (1'b0),
  .ndr_full      (xbar_home_ndr_ready != '1),
  .drs_full      (xbar_home_drs_ready != '1),
  .bireq_full    (xbar_home_bireq_ready != '1),
  .request_valid (1'b0),
  .response_valid((xbar_port_ndr_valid != '0) || (xbar_port_drs_valid != '0) ||
                  (xbar_port_bireq_valid != '0))
);

bind lpc_mailbox lpc_mailbox_cov u_lpc_mailbox_cov (
  .clk    (clk),
  .rst_n  (rst_n),
  .done   (mb_regs_done),
  .busy   (mb_regs_busy),
  .command(command_q),
  .rc     (rc_q),
  .state  (result_state_q)
);

bind lpc_ras lpc_ras_cov u_lpc_ras_cov (
  .clk        (clk),
  .rst_n      (rst_n),
  .write      (drain_write),
  .kind       (drain_rec_q.kind),
  .fifo_full  (ras_regs_level == LevelW'(FIFO_DEPTH)),
  .slot_drop  (slot_drop != '0),
  .fifo_drop  (drain_drop),
  .media_drop (home_ras_drop != '0),
  .two_records($countones(producer_ras_err_valid) > 1)
);

bind lpc_regs lpc_regs_cov u_lpc_regs_cov (
  .clk         (clk),
  .rst_n       (rst_n),
  .irq_status_q(irq_status_q),
  .irq_enable_q(irq_enable_q),
  .irq         (irq),
  .apb_psel    (apb_psel)
);

bind lpc_qos_regulator lpc_qos_regulator_cov u_lpc_qos_regulator_cov (
  .clk     (clk),
  .rst_n   (rst_n),
  .withheld(enable_q && owed && !have_line)
);

bind lpc_capacity lpc_capacity_cov #(
  .TABLE_DEPTH(TableDepth)
) u_lpc_capacity_cov (
  .clk    (clk),
  .rst_n  (rst_n),
  .write  (ram_en && ram_wr),
  .address(ram_addr),
  .state  (ram_wdata.state)
);
