// Host tag reuse cover points

module lpc_host_tag_cov
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic      [NUM_HOSTS-1:0]  host_req_valid,
  input host_req_t [NUM_HOSTS-1:0]  host_req,
  input logic      [NUM_HOSTS-1:0]  host_ndr_valid,
  input host_ndr_t [NUM_HOSTS-1:0]  host_ndr,
  input logic      [NUM_HOSTS-1:0]  host_drs_valid,
  input host_drs_t [NUM_HOSTS-1:0]  host_drs
);

  logic [NUM_HOSTS-1:0] reuse_ndr;
  logic [NUM_HOSTS-1:0] reuse_drs;
  logic [NUM_HOSTS-1:0] early_ndr;
  logic [NUM_HOSTS-1:0] early_drs;
  logic [NUM_HOSTS-1:0] reuse_shared_read;
  logic [NUM_HOSTS-1:0] reuse_writeback;
  logic [NUM_HOSTS-1:0] req_valid_q;
  logic [NUM_HOSTS-1:0][TagW-1:0] req_tag_q;

  // Last REQ tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
      req_tag_q <= '0;
    end else begin
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        req_valid_q[h] <= host_req_valid[h];
        if (host_req_valid[h]) req_tag_q[h] <= host_req[h].tag;
      end
    end
  end

  // Match tags against responses
  always_comb begin
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      reuse_ndr[h] = host_req_valid[h] && host_ndr_valid[h] &&
                     host_req[h].tag == host_ndr[h].tag;
      reuse_drs[h] = host_req_valid[h] && host_drs_valid[h] &&
                     host_req[h].tag == host_drs[h].tag;
      early_ndr[h] = req_valid_q[h] && host_ndr_valid[h] && req_tag_q[h] == host_ndr[h].tag;
      early_drs[h] = req_valid_q[h] && host_drs_valid[h] && req_tag_q[h] == host_drs[h].tag;
      reuse_shared_read[h] = (reuse_ndr[h] || reuse_drs[h]) && host_req[h].opcode == OP_RD &&
                             host_req[h].meta inside {META_S, META_E};
      reuse_writeback[h] = (reuse_ndr[h] || reuse_drs[h]) && host_req[h].opcode != OP_RD &&
                           host_req[h].meta == META_WB;
    end
  end

  // Tag reuse timing
  tag_reuse_ndr : cover property (@(posedge clk) rst_n && |reuse_ndr);
  tag_reuse_drs : cover property (@(posedge clk) rst_n && |reuse_drs);
  tag_duplicate_ndr_before : cover property (@(posedge clk) rst_n && |early_ndr);
  tag_duplicate_drs_before : cover property (@(posedge clk) rst_n && |early_drs);

  // Tag reuse by kind
  tag_reuse_shared_read : cover property (@(posedge clk) rst_n && |reuse_shared_read);
  tag_reuse_writeback : cover property (@(posedge clk) rst_n && |reuse_writeback);

endmodule
