// Media side testbench

module tb_media
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned HOME_ENTRIES   = 64,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned READ_BUF_SLOTS = 64,
  parameter int unsigned EXTENT_SHIFT   = 28,
  parameter int unsigned MEDIA_EXTENTS  = 256,
  parameter int unsigned HOME_INDEX     = 5,
  parameter int unsigned CYCLES         = 30000
);

  localparam int unsigned AxiAddrW       = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS);
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS);
  localparam int unsigned IdW            = MEDIA_ID_WIDTH;
  localparam int unsigned LineW          = AxiAddrW - LineOffsetW;
  localparam int unsigned LinePool       = 192;
  localparam int unsigned MaxErrors      = 10;
  localparam int unsigned WatchdogCycles = 3 * CYCLES + 20000;
  localparam int unsigned StallCycles    = 5000;
  localparam int unsigned PhaseCycles    = 1500;
  localparam int unsigned ArBudget       = 1;
  localparam int unsigned DrsBudget      = 3;
  localparam int unsigned AgeHostArs     = 34;

  typedef logic [LineW-1:0] line_t;
  typedef logic [DataW-1:0] data_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR watchdog: no end after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Initial media pattern
  function automatic data_t initial_data(line_t line);
    data_t data;
    for (int i = 0; i < DataW / 32; i++) begin
      data[i*32+:32] = (32'(line) * 32'd16 + 32'(i)) ^ 32'h5a5a_1234;
    end
    return data;
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int i = 0; i < DataW / 32; i++) begin
      data[i*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic data_t merge(data_t old, data_t data, logic [MaskW-1:0] mask);
    data_t result;
    result = old;
    for (int i = 0; i < MaskW; i++) begin
      if (mask[i]) begin
        result[i*8+:8] = data[i*8+:8];
      end
    end
    return result;
  endfunction

  // Devices under test
  logic                            pipe_disp_valid;
  disp_op_t                        pipe_disp;
  logic [NUM_HOSTS-1:0][3:0]       regs_home_weight;
  logic                            pipe_wbuf_valid;
  logic [TrackerIndexW-1:0]        pipe_wbuf_entry;
  logic [DataW-1:0]                pipe_wbuf_data;
  logic [MaskW-1:0]                pipe_wbuf_mask;
  logic                            trk_fwd_valid;
  fwd_op_t                         trk_fwd;
  logic [NUM_HOSTS-1:0]            buf_trk_fwd_room;
  logic [NUM_HOSTS-1:0]            fwd_room_seen;
  logic                            buf_disp_r_hold;
  logic                            buf_trk_fwd_done_valid;
  logic [TrackerIndexW-1:0]        buf_trk_fwd_done_entry;
  logic                            disp_trk_rd_done_valid;
  logic [TrackerIndexW-1:0]        disp_trk_rd_done_entry;
  logic                            disp_trk_wr_done_valid;
  logic [TrackerIndexW-1:0]        disp_trk_wr_done_entry;
  logic                            disp_trk_wr_done_error;
  logic                            pipe_rsp_ndr_valid;
  ndr_msg_t                        pipe_rsp_ndr;
  logic                            pipe_rsp_drs_valid;
  drs_msg_t                        pipe_rsp_drs;
  logic [NUM_HOSTS-1:0]            rsp_pipe_ndr_ready;
  logic [NUM_HOSTS-1:0]            rsp_pipe_drs_ready;
  logic [LoadW-1:0]                level_rsp_load;
  logic                            home_xbar_ndr_valid;
  ndr_msg_t                        home_xbar_ndr;
  logic [NUM_HOSTS-1:0]            xbar_home_ndr_ready;
  logic                            home_xbar_drs_valid;
  drs_msg_t                        home_xbar_drs;
  logic [NUM_HOSTS-1:0]            xbar_home_drs_ready;
  logic                            disp_ras_err_valid;
  err_rec_t                        disp_ras_err;
  logic                            disp_ras_drop;
  logic                            home_regs_corrected;

  logic                            disp_buf_wread_valid;
  logic [TrackerIndexW-1:0]        disp_buf_wread_entry;
  logic [DataW-1:0]                buf_disp_wread_data;
  logic [MaskW-1:0]                buf_disp_wread_mask;
  logic                            buf_disp_slot_valid;
  logic [SlotW-1:0]                buf_disp_slot;
  logic                            disp_buf_slot_take;
  logic [HostW-1:0]                disp_buf_slot_host;
  logic [TagW-1:0]                 disp_buf_slot_tag;
  logic                            disp_buf_rdata_valid;
  logic [SlotW-1:0]                disp_buf_rdata_slot;
  logic [DataW-1:0]                disp_buf_rdata;
  logic                            disp_buf_rdata_poison;
  logic [$clog2(HOME_ENTRIES+1)-1:0] disp_level_queued;
  logic [NUM_HOSTS-1:0]            buf_rquota_fill_free;
  logic [NUM_HOSTS-1:0]            buf_rquota_read_free;
  logic                            buf_rsp_fill_valid;
  logic [SlotW-1:0]                buf_rsp_fill_slot;
  logic [HostW-1:0]                buf_rsp_fill_host;
  logic [TagW-1:0]                 buf_rsp_fill_tag;
  logic                            buf_rsp_fill_poison;
  logic [DataW-1:0]                buf_rsp_fill_data;
  logic                            rsp_buf_fill_bypass;
  logic                            rsp_buf_rread_valid;
  logic [SlotW-1:0]                rsp_buf_rread_slot;
  logic [DataW-1:0]                buf_rsp_rread_data;
  logic [TagW-1:0]                 buf_rsp_rread_tag;
  logic                            buf_rsp_rread_poison;

  logic                            media_awvalid;
  logic                            media_awready;
  logic [IdW-1:0]                  media_awid;
  logic [AxiAddrW-1:0]             media_awaddr;
  logic [7:0]                      media_awlen;
  logic [2:0]                      media_awsize;
  logic [1:0]                      media_awburst;
  logic                            media_wvalid;
  logic                            media_wready;
  logic [DataW-1:0]                media_wdata;
  logic [MaskW-1:0]                media_wstrb;
  logic                            media_wlast;
  logic                            media_wuser;
  logic                            media_bvalid;
  logic                            media_bready;
  logic [IdW-1:0]                  media_bid;
  logic [1:0]                      media_bresp;
  logic                            media_arvalid;
  logic                            media_arready;
  logic [IdW-1:0]                  media_arid;
  logic [AxiAddrW-1:0]             media_araddr;
  logic [7:0]                      media_arlen;
  logic [2:0]                      media_arsize;
  logic [1:0]                      media_arburst;
  logic                            media_rvalid;
  logic                            media_rready;
  logic [IdW-1:0]                  media_rid;
  logic [DataW-1:0]                media_rdata;
  logic [1:0]                      media_rresp;
  logic                            media_rlast;
  logic [1:0]                      media_ruser;

  lpc_media_dispatch #(
    .NUM_HOSTS     (NUM_HOSTS),
    .HOME_ENTRIES  (HOME_ENTRIES),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS(READ_BUF_SLOTS),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_EXTENTS (MEDIA_EXTENTS)
  ) u_dispatch (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .top_home_index          (MediaW'(HOME_INDEX)),
    .pipe_disp_valid         (pipe_disp_valid),
    .pipe_disp               (pipe_disp),
    .regs_home_weight        (regs_home_weight),
    .disp_trk_rd_done_valid  (disp_trk_rd_done_valid),
    .disp_trk_rd_done_entry  (disp_trk_rd_done_entry),
    .disp_trk_wr_done_valid  (disp_trk_wr_done_valid),
    .disp_trk_wr_done_entry  (disp_trk_wr_done_entry),
    .disp_trk_wr_done_error  (disp_trk_wr_done_error),
    .disp_buf_wread_valid    (disp_buf_wread_valid),
    .disp_buf_wread_entry    (disp_buf_wread_entry),
    .buf_disp_wread_data     (buf_disp_wread_data),
    .buf_disp_wread_mask     (buf_disp_wread_mask),
    .buf_disp_slot_valid     (buf_disp_slot_valid),
    .buf_disp_slot           (buf_disp_slot),
    .disp_buf_slot_take      (disp_buf_slot_take),
    .disp_buf_slot_host      (disp_buf_slot_host),
    .disp_buf_slot_tag       (disp_buf_slot_tag),
    .buf_disp_r_hold         (buf_disp_r_hold),
    .disp_buf_rdata_valid    (disp_buf_rdata_valid),
    .disp_buf_rdata_slot     (disp_buf_rdata_slot),
    .disp_buf_rdata          (disp_buf_rdata),
    .disp_buf_rdata_poison   (disp_buf_rdata_poison),
    .disp_level_queued       (disp_level_queued),
    .disp_ras_err_valid      (disp_ras_err_valid),
    .disp_ras_err            (disp_ras_err),
    .disp_ras_drop           (disp_ras_drop),
    .home_regs_corrected     (home_regs_corrected),
    .media_awvalid           (media_awvalid),
    .media_awready           (media_awready),
    .media_awid              (media_awid),
    .media_awaddr            (media_awaddr),
    .media_awlen             (media_awlen),
    .media_awsize            (media_awsize),
    .media_awburst           (media_awburst),
    .media_wvalid            (media_wvalid),
    .media_wready            (media_wready),
    .media_wdata             (media_wdata),
    .media_wstrb             (media_wstrb),
    .media_wlast             (media_wlast),
    .media_wuser             (media_wuser),
    .media_bvalid            (media_bvalid),
    .media_bready            (media_bready),
    .media_bid               (media_bid),
    .media_bresp             (media_bresp),
    .media_arvalid           (media_arvalid),
    .media_arready           (media_arready),
    .media_arid              (media_arid),
    .media_araddr            (media_araddr),
    .media_arlen             (media_arlen),
    .media_arsize            (media_arsize),
    .media_arburst           (media_arburst),
    .media_rvalid            (media_rvalid),
    .media_rready            (media_rready),
    .media_rid               (media_rid),
    .media_rdata             (media_rdata),
    .media_rresp             (media_rresp),
    .media_rlast             (media_rlast),
    .media_ruser             (media_ruser)
  );

  // Unchecked dispatch outputs
  logic unused_dispatch;
  assign unused_dispatch = ^{disp_level_queued, disp_ras_drop};

  lpc_data_buf #(
    .NUM_HOSTS     (NUM_HOSTS),
    .HOME_ENTRIES  (HOME_ENTRIES),
    .READ_BUF_SLOTS(READ_BUF_SLOTS)
  ) u_data_buf (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_wbuf_valid         (pipe_wbuf_valid),
    .pipe_wbuf_entry         (pipe_wbuf_entry),
    .pipe_wbuf_data          (pipe_wbuf_data),
    .pipe_wbuf_mask          (pipe_wbuf_mask),
    .disp_buf_wread_valid    (disp_buf_wread_valid),
    .disp_buf_wread_entry    (disp_buf_wread_entry),
    .buf_disp_wread_data     (buf_disp_wread_data),
    .buf_disp_wread_mask     (buf_disp_wread_mask),
    .trk_fwd_valid           (trk_fwd_valid),
    .trk_fwd                 (trk_fwd),
    .buf_trk_fwd_room        (buf_trk_fwd_room),
    .buf_trk_fwd_done_valid  (buf_trk_fwd_done_valid),
    .buf_trk_fwd_done_entry  (buf_trk_fwd_done_entry),
    .buf_disp_slot_valid     (buf_disp_slot_valid),
    .buf_disp_slot           (buf_disp_slot),
    .disp_buf_slot_take      (disp_buf_slot_take),
    .disp_buf_slot_host      (disp_buf_slot_host),
    .disp_buf_slot_tag       (disp_buf_slot_tag),
    .buf_rquota_fill_free    (buf_rquota_fill_free),
    .buf_rquota_read_free    (buf_rquota_read_free),
    .buf_disp_r_hold         (buf_disp_r_hold),
    .disp_buf_rdata_valid    (disp_buf_rdata_valid),
    .disp_buf_rdata_slot     (disp_buf_rdata_slot),
    .disp_buf_rdata          (disp_buf_rdata),
    .disp_buf_rdata_poison   (disp_buf_rdata_poison),
    .buf_rsp_fill_valid      (buf_rsp_fill_valid),
    .buf_rsp_fill_slot       (buf_rsp_fill_slot),
    .buf_rsp_fill_host       (buf_rsp_fill_host),
    .buf_rsp_fill_tag        (buf_rsp_fill_tag),
    .buf_rsp_fill_poison     (buf_rsp_fill_poison),
    .buf_rsp_fill_data       (buf_rsp_fill_data),
    .rsp_buf_fill_bypass     (rsp_buf_fill_bypass),
    .rsp_buf_rread_valid     (rsp_buf_rread_valid),
    .rsp_buf_rread_slot      (rsp_buf_rread_slot),
    .buf_rsp_rread_data      (buf_rsp_rread_data),
    .buf_rsp_rread_tag       (buf_rsp_rread_tag),
    .buf_rsp_rread_poison    (buf_rsp_rread_poison)
  );

  lpc_home_rsp #(
    .NUM_HOSTS     (NUM_HOSTS),
    .READ_BUF_SLOTS(READ_BUF_SLOTS)
  ) u_rsp (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_rsp_ndr_valid  (pipe_rsp_ndr_valid),
    .pipe_rsp_ndr        (pipe_rsp_ndr),
    .rsp_pipe_ndr_ready  (rsp_pipe_ndr_ready),
    .pipe_rsp_drs_valid  (pipe_rsp_drs_valid),
    .pipe_rsp_drs        (pipe_rsp_drs),
    .rsp_pipe_drs_ready  (rsp_pipe_drs_ready),
    .buf_rsp_fill_valid  (buf_rsp_fill_valid),
    .buf_rsp_fill_slot   (buf_rsp_fill_slot),
    .buf_rsp_fill_host   (buf_rsp_fill_host),
    .buf_rsp_fill_tag    (buf_rsp_fill_tag),
    .buf_rsp_fill_poison (buf_rsp_fill_poison),
    .buf_rsp_fill_data   (buf_rsp_fill_data),
    .rsp_buf_fill_bypass (rsp_buf_fill_bypass),
    .rsp_buf_rread_valid (rsp_buf_rread_valid),
    .rsp_buf_rread_slot  (rsp_buf_rread_slot),
    .buf_rsp_rread_data  (buf_rsp_rread_data),
    .buf_rsp_rread_tag   (buf_rsp_rread_tag),
    .buf_rsp_rread_poison(buf_rsp_rread_poison),
    .level_rsp_load      (level_rsp_load),
    .home_xbar_ndr_valid (home_xbar_ndr_valid),
    .home_xbar_ndr       (home_xbar_ndr),
    .xbar_home_ndr_ready (xbar_home_ndr_ready),
    .home_xbar_drs_valid (home_xbar_drs_valid),
    .home_xbar_drs       (home_xbar_drs),
    .xbar_home_drs_ready (xbar_home_drs_ready)
  );

  // Knobs of the current phase
  int unsigned op_pct;
  int unsigned write_pct;
  int unsigned background_pct;
  int unsigned fwd_pct;
  int unsigned deny_pct;
  int unsigned arready_pct;
  int unsigned awready_pct;
  int unsigned wready_pct;
  int unsigned rvalid_pct;
  int unsigned bvalid_pct;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned inject_pct;
  int unsigned drs_ready_pct;
  int unsigned ndr_ready_pct;
  int          blocked_host;
  int          held_host;
  int          forced_host;
  int unsigned tracker_quota;
  int unsigned rbuf_quota [NUM_HOSTS];
  int unsigned host_units [NUM_HOSTS];
  int unsigned host_entries [NUM_HOSTS];
  int unsigned host_reads [NUM_HOSTS];
  int unsigned host_reads_max [NUM_HOSTS];
  bit          traffic_on;
  bit          in_reset;

  // Tracker model state
  typedef struct {
    bit                 busy;
    bit                 write;
    bit                 background;
    bit                 full;
    bit                 done;
    int                 host;
    int                 tag;
    line_t              line;
    data_t              data;
    logic [MaskW-1:0]   mask;
    bit                 poison;
    int                 fwd_pending;
    longint             disp_cycle;
  } entry_t;

  typedef struct {
    bit     ndr;
    bit     media;
    bit     resolved;
    line_t  line;
    data_t  data;
    bit     poison;
  } expect_t;

  typedef struct {
    int host;
    int tag;
    bit poison;
  } ndr_t;

  entry_t      entries [HOME_ENTRIES];
  bit          line_busy [line_t];
  int          line_entry [line_t];
  data_t       ref_data [line_t];
  bit          ref_poison [line_t];
  expect_t     expected [int];
  ndr_t        ndr_pending [$];
  err_rec_t    records [$];
  line_t       line_pool [LinePool];
  int          next_tag [NUM_HOSTS];
  int unsigned corrected_expected;
  int unsigned corrected_seen;

  // Statistics
  int unsigned reads_sent;
  int unsigned background_reads_done;
  int unsigned writes_sent;
  int unsigned background_sent;
  int unsigned forwards_sent;
  int unsigned denials_sent;
  int unsigned drs_seen;
  int unsigned drs_other_seen;
  int unsigned ndr_seen;
  int unsigned records_seen;
  int unsigned ar_latency_max;
  int unsigned drs_latency_max;
  int unsigned latency_samples;
  longint      last_progress;

  // Memory model state
  typedef struct {
    int     id;
    line_t  line;
    longint ready;
    bit     error;
  } media_req_t;

  typedef struct {
    data_t            data;
    logic [MaskW-1:0] strobe;
    bit               poison;
  } beat_t;

  media_req_t  ar_pending [$];
  media_req_t  aw_pending [$];
  media_req_t  b_pending [$];
  beat_t       w_pending [$];
  data_t       mem_data [line_t];
  bit          mem_poison [line_t];
  bit          inject_read [line_t];
  bit          inject_write [line_t];
  longint      ar_cycle [line_t];
  longint      r_cycle [line_t];
  longint      disp_cycle_of [line_t];
  int          ar_hosts [$];
  bit          record_ar_hosts;
  int          age_line_valid;
  line_t       age_line;
  longint      age_wait;
  int          age_host_ars;

  function automatic int key_of(int host, int tag);
    return host * NumTags + tag;
  endfunction

  function automatic data_t ref_read(line_t line);
    return ref_data.exists(line) ? ref_data[line] : initial_data(line);
  endfunction

  function automatic data_t mem_read(line_t line);
    return mem_data.exists(line) ? mem_data[line] : initial_data(line);
  endfunction

  function automatic int new_tag(int host);
    int tag;
    for (int tries = 0; tries < NumTags; tries++) begin
      tag = next_tag[host];
      next_tag[host] = (next_tag[host] + 1) % NumTags;
      if (!expected.exists(key_of(host, tag))) begin
        return tag;
      end
    end
    return -1;
  endfunction

  function automatic int free_entry();
    int start;
    start = $urandom_range(HOME_ENTRIES - 1);
    for (int i = 0; i < HOME_ENTRIES; i++) begin
      if (!entries[(start + i) % HOME_ENTRIES].busy) begin
        return (start + i) % HOME_ENTRIES;
      end
    end
    return -1;
  endfunction

  function automatic int free_line();
    int start;
    start = $urandom_range(LinePool - 1);
    for (int i = 0; i < LinePool; i++) begin
      if (!line_busy.exists(line_pool[(start + i) % LinePool])) begin
        return (start + i) % LinePool;
      end
    end
    return -1;
  endfunction

  function automatic err_rec_t make_record(err_source_e source, err_type_e kind, int host,
                                           int tag, line_t line);
    err_rec_t record;
    record.source = source;
    record.kind   = kind;
    record.host   = HostW'(host);
    record.tag    = TagW'(tag);
    record.port   = MediaW'(HOME_INDEX);
    record.addr   = HpaW'({line, 6'd0});
    return record;
  endfunction

  // Forget in-flight state
  function automatic void clear_state();
    foreach (line_busy[line]) begin
      ref_data[line]   = mem_read(line);
      ref_poison[line] = mem_poison.exists(line) ? mem_poison[line] : 1'b0;
    end
    for (int e = 0; e < HOME_ENTRIES; e++) begin
      entries[e].busy = 1'b0;
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_entries[h] = 0;
      host_reads[h]   = 0;
      host_units[h]   = 0;
    end
    line_busy.delete();
    line_entry.delete();
    expected.delete();
    ndr_pending.delete();
    records.delete();
    ar_pending.delete();
    aw_pending.delete();
    b_pending.delete();
    w_pending.delete();
    inject_read.delete();
    inject_write.delete();
    corrected_expected = 0;
    corrected_seen     = 0;
  endfunction

  // Reset quotas
  function automatic int unsigned reset_quota(int unsigned capacity);
    return (NUM_HOSTS > 1) ? capacity - capacity / 4 : capacity;
  endfunction

  // Arbiter stand-in quota
  task automatic set_rbuf_quota(int host, int unsigned quota);
    rbuf_quota[host] = (quota == 0) ? 1 : quota;
  endtask

  // Check the sampled outputs
  task automatic observe();
    int      e;
    int      key;
    expect_t item;
    bit      found;

    // Read-buffer room returned
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_units[h] < 32'(buf_rquota_fill_free[h]) + 32'(buf_rquota_read_free[h])) begin
        fail($sformatf("host %0d gave back a slot it did not hold", h));
      end else begin
        host_units[h] -= 32'(buf_rquota_fill_free[h]) + 32'(buf_rquota_read_free[h]);
      end
    end

    if (disp_trk_rd_done_valid) begin
      e = int'(disp_trk_rd_done_entry);
      if (e >= HOME_ENTRIES || !entries[e].busy || entries[e].write) begin
        fail($sformatf("read done for entry %0d that has no read", e));
      end else begin
        bit poison;
        poison = (ref_poison.exists(entries[e].line) && ref_poison[entries[e].line]) ||
                 (inject_read.exists(entries[e].line) && inject_read[entries[e].line]);
        inject_read.delete(entries[e].line);
        if (!entries[e].background) begin
          key = key_of(entries[e].host, entries[e].tag);
          expected[key].resolved = 1'b1;
          expected[key].poison   = poison;
        end
        if (poison) begin
          records.push_back(make_record(entries[e].background ? SRC_SCRUB : SRC_MEDIA,
                                        entries[e].background ? ERR_SCRUB_POISON
                                                              : ERR_MEDIA_POISON,
                                        entries[e].host, entries[e].tag, entries[e].line));
        end
        line_busy.delete(entries[e].line);
        entries[e].busy = 1'b0;
        if (!entries[e].background) begin
          host_entries[entries[e].host]--;
        end else begin
          background_reads_done++;
        end
        last_progress = cycle;
      end
    end

    if (disp_trk_wr_done_valid) begin
      e = int'(disp_trk_wr_done_entry);
      if (e >= HOME_ENTRIES || !entries[e].busy || !entries[e].write || entries[e].done) begin
        fail($sformatf("write done for entry %0d that has no write", e));
      end else begin
        bit error;
        error = inject_write.exists(entries[e].line) && inject_write[entries[e].line];
        inject_write.delete(entries[e].line);
        if (disp_trk_wr_done_error != error) begin
          fail($sformatf("entry %0d write error %0b, expected %0b", e, disp_trk_wr_done_error,
                         error));
        end
        if (!error) begin
          ref_data[entries[e].line] = merge(ref_read(entries[e].line), entries[e].data,
                                            entries[e].mask);
          if (entries[e].poison) begin
            ref_poison[entries[e].line] = 1'b1;
          end else if (entries[e].full) begin
            ref_poison[entries[e].line] = 1'b0;
          end
        end else begin
          records.push_back(make_record(SRC_MEDIA, ERR_MEDIA_WRITE, entries[e].host,
                                        entries[e].tag, entries[e].line));
        end
        if (!entries[e].background) begin
          key = key_of(entries[e].host, entries[e].tag);
          expected[key].resolved = 1'b1;
          expected[key].poison   = error;
          ndr_pending.push_back('{host: entries[e].host, tag: entries[e].tag, poison: error});
        end
        line_busy.delete(entries[e].line);
        entries[e].done = 1'b1;
        if (entries[e].fwd_pending == 0) begin
          entries[e].busy = 1'b0;
          if (!entries[e].background) begin
            host_entries[entries[e].host]--;
          end
        end
        last_progress = cycle;
      end
    end

    if (buf_trk_fwd_done_valid) begin
      e = int'(buf_trk_fwd_done_entry);
      if (e >= HOME_ENTRIES || !entries[e].busy || entries[e].fwd_pending == 0) begin
        fail($sformatf("forward done for entry %0d without a forward", e));
      end else begin
        entries[e].fwd_pending--;
        if (entries[e].done && entries[e].fwd_pending == 0) begin
          entries[e].busy = 1'b0;
          if (!entries[e].background) begin
            host_entries[entries[e].host]--;
          end
        end
      end
    end

    if (home_xbar_drs_valid) begin
      drs_seen++;
      if (int'(home_xbar_drs.host) != blocked_host) begin
        drs_other_seen++;
      end
      last_progress = cycle;
      key = key_of(int'(home_xbar_drs.host), int'(home_xbar_drs.tag));
      if (int'(home_xbar_drs.host) >= NUM_HOSTS ||
          !xbar_home_drs_ready[int'(home_xbar_drs.host)]) begin
        fail($sformatf("DRS to host %0d without room", home_xbar_drs.host));
      end else if (!expected.exists(key) || expected[key].ndr) begin
        fail($sformatf("unexpected DRS host %0d tag %0d", home_xbar_drs.host,
                       home_xbar_drs.tag));
      end else begin
        item = expected[key];
        expected.delete(key);
        if (item.media) begin
          host_reads[int'(home_xbar_drs.host)]--;
        end
        if (!item.resolved) begin
          fail($sformatf("DRS host %0d tag %0d before its R data", home_xbar_drs.host,
                         home_xbar_drs.tag));
        end else if (home_xbar_drs.poison != item.poison) begin
          fail($sformatf("DRS host %0d tag %0d poison %0b, expected %0b", home_xbar_drs.host,
                         home_xbar_drs.tag, home_xbar_drs.poison, item.poison));
        end else if (!item.poison && home_xbar_drs.data != item.data) begin
          fail($sformatf("DRS host %0d tag %0d data mismatch on line %0h", home_xbar_drs.host,
                         home_xbar_drs.tag, item.line));
        end
        if (home_xbar_drs.load != level_rsp_load) begin
          fail("DRS load differs from the home level");
        end
        if (item.media && r_cycle.exists(item.line) && latency_samples > 0) begin
          int unsigned latency;
          latency = int'(cycle - r_cycle[item.line]);
          if (latency > drs_latency_max) begin
            drs_latency_max = latency;
          end
        end
      end
    end

    if (home_xbar_ndr_valid) begin
      ndr_seen++;
      last_progress = cycle;
      key = key_of(int'(home_xbar_ndr.host), int'(home_xbar_ndr.tag));
      if (int'(home_xbar_ndr.host) >= NUM_HOSTS ||
          !xbar_home_ndr_ready[int'(home_xbar_ndr.host)]) begin
        fail($sformatf("NDR to host %0d without room", home_xbar_ndr.host));
      end else if (!expected.exists(key) || !expected[key].ndr || !expected[key].resolved) begin
        fail($sformatf("unexpected NDR host %0d tag %0d", home_xbar_ndr.host,
                       home_xbar_ndr.tag));
      end else begin
        if (home_xbar_ndr.poison != expected[key].poison) begin
          fail($sformatf("NDR host %0d tag %0d poison %0b, expected %0b", home_xbar_ndr.host,
                         home_xbar_ndr.tag, home_xbar_ndr.poison, expected[key].poison));
        end
        if (home_xbar_ndr.load != level_rsp_load) begin
          fail("NDR load differs from the home level");
        end
        expected.delete(key);
      end
    end

    if (disp_ras_err_valid) begin
      records_seen++;
      found = 1'b0;
      for (int i = 0; i < records.size(); i++) begin
        if (!found && records[i] == disp_ras_err) begin
          records.delete(i);
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("unexpected error record kind %0d host %0d tag %0d addr %0h",
                       disp_ras_err.kind, disp_ras_err.host, disp_ras_err.tag,
                       disp_ras_err.addr));
      end
    end

    if (home_regs_corrected) begin
      corrected_seen++;
    end
  endtask

  // Drive the pipeline side
  task automatic drive_pipeline();
    int e;
    int l;
    int host;
    int tag;
    bit op_write;
    bit op_background;

    pipe_disp_valid    <= 1'b0;
    pipe_wbuf_valid    <= 1'b0;
    trk_fwd_valid      <= 1'b0;
    pipe_rsp_ndr_valid <= 1'b0;
    pipe_rsp_drs_valid <= 1'b0;

    // New media op
    if (traffic_on && chance(op_pct)) begin
      e = free_entry();
      l = free_line();
      host = (forced_host >= 0) ? forced_host : $urandom_range(NUM_HOSTS - 1);
      tag = new_tag(host);
      op_write = chance(write_pct);
      op_background = chance(background_pct);
      // Stand in for the home arbiter, which holds a host at its tracker quota
      // and a host read at its read-buffer quota
      if (host_entries[host] >= tracker_quota) begin
        e = -1;
      end
      if (!op_write && !op_background && host_units[host] >= rbuf_quota[host]) begin
        e = -1;
      end
      if (e >= 0 && l >= 0 && tag >= 0) begin
        entry_t op;
        op             = '{default: '0};
        op.busy        = 1'b1;
        op.write       = op_write;
        op.background  = op_background;
        op.host        = op.background ? 0 : host;
        op.tag         = op.background ? 0 : tag;
        op.line        = line_pool[l];
        op.disp_cycle  = cycle;
        if (op.write) begin
          op.full   = op.background || chance(50);
          op.data   = op.background ? '0 : random_data();
          op.mask   = op.full ? '1 : {$urandom, $urandom};
          op.poison = !op.background && chance(inject_pct);
        end
        entries[e]          = op;
        if (!op.background) begin
          host_entries[op.host]++;
        end
        if (!op.background && !op.write) begin
          host_units[op.host]++;
        end
        line_busy[op.line]  = 1'b1;
        line_entry[op.line] = e;
        disp_cycle_of[op.line] = cycle;
        if (op.background && age_line_valid == 2) begin
          age_line       = op.line;
          age_line_valid = 1;
        end
        if (!op.background) begin
          expected[key_of(op.host, op.tag)] = '{ndr: op.write, media: !op.write, resolved: 1'b0,
                                                 line: op.line, data: ref_read(op.line),
                                                 poison: 1'b0};
        end
        pipe_disp_valid       <= 1'b1;
        pipe_disp.entry       <= TrackerIndexW'(e);
        pipe_disp.host        <= HostW'(op.host);
        pipe_disp.tag         <= TagW'(op.tag);
        pipe_disp.write       <= op.write;
        pipe_disp.background  <= op.background;
        pipe_disp.poison      <= op.poison;
        pipe_disp.line        <= LocalLineW'(op.line);
        if (op.write) begin
          pipe_wbuf_valid <= 1'b1;
          pipe_wbuf_entry <= TrackerIndexW'(e);
          pipe_wbuf_data  <= op.data;
          pipe_wbuf_mask  <= op.mask;
          writes_sent++;
        end else begin
          reads_sent++;
        end
        if (op.background) begin
          background_sent++;
        end
      end
    end

    // Forward a clean full write to a new read, one at a time per source like the
    // tracker, and only to a host that had read-buffer room in the cycle before
    if (traffic_on && chance(fwd_pct)) begin
      int start;
      start = $urandom_range(HOME_ENTRIES - 1);
      for (int i = 0; i < HOME_ENTRIES; i++) begin
        int s;
        s = (start + i) % HOME_ENTRIES;
        if (!trk_fwd_valid && entries[s].busy && entries[s].write && !entries[s].done &&
            entries[s].full && !entries[s].poison && !entries[s].background &&
            entries[s].fwd_pending == 0 && entries[s].disp_cycle < cycle) begin
          // The forwarded read passed the home arbiter, so its host was below its quota
          host = $urandom_range(NUM_HOSTS - 1);
          tag  = (host_entries[host] >= tracker_quota || !fwd_room_seen[host] ||
                  host_units[host] >= rbuf_quota[host]) ? -1 : new_tag(host);
          if (tag >= 0) begin
            expected[key_of(host, tag)] = '{ndr: 1'b0, media: 1'b0, resolved: 1'b1,
                                             line: entries[s].line, data: entries[s].data,
                                             poison: 1'b0};
            entries[s].fwd_pending++;
            host_units[host]++;
            trk_fwd_valid  <= 1'b1;
            trk_fwd.source <= TrackerIndexW'(s);
            trk_fwd.host   <= HostW'(host);
            trk_fwd.tag    <= TagW'(tag);
            forwards_sent++;
            break;
          end
        end
      end
    end
    fwd_room_seen = buf_trk_fwd_room;

    // Write completions first, then denials
    if (ndr_pending.size() > 0 && rsp_pipe_ndr_ready[ndr_pending[0].host]) begin
      pipe_rsp_ndr_valid  <= 1'b1;
      pipe_rsp_ndr.host   <= HostW'(ndr_pending[0].host);
      pipe_rsp_ndr.tag    <= TagW'(ndr_pending[0].tag);
      pipe_rsp_ndr.poison <= ndr_pending[0].poison;
      pipe_rsp_ndr.load   <= LoadW'($urandom);
      void'(ndr_pending.pop_front());
    end else if (traffic_on && chance(deny_pct)) begin
      host = $urandom_range(NUM_HOSTS - 1);
      tag  = new_tag(host);
      if (rsp_pipe_ndr_ready[host] && tag >= 0) begin
        expected[key_of(host, tag)] = '{ndr: 1'b1, media: 1'b0, resolved: 1'b1, line: '0,
                                         data: '0, poison: 1'b1};
        pipe_rsp_ndr_valid  <= 1'b1;
        pipe_rsp_ndr.host   <= HostW'(host);
        pipe_rsp_ndr.tag    <= TagW'(tag);
        pipe_rsp_ndr.poison <= 1'b1;
        pipe_rsp_ndr.load   <= LoadW'($urandom);
        denials_sent++;
      end
    end

    if (traffic_on && chance(deny_pct)) begin
      host = $urandom_range(NUM_HOSTS - 1);
      tag  = new_tag(host);
      if (rsp_pipe_drs_ready[host] && tag >= 0) begin
        expected[key_of(host, tag)] = '{ndr: 1'b0, media: 1'b0, resolved: 1'b1, line: '0,
                                         data: '0, poison: 1'b1};
        pipe_rsp_drs_valid  <= 1'b1;
        pipe_rsp_drs.host   <= HostW'(host);
        pipe_rsp_drs.tag    <= TagW'(tag);
        pipe_rsp_drs.poison <= 1'b1;
        pipe_rsp_drs.load   <= LoadW'($urandom);
        pipe_rsp_drs.data   <= '0;
        denials_sent++;
      end
    end

    // Crossbar room flags
    for (int h = 0; h < NUM_HOSTS; h++) begin
      xbar_home_drs_ready[h] <= (h != blocked_host) && (h != held_host) && chance(drs_ready_pct);
      xbar_home_ndr_ready[h] <= (h != blocked_host) && chance(ndr_ready_pct);
    end
  endtask

  // AXI4 memory model
  task automatic media_model();
    media_req_t request;
    int         eligible [$];
    int         seen [int];
    int         pick;
    beat_t      beat;

    // AR
    if (media_arvalid && media_arready) begin
      line_t line;
      line = line_t'(media_araddr >> LineOffsetW);
      if (media_arlen != 8'd0 || media_arsize != 3'd6 || media_arburst != 2'b01 ||
          media_araddr[LineOffsetW-1:0] != '0) begin
        fail("AR with a burst that is not one aligned line");
      end
      if (!line_busy.exists(line) || entries[line_entry[line]].write) begin
        fail($sformatf("AR to line %0h without a read", line));
      end else begin
        int host;
        host = entries[line_entry[line]].host;
        if (record_ar_hosts) begin
          ar_hosts.push_back(entries[line_entry[line]].background ? -1 : host);
        end
        if (!entries[line_entry[line]].background) begin
          if (age_line_valid == 1) begin
            age_host_ars++;
          end
          host_reads[host]++;
          if (host_reads[host] > host_reads_max[host]) begin
            host_reads_max[host] = host_reads[host];
          end
          if (host_reads[host] > host_units[host] + 1) begin
            fail($sformatf("host %0d has %0d reads past AR, read-buffer room for %0d", host,
                           host_reads[host], host_units[host]));
          end
        end
      end
      if (age_line_valid == 1 && line == age_line) begin
        age_wait = cycle - disp_cycle_of[line];
        age_line_valid = 0;
      end
      if (traffic_on && disp_cycle_of.exists(line) && latency_samples > 0 &&
          arready_pct == 100) begin
        int unsigned latency;
        latency = int'(cycle - disp_cycle_of[line]);
        if (latency > ar_latency_max) begin
          ar_latency_max = latency;
        end
      end
      ar_cycle[line] = cycle;
      ar_pending.push_back('{id: int'(media_arid), line: line,
                             ready: cycle + longint'($urandom_range(latency_max, latency_min)),
                             error: 1'b0});
    end

    // AW and W in order
    if (media_awvalid && media_awready) begin
      if (media_awlen != 8'd0 || media_awsize != 3'd6 || media_awburst != 2'b01 ||
          media_awaddr[LineOffsetW-1:0] != '0) begin
        fail("AW with a burst that is not one aligned line");
      end
      aw_pending.push_back('{id: int'(media_awid), line: line_t'(media_awaddr >> LineOffsetW),
                             ready: 0, error: 1'b0});
    end
    if (media_wvalid && media_wready) begin
      if (!media_wlast) begin
        fail("W without WLAST");
      end
      w_pending.push_back('{data: media_wdata, strobe: media_wstrb, poison: media_wuser});
    end
    while (aw_pending.size() > 0 && w_pending.size() > 0) begin
      request = aw_pending.pop_front();
      beat    = w_pending.pop_front();
      request.error = chance(inject_pct);
      request.ready = cycle + longint'($urandom_range(latency_max, latency_min));
      if (!line_busy.exists(request.line) || !entries[line_entry[request.line]].write) begin
        fail($sformatf("write to line %0h without a write op", request.line));
      end
      if (!request.error) begin
        mem_data[request.line] = merge(mem_read(request.line), beat.data, beat.strobe);
        if (beat.poison) begin
          mem_poison[request.line] = 1'b1;
        end else if (beat.strobe == '1) begin
          mem_poison[request.line] = 1'b0;
        end
      end
      b_pending.push_back(request);
    end

    // R per ID head
    if (!media_rvalid || media_rready) begin
      media_rvalid <= 1'b0;
      eligible.delete();
      seen.delete();
      for (int i = 0; i < ar_pending.size(); i++) begin
        if (!seen.exists(ar_pending[i].id)) begin
          seen[ar_pending[i].id] = 1;
          if (ar_pending[i].ready <= cycle) begin
            eligible.push_back(i);
          end
        end
      end
      if (eligible.size() > 0 && chance(rvalid_pct)) begin
        bit poison;
        bit corrected;
        bit error;
        pick    = eligible[$urandom_range(eligible.size() - 1)];
        request = ar_pending[pick];
        ar_pending.delete(pick);
        poison    = chance(inject_pct);
        corrected = chance(inject_pct);
        error     = chance(inject_pct / 2 + 1) && inject_pct > 0;
        inject_read[request.line] = poison || error;
        if (corrected) begin
          corrected_expected++;
        end
        r_cycle[request.line] = cycle + 1;
        media_rvalid <= 1'b1;
        media_rid    <= IdW'(request.id);
        media_rdata  <= error ? random_data() : mem_read(request.line);
        media_rresp  <= error ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        media_ruser  <= {corrected,
                         poison || (mem_poison.exists(request.line) && mem_poison[request.line])};
        media_rlast  <= 1'b1;
      end
    end

    // B per ID head
    if (!media_bvalid || media_bready) begin
      media_bvalid <= 1'b0;
      eligible.delete();
      seen.delete();
      for (int i = 0; i < b_pending.size(); i++) begin
        if (!seen.exists(b_pending[i].id)) begin
          seen[b_pending[i].id] = 1;
          if (b_pending[i].ready <= cycle) begin
            eligible.push_back(i);
          end
        end
      end
      if (eligible.size() > 0 && chance(bvalid_pct)) begin
        pick    = eligible[$urandom_range(eligible.size() - 1)];
        request = b_pending[pick];
        b_pending.delete(pick);
        inject_write[request.line] = request.error;
        media_bvalid <= 1'b1;
        media_bid    <= IdW'(request.id);
        media_bresp  <= request.error ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
      end
    end

    media_arready <= chance(arready_pct);
    media_awready <= chance(awready_pct);
    media_wready  <= chance(wready_pct);
  endtask

  // Sample, then drive
  always @(posedge clk) begin
    if (!in_reset) begin
      observe();
      media_model();
    end
    #1;
    if (!in_reset) begin
      drive_pipeline();
    end
  end

  // Quiet inputs for reset
  task automatic quiet_inputs();
    pipe_disp_valid     <= 1'b0;
    pipe_wbuf_valid     <= 1'b0;
    trk_fwd_valid       <= 1'b0;
    pipe_rsp_ndr_valid  <= 1'b0;
    pipe_rsp_drs_valid  <= 1'b0;
    media_rvalid        <= 1'b0;
    media_bvalid        <= 1'b0;
    media_arready       <= 1'b0;
    media_awready       <= 1'b0;
    media_wready        <= 1'b0;
    xbar_home_drs_ready <= '0;
    xbar_home_ndr_ready <= '0;
  endtask

  task automatic set_knobs(int unsigned op, int unsigned write, int unsigned background,
                           int unsigned fwd, int unsigned deny, int unsigned ready,
                           int unsigned respond, int unsigned lat_min, int unsigned lat_max,
                           int unsigned inject, int unsigned host_ready);
    op_pct         = op;
    write_pct      = write;
    background_pct = background;
    fwd_pct        = fwd;
    deny_pct       = deny;
    arready_pct    = ready;
    awready_pct    = ready;
    wready_pct     = ready;
    rvalid_pct     = respond;
    bvalid_pct     = respond;
    latency_min    = lat_min;
    latency_max    = lat_max;
    inject_pct     = inject;
    drs_ready_pct  = host_ready;
    ndr_ready_pct  = host_ready;
  endtask

  // Wait until idle
  task automatic drain(string phase);
    longint start;
    traffic_on = 1'b0;
    start = cycle;
    while (expected.size() > 0 || line_busy.size() > 0 || ndr_pending.size() > 0 ||
           ar_pending.size() > 0 || b_pending.size() > 0) begin
      @(posedge clk);
      if (cycle - start > longint'(StallCycles)) begin
        fail($sformatf("%s: %0d responses and %0d media ops still open after %0d cycles",
                       phase, expected.size(), line_busy.size(), StallCycles));
        break;
      end
    end
    repeat (8) @(posedge clk);
    for (int e = 0; e < HOME_ENTRIES; e++) begin
      if (entries[e].busy) begin
        fail($sformatf("%s: entry %0d still allocated", phase, e));
        break;
      end
    end
    if (records.size() > 0) begin
      fail($sformatf("%s: %0d error records missing, first kind %0d tag %0d", phase,
                     records.size(), records[0].kind, records[0].tag));
      records.delete();
    end
    if (corrected_seen != corrected_expected) begin
      fail($sformatf("%s: %0d corrected pulses, expected %0d", phase, corrected_seen,
                     corrected_expected));
    end
    $display("[%0d] %s drained: reads %0d writes %0d background %0d forwards %0d", cycle,
             phase, reads_sent, writes_sent, background_sent, forwards_sent);
    $display("[%0d] %s drained: denials %0d DRS %0d NDR %0d records %0d", cycle, phase,
             denials_sent, drs_seen, ndr_seen, records_seen);
  endtask

  // Reset, then read at once
  task automatic apply_reset(int unsigned length);
    int unsigned saved_op;
    int unsigned saved_write;
    bit          saved_traffic;
    in_reset      = 1'b1;
    rst_n         = 1'b0;
    fwd_room_seen = '0;
    quiet_inputs();
    clear_state();
    repeat (length) @(posedge clk);
    #2;
    rst_n    = 1'b1;
    in_reset = 1'b0;
    saved_op      = op_pct;
    saved_write   = write_pct;
    saved_traffic = traffic_on;
    op_pct        = 100;
    write_pct     = 0;
    traffic_on    = 1'b1;
    drive_pipeline();
    op_pct        = saved_op;
    write_pct     = saved_write;
    traffic_on    = saved_traffic;
  endtask

  // Isolated read latencies
  task automatic latency_phase();
    $display("[%0d] latency: isolated reads, no backpressure", cycle);
    set_knobs(0, 0, 0, 0, 0, 100, 100, 10, 10, 0, 100);
    latency_samples = 1;
    traffic_on = 1'b1;
    for (int i = 0; i < 20; i++) begin
      op_pct = 100;
      @(posedge clk);
      op_pct = 0;
      repeat (30) @(posedge clk);
    end
    drain("latency");
    latency_samples = 0;
    $display("[%0d] latency: request to AR %0d cycles (budget %0d)", cycle, ar_latency_max,
             ArBudget);
    $display("[%0d] latency: R to DRS %0d cycles (budget %0d)", cycle, drs_latency_max,
             DrsBudget);
    if (ar_latency_max > ArBudget || ar_latency_max == 0) begin
      fail($sformatf("request to AR took %0d cycles", ar_latency_max));
    end
    if (drs_latency_max > DrsBudget || drs_latency_max == 0) begin
      fail($sformatf("R to DRS took %0d cycles", drs_latency_max));
    end
  endtask

  // Weighted AR share
  task automatic weight_phase();
    int run;
    int runs_bad;
    int count [2];
    int both_end;
    $display("[%0d] weights: host 0 weight 3, host 1 weight 1", cycle);
    if (NUM_HOSTS < 2) begin
      $display("[%0d] weights: skipped, one host only", cycle);
      return;
    end
    regs_home_weight    = '0;
    regs_home_weight[0] = 4'd3;
    regs_home_weight[1] = 4'd1;
    set_knobs(0, 0, 0, 0, 0, 0, 100, 5, 5, 0, 100);
    traffic_on = 1'b1;
    for (int i = 0; i < 24 && i < HOME_ENTRIES; i++) begin
      forced_host = i % 2;
      op_pct = 100;
      @(posedge clk);
    end
    forced_host = -1;
    op_pct = 0;
    repeat (4) @(posedge clk);
    ar_hosts.delete();
    record_ar_hosts = 1'b1;
    arready_pct = 100;
    repeat (60) @(posedge clk);
    record_ar_hosts = 1'b0;
    drain("weights");
    // Count contested grants
    count    = '{0, 0};
    run      = 0;
    runs_bad = 0;
    both_end = ar_hosts.size();
    for (int i = 1; i < ar_hosts.size(); i++) begin
      int rest0;
      int rest1;
      rest0 = 0;
      rest1 = 0;
      for (int j = i; j < ar_hosts.size(); j++) begin
        if (ar_hosts[j] == 0) rest0++;
        if (ar_hosts[j] == 1) rest1++;
      end
      if (rest0 == 0 || rest1 == 0) begin
        both_end = i;
        break;
      end
      count[ar_hosts[i]]++;
      run = (ar_hosts[i] == ar_hosts[i-1]) ? run + 1 : 1;
      if (run > int'(regs_home_weight[ar_hosts[i]])) begin
        runs_bad++;
      end
    end
    $display("[%0d] weights: %0d grants to host 0 and %0d to host 1 while both waited", cycle,
             count[0], count[1]);
    if (runs_bad > 0) begin
      fail($sformatf("a host got more grants in a row than its weight (%0d times)", runs_bad));
    end
    if (count[0] < 3 * count[1] - 3 || count[0] > 3 * count[1] + 3 || count[1] == 0) begin
      fail("weighted shares do not follow weights 3 and 1");
    end
    regs_home_weight = '0;
  endtask

  // Background read under a host flood
  // The age bound is 32 host picks after it reaches the head, plus the host read in
  // the AR register and the one picked in that cycle.
  task automatic age_phase();
    $display("[%0d] age: background read under a host flood", cycle);
    set_knobs(100, 0, 0, 0, 0, 60, 100, 2, 4, 0, 100);
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    age_host_ars   = 0;
    age_line_valid = 2;
    background_pct = 100;
    for (int i = 0; i < StallCycles && age_line_valid == 2; i++) begin
      @(posedge clk);
    end
    background_pct = 0;
    repeat (150) @(posedge clk);
    drain("age");
    $display("[%0d] age: background read waited %0d cycles and %0d host ARs for AR (bound %0d ARs)",
             cycle, age_wait, age_host_ars, AgeHostArs);
    if (age_line_valid != 0 || age_host_ars > AgeHostArs) begin
      fail($sformatf("background read waited %0d host ARs", age_host_ars));
    end
  endtask

  // Random traffic stages
  task automatic random_phase(string name, int unsigned length, bit reset_inside);
    longint stop;
    longint reset_at;
    $display("[%0d] %s: random traffic for %0d cycles", cycle, name, length);
    stop     = cycle + longint'(length);
    reset_at = reset_inside ? cycle + longint'($urandom_range(length / 2, length / 4)) : -1;
    traffic_on = 1'b1;
    while (cycle < stop) begin
      set_knobs($urandom_range(100, 30), $urandom_range(60, 10), $urandom_range(10),
                $urandom_range(20), $urandom_range(10), $urandom_range(100, 40),
                $urandom_range(100, 40), $urandom_range(10, 1), $urandom_range(80, 20),
                $urandom_range(8), $urandom_range(100, 30));
      // A blocked host may stay blocked over several chunks, its read-buffer quota
      // keeps the other hosts' reads going
      blocked_host = chance(30) ? $urandom_range(NUM_HOSTS - 1) : -1;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        regs_home_weight[h] = 4'($urandom);
        if (chance(30)) begin
          set_rbuf_quota(h, chance(20) ? $urandom_range(2) : $urandom_range(READ_BUF_SLOTS,
                                                                             READ_BUF_SLOTS / 2));
        end
      end
      level_rsp_load <= LoadW'($urandom);
      drs_other_seen = 0;
      $display("[%0d] %s: ops %0d%% writes %0d%% ready %0d%% inject %0d%% blocked host %0d",
               cycle, name, op_pct, write_pct, arready_pct, inject_pct, blocked_host);
      for (int c = 0; c < PhaseCycles && cycle < stop; c++) begin
        @(posedge clk);
        if (cycle == reset_at) begin
          $display("[%0d] %s: reset in mid-traffic with %0d responses open", cycle, name,
                   expected.size());
          #2;
          apply_reset(3);
        end
        // A blocked host may stop all progress, so the stall window starts
        // again when it is released
        if (blocked_host >= 0) begin
          last_progress = cycle;
        end
        if (cycle - last_progress > longint'(StallCycles) && expected.size() > 0 &&
            blocked_host < 0) begin
          fail($sformatf("%s: no progress for %0d cycles", name, StallCycles));
          last_progress = cycle;
        end
      end
      // Others progress without room
      if (blocked_host >= 0 && NUM_HOSTS > 1 && drs_other_seen == 0 && !in_reset) begin
        fail($sformatf("%s: no DRS to other hosts while host %0d was blocked", name,
                       blocked_host));
      end
    end
    blocked_host = -1;
    set_knobs(0, 0, 0, 0, 0, 100, 100, 1, 40, 0, 100);
    level_rsp_load <= '0;
    drain(name);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      set_rbuf_quota(h, reset_quota(READ_BUF_SLOTS));
    end
  endtask

  // One host's DRS room held low
  // Writes forwarded to the held host are copied into its slots, so the writers'
  // entries are freed at their own completion.
  task automatic held_phase();
    longint stop;
    int unsigned others;
    int unsigned first_others;
    int unsigned chunks_bad;
    held_host = NUM_HOSTS - 1;
    $display("[%0d] held: host %0d has no DRS room for %0d cycles, read-buffer quota %0d",
             cycle, held_host, 4 * PhaseCycles, rbuf_quota[held_host]);
    set_knobs(80, 20, 2, 5, 2, 90, 100, 30, 60, 0, 90);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_reads_max[h] = 0;
    end
    traffic_on = 1'b1;
    chunks_bad = 0;
    for (int chunk = 0; chunk < 4; chunk++) begin
      drs_other_seen = 0;
      others = 0;
      stop = cycle + longint'(PhaseCycles);
      while (cycle < stop) begin
        @(posedge clk);
        if (home_xbar_drs_valid && int'(home_xbar_drs.host) != held_host) begin
          others++;
        end
      end
      $display("[%0d] held: chunk %0d, %0d DRS to other hosts, host %0d holds %0d reads", cycle,
               chunk, others, held_host, host_reads[held_host]);
      if (chunk == 0) begin
        first_others = others;
      end
      if (NUM_HOSTS > 1 && (others == 0 || 4 * others < first_others)) begin
        chunks_bad++;
      end
    end
    if (chunks_bad > 0) begin
      fail($sformatf("held: %0d chunks with few or no DRS to other hosts", chunks_bad));
    end
    if (NUM_HOSTS > 1 && host_reads_max[held_host] == 0) begin
      fail("held: the held host issued no reads");
    end
    $display("[%0d] held: host %0d held at most %0d reads past AR, quota %0d", cycle, held_host,
             host_reads_max[held_host], rbuf_quota[held_host]);
    held_host = -1;
    set_knobs(0, 0, 0, 0, 0, 100, 100, 1, 40, 0, 100);
    drain("held");
  endtask

  // Scrub beside a full buffer
  task automatic full_buffer_phase();
    int unsigned waited;
    int unsigned done_before;
    int unsigned full_cycles;
    $display("[%0d] full buffer: host 0 fills the read buffer with no DRS room", cycle);
    held_host   = 0;
    forced_host = 0;
    set_rbuf_quota(0, READ_BUF_SLOTS);
    set_knobs(100, 0, 0, 0, 0, 100, 100, 1, 40, 0, 100);
    traffic_on = 1'b1;
    waited     = 0;
    while (u_data_buf.slot_free_q != '0 && waited < StallCycles) begin
      @(posedge clk);
      waited++;
    end
    if (u_data_buf.slot_free_q != '0) begin
      fail($sformatf("full buffer: %0d read-buffer slots still free after %0d cycles",
                     $countones(u_data_buf.slot_free_q), StallCycles));
    end

    // Mix scrub reads into host 0's reads, which take back any slot that the DRS
    // stage frees
    done_before    = background_reads_done;
    full_cycles    = 0;
    background_pct = 50;
    repeat (400) begin
      @(posedge clk);
      full_cycles += 32'(u_data_buf.slot_free_q == '0);
    end
    background_pct = 0;
    $display("[%0d] full buffer: %0d scrub reads done in 400 cycles, %0d of them with every slot held",
             cycle, background_reads_done - done_before, full_cycles);
    if (background_reads_done - done_before < 4 || full_cycles < 350) begin
      fail($sformatf("full buffer: %0d scrub reads done, every slot held in %0d of 400 cycles",
                     background_reads_done - done_before, full_cycles));
    end

    // Return room and drain
    held_host   = -1;
    forced_host = -1;
    set_knobs(0, 0, 0, 0, 0, 100, 100, 1, 40, 0, 100);
    drain("full buffer");
    set_rbuf_quota(0, reset_quota(READ_BUF_SLOTS));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors             = 0;
    blocked_host       = -1;
    held_host          = -1;
    tracker_quota      = reset_quota(HOME_ENTRIES);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      rbuf_quota[h]          = reset_quota(READ_BUF_SLOTS);
      host_units[h]          = 0;
      host_entries[h]        = 0;
      host_reads[h]          = 0;
      host_reads_max[h]      = 0;
    end
    forced_host        = -1;
    record_ar_hosts    = 1'b0;
    age_line_valid     = 0;
    age_wait           = 0;
    age_host_ars       = 0;
    traffic_on         = 1'b0;
    latency_samples    = 0;
    background_reads_done = 0;
    ar_latency_max     = 0;
    drs_latency_max    = 0;
    last_progress      = 0;
    regs_home_weight   = '0;
    level_rsp_load      = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      next_tag[h] = $urandom_range(NumTags - 1);
    end
    for (int i = 0; i < LinePool; i++) begin
      line_pool[i] = line_t'({$urandom, $urandom});
      if (i < 8) begin
        line_pool[i] = line_t'(i);
      end
    end
    set_knobs(0, 0, 0, 0, 0, 100, 100, 1, 1, 0, 100);
    // Start from a clean falling edge so the asynchronous reset acts at once
    rst_n = 1'b1;
    #1;
    apply_reset(4);
    $display("[%0d] reset released", cycle);

    latency_phase();
    weight_phase();
    age_phase();
    held_phase();
    full_buffer_phase();
    random_phase("random", CYCLES / 2, 1'b0);
    random_phase("reset", CYCLES / 2, 1'b1);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
