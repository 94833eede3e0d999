// Home slice checker bindings

bind lpc_tracker lpc_tracker_chk #(
  .HOME_ENTRIES(HomeEntries),
  .REQ_ENTRIES (ReqEntries),
  .LINE_W      (LINE_W)
) u_lpc_tracker_chk (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .state_q                 (state_q),
  .tail_q                  (tail_q),
  .has_next_q              (has_next_q),
  .next_q                  (next_q),
  .line_q                  (line_q),
  .background_q            (background_q),
  .fwd_pending_q           (fwd_pending_q),
  .free_vec                (free_vec),
  .trk_fw_freed            (trk_fw_freed),
  .trk_arb_free_count      (trk_arb_free_count),
  .pipe_trk_alloc_valid_p2 (pipe_trk_alloc_valid_p2),
  .pipe_trk_alloc_entry_p2 (pipe_trk_alloc_entry_p2),
  .pipe_trk_denied_p2      (pipe_trk_denied_p2),
  .trk_pipe_start_p2       (trk_pipe_start_p2),
  .pipe_trk_replay_valid_p2(pipe_trk_replay_valid_p2),
  .pipe_trk_replay_entry_p2(pipe_trk_replay_entry_p2),
  .disp_trk_rd_done_valid  (disp_trk_rd_done_valid),
  .disp_trk_rd_done_entry  (disp_trk_rd_done_entry),
  .disp_trk_wr_done_valid  (disp_trk_wr_done_valid),
  .disp_trk_wr_done_entry  (disp_trk_wr_done_entry),
  .buf_trk_fwd_done_valid  (buf_trk_fwd_done_valid),
  .buf_trk_fwd_done_entry  (buf_trk_fwd_done_entry),
  .fwd_go_q                (fwd_go_q),
  .fwd_dst_q               (fwd_dst_q),
  .ndr_grant               (ndr_grant),
  .drs_grant               (drs_grant),
  .san_grant               (san_grant),
  .shared_q                (shared_q),
  .evict_q                 (evict_q),
  .sf_done_q               (sf_done_q),
  .dirty_wr_q              (dirty_wr_q),
  .pipe_trk_evict_p2       (pipe_trk_evict_p2),
  .pipe_trk_shared_p2      (pipe_trk_shared_p2),
  .pipe_trk_sf_valid_p4    (pipe_trk_sf_valid_p4),
  .pipe_trk_sf_entry_p4    (pipe_trk_sf_entry_p4),
  .pipe_trk_sf_go_p4       (pipe_trk_sf_go_p4),
  .pipe_trk_evict_alloc_p4 (pipe_trk_evict_alloc_p4),
  .pipe_trk_evict_entry_p4 (pipe_trk_evict_entry_p4)
);

bind lpc_firewall lpc_firewall_chk #(
  .NUM_HOSTS   (NUM_HOSTS),
  .HOME_ENTRIES(HomeEntries),
  .FEATURE_DC  (FEATURE_DC)
) u_lpc_firewall_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .arb_fw_cfg_valid    (arb_fw_cfg_valid),
  .arb_fw_cfg          (arb_fw_cfg),
  .fw_arb_cfg_ready    (fw_arb_cfg_ready),
  .fw_pipe_mask_p1     (fw_pipe_mask_p1),
  .trk_fw_busy         (trk_fw_busy),
  .trk_fw_freed        (trk_fw_freed),
  .home_cap_drain_valid(home_cap_drain_valid)
);

