// Top-level testbench files

--output-groups 0
dv/tb/tb.vlt
+incdir+dv/tb
+incdir+dv/tests
dv/checkers/lpc_addr_decode_chk.sv
dv/checkers/lpc_capacity_chk.sv
dv/checkers/lpc_credit_rx_chk.sv
dv/checkers/lpc_credit_tx_chk.sv
dv/checkers/lpc_data_buf_chk.sv
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_ram_1rw_chk.sv
dv/checkers/lpc_ram_1r1w_chk.sv
dv/checkers/lpc_firewall_chk.sv
dv/checkers/lpc_home_chk.sv
dv/checkers/lpc_home_arb_chk.sv
dv/checkers/lpc_home_rsp_chk.sv
dv/checkers/lpc_host_port_chk.sv
dv/checkers/lpc_media_dispatch_chk.sv
dv/checkers/lpc_media_queues_chk.sv
dv/checkers/lpc_media_record_chk.sv
dv/checkers/lpc_ras_chk.sv
dv/checkers/lpc_regs_chk.sv
dv/checkers/lpc_regs_dec_chk.sv
dv/checkers/lpc_regs_ras_chk.sv
dv/checkers/lpc_scrub_chk.sv
dv/checkers/lpc_req_xbar_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/checkers/lpc_rsp_xbar_chk.sv
dv/checkers/lpc_sanitize_chk.sv
dv/checkers/lpc_tag_table_chk.sv
dv/checkers/lpc_tracker_chk.sv
dv/checkers/lpc_snoop_filter_chk.sv
dv/checkers/lpc_bi_engine_chk.sv
dv/checkers/lpc_home_pipe_chk.sv
dv/checkers/lpc_common_bind.sv
dv/checkers/lpc_mailbox_chk.sv
dv/checkers/lpc_config_bind.sv
dv/checkers/lpc_tracker_cam_chk.sv
dv/checkers/lpc_tracker_count_chk.sv
dv/checkers/lpc_home_bind.sv
dv/checkers/lpc_host_bind.sv
dv/checkers/lpc_linked_fifos_chk.sv
dv/checkers/lpc_media_side_chk.sv
dv/checkers/lpc_media_bind.sv
dv/checkers/lpc_qos_regulator_chk.sv
dv/checkers/lpc_home_reserve_chk.sv
dv/checkers/lpc_home_level_chk.sv
dv/checkers/lpc_rbuf_reserve_chk.sv
dv/checkers/lpc_regs_qos_chk.sv
dv/checkers/lpc_home_quota_chk.sv
dv/checkers/lpc_home_rbuf_quota_chk.sv
dv/checkers/lpc_qos_bind.sv
dv/checkers/lpc_home_pipe_sf_chk.sv
dv/checkers/lpc_sf_bind.sv
dv/coverage/lpc_snoop_filter_cov.sv
dv/coverage/lpc_bi_engine_cov.sv
dv/coverage/lpc_home_cov.sv
dv/coverage/lpc_media_dispatch_cov.sv
dv/coverage/lpc_firewall_cov.sv
dv/coverage/lpc_home_arb_cov.sv
dv/coverage/lpc_tracker_cov.sv
dv/coverage/lpc_host_port_cov.sv
dv/coverage/lpc_addr_decode_cov.sv
dv/coverage/lpc_xbar_cov.sv
dv/coverage/lpc_mailbox_cov.sv
dv/coverage/lpc_capacity_cov.sv
dv/coverage/lpc_ras_cov.sv
dv/coverage/lpc_regs_cov.sv
dv/coverage/lpc_qos_regulator_cov.sv
dv/coverage/lpc_host_tag_cov.sv
dv/coverage/lpc_ref_bi_cov.sv
dv/coverage/lpc_model_cov.sv
dv/coverage/lpc_cov_bind.sv
dv/model/lpc_ref_pkg.sv
dv/tb/lpc_tb_pkg.sv
dv/tb/lpc_tb_env.sv
dv/tb/lpc_host_bfm.sv
dv/tb/lpc_axi_mem_bfm.sv
dv/tb/lpc_apb_master.sv
dv/tb/lpc_watchdog.sv
dv/tb/tb_top.sv
