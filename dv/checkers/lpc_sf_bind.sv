// Snoop filter and BI engine checker bindings

bind lpc_snoop_filter lpc_snoop_filter_chk #(
  .NUM_HOSTS(NUM_HOSTS),
  .SET_W    (SetW),
  .LINE_W   (LINE_W)
) u_lpc_snoop_filter_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .init_q           (init_q),
  .pipe_sf_read_p1  (pipe_sf_read_p1),
  .pipe_sf_line_p1  (pipe_sf_line_p1),
  .sf_pipe_stall_p1 (sf_pipe_stall_p1),
  .read_go          (read_go),
  .valid_p2_q       (valid_p2_q),
  .valid_p3_q       (valid_p3_q),
  .line_p3_q        (line_p3_q),
  .write_p4_q       (write_p4_q),
  .index_p4_q       (index_p4_q),
  .hit_p3_q         (hit_p3_q),
  .pipe_sf_turn_p3  (pipe_sf_turn_p3),
  .pipe_sf_op_p3    (pipe_sf_op_p3),
  .sf_pipe_result_p3(sf_pipe_result_p3)
);

bind lpc_bi_engine lpc_bi_engine_chk #(
  .NUM_HOSTS   (NUM_HOSTS),
  .LINE_W      (LINE_W),
  .ENTRY_W     (ENTRY_W),
  .WAIT_ENTRIES(WAIT_ENTRIES)
) u_lpc_bi_engine_chk (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .valid_q                (valid_q),
  .active_q               (active_q),
  .pending_q              (pending_q),
  .unsent_q               (unsent_q),
  .pipe_bi_launch_valid_p3(pipe_bi_launch_valid_p3),
  .pipe_bi_launch_p3      (pipe_bi_launch_p3),
  .pipe_bi_evict_valid_p3 (pipe_bi_evict_valid_p3),
  .bi_pipe_evict_ok_p3    (bi_pipe_evict_ok_p3),
  .home_xbar_bireq_valid  (home_xbar_bireq_valid),
  .home_xbar_bireq        (home_xbar_bireq),
  .xbar_home_bireq_ready  (xbar_home_bireq_ready),
  .queue_push             (queue_push),
  .queue_pop              (queue_pop),
  .queue_full             (queue_full),
  .queue_head             (queue_head),
  .pipe_bi_entry_p3       (pipe_bi_entry_p3),
  .trk_bi_evict_free_valid(trk_bi_evict_free_valid),
  .trk_bi_evict_free_slot (trk_bi_evict_free_slot),
  .dirty_q                (dirty_q),
  .poison_q               (poison_q),
  .line_q                 (line_q),
  .pipe_bi_rsp_valid_p2   (pipe_bi_rsp_valid_p2),
  .pipe_bi_rsp_line_p2    (pipe_bi_rsp_line_p2),
  .bi_pipe_rsp_data_p2    (bi_pipe_rsp_data_p2),
  .pipe_bi_rsp_valid_p3   (pipe_bi_rsp_valid_p3),
  .pipe_bi_rsp_host_p3    (pipe_bi_rsp_host_p3),
  .rsp_slot               (rsp_slot),
  .rsp_take               (rsp_take),
  .done_valid_q           (done_valid_q)
);

bind lpc_home_pipe lpc_home_pipe_chk u_lpc_home_pipe_chk (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .stall_p1               (stall_p1),
  .valid_p1_q             (valid_p1_q),
  .arb_pipe_valid_p0      (arb_pipe_valid_p0),
  .disp_valid_p2          (disp_valid_p2),
  .disp_valid_p3          (disp_valid_p3),
  .skid_valid_q           (skid_valid_q),
  .turn_p3_q              (turn_p3_q),
  .pipe_sf_read_p1        (pipe_sf_read_p1),
  .turn_p2                (turn_p2),
  .birsp_p3_q             (birsp_p3_q),
  .bi_pipe_rsp_expected_p3(bi_pipe_rsp_expected_p3),
  .pipe_sf_turn_p3        (pipe_sf_turn_p3),
  .bi_unexpected_p3       (bi_unexpected_p3),
  .bi_poison_p3           (bi_poison_p3),
  .err_valid_q            (err_valid_q),
  .err_q                  (err_q)
);

bind lpc_home_pipe_sf lpc_home_pipe_sf_chk #(
  .HOME_ENTRIES(HOME_ENTRIES),
  .FEATURE_SF  (FEATURE_SF)
) u_lpc_home_pipe_sf_chk (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .pipe_trk_alloc_valid_p2(pipe_trk_alloc_valid_p2),
  .pipe_trk_alloc_entry_p2(pipe_trk_alloc_entry_p2),
  .pipe_trk_evict_alloc_p4(pipe_trk_evict_alloc_p4),
  .bi_trk_done_valid      (bi_trk_done_valid),
  .bi_trk_wake_valid      (bi_trk_wake_valid),
  .pipe_disp_valid        (pipe_disp_valid),
  .pipe_disp              (pipe_disp),
  .pipe_wbuf_valid        (pipe_wbuf_valid),
  .pipe_wbuf_entry        (pipe_wbuf_entry),
  .home_xbar_bireq_valid  (home_xbar_bireq_valid)
);
