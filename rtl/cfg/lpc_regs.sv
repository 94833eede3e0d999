// APB register file

module lpc_regs
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned NUM_DECODERS    = 8,
  parameter  int unsigned MEDIA_EXTENTS   = 256,
  parameter  int unsigned EXTENT_SHIFT    = 28,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned SF_ENTRIES      = 65536,
  parameter  int unsigned MEDIA_ID_WIDTH  = 4,
  parameter  bit          FEATURE_SF      = 1'b1,
  parameter  bit          FEATURE_DC      = 1'b1,
  parameter  bit          FEATURE_SCRUB   = 1'b1,
  parameter  bit          FEATURE_QOS_REG = 1'b1,
  localparam int unsigned ErrLevelW       = 6,
  localparam int unsigned CorrectedW      = 16
) (
  input logic clk,
  input logic rst_n,

  // APB4 completer
  input  logic                apb_psel,
  input  logic                apb_penable,
  input  logic                apb_pwrite,
  input  logic [ApbAddrW-1:0] apb_paddr,
  input  logic [ApbDataW-1:0] apb_pwdata,
  input  logic [ApbStrbW-1:0] apb_pstrb,
  input  logic [ApbProtW-1:0] apb_pprot,
  output logic [ApbDataW-1:0] apb_prdata,
  output logic                apb_pready,
  output logic                apb_pslverr,
  output logic                irq,

  // Register bus to the sub-blocks
  output reg_req_t regs_rdec_req,
  input  reg_rsp_t rdec_regs_rsp,
  output reg_req_t regs_qos_req,
  input  reg_rsp_t qos_regs_rsp,
  output reg_req_t regs_rras_req,
  input  reg_rsp_t rras_regs_rsp,
  output reg_req_t regs_sf_req,
  input  reg_rsp_t sf_regs_rsp,

  // Mailbox
  output logic                                       regs_mb_doorbell,
  output logic          [ MbCodeW-1:0]               regs_mb_command,
  output logic          [  MbArgs-1:0][ApbDataW-1:0] regs_mb_args,
  input  logic                                       mb_regs_busy,
  input  logic                                       mb_regs_done,
  input  mb_rc_e                                     mb_regs_rc,
  input  extent_state_e                              mb_regs_state,
  input  logic          [MaxHosts-1:0]               mb_regs_hosts,
  input  logic                                       mb_regs_shared,

  // Capacity and sanitize status
  input  logic cap_regs_ready,
  input  logic san_regs_busy,
  input  logic cap_regs_san_done,
  output logic regs_port_init_done,

  // Error records
  output logic                     regs_ras_pop,
  input  logic     [ErrLevelW-1:0] ras_regs_level,
  input  logic                     ras_regs_head_valid,
  input  err_rec_t                 ras_regs_head,
  input  logic     [ ApbDataW-1:0] ras_regs_drops,
  input  logic                     ras_regs_drop,

  // RAS events and corrected counts
  input logic [NUM_MEDIA-1:0][CorrectedW-1:0] rras_regs_corrected,
  input logic                                 rras_regs_ce_event,
  input logic                                 scrub_regs_wrap
);

  localparam logic [ApbDataW-1:0] IdValue = 32'h4C50_4D43;
  localparam logic [ApbDataW-1:0] VersionValue = 32'h0001_0000;
  localparam int unsigned IrqW = 6;
  localparam int unsigned DoorbellBit = 0;
  localparam int unsigned ErrPopBit = 0;

  // APB transfer states
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_EXEC,
    APB_DONE
  } apb_state_e;

  // Register regions of this block
  typedef enum logic [2:0] {
    RGN_NONE,
    RGN_GLOBAL,
    RGN_MAILBOX,
    RGN_ERROR,
    RGN_CORRECTED
  } region_e;

  // Windows of this block
  localparam logic [RegWindowW-1:0] WindowGlobal = RegWindowW'('h00);
  localparam logic [RegWindowW-1:0] WindowMailbox = RegWindowW'('h02);
  localparam logic [RegWindowW-1:0] WindowError = RegWindowW'('h03);

  // Corrected counts, upper half
  localparam int unsigned CorrectedIndexW = RegWordW - 1;

  // Global word offsets
  localparam logic [RegWordW-1:0] WordId = RegWordW'('h00);
  localparam logic [RegWordW-1:0] WordVersion = RegWordW'('h01);
  localparam logic [RegWordW-1:0] WordBuildSize = RegWordW'('h02);
  localparam logic [RegWordW-1:0] WordBuildTable = RegWordW'('h03);
  localparam logic [RegWordW-1:0] WordBuildFeat = RegWordW'('h04);
  localparam logic [RegWordW-1:0] WordBuildSf = RegWordW'('h05);
  localparam logic [RegWordW-1:0] WordScratch = RegWordW'('h06);
  localparam logic [RegWordW-1:0] WordStatus = RegWordW'('h07);
  localparam logic [RegWordW-1:0] WordIrqStatus = RegWordW'('h08);
  localparam logic [RegWordW-1:0] WordIrqEnable = RegWordW'('h09);

  // Mailbox word offsets
  localparam logic [RegWordW-1:0] WordMbCommand = RegWordW'('h00);
  localparam logic [RegWordW-1:0] WordMbArg0 = RegWordW'('h01);
  localparam logic [RegWordW-1:0] WordMbArg3 = RegWordW'('h04);
  localparam logic [RegWordW-1:0] WordMbDoorbell = RegWordW'('h05);
  localparam logic [RegWordW-1:0] WordMbStatus = RegWordW'('h06);
  localparam logic [RegWordW-1:0] WordMbResult = RegWordW'('h07);
  localparam int unsigned MbArgIndexW = $clog2(MbArgs);

  // Implemented argument bits
  localparam logic [MbArgs-1:0][ApbDataW-1:0] MbArgMask = {
    32'h0000_0001, 32'h0000_00FF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };

  // Error word offsets
  localparam logic [RegWordW-1:0] WordErrLevel = RegWordW'('h00);
  localparam logic [RegWordW-1:0] WordErrPop = RegWordW'('h01);
  localparam logic [RegWordW-1:0] WordErrRecord0 = RegWordW'('h02);
  localparam logic [RegWordW-1:0] WordErrRecord1 = RegWordW'('h03);
  localparam logic [RegWordW-1:0] WordErrRecord2 = RegWordW'('h04);
  localparam logic [RegWordW-1:0] WordErrDrops = RegWordW'('h05);

  // Build word fields
  localparam int unsigned BuildSizeFieldW = 8;
  localparam int unsigned BuildTableFieldW = 16;
  localparam int unsigned FeatureFlagsW = 4;
  localparam int unsigned FeatureIdLsb = 8;
  localparam int unsigned FeatureIdW = 4;
  localparam int unsigned FeatureGapW = FeatureIdLsb - FeatureFlagsW;
  localparam int unsigned FeatureTopW = ApbDataW - FeatureIdLsb - FeatureIdW;

  // Status word fields
  localparam int unsigned StatusFlagsW = 2;
  localparam int unsigned StatusTopW = ApbDataW - StatusFlagsW;

  // Mailbox status and result fields
  localparam int unsigned MbStatusFlagsW = 2;
  localparam int unsigned MbStatusRcLsb = 8;
  localparam int unsigned MbStatusGapW = MbStatusRcLsb - MbStatusFlagsW;
  localparam int unsigned MbStatusTopW = ApbDataW - MbStatusRcLsb - MbCodeW;
  localparam int unsigned MbResultHostsLsb = 8;
  localparam int unsigned MbResultGapW = MbResultHostsLsb - $bits(extent_state_e);
  localparam int unsigned MbResultTopW = ApbDataW - MbResultHostsLsb - MaxHosts - 1;

  // Error record word fields
  localparam int unsigned ErrRecordTagLsb = 12;
  localparam int unsigned ErrRecordPortLsb = ErrRecordTagLsb + TagW;
  localparam int unsigned ErrRecordTagGapW = ErrRecordTagLsb - ErrSourceW - ErrTypeW - HostW;
  localparam int unsigned ErrRecordTopW = ApbDataW - 1 - ErrRecordPortLsb - MediaW;

  region_e                                    region;
  logic                                       own_hit;
  logic                                       own_error;
  logic       [   ApbDataW-1:0]               own_rdata;
  logic       [   RegWordW-1:0]               word;
  logic       [ RegWindowW-1:0]               window;
  logic                                       sel_rdec;
  logic                                       sel_qos;
  logic                                       sel_rras;
  logic                                       sel_sf;
  logic                                       any_hit;
  logic                                       any_error;
  logic       [   ApbDataW-1:0]               any_rdata;

  apb_state_e                                 apb_state_q;
  logic                                       apb_capture;
  logic                                       apb_write_q;
  logic       [   ApbAddrW-1:0]               apb_addr_q;
  logic       [   ApbDataW-1:0]               apb_wdata_q;
  logic       [   ApbStrbW-1:0]               apb_strb_q;
  logic       [   ApbDataW-1:0]               apb_rdata_q;
  logic                                       apb_error_q;
  logic                                       apb_access;
  logic                                       apb_read;
  logic                                       apb_write;
  logic                                       own_write;
  logic       [       IrqW-1:0]               wr_ones;
  logic                                       doorbell_write;
  logic                                       doorbell_reject;
  reg_req_t                                   bus_req;

  logic       [   ApbDataW-1:0]               scratch_q;
  logic       [       IrqW-1:0]               irq_status_q;
  logic       [       IrqW-1:0]               irq_enable_q;
  logic       [       IrqW-1:0]               irq_set;
  logic       [       IrqW-1:0]               irq_clear;
  logic       [    MbCodeW-1:0]               mb_command_q;
  logic       [     MbArgs-1:0][ApbDataW-1:0] mb_args_q;
  logic                                       irq_q;
  logic       [MbArgIndexW-1:0]               mb_arg_index;
  logic                                       unused_inputs;

  // Ignore PENABLE, protection and the byte offset
  assign unused_inputs = ^{apb_penable, apb_pprot, apb_addr_q[RegWordLsb-1:0]};

  // Capture the transfer
  // A setup phase that fell in reset is captured in the first access cycle instead.
  assign apb_capture   = apb_psel && (apb_state_q == APB_IDLE);

  // Step through execute and done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
    end else begin
      case (apb_state_q)
        APB_IDLE: begin
          if (apb_psel) begin
            apb_state_q <= APB_EXEC;
          end
        end
        APB_EXEC: begin
          apb_state_q <= APB_DONE;
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // Hold the captured transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_q <= 1'b0;
      apb_addr_q  <= '0;
      apb_wdata_q <= '0;
      apb_strb_q  <= '0;
    end else if (apb_capture) begin
      apb_write_q <= apb_pwrite;
      apb_addr_q  <= apb_paddr;
      apb_wdata_q <= apb_pwdata;
      apb_strb_q  <= apb_pstrb;
    end
  end

  assign apb_access = (apb_state_q == APB_EXEC);
  assign apb_read = apb_access && !apb_write_q;
  assign apb_write = apb_access && apb_write_q;

  // Drive the register bus
  assign window = apb_addr_q[RegWindowLsb+:RegWindowW];
  assign sel_rdec = ((apb_addr_q & RegDecoderMask) == RegDecoderBase);
  assign sel_qos = ((apb_addr_q & RegWindowMask) == RegQosBase);
  assign sel_rras = ((apb_addr_q & RegWindowMask) == RegRasBase);
  assign sel_sf = ((apb_addr_q & RegWindowMask) == RegSfBase);

  assign bus_req.read = apb_read;
  assign bus_req.write = apb_write;
  assign bus_req.addr = apb_addr_q;
  assign bus_req.wdata = apb_wdata_q;
  assign bus_req.strb = apb_strb_q;

  always_comb begin
    regs_rdec_req       = bus_req;
    regs_rdec_req.read  = apb_read && sel_rdec;
    regs_rdec_req.write = apb_write && sel_rdec;
    regs_qos_req        = bus_req;
    regs_qos_req.read   = apb_read && sel_qos;
    regs_qos_req.write  = apb_write && sel_qos;
    regs_rras_req       = bus_req;
    regs_rras_req.read  = apb_read && sel_rras;
    regs_rras_req.write = apb_write && sel_rras;
    regs_sf_req         = bus_req;
    regs_sf_req.read    = apb_read && sel_sf;
    regs_sf_req.write   = apb_write && sel_sf;
  end

  // Decode own registers
  assign word         = apb_addr_q[RegWordLsb+:RegWordW];
  assign mb_arg_index = word[MbArgIndexW-1:0] - MbArgIndexW'(1);

  always_comb begin
    region  = RGN_NONE;
    own_hit = 1'b0;
    case (window)
      WindowGlobal: begin
        region  = RGN_GLOBAL;
        own_hit = (word <= WordIrqEnable);
      end
      WindowMailbox: begin
        region  = RGN_MAILBOX;
        own_hit = (word <= WordMbResult);
      end
      WindowError: begin
        if (word[RegWordW-1]) begin
          region  = RGN_CORRECTED;
          own_hit = (word[CorrectedIndexW-1:0] < CorrectedIndexW'(NUM_MEDIA));
        end else begin
          region  = RGN_ERROR;
          own_hit = (word <= WordErrDrops);
        end
      end
      default: begin
        region = RGN_NONE;
      end
    endcase
  end

  // Read own registers
  always_comb begin
    own_rdata = '0;
    case (region)
      RGN_GLOBAL: begin
        case (word)
          WordId: own_rdata = IdValue;
          WordVersion: own_rdata = VersionValue;
          WordBuildSize:
          own_rdata = {
            BuildSizeFieldW'(EXTENT_SHIFT),
            BuildSizeFieldW'(NUM_DECODERS),
            BuildSizeFieldW'(NUM_MEDIA),
            BuildSizeFieldW'(NUM_HOSTS)
          };
          WordBuildTable:
          own_rdata = {BuildTableFieldW'(TRACKER_ENTRIES), BuildTableFieldW'(MEDIA_EXTENTS)};
          WordBuildFeat:
          own_rdata = {
            FeatureTopW'(0),
            FeatureIdW'(MEDIA_ID_WIDTH),
            FeatureGapW'(0),
            FEATURE_QOS_REG,
            FEATURE_SCRUB,
            FEATURE_DC,
            FEATURE_SF
          };
          WordBuildSf: own_rdata = ApbDataW'(SF_ENTRIES);
          WordScratch: own_rdata = scratch_q;
          WordStatus: own_rdata = {StatusTopW'(0), san_regs_busy, cap_regs_ready};
          WordIrqStatus: own_rdata = ApbDataW'(irq_status_q);
          WordIrqEnable: own_rdata = ApbDataW'(irq_enable_q);
          default: own_rdata = '0;
        endcase
      end
      RGN_MAILBOX: begin
        case (word)
          WordMbCommand: own_rdata = ApbDataW'(mb_command_q);
          WordMbStatus:
          own_rdata = {
            MbStatusTopW'(0), mb_regs_rc, MbStatusGapW'(0), cap_regs_ready, mb_regs_busy
          };
          WordMbResult:
          own_rdata = {
            MbResultTopW'(0), mb_regs_shared, mb_regs_hosts, MbResultGapW'(0), mb_regs_state
          };
          default: begin
            if (word >= WordMbArg0 && word <= WordMbArg3) begin
              own_rdata = mb_args_q[mb_arg_index];
            end
          end
        endcase
      end
      RGN_ERROR: begin
        case (word)
          WordErrLevel: own_rdata = ApbDataW'(ras_regs_level);
          WordErrRecord0:
          own_rdata = {
            ras_regs_head_valid,
            ErrRecordTopW'(0),
            ras_regs_head.port,
            ras_regs_head.tag,
            ErrRecordTagGapW'(0),
            ras_regs_head.host,
            ras_regs_head.kind,
            ras_regs_head.source
          };
          WordErrRecord1: own_rdata = ras_regs_head.addr[ApbDataW-1:0];
          WordErrRecord2: own_rdata = ApbDataW'(ras_regs_head.addr[HpaW-1:ApbDataW]);
          WordErrDrops: own_rdata = ras_regs_drops;
          default: own_rdata = '0;
        endcase
      end
      RGN_CORRECTED: begin
        for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
          if (word[CorrectedIndexW-1:0] == CorrectedIndexW'(m)) begin
            own_rdata = ApbDataW'(rras_regs_corrected[m]);
          end
        end
      end
      default: begin
        own_rdata = '0;
      end
    endcase
    if (!own_hit) begin
      own_rdata = '0;
    end
  end

  // Refuse a doorbell while busy
  assign wr_ones = apb_wdata_q[IrqW-1:0] & {IrqW{apb_strb_q[0]}};
  assign doorbell_write = apb_write && own_hit && region == RGN_MAILBOX &&
                          word == WordMbDoorbell && wr_ones[DoorbellBit];
  assign doorbell_reject = doorbell_write && (mb_regs_busy || !cap_regs_ready);
  assign own_error = doorbell_reject;
  assign own_write = apb_write && own_hit && !own_error;

  // Collect the answers
  always_comb begin
    any_hit   = own_hit;
    any_error = own_error;
    any_rdata = own_rdata;
    if (sel_rdec && rdec_regs_rsp.hit) begin
      any_hit   = 1'b1;
      any_error = rdec_regs_rsp.error;
      any_rdata = rdec_regs_rsp.rdata;
    end
    if (sel_qos && qos_regs_rsp.hit) begin
      any_hit   = 1'b1;
      any_error = qos_regs_rsp.error;
      any_rdata = qos_regs_rsp.rdata;
    end
    if (sel_rras && rras_regs_rsp.hit) begin
      any_hit   = 1'b1;
      any_error = rras_regs_rsp.error;
      any_rdata = rras_regs_rsp.rdata;
    end
    if (sel_sf && sf_regs_rsp.hit) begin
      any_hit   = 1'b1;
      any_error = sf_regs_rsp.error;
      any_rdata = sf_regs_rsp.rdata;
    end
  end

  // Register the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rdata_q <= '0;
      apb_error_q <= 1'b0;
    end else begin
      apb_rdata_q <= (apb_read && any_hit && !any_error) ? any_rdata : '0;
      apb_error_q <= apb_access && (!any_hit || any_error);
    end
  end

  assign apb_pready = (apb_state_q == APB_DONE);
  assign apb_pslverr = apb_error_q;
  assign apb_prdata = apb_rdata_q;

  assign regs_mb_doorbell = doorbell_write && !doorbell_reject;
  assign regs_mb_command = mb_command_q;
  assign regs_mb_args = mb_args_q;
  assign regs_ras_pop     = own_write && region == RGN_ERROR && word == WordErrPop &&
                            wr_ones[ErrPopBit];

  // Global and mailbox registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q    <= '0;
      irq_enable_q <= '0;
      mb_command_q <= '0;
      mb_args_q    <= '0;
    end else if (own_write) begin
      if (region == RGN_GLOBAL && word == WordScratch) begin
        scratch_q <= lane_merge(scratch_q, apb_wdata_q, apb_strb_q);
      end
      if (region == RGN_GLOBAL && word == WordIrqEnable && apb_strb_q[0]) begin
        irq_enable_q <= apb_wdata_q[IrqW-1:0];
      end
      if (region == RGN_MAILBOX && word == WordMbCommand && apb_strb_q[0]) begin
        mb_command_q <= apb_wdata_q[MbCodeW-1:0];
      end
      if (region == RGN_MAILBOX && word >= WordMbArg0 && word <= WordMbArg3) begin
        mb_args_q[mb_arg_index] <= lane_merge(mb_args_q[mb_arg_index], apb_wdata_q, apb_strb_q) &
          MbArgMask[mb_arg_index];
      end
    end
  end

  // Set and clear interrupts
  // A set wins over a clear in the same cycle.
  assign irq_set = {
    rras_regs_ce_event,
    scrub_regs_wrap,
    ras_regs_drop,
    (ras_regs_level != '0),
    cap_regs_san_done,
    mb_regs_done
  };
  assign irq_clear = (own_write && region == RGN_GLOBAL && word == WordIrqStatus) ?
                     wr_ones[IrqW-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_set != '0 || irq_clear != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  // Register the interrupt line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((irq_status_q & irq_enable_q) != '0);
    end
  end

  assign irq = irq_q;

  // Open the ports after reset
  if (!FEATURE_DC) begin : g_init_done
    logic init_done_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_done_q <= 1'b0;
      end else if (!init_done_q) begin
        init_done_q <= 1'b1;
      end
    end

    assign regs_port_init_done = init_done_q;
  end else begin : g_walk
    assign regs_port_init_done = 1'b0;
  end

endmodule
