// Lena-PMC shared definitions

package lpc_pkg;

  // Parameter ranges
  localparam int unsigned MinHosts = 1;
  localparam int unsigned MaxHosts = 8;
  localparam int unsigned MinMedia = 1;
  localparam int unsigned MaxMedia = 16;
  localparam int unsigned MinTrackerEntries = 64;
  localparam int unsigned MaxTrackerEntries = 2048;
  localparam int unsigned MinSfEntries = 4096;
  localparam int unsigned MaxSfEntries = 131072;
  localparam int unsigned MinDecoders = 1;
  localparam int unsigned MaxDecoders = 8;
  localparam int unsigned MinMediaExtents = 16;
  localparam int unsigned MaxMediaExtents = 1024;
  localparam int unsigned MinExtentShift = 14;
  localparam int unsigned MaxExtentShift = 28;
  localparam int unsigned MinMediaIdWidth = 2;
  localparam int unsigned MaxMediaIdWidth = 8;
  localparam int unsigned MinHomeEntries = 8;
  localparam int unsigned MinReqCredits = 8;
  localparam int unsigned MaxReqCredits = 64;
  localparam int unsigned MaxHostCredits = 64;
  localparam int unsigned MinXbarDepth = 1;
  localparam int unsigned MaxXbarDepth = 8;
  localparam int unsigned MinReadBufSlots = 8;
  localparam int unsigned MaxReadBufSlots = 256;

  // Fixed widths
  localparam int unsigned HostW = 3;
  localparam int unsigned MediaW = 4;
  localparam int unsigned DecoderW = 3;
  localparam int unsigned TagW = 12;
  localparam int unsigned NumTags = 1 << TagW;
  localparam int unsigned HpaW = 52;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned HpaLineW = HpaW - LineOffsetW;
  localparam int unsigned DataW = 512;
  localparam int unsigned MaskW = DataW / 8;
  localparam int unsigned LoadW = 2;
  localparam int unsigned MaxLocalAddrW = MaxExtentShift + $clog2(MaxMediaExtents);
  localparam int unsigned LocalLineW = MaxLocalAddrW - LineOffsetW;
  localparam int unsigned ExtentIndexW = $clog2(MaxMediaExtents);
  localparam int unsigned GlobalExtentW = MediaW + ExtentIndexW;
  localparam int unsigned BiSlotW = 4;
  localparam int unsigned BiIdW = MediaW + BiSlotW;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned WayCountW = $clog2(MaxWays + 1);
  localparam int unsigned ErrSourceW = 4;
  localparam int unsigned ErrTypeW = 4;

  // Snoop filter and BI engine
  localparam int unsigned SfWays = 16;
  localparam int unsigned SfWayW = $clog2(SfWays);
  localparam int unsigned BiReqSlots = 8;
  localparam int unsigned EvictEntries = 4;
  localparam int unsigned BiSlots = BiReqSlots + EvictEntries;

  // Tracker entries of each home beyond its share of TRACKER_ENTRIES, kept for
  // zero writes and scrub reads
  localparam int unsigned BgEntries = 1;

  // Home error producers (pipeline and media dispatch)
  localparam int unsigned HomeErrProducers = 2;

  // New ops held in P1 to P4, counted for the arbiter
  localparam int unsigned ClaimCountW = 3;

  // Tracker index, wide enough for every write-buffer slot of the largest home
  // (request entries, the background entry, eviction entries and dirty-data slots)
  localparam int unsigned TrackerIndexW = $clog2(
    MaxTrackerEntries + BgEntries + EvictEntries + BiReqSlots
  );

  // Host request opcodes
  typedef enum logic [1:0] {
    OP_RD  = 2'd0,
    OP_WR  = 2'd1,
    OP_WRP = 2'd2,
    OP_RSV = 2'd3
  } opcode_e;

  // Request meta values
  typedef enum logic [1:0] {
    META_NC = 2'd0,
    META_S  = 2'd1,
    META_E  = 2'd2,
    META_WB = 2'd3
  } meta_e;

  // Interleave way codes
  typedef enum logic [3:0] {
    WAYS_1  = 4'd0,
    WAYS_2  = 4'd1,
    WAYS_4  = 4'd2,
    WAYS_8  = 4'd3,
    WAYS_16 = 4'd4,
    WAYS_3  = 4'd8,
    WAYS_6  = 4'd9,
    WAYS_12 = 4'd10
  } ways_e;

  // Interleave granularity codes, 256 B << code
  typedef enum logic [2:0] {
    GRAN_256B = 3'd0,
    GRAN_512B = 3'd1,
    GRAN_1K   = 3'd2,
    GRAN_2K   = 3'd3,
    GRAN_4K   = 3'd4,
    GRAN_8K   = 3'd5,
    GRAN_16K  = 3'd6
  } gran_e;

  // Extent states
  typedef enum logic [1:0] {
    EXT_FREE       = 2'd0,
    EXT_ALLOCATED  = 2'd1,
    EXT_RELEASING  = 2'd2,
    EXT_SANITIZING = 2'd3
  } extent_state_e;

  // Mailbox commands and return codes
  localparam int unsigned MbCodeW = 8;
  localparam int unsigned MbArgs = 4;

  typedef enum logic [MbCodeW-1:0] {
    MB_NOP            = 8'h00,
    MB_ADD_EXTENT     = 8'h01,
    MB_RELEASE_EXTENT = 8'h02,
    MB_GET_EXTENT     = 8'h03
  } mb_command_e;

  typedef enum logic [MbCodeW-1:0] {
    MB_RC_OK           = 8'h00,
    MB_RC_BAD_COMMAND  = 8'h01,
    MB_RC_BAD_INDEX    = 8'h02,
    MB_RC_BAD_STATE    = 8'h03,
    MB_RC_BAD_ARGUMENT = 8'h04,
    MB_RC_UNSUPPORTED  = 8'h05
  } mb_rc_e;

  // Decoder programming
  typedef enum logic [1:0] {
    DEC_OP_COMMIT   = 2'd0,
    DEC_OP_UNCOMMIT = 2'd1
  } dec_op_e;

  typedef enum logic [3:0] {
    DEC_ST_OK          = 4'd0,
    DEC_ST_ALIGN       = 4'd1,
    DEC_ST_SIZE        = 4'd2,
    DEC_ST_WAYS        = 4'd3,
    DEC_ST_GRAN        = 4'd4,
    DEC_ST_TARGET      = 4'd5,
    DEC_ST_REPEAT      = 4'd6,
    DEC_ST_OVERLAP_HPA = 4'd7,
    DEC_ST_OVERLAP_DPA = 4'd8,
    DEC_ST_LOCKED      = 4'd9,
    DEC_ST_SHARED_BUSY = 4'd10
  } dec_status_e;

  // Home configuration ops
  typedef enum logic [1:0] {
    CFG_ALLOCATE = 2'd0,
    CFG_RELEASE  = 2'd1,
    CFG_FREE     = 2'd2
  } cfg_kind_e;

  // Background ops
  typedef enum logic [0:0] {
    BG_ZERO_WRITE = 1'b0,
    BG_SCRUB_READ = 1'b1
  } bg_kind_e;

  // Error record sources and types
  typedef enum logic [ErrSourceW-1:0] {
    SRC_HOST_PORT = 4'd0,
    SRC_DECODE    = 4'd1,
    SRC_HOME      = 4'd2,
    SRC_MEDIA     = 4'd3,
    SRC_CAPACITY  = 4'd4,
    SRC_SCRUB     = 4'd5
  } err_source_e;

  typedef enum logic [ErrTypeW-1:0] {
    ERR_TAG_DUPLICATE = 4'd0,
    ERR_DECODE_MISS   = 4'd1,
    ERR_DENIED        = 4'd2,
    ERR_MEDIA_POISON  = 4'd3,
    ERR_MEDIA_WRITE   = 4'd4,
    ERR_CORRECTED     = 4'd5,
    ERR_BI_POISON     = 4'd6,
    ERR_BAD_OPCODE    = 4'd7,
    ERR_SCRUB_POISON  = 4'd8,
    ERR_BI_UNEXPECTED = 4'd9
  } err_type_e;

  typedef logic [BiIdW-1:0] bi_id_t;

  // Host channel payloads
  typedef struct packed {
    opcode_e             opcode;
    meta_e               meta;
    logic [HpaLineW-1:0] addr;
    logic [TagW-1:0]     tag;
    logic [MaskW-1:0]    mask;
    logic [DataW-1:0]    data;
  } host_req_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic             poison;
    logic [LoadW-1:0] load;
  } host_ndr_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic             poison;
    logic [LoadW-1:0] load;
    logic [DataW-1:0] data;
  } host_drs_t;

  typedef struct packed {
    logic [HpaLineW-1:0] addr;
    bi_id_t              id;
  } host_bireq_t;

  typedef struct packed {
    bi_id_t           id;
    logic             dirty;
    logic             poison;
    logic [DataW-1:0] data;
  } host_birsp_t;

  // Decoded request
  typedef struct packed {
    logic [HostW-1:0]      host;
    logic [TagW-1:0]       tag;
    opcode_e               opcode;
    meta_e                 meta;
    logic [MediaW-1:0]     home;
    logic [LocalLineW-1:0] line;
    logic [MaskW-1:0]      mask;
    logic [DataW-1:0]      data;
  } dec_req_t;

  // Host responses
  typedef struct packed {
    logic [HostW-1:0] host;
    logic [TagW-1:0]  tag;
    logic             poison;
    logic [LoadW-1:0] load;
  } ndr_msg_t;

  typedef struct packed {
    logic [HostW-1:0] host;
    logic [TagW-1:0]  tag;
    logic             poison;
    logic [LoadW-1:0] load;
    logic [DataW-1:0] data;
  } drs_msg_t;

  // Back-invalidate messages
  typedef struct packed {
    logic [HostW-1:0]      host;
    logic [MediaW-1:0]     home;
    logic [LocalLineW-1:0] line;
    bi_id_t                id;
  } bireq_msg_t;

  typedef struct packed {
    logic [HostW-1:0] host;
    bi_id_t           id;
    logic             dirty;
    logic             poison;
    logic [DataW-1:0] data;
  } birsp_msg_t;

  // Decoder programming
  typedef struct packed {
    dec_op_e                        op;
    logic [DecoderW-1:0]            index;
    logic [HpaW-1:0]                hpa_base;
    logic [HpaW-1:0]                hpa_size;
    logic [MaxLocalAddrW-1:0]       dpa_base;
    ways_e                          ways;
    gran_e                          gran;
    logic [MaxWays-1:0][MediaW-1:0] targets;
  } dec_cfg_t;

  // Firewall configuration op
  typedef struct packed {
    cfg_kind_e               kind;
    logic [ExtentIndexW-1:0] extent;
    logic [MaxHosts-1:0]     hosts;
    logic                    shared;
  } cfg_op_t;

  // Background op
  typedef struct packed {
    bg_kind_e              kind;
    logic [LocalLineW-1:0] line;
  } bg_op_t;

  // Background op completion
  typedef struct packed {
    bg_kind_e              kind;
    logic [LocalLineW-1:0] line;
    logic                  error;
  } bg_done_t;

  // Error record
  typedef struct packed {
    err_source_e       source;
    err_type_e         kind;
    logic [HostW-1:0]  host;
    logic [TagW-1:0]   tag;
    logic [MediaW-1:0] port;
    logic [HpaW-1:0]   addr;
  } err_rec_t;

  // Home pipeline sources
  typedef enum logic [2:0] {
    SRC_OP_CONFIG = 3'd0,
    SRC_OP_BIRSP  = 3'd1,
    SRC_OP_REPLAY = 3'd2,
    SRC_OP_HOST   = 3'd3,
    SRC_OP_BG     = 3'd4
  } op_source_e;

  // Home pipeline op
  typedef struct packed {
    op_source_e               source;
    opcode_e                  opcode;
    meta_e                    meta;
    logic [HostW-1:0]         host;
    logic [TagW-1:0]          tag;
    logic [LocalLineW-1:0]    line;
    logic [TrackerIndexW-1:0] entry;
    bg_kind_e                 bg_kind;
  } home_op_t;

  // Media op
  typedef struct packed {
    logic [TrackerIndexW-1:0] entry;
    logic [HostW-1:0]         host;
    logic [TagW-1:0]          tag;
    logic                     write;
    logic                     background;
    logic                     poison;
    logic [LocalLineW-1:0]    line;
  } disp_op_t;

  // Forwarded read
  typedef struct packed {
    logic [TrackerIndexW-1:0] source;
    logic [HostW-1:0]         host;
    logic [TagW-1:0]          tag;
  } fwd_op_t;

  // APB and AXI4 field widths
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;
  localparam int unsigned ApbProtW = 3;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiSizeW = 3;
  localparam int unsigned AxiBurstW = 2;
  localparam int unsigned AxiRespW = 2;
  localparam int unsigned MediaUserW = 2;

  // Register bus, lpc_regs to its sub-blocks
  // A request is held for the one cycle of the APB access phase, and the
  // sub-block answers in that cycle.
  typedef struct packed {
    logic                read;
    logic                write;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] wdata;
    logic [ApbStrbW-1:0] strb;
  } reg_req_t;

  typedef struct packed {
    logic                hit;
    logic                error;
    logic [ApbDataW-1:0] rdata;
  } reg_rsp_t;

  // Merge written byte lanes of a register
  function automatic logic [ApbDataW-1:0] lane_merge(
    logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [ApbStrbW-1:0] strb);
    logic [ApbDataW-1:0] merged;
    for (int unsigned b = 0; b < ApbStrbW; b++) begin
      merged[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Register windows of the sub-blocks
  localparam logic [ApbAddrW-1:0] RegQosBase = 16'h0100;
  localparam logic [ApbAddrW-1:0] RegRasBase = 16'h0400;
  localparam logic [ApbAddrW-1:0] RegSfBase = 16'h0500;
  localparam logic [ApbAddrW-1:0] RegWindowMask = 16'hFF00;
  localparam logic [ApbAddrW-1:0] RegDecoderBase = 16'h1000;
  localparam logic [ApbAddrW-1:0] RegDecoderMask = 16'hF000;

  // Register address fields
  // A 256-byte window holds 64 words, picked by the address bits above the byte lanes.
  localparam int unsigned RegWordLsb = 2;
  localparam int unsigned RegWordW = 6;
  localparam int unsigned RegWindowLsb = RegWordLsb + RegWordW;
  localparam int unsigned RegWindowW = ApbAddrW - RegWindowLsb;

  // QoS settings
  localparam int unsigned QosRateW = 17;
  localparam int unsigned QosRateFractionW = 16;
  localparam int unsigned QosBurstW = 8;
  localparam int unsigned QuotaW = 12;
  localparam int unsigned RbufQuotaW = 9;
  localparam int unsigned WeightW = 4;

  // Token-bucket regulator of one host, rate in 1/65536 line per cycle
  typedef struct packed {
    logic                 enable;
    logic [QosRateW-1:0]  rate;
    logic [QosBurstW-1:0] burst;
  } qos_reg_cfg_t;

  // Per-host home limits
  typedef struct packed {
    logic [QuotaW-1:0]     tracker_quota;
    logic [RbufQuotaW-1:0] rbuf_quota;
    logic [QuotaW-1:0]     tracker_reserve;
    logic [RbufQuotaW-1:0] rbuf_reserve;
    logic [WeightW-1:0]    weight;
  } qos_host_cfg_t;

  // Reset reserve of each host, an equal share of half the capacity and at least one
  function automatic int unsigned reserve_reset(int unsigned capacity, int unsigned num_hosts);
    int unsigned share;
    share = capacity / (2 * num_hosts);
    return (share < 1) ? 1 : share;
  endfunction

  // Response load levels
  localparam logic [LoadW-1:0] LoadLight = LoadW'(0);
  localparam logic [LoadW-1:0] LoadModerate = LoadW'(1);
  localparam logic [LoadW-1:0] LoadHigh = LoadW'(2);
  localparam logic [LoadW-1:0] LoadHeavy = LoadW'(3);

  // Home load-level thresholds, occupancy in 1/256 of capacity for levels 1 to 3
  localparam int unsigned LoadLevels = 3;
  localparam int unsigned LevelThresholdW = 8;

  typedef struct packed {
    logic [LoadLevels-1:0][LevelThresholdW-1:0] tracker;
    logic [LoadLevels-1:0][LevelThresholdW-1:0] media_queue;
  } qos_level_cfg_t;

  // Way count from its code
  function automatic int unsigned ways_count(ways_e code);
    case (code)
      WAYS_1:  return 1;
      WAYS_2:  return 2;
      WAYS_4:  return 4;
      WAYS_8:  return 8;
      WAYS_16: return 16;
      WAYS_3:  return 3;
      WAYS_6:  return 6;
      WAYS_12: return 12;
      default: return 0;
    endcase
  endfunction

  // Tracker entries per home
  function automatic int unsigned home_entries(int unsigned tracker_entries,
                                               int unsigned num_media);
    int unsigned entries;
    entries = tracker_entries / num_media;
    return (entries < MinHomeEntries) ? MinHomeEntries : entries;
  endfunction

  // Tracker entry states
  typedef enum logic [3:0] {
    TRK_FREE   = 4'd0,
    TRK_WAIT   = 4'd1,
    TRK_READY  = 4'd2,
    TRK_REPLAY = 4'd3,
    TRK_ISSUED = 4'd4,
    TRK_FWD    = 4'd5,
    TRK_DONE   = 4'd6,
    TRK_DENIED = 4'd7,
    TRK_BI     = 4'd8,
    TRK_PARK   = 4'd9
  } trk_state_e;

  // Snoop-filter turn kinds
  typedef enum logic [2:0] {
    SF_RD_NC = 3'd0,
    SF_RD_S  = 3'd1,
    SF_RD_E  = 3'd2,
    SF_WR    = 3'd3,
    SF_WB    = 3'd4,
    SF_ZERO  = 3'd5,
    SF_EVICT = 3'd6,
    SF_BIRSP = 3'd7
  } sf_kind_e;

  typedef struct packed {
    sf_kind_e              kind;
    logic [HostW-1:0]      host;
    sf_kind_e              owner_kind;
    logic [HostW-1:0]      owner_host;
    logic                  last;
    logic                  evict_ok;
    logic                  bi_ok;
    logic [LocalLineW-1:0] hand_line;
  } sf_op_t;

  typedef struct packed {
    logic                  tracked;
    logic                  bi;
    logic [MaxHosts-1:0]   targets;
    logic                  owner;
    logic                  park;
    logic                  slot_wait;
    logic                  evict;
    logic [LocalLineW-1:0] victim_line;
    logic                  handover;
  } sf_result_t;

  // BI slot launch
  typedef struct packed {
    logic [$clog2(BiSlots)-1:0] slot;
    logic [LocalLineW-1:0]      line;
    logic [MaxHosts-1:0]        targets;
    logic [TrackerIndexW-1:0]   owner;
    sf_kind_e                   owner_kind;
    logic [HostW-1:0]           owner_host;
    logic                       merge;
  } bi_launch_t;

endpackage
