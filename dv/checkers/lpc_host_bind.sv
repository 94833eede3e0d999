// Host-side checker bindings

bind lpc_host_port lpc_host_port_chk #(
  .NUM_MEDIA  (NUM_MEDIA),
  .REQ_CREDITS(REQ_CREDITS)
) u_lpc_host_port_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .host_id              (host_id),
  .cap_port_init_done   (cap_port_init_done),
  .host_req_valid       (host_req_valid),
  .host_req             (host_req),
  .host_ndr_valid       (host_ndr_valid),
  .host_ndr             (host_ndr),
  .host_drs_valid       (host_drs_valid),
  .host_drs             (host_drs),
  .port_ras_err_valid   (port_ras_err_valid),
  .port_ras_err         (port_ras_err),
  .host_req_credit      (host_req_credit),
  .host_birsp_valid     (host_birsp_valid),
  .host_birsp_credit    (host_birsp_credit),
  .in_valid_q           (in_valid_q),
  .req_fifo_level       (req_fifo_level),
  .req_owed_q           (req_owed_q),
  .birsp_fifo_level     (birsp_fifo_level),
  .birsp_owed           (birsp_owed),
  .port_dec_req_valid   (port_dec_req_valid),
  .dec_port_req_ready   (dec_port_req_ready),
  .dec_port_ndr_valid   (dec_port_ndr_valid),
  .dec_port_drs_valid   (dec_port_drs_valid),
  .ndr_send             (ndr_send),
  .drs_send             (drs_send),
  .ndr_pick             (ndr_pick),
  .drs_pick             (drs_pick),
  .port_xbar_ndr_pop    (port_xbar_ndr_pop),
  .port_xbar_drs_pop    (port_xbar_drs_pop),
  .xbar_port_ndr_valid  (xbar_port_ndr_valid),
  .xbar_port_drs_valid  (xbar_port_drs_valid),
  .port_xbar_birsp_valid(port_xbar_birsp_valid),
  .port_xbar_birsp      (port_xbar_birsp),
  .xbar_port_birsp_full (xbar_port_birsp_full),
  .host_bireq_valid     (host_bireq_valid),
  .host_bireq           (host_bireq),
  .dec_port_birsp_valid (dec_port_birsp_valid),
  .birsp_drop_stray     (birsp_drop_stray)
);

bind lpc_tag_table lpc_tag_table_chk #(
  .NUM_TAGS(NUM_TAGS)
) u_lpc_tag_table_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .outstanding_q  (outstanding_q),
  .set_valid      (set_valid),
  .set_tag        (set_tag),
  .clear_ndr_valid(clear_ndr_valid),
  .clear_ndr_tag  (clear_ndr_tag),
  .clear_drs_valid(clear_drs_valid),
  .clear_drs_tag  (clear_drs_tag)
);

bind lpc_addr_decode lpc_addr_decode_chk #(
  .NUM_MEDIA    (NUM_MEDIA),
  .NUM_DECODERS (NUM_DECODERS),
  .MEDIA_EXTENTS(MEDIA_EXTENTS),
  .EXTENT_SHIFT (EXTENT_SHIFT)
) u_lpc_addr_decode_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .regs_dec_cfg_valid  (regs_dec_cfg_valid),
  .dec_regs_cfg_done   (dec_regs_cfg_done),
  .committed_q         (committed_q),
  .entry_q             (entry_q),
  .port_dec_req_valid  (port_dec_req_valid),
  .d1_hit              (hit_d1),
  .d1_valid_q          (valid_d1_q),
  .d1_ready            (ready_d1),
  .d2_valid_q          (valid_d2_q),
  .d2_ready            (ready_d2),
  .d2_miss_q           (miss_d2_q),
  .d2_req_q            (req_d2_q),
  .dec_xbar_req_valid  (dec_xbar_req_valid),
  .xbar_dec_req_full   (xbar_dec_req_full),
  .dec_port_ndr_valid  (dec_port_ndr_valid),
  .dec_port_drs_valid  (dec_port_drs_valid),
  .port_dec_bireq_valid(port_dec_bireq_valid),
  .dec_port_bireq_ready(dec_port_bireq_ready)
);

bind lpc_req_xbar lpc_req_xbar_chk #(
  .NUM_HOSTS(NUM_HOSTS),
  .NUM_MEDIA(NUM_MEDIA)
) u_lpc_req_xbar_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .dec_xbar_req_valid   (dec_xbar_req_valid),
  .dec_xbar_req         (dec_xbar_req),
  .xbar_home_req_valid  (xbar_home_req_valid),
  .xbar_home_req        (xbar_home_req),
  .home_xbar_req_pop    (home_xbar_req_pop),
  .xbar_home_birsp_valid(xbar_home_birsp_valid),
  .home_xbar_birsp_pop  (home_xbar_birsp_pop)
);

bind lpc_rsp_xbar lpc_rsp_xbar_chk #(
  .NUM_HOSTS(NUM_HOSTS),
  .NUM_MEDIA(NUM_MEDIA)
) u_lpc_rsp_xbar_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .home_xbar_ndr_valid  (home_xbar_ndr_valid),
  .home_xbar_ndr        (home_xbar_ndr),
  .xbar_home_ndr_ready  (xbar_home_ndr_ready),
  .home_xbar_drs_valid  (home_xbar_drs_valid),
  .home_xbar_drs        (home_xbar_drs),
  .xbar_home_drs_ready  (xbar_home_drs_ready),
  .home_xbar_bireq_valid(home_xbar_bireq_valid),
  .home_xbar_bireq      (home_xbar_bireq),
  .xbar_home_bireq_ready(xbar_home_bireq_ready)
);
