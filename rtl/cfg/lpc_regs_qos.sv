// QoS register window

module lpc_regs_qos
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_QOS_REG = 1'b1
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  reg_req_t                       regs_qos_req,
  output reg_rsp_t                       qos_regs_rsp,
  output qos_host_cfg_t  [NUM_HOSTS-1:0] regs_home_qos,
  output qos_level_cfg_t                 regs_home_level,
  output qos_reg_cfg_t   [NUM_HOSTS-1:0] regs_host_reg
);

  localparam logic [15:0] WeightBase = RegQosBase;

  logic [NUM_HOSTS-1:0][WeightW-1:0] weight_q;
  logic [          5:0]              word;
  logic                              weight_hit;
  logic                              unused_req;

  // Decode the weight words
  assign word = regs_qos_req.addr[7:2];
  assign weight_hit = ((regs_qos_req.addr & RegWindowMask) == WeightBase) &&
                      (32'(word) < NUM_HOSTS);

  always_comb begin
    qos_regs_rsp       = '0;
    qos_regs_rsp.hit   = weight_hit;
    qos_regs_rsp.error = 1'b0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (weight_hit && word == 6'(h)) begin
        qos_regs_rsp.rdata = 32'(weight_q[h]);
      end
    end
  end

  // Write the weights
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        weight_q[h] <= WeightW'(1);
      end
    end else if (regs_qos_req.write && weight_hit && regs_qos_req.strb[0]) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (word == 6'(h)) begin
          weight_q[h] <= regs_qos_req.wdata[WeightW-1:0];
        end
      end
    end
  end

  // Leave every other limit open
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign regs_home_qos[h].tracker_quota = '1;
    assign regs_home_qos[h].rbuf_quota    = '1;
    assign regs_home_qos[h].weight        = weight_q[h];
    assign regs_host_reg[h]               = '0;
  end
  assign regs_home_level = '1;

  assign unused_req = ^{regs_qos_req.read, regs_qos_req.addr[1:0], regs_qos_req.wdata[31:WeightW],
                        regs_qos_req.strb[3:1], 32'(NUM_MEDIA), 32'(TRACKER_ENTRIES),
                        32'(READ_BUF_SLOTS), FEATURE_QOS_REG};

endmodule
