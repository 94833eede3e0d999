// Lena-PMC host port model

module lpc_host_bfm
  import lpc_pkg::*;
  import lpc_tb_pkg::*;
#(
  parameter int unsigned HOST        = 0,
  parameter int unsigned REQ_CREDITS = 16
) (
  input  logic        clk,
  input  logic        rst_n,
  input  longint      cycle,

  output logic        req_valid,
  output host_req_t   req,
  input  logic        req_credit,

  input  logic        ndr_valid,
  input  host_ndr_t   ndr,
  output logic        ndr_credit,

  input  logic        drs_valid,
  input  host_drs_t   drs,
  output logic        drs_credit,

  input  logic        bireq_valid,
  input  host_bireq_t bireq,
  output logic        bireq_credit,

  output logic        birsp_valid,
  output host_birsp_t birsp,
  input  logic        birsp_credit
);

  localparam int unsigned BirspCredits = 4;

  typedef struct {
    host_bireq_t msg;
    longint      due;
  } bi_wait_t;

  // Credits held for sending
  int unsigned req_held;
  int unsigned birsp_held;

  // Response credits held and owed
  int unsigned ndr_avail;
  int unsigned drs_avail;
  int unsigned bireq_avail;
  int unsigned ndr_owed;
  int unsigned drs_owed;
  int unsigned bireq_owed;

  bit          in_reset;
  bit          device_ready;
  int unsigned start_wait;
  bi_wait_t    bi_q[$];

  // Requests driven from the rising edge, and those that reuse the tag of a
  // response in its own cycle, driven from the falling edge
  logic        issue_valid;
  host_req_t   issue_req;
  logic        reuse_valid;
  host_req_t   reuse_req;
  bit          reuse_tag;

  // Held credits per channel
  int unsigned ndr_release_left;
  int unsigned drs_release_left;
  int unsigned bireq_release_left;
  bit          ndr_given;
  bit          drs_given;

  assign req_valid = issue_valid | reuse_valid;
  assign req = reuse_valid ? reuse_req : issue_req;

  // BIRSPs driven from the rising edge, and those sent in the cycle of a
  // BIRSP credit, driven from the falling edge
  logic        answer_valid;
  host_birsp_t answer_rsp;
  logic        late_valid;
  host_birsp_t late_rsp;

  assign birsp_valid = answer_valid | late_valid;
  assign birsp = late_valid ? late_rsp : answer_rsp;

  // Repeat answer and time
  bit          repeat_valid;
  host_birsp_t repeat_rsp;
  host_birsp_t answer;
  longint      repeat_due;
  longint      repeat_last;

  // Return a due credit
  function automatic bit give_credit(ref int unsigned owed, ref int unsigned avail,
                                     input bit hold, ref int unsigned freed);
    if (owed == 0) return 1'b0;
    if (hold) begin
      if (freed == 0) return 1'b0;
      freed--;
    end else if (hosts[HOST].withhold_pct != 0 &&
                 $urandom_range(0, 99) < hosts[HOST].withhold_pct) begin
      return 1'b0;
    end
    owed--;
    avail++;
    return 1'b1;
  endfunction

  // Build a BI answer
  function automatic host_birsp_t bi_answer(host_bireq_t msg);
    lpc_host_state st = hosts[HOST];
    host_birsp_t   rsp;
    rsp.id = msg.id;
    rsp.poison = 1'b0;
    rsp.dirty = 1'b0;
    rsp.data = random_line();

    // Dirty answer cases
    if (st.wb_tag.exists(msg.addr)) begin
      rsp.dirty = 1'b1;
      rsp.data = st.wb_data[msg.addr];
    end else if (st.line_state.exists(msg.addr) && st.line_state[msg.addr] == LINE_M) begin
      rsp.dirty = 1'b1;
      rsp.data = st.line_data[msg.addr];
    end
    if ((rsp.dirty || st.bi_poison_clean) && st.bi_poison_pct != 0 &&
        $urandom_range(0, 99) < st.bi_poison_pct) begin
      rsp.poison = 1'b1;
    end

    // Forced dirty answer
    if (st.bi_force_data.exists(msg.addr)) begin
      rsp.dirty = 1'b1;
      rsp.data = st.bi_force_data[msg.addr];
      rsp.poison = st.bi_force_poison[msg.addr];
      st.bi_force_data.delete(msg.addr);
      st.bi_force_poison.delete(msg.addr);
    end

    // Drop the copy
    st.line_state.delete(msg.addr);
    st.line_data.delete(msg.addr);
    st.line_dirty.delete(msg.addr);
    st.birsp_cycle[msg.addr] = cycle;
    st.birsp_dirty[msg.addr] = rsp.dirty;
    if (rsp.dirty) st.birsp_dirty_count++;
    st.birsp_log.push_back(rsp);
    if (st.birsp_log.size() > 64) void'(st.birsp_log.pop_front());
    if (st.bi_open != 0) st.bi_open--;
    return rsp;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      ndr_credit <= 1'b0;
      drs_credit <= 1'b0;
      bireq_credit <= 1'b0;
      answer_valid <= 1'b0;
      req_held = 0;
      birsp_held = 0;
      ndr_avail = 0;
      drs_avail = 0;
      bireq_avail = 0;
      ndr_owed = 0;
      drs_owed = 0;
      bireq_owed = 0;
      bi_q.delete();
      repeat_valid = 1'b0;
      repeat_last = 0;
      if (!in_reset && hosts[HOST] != null) hosts[HOST].reset_tags();
      if (hosts[HOST] != null) begin
        hosts[HOST].req_credits_held = 0;
        hosts[HOST].birsp_credits_held = 0;
        hosts[HOST].credits_loaded = 1'b0;
      end
      in_reset = 1'b1;
      device_ready = 1'b0;
    end else if (hosts[HOST] != null) begin
      automatic lpc_host_state st = hosts[HOST];

      // Load the initial response credits once the device has returned its
      // first REQ credit, because a credit sent earlier can meet its reset
      if (in_reset) begin
        in_reset = 1'b0;
        start_wait = st.credit_delay + 1;
      end
      if (start_wait != 0 && device_ready) begin
        start_wait--;
        if (start_wait == 0) begin
          ndr_owed += st.ndr_credits;
          drs_owed += st.drs_credits;
          bireq_owed += st.bireq_credits;
        end
      end

      // Count returned credits
      if (req_credit === 1'b1) begin
        req_held++;
        device_ready = 1'b1;
        if (req_held > REQ_CREDITS) begin
          tb_fail($sformatf("host %0d: device returned REQ credit number %0d, over %0d",
                            HOST, req_held, REQ_CREDITS));
        end
      end
      if (birsp_credit === 1'b1) begin
        birsp_held++;
        if (birsp_held > BirspCredits) begin
          tb_fail($sformatf("host %0d: device returned BIRSP credit number %0d, over %0d",
                            HOST, birsp_held, BirspCredits));
        end
      end

      // Spend a request credit
      if (reuse_valid === 1'b1) begin
        if (req_held == 0) tb_fail($sformatf("host %0d: tag reuse sent without a credit", HOST));
        else req_held--;
      end

      // Spend the BIRSP credit of this cycle
      if (late_valid === 1'b1) begin
        if (birsp_held == 0) tb_fail($sformatf("host %0d: BIRSP sent without a credit", HOST));
        else birsp_held--;
        st.birsp_sent++;
      end

      // Take responses
      if (ndr_valid === 1'b1) begin
        if (ndr_avail == 0) tb_fail($sformatf("host %0d: NDR sent without a credit", HOST));
        else ndr_avail--;
        ndr_owed++;
        st.ndr_seen++;
        st.response(RSP_NDR, int'(ndr.tag), ndr.poison, '0, cycle);
      end
      if (drs_valid === 1'b1) begin
        if (drs_avail == 0) tb_fail($sformatf("host %0d: DRS sent without a credit", HOST));
        else drs_avail--;
        drs_owed++;
        st.drs_seen++;
        st.response(RSP_DRS, int'(drs.tag), drs.poison, drs.data, cycle);
      end

      // Open the request that reused the tag of a response seen beside it, now
      // that the response has closed the tag, and before a BIREQ of this cycle,
      // which meets a fill outstanding from the cycle of its REQ
      if (reuse_valid === 1'b1) begin
        if (reuse_tag) st.reuse_open(reuse_req);
        st.sent++;
      end

      if (bireq_valid === 1'b1) begin
        automatic bi_wait_t w;
        if (bireq_avail == 0) tb_fail($sformatf("host %0d: BIREQ sent without a credit", HOST));
        else bireq_avail--;
        bireq_owed++;
        st.bireq_seen++;
        st.bi_open++;

        // Drop a stale repeat
        if (repeat_valid && bireq.id == repeat_rsp.id) repeat_valid = 1'b0;
        if (st.repeat_cycle.exists(int'(bireq.id))) begin
          if (cycle - st.repeat_cycle[int'(bireq.id)] <= 64) begin
            st.repeat_gaps.push_back(int'(cycle - st.repeat_cycle[int'(bireq.id)]));
          end
          st.repeat_cycle.delete(int'(bireq.id));
        end
        if (st.fill_count.exists(bireq.addr)) st.fill_bi[bireq.addr] = 1'b1;
        st.bireq_cycle[bireq.addr] = cycle;
        w.msg = bireq;
        w.due = cycle + longint'($urandom_range(st.bi_delay_min, st.bi_delay_max));
        bi_q.push_back(w);
      end

      // Return response credits, one per channel per cycle. A released credit
      // of a held channel sets the cycle of a request armed behind it.
      ndr_release_left = st.ndr_release;
      drs_release_left = st.drs_release;
      bireq_release_left = st.bireq_release;
      ndr_given = give_credit(ndr_owed, ndr_avail, st.hold_ndr, ndr_release_left);
      drs_given = give_credit(drs_owed, drs_avail, st.hold_drs, drs_release_left);
      ndr_credit <= ndr_given;
      drs_credit <= drs_given;
      bireq_credit <= give_credit(bireq_owed, bireq_avail, st.hold_bireq, bireq_release_left);
      if (st.armed_valid && st.armed_due < 0 &&
          (st.armed_drs ? (drs_given && st.drs_release != drs_release_left) :
                          (ndr_given && st.ndr_release != ndr_release_left))) begin
        st.armed_due = cycle + 1 + longint'(st.armed_delay);
        st.armed_credit_cycle = cycle + 1;
      end
      st.ndr_release = ndr_release_left;
      st.drs_release = drs_release_left;
      st.bireq_release = bireq_release_left;
      st.ndr_credits_device = ndr_avail;
      st.drs_credits_device = drs_avail;

      // Send one request when a credit is held, the armed one in its cycle. A
      // host that reuses tags sends from the falling edge instead.
      issue_valid <= 1'b0;
      issue_req.tag <= TagW'($urandom);
      issue_req.addr <= HpaLineW'({$urandom, $urandom});
      // Drop an armed request whose tag was answered before it could be sent
      if (st.armed_valid && st.armed_due >= 0 && st.done[st.armed_req.tag] &&
          st.rsp_cycle[st.armed_req.tag] >= st.armed_credit_cycle) begin
        st.armed_valid = 1'b0;
        st.armed_dropped = 1'b1;
      end
      if (req_held > 0 && st.armed_valid && st.armed_due >= 0 && cycle + 1 >= st.armed_due) begin
        issue_valid <= 1'b1;
        issue_req <= st.armed_req;
        st.armed_valid = 1'b0;
        st.armed_sent_cycle = cycle + 1;
        req_held--;
        st.sent++;
      end else if (st.reuse_pct == 0 && !st.send_on_credit && req_held > 0 &&
                   st.issue_q.size() > 0 &&
                   !(st.stall_pct != 0 && $urandom_range(0, 99) < st.stall_pct)) begin
        issue_valid <= 1'b1;
        issue_req <= st.issue_q.pop_front();
        req_held--;
        st.sent++;
      end
      st.req_credits_held = req_held;
      st.birsp_credits_held = birsp_held;
      if (req_held != 0) st.credits_loaded = 1'b1;

      // Send a repeat when due, or drop it when no credit is there, then an
      // injected answer, else answer one due back-invalidate at random
      answer_valid <= 1'b0;
      answer_rsp.id <= BiIdW'($urandom);
      answer_rsp.data <= random_line();
      if (repeat_valid && cycle >= repeat_due && birsp_held == 0) repeat_valid = 1'b0;
      if (repeat_valid && cycle >= repeat_due) begin
        repeat_valid = 1'b0;
        answer_valid <= 1'b1;
        answer_rsp <= repeat_rsp;
        birsp_held--;
        st.birsp_sent++;
        st.birsp_repeat_count++;
        st.repeat_cycle[int'(repeat_rsp.id)] = cycle;
      end else if (birsp_held > 0 && st.birsp_inject.size() > 0) begin
        answer_valid <= 1'b1;
        answer_rsp <= st.birsp_inject.pop_front();
        birsp_held--;
        st.birsp_sent++;
      end else if (birsp_held > 0 && bi_q.size() > 0 && !st.bi_hold) begin
        automatic int due_index = -1;
        automatic int due_count = 0;
        foreach (bi_q[i]) begin
          if (bi_q[i].due <= cycle) begin
            due_count++;
            if ($urandom_range(1, due_count) == 1) due_index = i;
          end
        end
        if (due_index >= 0) begin
          answer_valid <= 1'b1;
          answer = bi_answer(bi_q[due_index].msg);
          answer_rsp <= answer;
          if (st.bi_repeat && !repeat_valid &&
              (repeat_last == 0 || cycle - repeat_last >= longint'(st.bi_repeat_gap))) begin
            repeat_valid = 1'b1;
            repeat_rsp = answer;
            repeat_due = cycle + longint'($urandom_range(st.bi_repeat_delay_min,
                                                         st.bi_repeat_delay_max));
            repeat_last = cycle;
          end
          bi_q.delete(due_index);
          birsp_held--;
          st.birsp_sent++;
        end
      end
    end
  end

  // Send a request in the cycle of a response of this host, with the tag of that
  // response. The device drives its outputs from flops, so they are settled at
  // the falling edge, and the request is taken at the next rising edge. The
  // credit is spent and the tag opened at that edge. A host that sends on its
  // credit sends every request from here, so it can spend a REQ credit in the
  // cycle in which the wire is high.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_valid <= 1'b0;
      reuse_tag = 1'b0;
      late_valid <= 1'b0;
    end else if (hosts[HOST] != null) begin
      automatic lpc_host_state st = hosts[HOST];
      automatic int            tag = -1;
      automatic bit            on_drs = 1'b0;
      automatic host_req_t     next;

      // Pick the reused tag
      if (st.reuse_pct != 0 && $urandom_range(0, 99) < st.reuse_pct) begin
        automatic bit ndr_ok = ndr_valid === 1'b1 && st.reuse_ok(int'(ndr.tag));
        automatic bit drs_ok = drs_valid === 1'b1 && st.reuse_ok(int'(drs.tag));
        if (ndr_ok && drs_ok) on_drs = $urandom_range(0, 1) == 1;
        else on_drs = drs_ok;
        if (ndr_ok || drs_ok) tag = on_drs ? int'(drs.tag) : int'(ndr.tag);
      end

      reuse_valid <= 1'b0;
      reuse_tag = 1'b0;
      reuse_req.tag <= TagW'($urandom);
      reuse_req.addr <= HpaLineW'({$urandom, $urandom});
      if (st.reuse_pct != 0 && req_held > 0 && issue_valid !== 1'b1) begin
        if (tag >= 0) begin
          next = st.reuse_request(tag);
          reuse_valid <= 1'b1;
          reuse_req <= next;
          reuse_tag = 1'b1;
          if (on_drs) st.reuse_drs_count++;
          else st.reuse_ndr_count++;
        end else if (st.issue_q.size() > 0) begin
          reuse_valid <= 1'b1;
          reuse_req <= st.issue_q.pop_front();
        end
      end else if (st.send_on_credit && st.reuse_pct == 0 && st.issue_q.size() > 0 &&
                   issue_valid !== 1'b1 && (req_held > 0 || req_credit === 1'b1)) begin
        reuse_valid <= 1'b1;
        reuse_req <= st.issue_q.pop_front();
        if (req_held == 0) st.req_on_credit_count++;
      end

      // Answer a due back-invalidate in the cycle of a BIRSP credit once none is held
      late_valid <= 1'b0;
      if (st.send_on_credit && birsp_held == 0 && birsp_credit === 1'b1 &&
          answer_valid !== 1'b1 && !st.bi_hold) begin
        automatic int due_index = -1;
        foreach (bi_q[i]) begin
          if (due_index < 0 && bi_q[i].due <= cycle) due_index = i;
        end
        if (due_index >= 0) begin
          late_valid <= 1'b1;
          late_rsp <= bi_answer(bi_q[due_index].msg);
          bi_q.delete(due_index);
          st.birsp_on_credit_count++;
        end
      end
    end
  end

endmodule
