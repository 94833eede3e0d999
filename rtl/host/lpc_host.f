rtl/host/lpc_host_pkg.sv
rtl/host/lpc_div3.sv
rtl/host/lpc_tag_table.sv
rtl/host/lpc_dec_commit.sv
rtl/host/lpc_dec_reverse.sv
rtl/host/lpc_addr_decode.sv
rtl/host/lpc_host_port.sv
rtl/host/lpc_qos_regulator.sv
rtl/host/lpc_xbar_queue.sv
rtl/host/lpc_req_xbar_row.sv
rtl/host/lpc_req_xbar.sv
rtl/host/lpc_rsp_xbar_column.sv
rtl/host/lpc_rsp_xbar.sv
rtl/host/lpc_host_side.sv
