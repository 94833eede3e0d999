// Decoder registers and command sequencer

module lpc_regs_dec
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned NUM_DECODERS = 8,
  parameter  int unsigned EXTENT_SHIFT = 28,
  parameter  bit          FEATURE_DC   = 1'b1,
  localparam int unsigned CheckExtW    = MaxLocalAddrW - MinExtentShift,
  localparam int unsigned CheckSizeW   = HpaW - MinExtentShift
) (
  input logic clk,
  input logic rst_n,

  // Register bus, decoder window
  input  reg_req_t regs_rdec_req,
  output reg_rsp_t rdec_regs_rsp,

  // Decoder programming
  output logic        [NUM_HOSTS-1:0] regs_dec_cfg_valid,
  output dec_cfg_t    [NUM_HOSTS-1:0] regs_dec_cfg,
  input  logic        [NUM_HOSTS-1:0] dec_regs_cfg_done,
  input  dec_status_e [NUM_HOSTS-1:0] dec_regs_cfg_status,

  // Shared-extent check before an uncommit
  output logic                              regs_cap_check_valid,
  output logic [   MaxWays-1:0][MediaW-1:0] regs_cap_check_targets,
  output logic [ WayCountW-1:0]             regs_cap_check_ways,
  output logic [ CheckExtW-1:0]             regs_cap_check_dpa_extent,
  output logic [CheckSizeW-1:0]             regs_cap_check_size,
  input  logic                              cap_regs_check_accept,
  input  logic                              cap_regs_check_done,
  input  logic                              cap_regs_check_busy,
  output logic                              regs_cap_check_release
);

  localparam int unsigned HostArbW = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int unsigned DecWordW = 4;
  localparam int unsigned HostCountW = $clog2(MaxHosts + 1);
  localparam int unsigned DecoderCountW = $clog2(MaxDecoders + 1);
  localparam int unsigned DecWordLsb = RegWordLsb;
  localparam int unsigned DecDecoderLsb = DecWordLsb + DecWordW;
  localparam int unsigned DecHostLsb = DecDecoderLsb + DecoderW;
  localparam int unsigned TargetsPerWord = ApbDataW / MediaW;

  // Decoder word offsets
  localparam logic [DecWordW-1:0] DecHpaBaseLo = DecWordW'('h0);
  localparam logic [DecWordW-1:0] DecHpaBaseHi = DecWordW'('h1);
  localparam logic [DecWordW-1:0] DecHpaSizeLo = DecWordW'('h2);
  localparam logic [DecWordW-1:0] DecHpaSizeHi = DecWordW'('h3);
  localparam logic [DecWordW-1:0] DecDpaBaseLo = DecWordW'('h4);
  localparam logic [DecWordW-1:0] DecDpaBaseHi = DecWordW'('h5);
  localparam logic [DecWordW-1:0] DecWays = DecWordW'('h6);
  localparam logic [DecWordW-1:0] DecGran = DecWordW'('h7);
  localparam logic [DecWordW-1:0] DecTargetsLo = DecWordW'('h8);
  localparam logic [DecWordW-1:0] DecTargetsHi = DecWordW'('h9);
  localparam logic [DecWordW-1:0] DecControl = DecWordW'('hA);
  localparam logic [DecWordW-1:0] DecStatus = DecWordW'('hB);

  // Control and status fields
  localparam int unsigned DecCommitBit = 0;
  localparam int unsigned DecLockBit = 1;
  localparam int unsigned DecControlW = 2;
  localparam int unsigned DecControlTopW = ApbDataW - DecControlW;
  localparam int unsigned DecStatusFlagsW = 3;
  localparam int unsigned DecStatusCodeLsb = 8;
  localparam int unsigned DecStatusGapW = DecStatusCodeLsb - DecStatusFlagsW;
  localparam int unsigned DecStatusTopW = ApbDataW - DecStatusCodeLsb - $bits(dec_status_e);

  typedef struct packed {
    logic [HpaW-1:0]                hpa_base;
    logic [HpaW-1:0]                hpa_size;
    logic [MaxLocalAddrW-1:0]       dpa_base;
    logic [$bits(ways_e)-1:0]       ways;
    logic [$bits(gran_e)-1:0]       gran;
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
  function automatic logic [ApbDataW-1:0] dec_word(dec_fields_t fields, dec_state_t st,
                                                   logic [DecWordW-1:0] word);
    logic [2*ApbDataW-1:0] targets;
    targets = fields.targets;
    case (word)
      DecHpaBaseLo: return fields.hpa_base[ApbDataW-1:0];
      DecHpaBaseHi: return ApbDataW'(fields.hpa_base[HpaW-1:ApbDataW]);
      DecHpaSizeLo: return fields.hpa_size[ApbDataW-1:0];
      DecHpaSizeHi: return ApbDataW'(fields.hpa_size[HpaW-1:ApbDataW]);
      DecDpaBaseLo: return fields.dpa_base[ApbDataW-1:0];
      DecDpaBaseHi: return ApbDataW'(fields.dpa_base[MaxLocalAddrW-1:ApbDataW]);
      DecWays: return ApbDataW'(fields.ways);
      DecGran: return ApbDataW'(fields.gran);
      DecTargetsLo: return targets[ApbDataW-1:0];
      DecTargetsHi: return targets[2*ApbDataW-1:ApbDataW];
      DecControl: return {DecControlTopW'(0), st.locked, st.committed};
      DecStatus:
      return {DecStatusTopW'(0), st.status, DecStatusGapW'(0), st.busy, st.locked, st.committed};
      default: return '0;
    endcase
  endfunction

  logic        [        HostW-1:0]               host_sel;
  logic        [     DecoderW-1:0]               decoder_sel;
  logic        [     DecWordW-1:0]               word_sel;
  logic                                          mapped;
  logic        [     ApbDataW-1:0]               read_word;
  logic                                          control_write;
  logic                                          control_reject;
  logic                                          field_fire;

  dec_fields_t                                   fields_q          [NUM_HOSTS][NUM_DECODERS];
  dec_state_t                                    decoder_state_q   [NUM_HOSTS][NUM_DECODERS];

  seq_state_e  [    NUM_HOSTS-1:0]               seq_state_q;
  logic        [    NUM_HOSTS-1:0][DecoderW-1:0] seq_decoder_q;
  logic        [    NUM_HOSTS-1:0]               seq_uncommit_q;
  logic        [    NUM_HOSTS-1:0]               seq_lock_q;
  dec_fields_t [    NUM_HOSTS-1:0]               seq_fields;
  logic        [    NUM_HOSTS-1:0]               host_busy;

  logic        [    NUM_HOSTS-1:0]               check_req;
  logic        [    NUM_HOSTS-1:0]               check_grant;
  logic                                          check_grant_valid;
  logic        [     HostArbW-1:0]               check_grant_index;
  logic        [     HostArbW-1:0]               check_owner_q;
  logic                                          check_hold_q;
  logic        [      MaxWays-1:0][  MediaW-1:0] check_targets;
  logic        [$bits(ways_e)-1:0]               check_ways;
  logic        [MaxLocalAddrW-1:0]               check_dpa_base;
  logic        [         HpaW-1:0]               check_hpa_size;
  logic                                          unused_req;

  // Decode the access
  assign host_sel = regs_rdec_req.addr[DecHostLsb+:HostW];
  assign decoder_sel = regs_rdec_req.addr[DecDecoderLsb+:DecoderW];
  assign word_sel = regs_rdec_req.addr[DecWordLsb+:DecWordW];
  assign mapped = ((regs_rdec_req.addr & RegDecoderMask) == RegDecoderBase) &&
                  (HostCountW'(host_sel) < HostCountW'(NUM_HOSTS)) &&
                  (DecoderCountW'(decoder_sel) < DecoderCountW'(NUM_DECODERS)) &&
                  (word_sel <= DecStatus);
  assign unused_req = ^{regs_rdec_req.read, regs_rdec_req.addr[DecWordLsb-1:0]};

  // Mark busy sequencers
  always_comb begin
    host_busy = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_busy[h] = (seq_state_q[h] != SEQ_IDLE);
    end
  end

  // Read the addressed word
  always_comb begin
    read_word = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (host_sel == HostW'(h) && decoder_sel == DecoderW'(d)) begin
          read_word = dec_word(fields_q[h][d], decoder_state_q[h][d], word_sel);
        end
      end
    end
  end

  // Refuse CONTROL while busy
  assign control_write       = regs_rdec_req.write && mapped && (word_sel == DecControl);
  assign control_reject      = control_write && host_busy[HostArbW'(host_sel)];
  assign field_fire          = regs_rdec_req.write && mapped;

  assign rdec_regs_rsp.hit   = mapped;
  assign rdec_regs_rsp.error = control_reject;
  assign rdec_regs_rsp.rdata = mapped ? read_word : '0;

  // Decoder fields and state
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic control_fire;
    logic commit_bit;
    logic lock_bit;
    logic target_committed;
    logic target_locked;

    assign control_fire = control_write && !control_reject && host_sel == HostW'(h) &&
                          regs_rdec_req.strb[0];
    assign commit_bit = regs_rdec_req.wdata[DecCommitBit];
    assign lock_bit = regs_rdec_req.wdata[DecLockBit];

    always_comb begin
      target_committed = 1'b0;
      target_locked    = 1'b0;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (decoder_sel == DecoderW'(d)) begin
          target_committed = decoder_state_q[h][d].committed;
          target_locked    = decoder_state_q[h][d].locked;
        end
      end
    end

    for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_decoder
      logic                field_write;
      logic [ApbDataW-1:0] old_word;
      logic [ApbDataW-1:0] new_word;

      assign field_write = field_fire && host_sel == HostW'(h) && decoder_sel == DecoderW'(d) &&
                           !decoder_state_q[h][d].committed && !decoder_state_q[h][d].busy;
      assign old_word = dec_word(fields_q[h][d], decoder_state_q[h][d], word_sel);
      assign new_word = lane_merge(old_word, regs_rdec_req.wdata, regs_rdec_req.strb);

      // Write uncommitted fields
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fields_q[h][d] <= '0;
        end else if (field_write) begin
          case (word_sel)
            DecHpaBaseLo: fields_q[h][d].hpa_base[ApbDataW-1:0] <= new_word;
            DecHpaBaseHi: fields_q[h][d].hpa_base[HpaW-1:ApbDataW] <= new_word[HpaW-ApbDataW-1:0];
            DecHpaSizeLo: fields_q[h][d].hpa_size[ApbDataW-1:0] <= new_word;
            DecHpaSizeHi: fields_q[h][d].hpa_size[HpaW-1:ApbDataW] <= new_word[HpaW-ApbDataW-1:0];
            DecDpaBaseLo: fields_q[h][d].dpa_base[ApbDataW-1:0] <= new_word;
            DecDpaBaseHi: begin
              fields_q[h][d].dpa_base[MaxLocalAddrW-1:ApbDataW] <=
                  new_word[MaxLocalAddrW-ApbDataW-1:0];
            end
            DecWays:      fields_q[h][d].ways <= new_word[$bits(ways_e)-1:0];
            DecGran:      fields_q[h][d].gran <= new_word[$bits(gran_e)-1:0];
            DecTargetsLo: fields_q[h][d].targets[TargetsPerWord-1:0] <= new_word;
            DecTargetsHi: fields_q[h][d].targets[MaxWays-1:TargetsPerWord] <= new_word;
            default: begin
            end
          endcase
        end
      end

      // Track decoder state
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          decoder_state_q[h][d] <= '{
            committed: 1'b0,
            locked: 1'b0,
            busy: 1'b0,
            status: DEC_ST_OK
          };
        end else if (control_fire && decoder_sel == DecoderW'(d)) begin
          if (!decoder_state_q[h][d].committed && commit_bit) begin
            decoder_state_q[h][d].busy <= 1'b1;
          end else if (decoder_state_q[h][d].locked && !commit_bit) begin
            decoder_state_q[h][d].status <= DEC_ST_LOCKED;
          end else if (decoder_state_q[h][d].committed && !decoder_state_q[h][d].locked &&
                       commit_bit && lock_bit) begin
            decoder_state_q[h][d].locked <= 1'b1;
            decoder_state_q[h][d].status <= DEC_ST_OK;
          end else if (decoder_state_q[h][d].committed && !commit_bit) begin
            decoder_state_q[h][d].busy <= 1'b1;
          end
        end else if (seq_decoder_q[h] == DecoderW'(d) && decoder_state_q[h][d].busy) begin
          if (seq_state_q[h] == SEQ_CHECK_WAIT && cap_regs_check_done &&
              check_owner_q == HostArbW'(h) && cap_regs_check_busy) begin
            decoder_state_q[h][d].busy   <= 1'b0;
            decoder_state_q[h][d].status <= DEC_ST_SHARED_BUSY;
          end else if (seq_state_q[h] == SEQ_WAIT && dec_regs_cfg_done[h]) begin
            decoder_state_q[h][d].busy   <= 1'b0;
            decoder_state_q[h][d].status <= dec_regs_cfg_status[h];
            if (dec_regs_cfg_status[h] == DEC_ST_OK) begin
              decoder_state_q[h][d].committed <= !seq_uncommit_q[h];
              decoder_state_q[h][d].locked    <= !seq_uncommit_q[h] && seq_lock_q[h];
            end
          end
        end
      end
    end

    // Sequence decoder commands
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
              seq_decoder_q[h]  <= decoder_sel;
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

    // Select programmed fields
    always_comb begin
      seq_fields[h] = '0;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (seq_decoder_q[h] == DecoderW'(d)) begin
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

  // Arbitrate shared-extent checks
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

  // Select the granted fields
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
  assign regs_cap_check_ways       = WayCountW'(ways_count(ways_e'(check_ways)));
  assign regs_cap_check_dpa_extent = CheckExtW'(check_dpa_base >> EXTENT_SHIFT);
  assign regs_cap_check_size       = CheckSizeW'(check_hpa_size >> EXTENT_SHIFT);

  // Hold capacity until uncommit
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
