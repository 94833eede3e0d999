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
  localparam int unsigned CheckExtW       = MaxLocalAddrW - MinExtentShift,
  localparam int unsigned CheckSizeW      = HpaW - MinExtentShift,
  localparam int unsigned ErrLevelW       = 6
) (
  input logic clk,
  input logic rst_n,

  // APB4 completer
  input  logic        apb_psel,
  input  logic        apb_penable,
  input  logic        apb_pwrite,
  input  logic [15:0] apb_paddr,
  input  logic [31:0] apb_pwdata,
  input  logic [ 3:0] apb_pstrb,
  input  logic [ 2:0] apb_pprot,
  output logic [31:0] apb_prdata,
  output logic        apb_pready,
  output logic        apb_pslverr,
  output logic        irq,

  // Decoder programming
  output logic        [NUM_HOSTS-1:0] regs_dec_cfg_valid,
  output dec_cfg_t    [NUM_HOSTS-1:0] regs_dec_cfg,
  input  logic        [NUM_HOSTS-1:0] dec_regs_cfg_done,
  input  dec_status_e [NUM_HOSTS-1:0] dec_regs_cfg_status,

  // Dispatch weights, one set for every home
  output logic [NUM_HOSTS-1:0][3:0] regs_home_weight,

  // Mailbox
  output logic                               regs_mb_doorbell,
  output logic          [         7:0]       regs_mb_command,
  output logic          [         3:0][31:0] regs_mb_args,
  input  logic                               mb_regs_busy,
  input  logic                               mb_regs_done,
  input  mb_rc_e                             mb_regs_rc,
  input  extent_state_e                      mb_regs_state,
  input  logic          [MaxHosts-1:0]       mb_regs_hosts,
  input  logic                               mb_regs_shared,

  // Capacity and sanitize
  input  logic                              cap_regs_ready,
  input  logic                              san_regs_busy,
  input  logic                              cap_regs_san_done,
  output logic                              regs_cap_check_valid,
  output logic [   MaxWays-1:0][MediaW-1:0] regs_cap_check_targets,
  output logic [           4:0]             regs_cap_check_ways,
  output logic [ CheckExtW-1:0]             regs_cap_check_dpa_extent,
  output logic [CheckSizeW-1:0]             regs_cap_check_size,
  input  logic                              cap_regs_check_accept,
  input  logic                              cap_regs_check_done,
  input  logic                              cap_regs_check_busy,
  output logic                              regs_cap_check_release,

  // Error records
  output logic                     regs_ras_pop,
  input  logic     [ErrLevelW-1:0] ras_regs_level,
  input  logic                     ras_regs_head_valid,
  input  err_rec_t                 ras_regs_head,
  input  logic     [         31:0] ras_regs_drops,
  input  logic                     ras_regs_drop,

  input logic [NUM_MEDIA-1:0] home_regs_corrected
);

  localparam logic [31:0] IdValue = 32'h4C50_4D43;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned HostArbW = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int unsigned CorrectedW = 16;
  localparam int unsigned IrqW = 4;

  // Register regions
  typedef enum logic [2:0] {
    RGN_NONE,
    RGN_GLOBAL,
    RGN_WEIGHT,
    RGN_MAILBOX,
    RGN_ERROR,
    RGN_CORRECTED,
    RGN_DECODER
  } region_e;

  // Global word offsets
  localparam logic [5:0] WordId = 6'h00;
  localparam logic [5:0] WordVersion = 6'h01;
  localparam logic [5:0] WordBuildSize = 6'h02;
  localparam logic [5:0] WordBuildTable = 6'h03;
  localparam logic [5:0] WordBuildFeat = 6'h04;
  localparam logic [5:0] WordBuildSf = 6'h05;
  localparam logic [5:0] WordScratch = 6'h06;
  localparam logic [5:0] WordStatus = 6'h07;
  localparam logic [5:0] WordIrqStatus = 6'h08;
  localparam logic [5:0] WordIrqEnable = 6'h09;

  // Mailbox word offsets
  localparam logic [5:0] WordMbCommand = 6'h00;
  localparam logic [5:0] WordMbArg0 = 6'h01;
  localparam logic [5:0] WordMbArg3 = 6'h04;

  // Implemented bits of the mailbox arguments
  localparam logic [3:0][31:0] MbArgMask = {32'h0000_0001, 32'h0000_00FF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
  localparam logic [5:0] WordMbDoorbell = 6'h05;
  localparam logic [5:0] WordMbStatus = 6'h06;
  localparam logic [5:0] WordMbResult = 6'h07;

  // Error word offsets
  localparam logic [5:0] WordErrLevel = 6'h00;
  localparam logic [5:0] WordErrPop = 6'h01;
  localparam logic [5:0] WordErrRecord0 = 6'h02;
  localparam logic [5:0] WordErrRecord1 = 6'h03;
  localparam logic [5:0] WordErrRecord2 = 6'h04;
  localparam logic [5:0] WordErrDrops = 6'h05;

  // Decoder word offsets
  localparam logic [3:0] DecHpaBaseLo = 4'h0;
  localparam logic [3:0] DecHpaBaseHi = 4'h1;
  localparam logic [3:0] DecHpaSizeLo = 4'h2;
  localparam logic [3:0] DecHpaSizeHi = 4'h3;
  localparam logic [3:0] DecDpaBaseLo = 4'h4;
  localparam logic [3:0] DecDpaBaseHi = 4'h5;
  localparam logic [3:0] DecWays = 4'h6;
  localparam logic [3:0] DecGran = 4'h7;
  localparam logic [3:0] DecTargetsLo = 4'h8;
  localparam logic [3:0] DecTargetsHi = 4'h9;
  localparam logic [3:0] DecControl = 4'hA;
  localparam logic [3:0] DecStatus = 4'hB;

  typedef struct packed {
    logic [HpaW-1:0]                hpa_base;
    logic [HpaW-1:0]                hpa_size;
    logic [MaxLocalAddrW-1:0]       dpa_base;
    logic [3:0]                     ways;
    logic [2:0]                     gran;
    logic [MaxWays-1:0][MediaW-1:0] targets;
  } dec_fields_t;

  typedef struct packed {
    logic        committed;
    logic        locked;
    logic        busy;
    dec_status_e status;
  } dec_state_t;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_CHECK,
    SEQ_CHECK_WAIT,
    SEQ_SEND,
    SEQ_WAIT
  } seq_state_e;

  // Decoder word of one decoder
  function automatic logic [31:0] dec_word(dec_fields_t fields, dec_state_t st, logic [3:0] word);
    logic [63:0] targets;
    targets = fields.targets;
    case (word)
      DecHpaBaseLo: return fields.hpa_base[31:0];
      DecHpaBaseHi: return 32'(fields.hpa_base[HpaW-1:32]);
      DecHpaSizeLo: return fields.hpa_size[31:0];
      DecHpaSizeHi: return 32'(fields.hpa_size[HpaW-1:32]);
      DecDpaBaseLo: return fields.dpa_base[31:0];
      DecDpaBaseHi: return 32'(fields.dpa_base[MaxLocalAddrW-1:32]);
      DecWays:      return 32'(fields.ways);
      DecGran:      return 32'(fields.gran);
      DecTargetsLo: return targets[31:0];
      DecTargetsHi: return targets[63:32];
      DecControl:   return {30'd0, st.locked, st.committed};
      DecStatus:    return {20'd0, st.status, 5'd0, st.busy, st.locked, st.committed};
      default:      return '0;
    endcase
  endfunction

  // Decode an address into region and word
  region_e                                         region_d;
  logic                                            mapped_d;
  logic        [              5:0]                 word_d;
  logic        [              2:0]                 host_d;
  logic        [              2:0]                 decoder_d;
  logic        [              3:0]                 dec_word_d;
  logic        [             31:0]                 rdata_d;

  region_e                                         region_q;
  logic                                            mapped_q;
  logic        [              5:0]                 word_q;
  logic        [              2:0]                 host_q;
  logic        [              2:0]                 decoder_q;
  logic        [              3:0]                 dec_word_q;
  logic        [             31:0]                 rdata_q;

  logic                                            apb_setup;
  logic                                            apb_access;
  logic        [             31:0]                 strobe_mask;
  logic        [             31:0]                 wr_word;
  logic        [         IrqW-1:0]                 wr_ones;
  logic                                            wr_fire;
  logic                                            doorbell_write;
  logic                                            doorbell_reject;
  logic                                            control_write;
  logic                                            control_reject;

  logic        [             31:0]                 scratch_q;
  logic        [         IrqW-1:0]                 irq_status_q;
  logic        [         IrqW-1:0]                 irq_enable_q;
  logic        [         IrqW-1:0]                 irq_set;
  logic        [         IrqW-1:0]                 irq_clear;
  logic        [              7:0]                 mb_command_q;
  logic        [              3:0][          31:0] mb_args_q;
  logic        [    NUM_HOSTS-1:0][           3:0] weight_q;
  logic        [    NUM_MEDIA-1:0][CorrectedW-1:0] corrected_q;

  dec_fields_t                                     fields_q          [NUM_HOSTS][NUM_DECODERS];
  dec_state_t                                      dstate_q          [NUM_HOSTS][NUM_DECODERS];

  seq_state_e  [    NUM_HOSTS-1:0]                 seq_state_q;
  logic        [    NUM_HOSTS-1:0][           2:0] seq_decoder_q;
  logic        [    NUM_HOSTS-1:0]                 seq_uncommit_q;
  logic        [    NUM_HOSTS-1:0]                 seq_lock_q;
  dec_fields_t [    NUM_HOSTS-1:0]                 seq_fields;
  logic        [    NUM_HOSTS-1:0]                 host_busy;

  logic        [    NUM_HOSTS-1:0]                 check_req;
  logic        [    NUM_HOSTS-1:0]                 check_grant;
  logic                                            check_grant_valid;
  logic        [     HostArbW-1:0]                 check_grant_index;
  logic        [     HostArbW-1:0]                 check_owner_q;
  logic                                            check_hold_q;
  logic        [      MaxWays-1:0][    MediaW-1:0] check_targets;
  logic        [              3:0]                 check_ways;
  logic        [MaxLocalAddrW-1:0]                 check_dpa_base;
  logic        [         HpaW-1:0]                 check_hpa_size;

  logic                                            unused_inputs;

  // Ignore protection and the byte offset
  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};

  assign apb_setup = apb_psel && !apb_penable;
  assign apb_access = apb_psel && apb_penable;

  // Decode the setup address
  always_comb begin
    region_d   = RGN_NONE;
    mapped_d   = 1'b0;
    word_d     = apb_paddr[7:2];
    host_d     = apb_paddr[11:9];
    decoder_d  = apb_paddr[8:6];
    dec_word_d = apb_paddr[5:2];
    if (apb_paddr[15:12] == 4'h1) begin
      region_d = RGN_DECODER;
      mapped_d = (32'(host_d) < NUM_HOSTS) && (32'(decoder_d) < NUM_DECODERS) &&
                 (dec_word_d <= DecStatus);
    end else begin
      case (apb_paddr[15:8])
        8'h00: begin
          region_d = RGN_GLOBAL;
          mapped_d = (word_d <= WordIrqEnable);
        end
        8'h01: begin
          region_d = RGN_WEIGHT;
          mapped_d = (32'(word_d) < NUM_HOSTS);
        end
        8'h02: begin
          region_d = RGN_MAILBOX;
          mapped_d = (word_d <= WordMbResult);
        end
        8'h03: begin
          if (apb_paddr[7]) begin
            region_d = RGN_CORRECTED;
            mapped_d = (32'(apb_paddr[6:2]) < NUM_MEDIA);
          end else begin
            region_d = RGN_ERROR;
            mapped_d = (word_d <= WordErrDrops);
          end
        end
        default: begin
          region_d = RGN_NONE;
        end
      endcase
    end
  end

  // Read the addressed register in the setup cycle
  always_comb begin
    rdata_d = '0;
    case (region_d)
      RGN_GLOBAL: begin
        case (word_d)
          WordId: rdata_d = IdValue;
          WordVersion: rdata_d = VersionValue;
          WordBuildSize:
          rdata_d = {8'(EXTENT_SHIFT), 8'(NUM_DECODERS), 8'(NUM_MEDIA), 8'(NUM_HOSTS)};
          WordBuildTable: rdata_d = {16'(TRACKER_ENTRIES), 16'(MEDIA_EXTENTS)};
          WordBuildFeat:
          rdata_d = {
            20'd0, 4'(MEDIA_ID_WIDTH), 4'd0, FEATURE_QOS_REG, FEATURE_SCRUB, FEATURE_DC, FEATURE_SF
          };
          WordBuildSf: rdata_d = 32'(SF_ENTRIES);
          WordScratch: rdata_d = scratch_q;
          WordStatus: rdata_d = {30'd0, san_regs_busy, cap_regs_ready};
          WordIrqStatus: rdata_d = 32'(irq_status_q);
          WordIrqEnable: rdata_d = 32'(irq_enable_q);
          default: rdata_d = '0;
        endcase
      end
      RGN_WEIGHT: begin
        for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
          if (word_d == 6'(h)) begin
            rdata_d = 32'(weight_q[h]);
          end
        end
      end
      RGN_MAILBOX: begin
        case (word_d)
          WordMbCommand: rdata_d = 32'(mb_command_q);
          WordMbStatus:  rdata_d = {16'd0, mb_regs_rc, 6'd0, cap_regs_ready, mb_regs_busy};
          WordMbResult:  rdata_d = {15'd0, mb_regs_shared, mb_regs_hosts, 6'd0, mb_regs_state};
          default: begin
            if (word_d >= WordMbArg0 && word_d <= WordMbArg3) begin
              rdata_d = mb_args_q[word_d[1:0]-2'd1];
            end
          end
        endcase
      end
      RGN_ERROR: begin
        case (word_d)
          WordErrLevel: rdata_d = 32'(ras_regs_level);
          WordErrRecord0:
          rdata_d = {
            ras_regs_head_valid,
            3'd0,
            ras_regs_head.port,
            ras_regs_head.tag,
            1'b0,
            ras_regs_head.host,
            ras_regs_head.kind,
            ras_regs_head.source
          };
          WordErrRecord1: rdata_d = ras_regs_head.addr[31:0];
          WordErrRecord2: rdata_d = 32'(ras_regs_head.addr[HpaW-1:32]);
          WordErrDrops: rdata_d = ras_regs_drops;
          default: rdata_d = '0;
        endcase
      end
      RGN_CORRECTED: begin
        for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
          if (apb_paddr[6:2] == 5'(m)) begin
            rdata_d = 32'(corrected_q[m]);
          end
        end
      end
      RGN_DECODER: begin
        for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
          for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
            if (host_d == 3'(h) && decoder_d == 3'(d)) begin
              rdata_d = dec_word(fields_q[h][d], dstate_q[h][d], dec_word_d);
            end
          end
        end
      end
      default: begin
        rdata_d = '0;
      end
    endcase
    if (!mapped_d) begin
      rdata_d = '0;
    end
  end

  // Register the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q   <= RGN_NONE;
      mapped_q   <= 1'b0;
      word_q     <= '0;
      host_q     <= '0;
      decoder_q  <= '0;
      dec_word_q <= '0;
      rdata_q    <= '0;
    end else if (apb_setup) begin
      region_q   <= region_d;
      mapped_q   <= mapped_d;
      word_q     <= word_d;
      host_q     <= host_d;
      decoder_q  <= decoder_d;
      dec_word_q <= dec_word_d;
      rdata_q    <= rdata_d;
    end
  end

  // Access phase
  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{apb_pstrb[b]}};
    end
  end

  always_comb begin
    host_busy = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_busy[h] = (seq_state_q[h] != SEQ_IDLE);
    end
  end

  assign wr_word = (rdata_q & ~strobe_mask) | (apb_pwdata & strobe_mask);
  assign wr_ones = apb_pwdata[IrqW-1:0] & strobe_mask[IrqW-1:0];

  assign doorbell_write  = apb_access && apb_pwrite && mapped_q && region_q == RGN_MAILBOX &&
                           word_q == WordMbDoorbell && wr_ones[0];
  assign doorbell_reject = doorbell_write && (mb_regs_busy || !cap_regs_ready);
  assign control_write   = apb_access && apb_pwrite && mapped_q && region_q == RGN_DECODER &&
                           dec_word_q == DecControl;
  assign control_reject = control_write && host_busy[HostArbW'(host_q)];

  assign apb_pready = 1'b1;
  assign apb_pslverr = apb_access && (!mapped_q || doorbell_reject || control_reject);
  assign apb_prdata = (apb_access && !apb_pwrite && mapped_q) ? rdata_q : '0;
  assign wr_fire = apb_access && apb_pwrite && !apb_pslverr;

  assign regs_mb_doorbell = doorbell_write && !doorbell_reject;
  assign regs_mb_command = mb_command_q;
  assign regs_mb_args = mb_args_q;
  assign regs_ras_pop = wr_fire && region_q == RGN_ERROR && word_q == WordErrPop && wr_ones[0];
  assign regs_home_weight = weight_q;

  // Global, weight and mailbox registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q    <= '0;
      irq_enable_q <= '0;
      mb_command_q <= '0;
      mb_args_q    <= '0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        weight_q[h] <= 4'd1;
      end
    end else if (wr_fire) begin
      if (region_q == RGN_GLOBAL && word_q == WordScratch) begin
        scratch_q <= wr_word;
      end
      if (region_q == RGN_GLOBAL && word_q == WordIrqEnable) begin
        irq_enable_q <= wr_word[IrqW-1:0];
      end
      if (region_q == RGN_MAILBOX && word_q == WordMbCommand) begin
        mb_command_q <= wr_word[7:0];
      end
      if (region_q == RGN_MAILBOX && word_q >= WordMbArg0 && word_q <= WordMbArg3) begin
        mb_args_q[word_q[1:0]-2'd1] <= wr_word & MbArgMask[word_q[1:0]-2'd1];
      end
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (region_q == RGN_WEIGHT && word_q == 6'(h)) begin
          weight_q[h] <= wr_word[3:0];
        end
      end
    end
  end

  // Interrupt status, a set wins over a clear
  assign irq_set = {ras_regs_drop, (ras_regs_level != '0), cap_regs_san_done, mb_regs_done};
  assign irq_clear = (wr_fire && region_q == RGN_GLOBAL && word_q == WordIrqStatus) ?
                     wr_ones[IrqW-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_set != '0 || irq_clear != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= ((irq_status_q & irq_enable_q) != '0);
    end
  end

  // Count corrected reads per port
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_corrected
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        corrected_q[m] <= '0;
      end else if (home_regs_corrected[m] && corrected_q[m] != '1) begin
        corrected_q[m] <= corrected_q[m] + 1'b1;
      end
    end
  end

  // Decoder fields and state
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic control_fire;
    logic commit_bit;
    logic lock_bit;
    logic target_committed;
    logic target_locked;

    assign control_fire = control_write && !control_reject && host_q == 3'(h) && apb_pstrb[0];
    assign commit_bit   = apb_pwdata[0];
    assign lock_bit     = apb_pwdata[1];

    always_comb begin
      target_committed = 1'b0;
      target_locked    = 1'b0;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (decoder_q == 3'(d)) begin
          target_committed = dstate_q[h][d].committed;
          target_locked    = dstate_q[h][d].locked;
        end
      end
    end

    for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_decoder
      logic field_write;

      assign field_write = wr_fire && region_q == RGN_DECODER && host_q == 3'(h) &&
                           decoder_q == 3'(d) && !dstate_q[h][d].committed && !dstate_q[h][d].busy;

      // Write fields while uncommitted and idle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fields_q[h][d] <= '0;
        end else if (field_write) begin
          case (dec_word_q)
            DecHpaBaseLo: fields_q[h][d].hpa_base[31:0] <= wr_word;
            DecHpaBaseHi: fields_q[h][d].hpa_base[HpaW-1:32] <= wr_word[HpaW-33:0];
            DecHpaSizeLo: fields_q[h][d].hpa_size[31:0] <= wr_word;
            DecHpaSizeHi: fields_q[h][d].hpa_size[HpaW-1:32] <= wr_word[HpaW-33:0];
            DecDpaBaseLo: fields_q[h][d].dpa_base[31:0] <= wr_word;
            DecDpaBaseHi: begin
              fields_q[h][d].dpa_base[MaxLocalAddrW-1:32] <= wr_word[MaxLocalAddrW-33:0];
            end
            DecWays:      fields_q[h][d].ways <= wr_word[3:0];
            DecGran:      fields_q[h][d].gran <= wr_word[2:0];
            DecTargetsLo: fields_q[h][d].targets[7:0] <= wr_word;
            DecTargetsHi: fields_q[h][d].targets[15:8] <= wr_word;
            default: begin
            end
          endcase
        end
      end

      // Track commit, lock, busy and the last status
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dstate_q[h][d] <= '{committed: 1'b0, locked: 1'b0, busy: 1'b0, status: DEC_ST_OK};
        end else if (control_fire && decoder_q == 3'(d)) begin
          if (!dstate_q[h][d].committed && commit_bit) begin
            dstate_q[h][d].busy <= 1'b1;
          end else if (dstate_q[h][d].locked && !commit_bit) begin
            dstate_q[h][d].status <= DEC_ST_LOCKED;
          end else if (dstate_q[h][d].committed && commit_bit && lock_bit) begin
            dstate_q[h][d].locked <= 1'b1;
            dstate_q[h][d].status <= DEC_ST_OK;
          end else if (dstate_q[h][d].committed && !commit_bit) begin
            dstate_q[h][d].busy <= 1'b1;
          end
        end else if (seq_decoder_q[h] == 3'(d) && dstate_q[h][d].busy) begin
          if (seq_state_q[h] == SEQ_CHECK_WAIT && cap_regs_check_done &&
              check_owner_q == HostArbW'(h) && cap_regs_check_busy) begin
            dstate_q[h][d].busy   <= 1'b0;
            dstate_q[h][d].status <= DEC_ST_SHARED_BUSY;
          end else if (seq_state_q[h] == SEQ_WAIT && dec_regs_cfg_done[h]) begin
            dstate_q[h][d].busy   <= 1'b0;
            dstate_q[h][d].status <= dec_regs_cfg_status[h];
            if (dec_regs_cfg_status[h] == DEC_ST_OK) begin
              dstate_q[h][d].committed <= !seq_uncommit_q[h];
              dstate_q[h][d].locked    <= !seq_uncommit_q[h] && seq_lock_q[h];
            end
          end
        end
      end
    end

    // Sequence one decoder command of this host
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_state_q[h]    <= SEQ_IDLE;
        seq_decoder_q[h]  <= '0;
        seq_uncommit_q[h] <= 1'b0;
        seq_lock_q[h]     <= 1'b0;
      end else begin
        case (seq_state_q[h])
          SEQ_IDLE: begin
            if (control_fire) begin
              seq_decoder_q[h]  <= decoder_q;
              seq_lock_q[h]     <= lock_bit;
              seq_uncommit_q[h] <= !commit_bit;
              if (!target_committed && commit_bit) begin
                seq_state_q[h] <= SEQ_SEND;
              end else if (target_committed && !target_locked && !commit_bit) begin
                seq_state_q[h] <= FEATURE_DC ? SEQ_CHECK : SEQ_SEND;
              end
            end
          end
          SEQ_CHECK: begin
            if (cap_regs_check_accept && check_grant[h]) begin
              seq_state_q[h] <= SEQ_CHECK_WAIT;
            end
          end
          SEQ_CHECK_WAIT: begin
            if (cap_regs_check_done && check_owner_q == HostArbW'(h)) begin
              seq_state_q[h] <= cap_regs_check_busy ? SEQ_IDLE : SEQ_SEND;
            end
          end
          SEQ_SEND: begin
            seq_state_q[h] <= SEQ_WAIT;
          end
          SEQ_WAIT: begin
            if (dec_regs_cfg_done[h]) begin
              seq_state_q[h] <= SEQ_IDLE;
            end
          end
          default: begin
            seq_state_q[h] <= SEQ_IDLE;
          end
        endcase
      end
    end

    // Fields of the decoder being programmed
    always_comb begin
      seq_fields[h] = '0;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (seq_decoder_q[h] == 3'(d)) begin
          seq_fields[h] = fields_q[h][d];
        end
      end
    end

    assign regs_dec_cfg_valid[h]    = (seq_state_q[h] == SEQ_SEND);
    assign regs_dec_cfg[h].op       = seq_uncommit_q[h] ? DEC_OP_UNCOMMIT : DEC_OP_COMMIT;
    assign regs_dec_cfg[h].index    = seq_decoder_q[h];
    assign regs_dec_cfg[h].hpa_base = seq_fields[h].hpa_base;
    assign regs_dec_cfg[h].hpa_size = seq_fields[h].hpa_size;
    assign regs_dec_cfg[h].dpa_base = seq_fields[h].dpa_base;
    assign regs_dec_cfg[h].ways     = ways_e'(seq_fields[h].ways);
    assign regs_dec_cfg[h].gran     = gran_e'(seq_fields[h].gran);
    assign regs_dec_cfg[h].targets  = seq_fields[h].targets;

    assign check_req[h]             = (seq_state_q[h] == SEQ_CHECK);
  end

  // Shared-extent check, one host at a time
  lpc_rr_arb #(
    .N(NUM_HOSTS)
  ) u_check_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (check_req),
    .advance    (cap_regs_check_accept),
    .grant      (check_grant),
    .grant_valid(check_grant_valid),
    .grant_index(check_grant_index)
  );

  always_comb begin
    check_targets  = '0;
    check_ways     = '0;
    check_dpa_base = '0;
    check_hpa_size = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (check_grant[h]) begin
        check_targets  = seq_fields[h].targets;
        check_ways     = seq_fields[h].ways;
        check_dpa_base = seq_fields[h].dpa_base;
        check_hpa_size = seq_fields[h].hpa_size;
      end
    end
  end

  assign regs_cap_check_valid      = check_grant_valid;
  assign regs_cap_check_targets    = check_targets;
  assign regs_cap_check_ways       = 5'(ways_count(ways_e'(check_ways)));
  assign regs_cap_check_dpa_extent = CheckExtW'(check_dpa_base >> EXTENT_SHIFT);
  assign regs_cap_check_size       = CheckSizeW'(check_hpa_size >> EXTENT_SHIFT);

  // Hold the capacity engine until the uncommit has landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_owner_q <= '0;
      check_hold_q  <= 1'b0;
    end else begin
      if (cap_regs_check_accept) begin
        check_owner_q <= check_grant_index;
      end
      if (cap_regs_check_done && !cap_regs_check_busy) begin
        check_hold_q <= 1'b1;
      end else if (regs_cap_check_release) begin
        check_hold_q <= 1'b0;
      end
    end
  end

  assign regs_cap_check_release = check_hold_q && dec_regs_cfg_done[check_owner_q];

endmodule
