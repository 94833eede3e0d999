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

bind lpc_home_reserve lpc_home_reserve_chk #(
  .NUM_HOSTS(NUM_HOSTS),
  .CAPACITY (CAPACITY),
  .FREE_W   (FREE_W),
  .COUNT_W  (CountW),
  .BACKGROUND_RESERVE(BACKGROUND_RESERVE)
) u_lpc_home_reserve_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .unit_take      (unit_take),
  .unit_free      (unit_free),
  .background_take(background_take),
  .background_free(background_free),
  .reserve_full   (reserve_full),
  .background_full(background_full),
  .background_use_q(background_use_q),
  .use_q          (use_q),
  .applied_q      (applied_q),
  .reserve_q      (reserve_q),
  .below_reserve_q(below_reserve_q),
  .pool_take      (pool_take),
  .raise_step     (raise_step),
  .pool_open      (pool_open)
);

bind lpc_home_level lpc_home_level_chk #(
  .HOME_ENTRIES (HOME_ENTRIES),
  .QUEUE_ENTRIES(QUEUE_ENTRIES),
  .SPARE_ENTRIES(SPARE_ENTRIES)
) u_lpc_home_level_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .trk_level_free_count(trk_level_free_count),
  .disp_level_queued   (disp_level_queued),
  .level_rsp_load      (level_rsp_load)
);

bind lpc_regs_qos lpc_regs_qos_chk #(
  .NUM_HOSTS      (NUM_HOSTS),
  .TRACKER_ENTRIES(ReqEntries),
  .READ_BUF_SLOTS (READ_BUF_SLOTS)
) u_lpc_regs_qos_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .regs_qos_req     (regs_qos_req),
  .tracker_reserve_q(tracker_reserve_q),
  .rbuf_reserve_q   (rbuf_reserve_q)
);

bind lpc_home_quota lpc_home_quota_chk #(
  .NUM_HOSTS   (NUM_HOSTS),
  .HOME_ENTRIES(HOME_ENTRIES),
  .REQ_ENTRIES (REQ_ENTRIES)
) u_lpc_home_quota_chk (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .pipe_quota_alloc_valid     (pipe_quota_alloc_valid),
  .pipe_quota_alloc_entry     (pipe_quota_alloc_entry),
  .pipe_quota_alloc_source    (pipe_quota_alloc_source),
  .pipe_quota_alloc_background(pipe_quota_alloc_background),
  .pipe_quota_alloc_host      (pipe_quota_alloc_host),
  .trk_quota_freed            (trk_quota_freed),
  .unit_free                  (freed_sum_q)
);

bind lpc_home_rbuf_quota lpc_home_rbuf_quota_chk #(
  .NUM_HOSTS     (NUM_HOSTS),
  .READ_BUF_SLOTS(READ_BUF_SLOTS),
  .FREE_W        (FreeW)
) u_lpc_home_rbuf_quota_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .arb_rquota_pop      (arb_rquota_pop),
  .xbar_rquota_opcode  (xbar_rquota_opcode),
  .buf_rquota_fill_free(buf_rquota_fill_free),
  .buf_rquota_read_free(buf_rquota_read_free),
  .trk_rquota_drs_valid(trk_rquota_drs_valid),
  .trk_rquota_drs_host (trk_rquota_drs_host),
  .unit_free           (read_free_q)
);
