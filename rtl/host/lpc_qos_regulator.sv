// Token-bucket REQ regulator

module lpc_qos_regulator
  import lpc_pkg::*;
#(
  parameter  int unsigned REQ_CREDITS = 16,
  localparam int unsigned ReqCountW   = $clog2(REQ_CREDITS + 1)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  qos_reg_cfg_t                 regs_reg_cfg,
  input  logic         [ReqCountW-1:0] port_reg_owed,
  input  logic                         port_reg_credit,
  output logic                         reg_port_allow,
  output logic         [    LoadW-1:0] reg_port_load
);

  localparam int unsigned FractionW = QosRateFractionW;
  localparam int unsigned TokenW = QosBurstW + FractionW;
  localparam logic [QosRateW-1:0] OneLine = QosRateW'(1) << FractionW;
  localparam int unsigned OwedScaledW = ReqCountW + 2;

  // Settings, registered once so the bucket update starts from flops
  logic                 enable_q;
  logic [ QosRateW-1:0] rate_q;
  logic [   TokenW-1:0] rate_less_line_q;
  logic [   TokenW-1:0] capacity_q;
  logic [   TokenW-1:0] headroom_q;
  logic [ QosRateW-1:0] rate_clamped;
  logic [QosBurstW-1:0] burst_lines;
  logic [   TokenW-1:0] capacity;

  // Bucket
  logic [   TokenW-1:0] tokens_q;
  logic [   TokenW-1:0] tokens_d;
  logic                 tokens_load;
  logic                 have_line;
  logic                 owed;
  logic [   TokenW-1:0] sum_keep;
  logic [   TokenW-1:0] sum_spend;
  logic                 at_capacity;
  logic [    LoadW-1:0] level_q;

  // Clamp rate and burst
  assign rate_clamped = (regs_reg_cfg.rate > OneLine) ? OneLine : regs_reg_cfg.rate;
  assign burst_lines  = (regs_reg_cfg.burst == '0) ? QosBurstW'(1) : regs_reg_cfg.burst;
  assign capacity     = {burst_lines, FractionW'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q         <= 1'b0;
      rate_q           <= OneLine;
      rate_less_line_q <= '0;
      capacity_q       <= TokenW'(1) << FractionW;
      headroom_q       <= '0;
    end else begin
      enable_q         <= regs_reg_cfg.enable;
      rate_q           <= rate_clamped;
      rate_less_line_q <= TokenW'(rate_clamped) - TokenW'(OneLine);
      capacity_q       <= capacity;
      headroom_q       <= capacity - TokenW'(rate_clamped);
    end
  end

  // Allow on a whole line
  assign have_line      = (tokens_q[TokenW-1:FractionW] != '0);
  assign owed           = (port_reg_owed != '0);
  assign reg_port_allow = !enable_q || have_line;

  // Add the rate, spend a line per credit, and cut to capacity only while
  // nothing is owed, so a waiting host loses no fraction of a line. A sum
  // that could pass the top bit is always replaced by the capacity.
  assign sum_keep       = tokens_q + TokenW'(rate_q);
  assign sum_spend      = tokens_q + rate_less_line_q;
  assign at_capacity    = (tokens_q >= headroom_q);

  // Fill a disabled bucket to the incoming burst, so that a write of burst
  // and enable together starts with the new burst. A line that cannot be
  // spent (before the first credit after reset) is also cut, so the bucket
  // never grows past one line above capacity.
  always_comb begin
    if (!enable_q) begin
      tokens_d = capacity;
    end else if (port_reg_credit) begin
      tokens_d = sum_spend;
    end else if (!owed || have_line) begin
      tokens_d = at_capacity ? capacity_q : sum_keep;
    end else begin
      tokens_d = sum_keep;
    end
  end

  // Update the bucket
  assign tokens_load = enable_q || (tokens_q != capacity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= TokenW'(1) << FractionW;
    end else if (tokens_load) begin
      tokens_q <= tokens_d;
    end
  end

  // Load from owed credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (!enable_q) begin
      level_q <= LoadLight;
    end else if ({port_reg_owed, 2'b00} >= OwedScaledW'(3 * REQ_CREDITS)) begin
      level_q <= LoadHeavy;
    end else if ({1'b0, port_reg_owed, 1'b0} >= OwedScaledW'(REQ_CREDITS)) begin
      level_q <= LoadHigh;
    end else if ({port_reg_owed, 2'b00} >= OwedScaledW'(REQ_CREDITS)) begin
      level_q <= LoadModerate;
    end else begin
      level_q <= LoadLight;
    end
  end

  assign reg_port_load = level_q;

endmodule
