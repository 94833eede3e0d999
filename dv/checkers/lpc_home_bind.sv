// Home slice checker bindings

bind lpc_tracker lpc_tracker_chk #(
  .HOME_ENTRIES(HomeEntries),
  .REQ_ENTRIES (ReqEntries),
  .LINE_W      (LINE_W),
  .NUM_HOSTS   (NUM_HOSTS)
) u_lpc_tracker_chk (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .state_q                 (bank_trk_state),
  .tail_q                  (bank_trk_tail),
  .has_next_q              (bank_trk_has_next),
  .next_q                  (bank_trk_next),
  .line_q                  (bank_trk_line),
  .background_q            (bank_trk_background),
  .fwd_pending_q           (bank_trk_fwd_pending),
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
  .evict_q                 (bank_trk_evict),
  .sf_done_q               (bank_trk_sf_done),
  .dirty_wr_q              (bank_trk_dirty_wr),
  .pipe_trk_evict_p2       (pipe_trk_evict_p2),
  .pipe_trk_shared_p2      (pipe_trk_shared_p2),
  .pipe_trk_sf_valid_p4    (pipe_trk_sf_valid_p4),
  .pipe_trk_sf_entry_p4    (pipe_trk_sf_entry_p4),
  .pipe_trk_sf_go_p4       (pipe_trk_sf_go_p4),
  .pipe_trk_evict_alloc_p4 (pipe_trk_evict_alloc_p4),
  .pipe_trk_evict_entry_p4 (pipe_trk_evict_entry_p4),
  .ndr_pending_q           (bank_trk_ndr_pending),
  .drs_pending_q           (bank_trk_drs_pending),
  .san_pending_q           (bank_trk_san_pending),
  .ndr_pending_next        (ndr_pending_next),
  .drs_pending_next        (drs_pending_next),
  .host_q                  (bank_trk_host),
  .tag_q                   (bank_trk_tag),
  .opcode_q                (bank_trk_opcode),
  .poison_q                (bank_trk_poison),
  .fresh_q                 (bank_trk_fresh),
  .data_slot_next          (data_slot_next),
  .pipe_rsp_ndr_valid      (pipe_rsp_ndr_valid),
  .pipe_rsp_ndr            (pipe_rsp_ndr),
  .rsp_pipe_ndr_ready      (rsp_pipe_ndr_ready),
  .pipe_rsp_drs_valid      (pipe_rsp_drs_valid),
  .pipe_rsp_drs            (pipe_rsp_drs),
  .rsp_pipe_drs_ready      (rsp_pipe_drs_ready),
  .trk_pipe_replay_sf_done_p2(trk_pipe_replay_sf_done_p2),
  .trk_pipe_replay_write_p2(trk_pipe_replay_write_p2),
  .trk_pipe_replay_poison_p2(trk_pipe_replay_poison_p2),
  .trk_pipe_replay_evict_p2(trk_pipe_replay_evict_p2),
  .trk_pipe_replay_fresh_p2(trk_pipe_replay_fresh_p2),
  .trk_pipe_replay_wbuf_p2 (trk_pipe_replay_wbuf_p2)
);

bind lpc_firewall lpc_firewall_chk #(
  .NUM_HOSTS    (NUM_HOSTS),
  .HOME_ENTRIES (HomeEntries),
  .MEDIA_EXTENTS(MEDIA_EXTENTS),
  .EXTENT_SHIFT (EXTENT_SHIFT),
  .LINE_W       (LINE_W),
  .FEATURE_DC   (FEATURE_DC)
) u_lpc_firewall_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .arb_fw_cfg_valid     (arb_fw_cfg_valid),
  .arb_fw_cfg           (arb_fw_cfg),
  .fw_arb_cfg_ready     (fw_arb_cfg_ready),
  .fw_pipe_mask_p1      (fw_pipe_mask_p1),
  .trk_fw_busy          (trk_fw_busy),
  .trk_fw_freed         (trk_fw_freed),
  .trk_fw_line          (trk_fw_line),
  .home_cap_drain_valid (home_cap_drain_valid),
  .home_cap_drain_extent(home_cap_drain_extent)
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
  .take_fewer_q       (take_fewer_q),
  .rquota_arb_full    (rquota_arb_full),
  .quota_arb_bg_full  (quota_arb_bg_full),
  .host_read          (host_read),
  .home_xbar_req_pop  (home_xbar_req_pop),
  .cap_home_cfg_valid (cap_home_cfg_valid),
  .fw_arb_cfg_ready   (fw_arb_cfg_ready),
  .san_home_bg_valid  (san_home_bg_valid),
  .home_san_bg_ready  (home_san_bg_ready),
  .arb_pipe_valid_p0  (arb_pipe_valid_p0),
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
  .clk               (clk),
  .rst_n             (rst_n),
  .tracker_use_q     (u_quota.u_reserve.use_q),
  .rbuf_use_q        (u_rbuf_quota.u_reserve.use_q),
  .tracker_bg_use_q  (u_quota.u_reserve.background_use_q),
  .owned_q           (u_quota.owned_q),
  .slot_free_q       (u_media.u_data_buf.slot_free_q),
  .host_rd_push      (u_media.u_dispatch.rd_push && !u_media.u_dispatch.pipe_disp.background),
  .host_ar_from_queue(u_media.u_dispatch.ar_from_queue && !u_media.u_dispatch.rq_pick_background),
  .pipe_arb_busy     (pipe_arb_busy),
  .tracker_busy      (trk_fw_busy != '0),
  .home_xbar_req_pop (home_xbar_req_pop),
  .home_san_bg_ready (home_san_bg_ready)
);

bind lpc_tracker_cam lpc_tracker_cam_chk #(
  .HOME_ENTRIES(HOME_ENTRIES),
  .LINE_W      (LINE_W)
) u_lpc_tracker_cam_chk (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .bank_trk_tail          (bank_trk_tail),
  .bank_trk_line          (bank_trk_line),
  .free_req_vec           (free_req_vec),
  .pipe_trk_line_p0       (pipe_trk_line_p0),
  .trk_pipe_hit_p1        (trk_pipe_hit_p1),
  .trk_pipe_hit_entry_p1  (trk_pipe_hit_entry_p1),
  .pipe_trk_alloc_valid_p2(pipe_trk_alloc_valid_p2),
  .pipe_trk_alloc_entry_p2(pipe_trk_alloc_entry_p2),
  .trk_pipe_free_entry_p1 (trk_pipe_free_entry_p1)
);

bind lpc_tracker_count lpc_tracker_count_chk #(
  .HOME_ENTRIES(HOME_ENTRIES),
  .REQ_ENTRIES (REQ_ENTRIES)
) u_lpc_tracker_count_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .free_req_vec      (free_req_vec),
  .trk_arb_free_count(trk_arb_free_count)
);
