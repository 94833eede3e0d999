// QoS checker bindings

bind lpc_qos_regulator lpc_qos_regulator_chk #(
  .REQ_CREDITS(REQ_CREDITS)
) u_lpc_qos_regulator_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .enable_q       (enable_q),
  .tokens_q       (tokens_q),
  .capacity_q     (capacity_q),
  .port_reg_owed  (port_reg_owed),
  .port_reg_credit(port_reg_credit),
  .reg_port_allow (reg_port_allow),
  .reg_port_load  (reg_port_load)
);

bind lpc_home_quota lpc_home_quota_chk #(
  .NUM_HOSTS   (NUM_HOSTS),
  .HOME_ENTRIES(HOME_ENTRIES)
) u_lpc_home_quota_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .arb_quota_take(arb_quota_take),
  .quota_arb_full(quota_arb_full),
  .use_q         (use_q)
);

bind lpc_data_buf lpc_rbuf_quota_chk #(
  .NUM_HOSTS     (NUM_HOSTS),
  .READ_BUF_SLOTS(READ_BUF_SLOTS)
) u_lpc_rbuf_quota_chk (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .disp_buf_slot_take      (disp_buf_slot_take),
  .disp_buf_slot_host      (disp_buf_slot_host),
  .disp_buf_slot_background(disp_buf_slot_background),
  .host_full_q             (host_full_q),
  .host_used_q             (host_used_q)
);

bind lpc_home_level lpc_home_level_chk #(
  .HOME_ENTRIES (HOME_ENTRIES),
  .QUEUE_ENTRIES(QUEUE_ENTRIES)
) u_lpc_home_level_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .trk_level_free_count(trk_level_free_count),
  .disp_level_queued   (disp_level_queued),
  .level_rsp_load      (level_rsp_load)
);
