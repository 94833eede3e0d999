// Media side checker bindings

bind lpc_media_dispatch lpc_media_dispatch_chk #(
  .HOME_ENTRIES  (HOME_ENTRIES),
  .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
  .READ_BUF_SLOTS(READ_BUF_SLOTS),
  .AXI_ADDR_W    (AXI_ADDR_W)
) u_lpc_media_dispatch_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .pipe_disp_valid     (pipe_disp_valid),
  .pipe_disp           (pipe_disp),
  .media_awvalid       (media_awvalid),
  .media_awready       (media_awready),
  .media_awid          (media_awid),
  .media_awaddr        (media_awaddr),
  .media_awlen         (media_awlen),
  .media_awsize        (media_awsize),
  .media_awburst       (media_awburst),
  .media_wvalid        (media_wvalid),
  .media_wready        (media_wready),
  .media_wdata         (media_wdata),
  .media_wstrb         (media_wstrb),
  .media_wlast         (media_wlast),
  .media_wuser         (media_wuser),
  .media_bready        (media_bready),
  .media_arvalid       (media_arvalid),
  .media_arready       (media_arready),
  .media_arid          (media_arid),
  .media_araddr        (media_araddr),
  .media_arlen         (media_arlen),
  .media_arsize        (media_arsize),
  .media_arburst       (media_arburst),
  .media_rready        (media_rready),
  .r_valid_q           (u_read.r_valid_q),
  .r_id_q              (u_read.r_id_q),
  .b_valid_q           (u_write.b_valid_q),
  .b_id_q              (u_write.b_id_q),
  .rd_id_busy          (u_read.rd_id_busy),
  .wr_id_busy          (u_write.wr_id_busy),
  .buf_disp_slot_valid (buf_disp_slot_valid),
  .disp_buf_slot_take  (disp_buf_slot_take),
  .ar_load             (ar_load),
  .ar_background       (ar_background),
  .side_ar_background  (u_side.ar_side.background),
  .r_background        (u_read.r_background),
  .disp_buf_rdata_valid(disp_buf_rdata_valid),
  .ar_entry            (ar_entry),
  .buf_disp_slot       (buf_disp_slot),
  .disp_buf_rdata_slot (disp_buf_rdata_slot),
  .read_disp_done_valid(read_disp_done_valid),
  .read_disp_done_entry(read_disp_done_entry),
  .record_level_q      (u_records.record_level_q)
);

bind lpc_data_buf lpc_data_buf_chk #(
  .NUM_HOSTS     (NUM_HOSTS),
  .READ_BUF_SLOTS(READ_BUF_SLOTS)
) u_lpc_data_buf_chk (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .pipe_wbuf_valid       (pipe_wbuf_valid),
  .wbuf_wr_entry         (TrackerIndexW'(pipe_wbuf_entry[EntryW-1:0])),
  .wbuf_rd_en            (wbuf_rd_en),
  .wbuf_rd_entry         (TrackerIndexW'(wbuf_rd_addr)),
  .disp_buf_wread_valid  (disp_buf_wread_valid),
  .trk_fwd_valid         (trk_fwd_valid),
  .trk_fwd               (trk_fwd),
  .fwd_read              (fwd_read),
  .fwd_head_source       (fwd_head_source),
  .buf_trk_fwd_room      (buf_trk_fwd_room),
  .buf_trk_fwd_done_valid(buf_trk_fwd_done_valid),
  .buf_trk_fwd_done_entry(buf_trk_fwd_done_entry),
  .buf_disp_slot_valid   (buf_disp_slot_valid),
  .buf_disp_slot         (buf_disp_slot),
  .disp_buf_slot_take    (disp_buf_slot_take),
  .disp_buf_rdata_valid  (disp_buf_rdata_valid),
  .disp_buf_rdata_slot   (disp_buf_rdata_slot),
  .copy_write            (copy_write),
  .copy_slot_q           (copy_slot_q),
  .buf_rsp_fill_valid    (buf_rsp_fill_valid),
  .rsp_buf_fill_bypass   (rsp_buf_fill_bypass),
  .rsp_buf_rread_valid   (rsp_buf_rread_valid),
  .rsp_buf_rread_slot    (rsp_buf_rread_slot),
  .slot_free_q           (slot_free_q),
  .used_q                (used_q)
);

bind lpc_home_rsp lpc_home_rsp_chk #(
  .NUM_HOSTS(NUM_HOSTS)
) u_lpc_home_rsp_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .pipe_rsp_ndr_valid (pipe_rsp_ndr_valid),
  .pipe_rsp_ndr       (pipe_rsp_ndr),
  .rsp_pipe_ndr_ready (rsp_pipe_ndr_ready),
  .pipe_rsp_drs_valid (pipe_rsp_drs_valid),
  .pipe_rsp_drs       (pipe_rsp_drs),
  .rsp_pipe_drs_ready (rsp_pipe_drs_ready),
  .level_rsp_load     (level_rsp_load),
  .home_xbar_ndr_valid(home_xbar_ndr_valid),
  .home_xbar_ndr      (home_xbar_ndr),
  .xbar_home_ndr_ready(xbar_home_ndr_ready),
  .home_xbar_drs_valid(home_xbar_drs_valid),
  .home_xbar_drs      (home_xbar_drs),
  .xbar_home_drs_ready(xbar_home_drs_ready),
  .rsp_buf_rread_valid(rsp_buf_rread_valid),
  .bypass_load        (bypass_load),
  .read_load          (read_load),
  .pipe_load          (pipe_load),
  .stage_busy         (stage_busy),
  .drs_pop            (drs_pop)
);

