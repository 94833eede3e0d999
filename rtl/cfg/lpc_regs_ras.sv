// RAS register window

module lpc_regs_ras
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_MEDIA     = 8,
  parameter  bit          FEATURE_SCRUB = 1'b1,
  localparam int unsigned CorrectedW    = 16,
  localparam int unsigned IntervalW     = 24
) (
  input logic clk,
  input logic rst_n,

  // Register bus, RAS window
  input  reg_req_t regs_rras_req,
  output reg_rsp_t rras_regs_rsp,

  // Corrected reads and their counts
  input  logic     [NUM_MEDIA-1:0]                 home_regs_corrected,
  output logic     [NUM_MEDIA-1:0][CorrectedW-1:0] rras_regs_corrected,
  output logic                                     rras_regs_ce_event,
  output logic     [NUM_MEDIA-1:0]                 rras_ras_err_valid,
  output err_rec_t [NUM_MEDIA-1:0]                 rras_ras_err,

  // Patrol scrub settings and state
  output logic                 regs_scrub_enable,
  output logic [IntervalW-1:0] regs_scrub_interval,
  output logic                 regs_scrub_restart,
  input  logic                 scrub_regs_busy,
  input  logic [ ApbDataW-1:0] scrub_regs_line,
  input  logic [ ApbDataW-1:0] scrub_regs_passes
);

  localparam logic [IntervalW-1:0] IntervalReset = IntervalW'(4096);

  // Word offsets in the window
  // The counts and thresholds take blocks of 16 words, one word per port.
  localparam logic [RegWordW-1:0] WordScrubControl = RegWordW'('h00);
  localparam logic [RegWordW-1:0] WordScrubInterval = RegWordW'('h01);
  localparam logic [RegWordW-1:0] WordScrubStatus = RegWordW'('h02);
  localparam logic [RegWordW-1:0] WordScrubProgress = RegWordW'('h03);
  localparam logic [RegWordW-1:0] WordScrubPasses = RegWordW'('h04);
  localparam logic [RegWordW-1:0] WordCeClear = RegWordW'('h08);
  localparam logic [RegWordW-1:0] WordCeCrossed = RegWordW'('h09);
  localparam logic [RegWordW-1:0] WordCeThreshold = RegWordW'('h10);
  localparam logic [RegWordW-1:0] WordCeCount = RegWordW'('h20);
  localparam int unsigned MediaCountW = $clog2(MaxMedia + 1);

  // Scrub control fields
  localparam int unsigned ScrubEnableBit = 0;
  localparam int unsigned ScrubRestartBit = 1;
  localparam int unsigned WriteOnesW = 16;

  logic [  RegWordW-1:0]                 word;
  logic [    MediaW-1:0]                 port;
  logic                                  scrub_word;
  logic                                  threshold_word;
  logic                                  count_word;
  logic                                  mapped;
  logic [  ApbDataW-1:0]                 read_word;
  logic [WriteOnesW-1:0]                 wr_ones;
  logic                                  write_fire;
  logic                                  control_write;
  logic [ NUM_MEDIA-1:0]                 clear;
  logic                                  unused_req;

  logic                                  enable_q;
  logic [ IntervalW-1:0]                 interval_q;
  logic [ NUM_MEDIA-1:0][CorrectedW-1:0] count_q;
  logic [ NUM_MEDIA-1:0][CorrectedW-1:0] threshold_q;
  logic [ NUM_MEDIA-1:0]                 crossed_q;
  logic [ NUM_MEDIA-1:0]                 crossing;
  logic [ NUM_MEDIA-1:0]                 crossing_q;

  // Decode the access
  assign word = regs_rras_req.addr[RegWordLsb+:RegWordW];
  assign port = regs_rras_req.addr[RegWordLsb+:MediaW];
  assign scrub_word = FEATURE_SCRUB && (word <= WordScrubPasses);
  assign threshold_word = (word[RegWordW-1:MediaW] == WordCeThreshold[RegWordW-1:MediaW]) &&
                          (MediaCountW'(port) < MediaCountW'(NUM_MEDIA));
  assign count_word = (word[RegWordW-1:MediaW] == WordCeCount[RegWordW-1:MediaW]) &&
                      (MediaCountW'(port) < MediaCountW'(NUM_MEDIA));
  assign mapped         = scrub_word || threshold_word || count_word ||
                          (word == WordCeClear) || (word == WordCeCrossed);
  assign unused_req     = ^{regs_rras_req.read,
                            regs_rras_req.addr[ApbAddrW-1:RegWindowLsb],
                            wr_ones,
                            regs_rras_req.addr[RegWordLsb-1:0]};

  always_comb begin
    read_word = '0;
    case (word)
      WordScrubControl:  read_word = ApbDataW'(enable_q);
      WordScrubInterval: read_word = ApbDataW'(interval_q);
      WordScrubStatus:   read_word = ApbDataW'(scrub_regs_busy);
      WordScrubProgress: read_word = scrub_regs_line;
      WordScrubPasses:   read_word = scrub_regs_passes;
      WordCeCrossed:     read_word = ApbDataW'(crossed_q);
      default: begin
        for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
          if (threshold_word && port == MediaW'(m)) begin
            read_word = ApbDataW'(threshold_q[m]);
          end
          if (count_word && port == MediaW'(m)) begin
            read_word = ApbDataW'(count_q[m]);
          end
        end
      end
    endcase
    if (!mapped || (!scrub_word && word <= WordScrubPasses)) begin
      read_word = '0;
    end
  end

  assign rras_regs_rsp.hit = mapped;
  assign rras_regs_rsp.error = 1'b0;
  assign rras_regs_rsp.rdata = read_word;

  assign wr_ones    = regs_rras_req.wdata[WriteOnesW-1:0] & {{8{regs_rras_req.strb[1]}},
                                                   {8{regs_rras_req.strb[0]}}};
  assign write_fire = regs_rras_req.write && mapped;
  assign clear = (write_fire && word == WordCeClear) ? wr_ones[NUM_MEDIA-1:0] : '0;

  // Scrub settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      interval_q <= IntervalReset;
    end else if (write_fire && scrub_word) begin
      if (word == WordScrubControl && regs_rras_req.strb[0]) begin
        enable_q <= regs_rras_req.wdata[ScrubEnableBit];
      end
      if (word == WordScrubInterval) begin
        for (int unsigned b = 0; b < IntervalW / 8; b++) begin
          if (regs_rras_req.strb[b]) begin
            interval_q[8*b+:8] <= regs_rras_req.wdata[8*b+:8];
          end
        end
      end
    end
  end

  assign control_write       = write_fire && scrub_word && word == WordScrubControl;
  assign regs_scrub_enable   = enable_q;
  assign regs_scrub_interval = interval_q;
  assign regs_scrub_restart  = control_write && wr_ones[ScrubRestartBit];

  // Count corrected reads
  // Each threshold crossing is logged once.
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_port
    logic                  step;
    logic [CorrectedW-1:0] base;
    logic [CorrectedW-1:0] next;

    assign step        = home_regs_corrected[m] && (clear[m] || count_q[m] != '1);
    assign base        = clear[m] ? '0 : count_q[m];
    assign next        = base + CorrectedW'(step);
    assign crossing[m] = step && (threshold_q[m] != '0) && (next == threshold_q[m]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[m] <= '0;
      end else if (step || clear[m]) begin
        count_q[m] <= next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        threshold_q[m] <= '0;
      end else if (write_fire && threshold_word && port == MediaW'(m)) begin
        for (int unsigned b = 0; b < CorrectedW / 8; b++) begin
          if (regs_rras_req.strb[b]) begin
            threshold_q[m][8*b+:8] <= regs_rras_req.wdata[8*b+:8];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crossed_q[m] <= 1'b0;
      end else if (crossing[m] || clear[m]) begin
        crossed_q[m] <= crossing[m];
      end
    end

    // Threshold record of this port
    always_comb begin
      rras_ras_err[m]        = '0;
      rras_ras_err[m].source = SRC_MEDIA;
      rras_ras_err[m].kind   = ERR_CORRECTED;
      rras_ras_err[m].port   = MediaW'(m);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_q <= '0;
    end else begin
      crossing_q <= crossing;
    end
  end

  assign rras_regs_corrected = count_q;
  assign rras_regs_ce_event  = (crossing_q != '0);
  assign rras_ras_err_valid  = crossing_q;

endmodule
