// Media-side error-record testbench

module tb_ras
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned HOME_ENTRIES   = 64,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned READ_BUF_SLOTS = 64,
  parameter int unsigned EXTENT_SHIFT   = 14,
  parameter int unsigned MEDIA_EXTENTS  = 16
);

  localparam int unsigned AxiAddrW = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS);
  localparam int unsigned SlotW = $clog2(READ_BUF_SLOTS);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned HomeIndex = 5;
  localparam longint WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle >= WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // Device under test
  logic                                  pipe_disp_valid;
  disp_op_t                              pipe_disp;
  logic          [NUM_HOSTS-1:0][3:0]    regs_home_weight;
  logic                                  disp_trk_rd_done_valid;
  logic          [TrackerIndexW-1:0]     disp_trk_rd_done_entry;
  logic                                  disp_trk_wr_done_valid;
  logic          [TrackerIndexW-1:0]     disp_trk_wr_done_entry;
  logic                                  disp_trk_wr_done_error;
  logic                                  disp_buf_wread_valid;
  logic          [TrackerIndexW-1:0]     disp_buf_wread_entry;
  logic          [DataW-1:0]             buf_disp_wread_data;
  logic          [MaskW-1:0]             buf_disp_wread_mask;
  logic                                  buf_disp_slot_valid;
  logic          [SlotW-1:0]             buf_disp_slot;
  logic                                  disp_buf_slot_take;
  logic          [HostW-1:0]             disp_buf_slot_host;
  logic          [TagW-1:0]              disp_buf_slot_tag;
  logic                                  disp_buf_rdata_valid;
  logic          [SlotW-1:0]             disp_buf_rdata_slot;
  logic          [DataW-1:0]             disp_buf_rdata;
  logic                                  disp_buf_rdata_poison;
  logic          [$clog2(HOME_ENTRIES+1)-1:0] disp_level_queued;
  logic                                  disp_ras_err_valid;
  err_rec_t                              disp_ras_err;
  logic                                  disp_ras_drop;
  logic                                  home_regs_corrected;
  logic                                  media_awvalid;
  logic                                  media_awready;
  logic          [MEDIA_ID_WIDTH-1:0]    media_awid;
  logic          [AxiAddrW-1:0]          media_awaddr;
  logic          [7:0]                   media_awlen;
  logic          [2:0]                   media_awsize;
  logic          [1:0]                   media_awburst;
  logic                                  media_wvalid;
  logic                                  media_wready;
  logic          [DataW-1:0]             media_wdata;
  logic          [MaskW-1:0]             media_wstrb;
  logic                                  media_wlast;
  logic                                  media_wuser;
  logic                                  media_bvalid;
  logic                                  media_bready;
  logic          [MEDIA_ID_WIDTH-1:0]    media_bid;
  logic          [1:0]                   media_bresp;
  logic                                  media_arvalid;
  logic                                  media_arready;
  logic          [MEDIA_ID_WIDTH-1:0]    media_arid;
  logic          [AxiAddrW-1:0]          media_araddr;
  logic          [7:0]                   media_arlen;
  logic          [2:0]                   media_arsize;
  logic          [1:0]                   media_arburst;
  logic                                  media_rvalid;
  logic                                  media_rready;
  logic          [MEDIA_ID_WIDTH-1:0]    media_rid;
  logic          [DataW-1:0]             media_rdata;
  logic          [1:0]                   media_rresp;
  logic                                  media_rlast;
  logic          [1:0]                   media_ruser;

  lpc_media_dispatch #(
    .NUM_HOSTS     (NUM_HOSTS),
    .HOME_ENTRIES  (HOME_ENTRIES),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS(READ_BUF_SLOTS),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_EXTENTS (MEDIA_EXTENTS)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .top_home_index          (MediaW'(HomeIndex)),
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
    .buf_disp_r_hold         (1'b0),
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

  // Unchecked RAS outputs
  logic unused_outputs;
  assign unused_outputs = ^{disp_trk_rd_done_valid, disp_trk_rd_done_entry, disp_buf_wread_valid,
                            disp_buf_slot_host, disp_buf_slot_tag,
                            disp_buf_rdata_valid, disp_buf_rdata_slot, disp_buf_rdata,
                            disp_buf_rdata_poison, disp_level_queued, home_regs_corrected,
                            media_awaddr, media_awlen, media_awsize, media_awburst, media_wdata,
                            media_wstrb, media_wlast, media_wuser, media_bready, media_araddr,
                            media_arlen, media_arsize, media_arburst, media_rready};

  bind lpc_media_records lpc_media_record_chk #(
    .DEPTH(RecordDepth)
  ) u_lpc_media_record_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .record_push       (record_push),
    .record_level_q    (record_level_q),
    .disp_ras_err_valid(disp_ras_err_valid),
    .disp_ras_drop     (disp_ras_drop)
  );

  // Write-buffer data
  always @(posedge clk) begin
    buf_disp_wread_data <= {16{32'hD00D_0000 | 32'(disp_buf_wread_entry)}};
    buf_disp_wread_mask <= '1;
  end

  // Read-buffer slots
  logic [SlotW-1:0] next_slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot <= '0;
    end else if (disp_buf_slot_take) begin
      next_slot <= (next_slot == SlotW'(READ_BUF_SLOTS - 1)) ? '0 : next_slot + 1'b1;
    end
  end
  assign buf_disp_slot_valid = 1'b1;
  assign buf_disp_slot       = next_slot;

  // Media model
  logic [MEDIA_ID_WIDTH-1:0] ar_ids[$];
  logic [MEDIA_ID_WIDTH-1:0] aw_ids[$];
  int                        w_beats;
  bit                        release_r;
  bit                        release_b;
  bit                        r_error;
  bit                        b_error;

  assign media_arready = 1'b1;
  assign media_awready = 1'b1;
  assign media_wready  = 1'b1;
  assign media_rlast   = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ids.delete();
      aw_ids.delete();
      w_beats      <= 0;
      media_rvalid <= 1'b0;
      media_bvalid <= 1'b0;
      media_rid    <= '0;
      media_bid    <= '0;
      media_rresp  <= '0;
      media_bresp  <= '0;
      media_ruser  <= '0;
      media_rdata  <= '0;
    end else begin
      if (media_arvalid) ar_ids.push_back(media_arid);
      if (media_awvalid) aw_ids.push_back(media_awid);
      if (media_wvalid) w_beats <= w_beats + 1;
      media_rvalid <= 1'b0;
      media_bvalid <= 1'b0;
      if (release_r && ar_ids.size() != 0) begin
        media_rvalid <= 1'b1;
        media_rid    <= ar_ids.pop_front();
        media_rresp  <= r_error ? 2'b10 : 2'b00;
        media_ruser  <= 2'b00;
      end
      if (release_b && aw_ids.size() != 0 && w_beats > 0) begin
        media_bvalid <= 1'b1;
        media_bid    <= aw_ids.pop_front();
        media_bresp  <= b_error ? 2'b10 : 2'b00;
        w_beats      <= w_beats - (media_wvalid ? 0 : 1);
      end
    end
  end

  // Records leaving in order
  err_rec_t seen[$];
  int       drops_seen;

  always @(posedge clk) begin
    if (rst_n && disp_ras_err_valid) seen.push_back(disp_ras_err);
    if (rst_n && disp_ras_drop) drops_seen++;
  end

  // Reference queue of the specification: four records, one out per cycle,
  // R ahead of B, a record that finds no room is dropped
  err_rec_t model_queue[$];
  err_rec_t model_out[$];
  int       model_drops;

  function automatic void model_cycle(bit r_in, err_rec_t r_rec, bit b_in, err_rec_t b_rec);
    bit popped;
    popped = 1'b0;
    if (model_queue.size() != 0) begin
      model_out.push_back(model_queue.pop_front());
      popped = 1'b1;
    end
    if (r_in) begin
      if (model_queue.size() < QueueDepth) model_queue.push_back(r_rec);
      else model_drops++;
    end
    if (b_in) begin
      if (model_queue.size() < QueueDepth) model_queue.push_back(b_rec);
      else model_drops++;
    end
    if (!popped && model_queue.size() > QueueDepth) fail("model queue overflow");
  endfunction

  // Expected record of an op
  function automatic err_rec_t expected_record(bit write, int entry);
    err_rec_t rec;
    rec.source = SRC_MEDIA;
    rec.kind   = write ? ERR_MEDIA_WRITE : ERR_MEDIA_POISON;
    rec.host   = HostW'(entry % NUM_HOSTS);
    rec.tag    = TagW'(12'h100 + entry);
    rec.port   = MediaW'(HomeIndex);
    rec.addr   = HpaW'({LocalLineW'(entry * 3 + 1), 6'b0});
    return rec;
  endfunction

  // Feed the model from the completions the device reports, in the cycle their records enter
  always @(posedge clk) begin
    if (rst_n) begin
      bit       r_in;
      bit       b_in;
      err_rec_t r_rec;
      err_rec_t b_rec;
      r_in = u_dut.read_disp_error;
      b_in = disp_trk_wr_done_valid && disp_trk_wr_done_error;
      r_rec = expected_record(1'b0, int'(u_dut.read_disp_done_entry));
      b_rec = expected_record(1'b1, int'(disp_trk_wr_done_entry));
      model_cycle(r_in, r_rec, b_in, b_rec);
    end
  end

  // Send one op
  task automatic send_op(input bit write, input int entry);
    @(negedge clk);
    pipe_disp_valid       = 1'b1;
    pipe_disp             = '0;
    pipe_disp.entry       = TrackerIndexW'(entry);
    pipe_disp.host        = HostW'(entry % NUM_HOSTS);
    pipe_disp.tag         = TagW'(12'h100 + entry);
    pipe_disp.write       = write;
    pipe_disp.background  = 1'b0;
    pipe_disp.poison      = 1'b0;
    pipe_disp.line        = LocalLineW'(entry * 3 + 1);
    @(negedge clk);
    pipe_disp_valid = 1'b0;
  endtask

  int model_drops_before_burst;

  // Same-cycle R and B errors
  task automatic run_burst(input int reads, input int writes, input bit with_r_error,
                           input bit with_b_error, input string what);
    int model_before;
    int seen_before;
    int drops_before;
    int records;
    model_before = model_out.size();
    seen_before  = seen.size();
    drops_before = drops_seen;
    r_error = with_r_error;
    b_error = with_b_error;
    /*verilator unroll_disable*/
    for (int i = 0; i < reads; i++) send_op(1'b0, i);
    /*verilator unroll_disable*/
    for (int i = 0; i < writes; i++) send_op(1'b1, HOME_ENTRIES / 2 + i);
    repeat (20) @(posedge clk);
    if (ar_ids.size() != reads || aw_ids.size() != writes) begin
      fail($sformatf("%s: %0d AR and %0d AW issued, expected %0d and %0d", what, ar_ids.size(),
                     aw_ids.size(), reads, writes));
    end
    @(negedge clk);
    release_r = 1'b1;
    release_b = 1'b1;
    repeat (reads + writes + 20) @(posedge clk);
    @(negedge clk);
    release_r = 1'b0;
    release_b = 1'b0;
    repeat (20) @(posedge clk);

    records = (with_r_error ? reads : 0) + (with_b_error ? writes : 0);
    if ((seen.size() - seen_before) + (drops_seen - drops_before) != records) begin
      fail($sformatf("%s: %0d records out and %0d drops for %0d errors", what,
                     seen.size() - seen_before, drops_seen - drops_before, records));
    end
    if (drops_seen - drops_before != model_drops - model_drops_before_burst) begin
      fail($sformatf("%s: %0d drops, the specification gives %0d", what,
                     drops_seen - drops_before, model_drops - model_drops_before_burst));
    end
    if (seen.size() != model_out.size()) begin
      fail($sformatf("%s: %0d records out, the specification gives %0d", what, seen.size(),
                     model_out.size()));
    end else begin
      /*verilator unroll_disable*/
      for (int i = seen_before; i < seen.size(); i++) begin
        if (seen[i] != model_out[i]) begin
          fail($sformatf("%s: record %0d is %p, expected %p", what, i, seen[i], model_out[i]));
          break;
        end
      end
    end
    $display("  %s: %0d errors, %0d records out, %0d dropped", what, records,
             seen.size() - seen_before, drops_seen - drops_before);
    model_drops_before_burst = model_drops;
  endtask

  initial begin
    errors = 0;
    drops_seen = 0;
    model_drops = 0;
    model_drops_before_burst = 0;
    rst_n = 1'b0;
    pipe_disp_valid = 1'b0;
    pipe_disp = '0;
    regs_home_weight = '1;
    release_r = 1'b0;
    release_b = 1'b0;
    r_error = 1'b0;
    b_error = 1'b0;
    $display("tb_ras: media-side record queue, %0d entries, %0d read slots, ID width %0d",
             HOME_ENTRIES, READ_BUF_SLOTS, MEDIA_ID_WIDTH);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    $display("test record_loss: R and B errors in the same cycles");
    run_burst(2, 2, 1'b1, 1'b1, "two and two, no overflow");
    run_burst(int'(READ_BUF_SLOTS) < int'(HOME_ENTRIES) / 2 ? int'(READ_BUF_SLOTS) :
              int'(HOME_ENTRIES) / 2, int'(HOME_ENTRIES) / 2, 1'b1, 1'b1, "R and B errors every cycle");
    run_burst(8, 8, 1'b1, 1'b0, "R errors only");
    run_burst(8, 8, 1'b0, 1'b1, "B errors only");
    run_burst(8, 8, 1'b0, 1'b0, "no errors");
    if (drops_seen == 0) fail("no record was dropped, the overflow case did not happen");

    $display("tb_ras: %0d cycles, %0d records out, %0d dropped", cycle, seen.size(), drops_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "tb_ras");
    end
  end

endmodule