bind lpc_media_records lpc_media_record_chk #(
  .DEPTH(RecordDepth)
) u_lpc_media_record_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .record_push       (record_push),
  .record_level_q    (record_level_q),
  .disp_ras_err_valid(disp_ras_err_valid),
  .disp_ras_drop     (disp_ras_drop)
);

bind lpc_media_queues lpc_media_queues_chk #(
  .NUM_HOSTS(NUM_HOSTS)
) u_lpc_media_queues_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .host_req      (host_req),
  .background_req(background_req),
  .pick_take     (pick_take),
  .pick_class    (pick_class),
  .bypass_take   (bypass_take),
  .empty         (empty)
);

bind lpc_linked_fifos lpc_linked_fifos_chk #(
  .KEYS (KEYS),
  .NODES(NODES)
) u_lpc_linked_fifos_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .push_valid(push_valid),
  .push_key  (push_key),
  .push_node (push_node),
  .pop_valid (pop_valid),
  .pop_key   (pop_key),
  .pop_node  (pop_node),
  .nonempty  (nonempty),
  .head_q    (head_q),
  .tail_q    (tail_q),
  .next_q    (next_q)
);

// The side table has no reset, so its checker is bound from the dispatch
bind lpc_media_dispatch lpc_media_side_chk #(
  .HOME_ENTRIES (HOME_ENTRIES),
  .EXTENT_SHIFT (EXTENT_SHIFT),
  .MEDIA_EXTENTS(MEDIA_EXTENTS)
) u_lpc_media_side_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .pipe_disp_valid      (u_side.pipe_disp_valid),
  .pipe_disp            (u_side.pipe_disp),
  .rd_bypass            (u_side.rd_bypass),
  .ar_load              (ar_load),
  .rq_pick_entry        (u_side.rq_pick_entry),
  .side_ar_line         (u_side.side_ar_line),
  .disp_buf_slot_host   (u_side.disp_buf_slot_host),
  .disp_buf_slot_tag    (u_side.disp_buf_slot_tag),
  .aw_load              (aw_load),
  .wq_pick_entry        (u_side.wq_pick_entry),
  .side_aw_line         (u_side.side_aw_line),
  .side_aw_poison       (u_side.side_aw_poison),
  .read_disp_done_valid (read_disp_done_valid),
  .read_disp_done_entry (u_side.read_disp_done_entry),
  .side_rd_host         (u_side.side_rd_host),
  .side_rd_tag          (u_side.side_rd_tag),
  .side_rd_line         (u_side.side_rd_line),
  .side_rd_background   (u_side.side_rd_background),
  .write_disp_done_valid(write_disp_done_valid),
  .write_disp_done_entry(u_side.write_disp_done_entry),
  .side_wr_host         (u_side.side_wr_host),
  .side_wr_tag          (u_side.side_wr_tag),
  .side_wr_line         (u_side.side_wr_line),
  .side_wr_background   (u_side.side_wr_background)
);