bind lpc_home lpc_home_chk #(
  .NUM_HOSTS     (NUM_HOSTS),
  .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
  .AXI_ADDR_W    (AXI_ADDR_W),
  .MEDIA_EXTENTS (MEDIA_EXTENTS),
  .EXTENT_SHIFT  (EXTENT_SHIFT),
  .FEATURE_DC    (FEATURE_DC),
  .FEATURE_SF    (FEATURE_SF)
) u_lpc_home_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .xbar_home_req_valid  (xbar_home_req_valid),
  .home_xbar_req_pop    (home_xbar_req_pop),
  .xbar_home_req        (xbar_home_req),
  .cap_home_cfg         (cap_home_cfg),
  .san_home_bg          (san_home_bg),
  .home_san_done_valid  (home_san_done_valid),
  .home_san_done        (home_san_done),
  .home_ras_err_valid   (home_ras_err_valid),
  .home_ras_err         (home_ras_err),
  .xbar_home_birsp_valid(xbar_home_birsp_valid),
  .home_xbar_birsp_pop  (home_xbar_birsp_pop),
  .home_xbar_ndr_valid  (home_xbar_ndr_valid),
  .home_xbar_ndr        (home_xbar_ndr),
  .xbar_home_ndr_ready  (xbar_home_ndr_ready),
  .home_xbar_drs_valid  (home_xbar_drs_valid),
  .home_xbar_drs        (home_xbar_drs),
  .xbar_home_drs_ready  (xbar_home_drs_ready),
  .home_xbar_bireq_valid(home_xbar_bireq_valid),
  .cap_home_cfg_valid   (cap_home_cfg_valid),
  .home_cap_cfg_ready   (home_cap_cfg_ready),
  .san_home_bg_valid    (san_home_bg_valid),
  .home_san_bg_ready    (home_san_bg_ready),
  .pipe_arb_busy        (pipe_arb_busy),
  .media_awvalid        (media_awvalid),
  .media_awready        (media_awready),
  .media_awid           (media_awid),
  .media_awaddr         (media_awaddr),
  .media_wvalid         (media_wvalid),
  .media_wready         (media_wready),
  .media_wdata          (media_wdata),
  .media_wstrb          (media_wstrb),
  .media_wuser          (media_wuser),
  .media_bvalid         (media_bvalid),
  .media_bready         (media_bready),
  .media_bid            (media_bid),
  .media_arvalid        (media_arvalid),
  .media_arready        (media_arready),
  .media_arid           (media_arid),
  .media_araddr         (media_araddr),
  .media_rvalid         (media_rvalid),
  .media_rready         (media_rready),
  .media_rid            (media_rid)
);

bind lpc_home_arb lpc_home_arb_chk #(
  .NUM_HOSTS(NUM_HOSTS),
  .COUNT_W  (CountW)
) u_lpc_home_arb_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .xbar_home_req_valid(xbar_home_req_valid),
  .quota_arb_full     (quota_arb_full),
  .rquota_arb_full    (rquota_arb_full),
  .quota_arb_bg_full  (quota_arb_bg_full),
  .host_read          (host_read),
  .home_xbar_req_pop  (home_xbar_req_pop),
  .cap_home_cfg_valid (cap_home_cfg_valid),
  .fw_arb_cfg_ready   (fw_arb_cfg_ready),
  .san_home_bg_valid  (san_home_bg_valid),
  .home_san_bg_ready  (home_san_bg_ready),
  .pipe_arb_hold      (pipe_arb_hold),
  .pipe_arb_claims    (pipe_arb_claims),
  .trk_arb_free_count (trk_arb_free_count)
);

bind lpc_home lpc_rbuf_reserve_chk #(
  .NUM_HOSTS     (NUM_HOSTS),
  .HOME_ENTRIES  (HomeEntries),
  .READ_BUF_SLOTS(READ_BUF_SLOTS),
  .TRACKER_USE_W (((QuotaW > $clog2(ReqEntries + 1)) ? QuotaW : $clog2(ReqEntries + 1)) + 1),
  .RBUF_USE_W    (((RbufQuotaW > $clog2(READ_BUF_SLOTS + 1)) ? RbufQuotaW :
                   $clog2(READ_BUF_SLOTS + 1)) + 1)
) u_lpc_rbuf_reserve_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .tracker_use_q    (u_quota.u_reserve.use_q),
  .rbuf_use_q       (u_rbuf_quota.u_reserve.use_q),
  .tracker_bg_use_q (u_quota.u_reserve.background_use_q),
  .rbuf_bg_use_q    (u_rbuf_quota.u_reserve.background_use_q),
  .owned_q          (u_quota.owned_q),
  .slot_free_q      (u_data_buf.slot_free_q),
  .rd_push          (u_dispatch.rd_push),
  .ar_from_queue    (u_dispatch.ar_from_queue),
  .pipe_arb_busy    (pipe_arb_busy),
  .tracker_busy     (trk_fw_busy != '0),
  .home_xbar_req_pop(home_xbar_req_pop),
  .home_san_bg_ready(home_san_bg_ready)
);
