// Testbench tasks

  // Procedures shared by every test
  lpc_tb_env_pkg::lpc_tb_env env;

  // Zeroing left running
  bit zeroing_open;

  // Report a failed check
  function automatic void tb_check(bit ok, string msg);
    if (!ok) tb_fail(msg);
  endfunction

  // Wait a number of cycles
  task automatic wait_cycles(int n);
    env.wait_cycles(n);
  endtask

  // Assert rst_n for 3 to 10 cycles, entering and leaving at a random phase
  // The random delays place the reset edges at a random phase of the clock.
  /* verilator lint_off ZERODLY */
  task automatic reset_dut(int cycles = 0);
    int unsigned length = (cycles > 0) ? cycles : $urandom_range(3, 10);

    // Power-on reset falls before the first rising edge
    if (cycle == 0) #($urandom_range(1, 400));
    else #($urandom_range(1, 999));
    rst_n = 1'b0;
    reset_count++;
    for (int h = 0; h < MaxHosts; h++) begin
      for (int d = 0; d < MaxDecoders; d++) dec_info[h][d].valid = 1'b0;
      hosts[h].region_base.delete();
      hosts[h].region_lines.delete();
    end
    shadow.delete();
    repeat (length) @(posedge clk);
    #($urandom_range(1, 999));
    rst_n = 1'b1;
    $display("[%0d] reset released after %0d cycles", cycle, length);
  endtask
  /* verilator lint_on ZERODLY */

  // Print one figure
  function automatic void measure(string name, string value, string target, bit pass);
    $display("MEASURE %s %s target%s %s", name, value, target, pass ? "PASS" : "FAIL");
    if (!pass) tb_fail($sformatf("measurement %s missed its target", name));
  endfunction

  // Wait for idle hosts
  task automatic hosts_wait_idle(longint limit = 100000);
    env.hosts_wait_idle(limit);
  endtask

  // Drain and end the run
  task automatic finish_test(string name);
    int model_errors;
    stream_stop = 1'b1;
    if (rst_n) begin
      hosts_wait_idle(20000);

      // Finish zeroing and transfers
      if (FEATURE_DC && !zeroing_open) cfg_wait_sanitize_idle();
      for (int waited = 0; waited < 20000 && !zeroing_open; waited++) begin
        bit busy = 1'b0;
        for (int m = 0; m < int'(NUM_MEDIA); m++) begin
          if (medias[m].pending != 0 || media_awvalid[m] || media_wvalid[m] ||
              media_arvalid[m]) busy = 1'b1;
        end
        if (!busy) break;
        @(posedge clk);
      end
    end
    wait_cycles(20);

    // Every REQ credit back
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (rst_n && hosts[h].credits_loaded && hosts[h].issue_q.size() == 0 &&
          hosts[h].req_credits_held != REQ_CREDITS) begin
        tb_fail($sformatf("host %0d: holds %0d REQ credits when idle, not %0d", h,
                          hosts[h].req_credits_held, REQ_CREDITS));
      end
    end

    // Check outstanding reads
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      if (medias[m].reads_out_max > READ_BUF_SLOTS) begin
        tb_fail($sformatf("media %0d: %0d reads outstanding, over READ_BUF_SLOTS %0d", m,
                          medias[m].reads_out_max, READ_BUF_SLOTS));
      end
    end
    model_errors = model.final_check();
    if (model_errors == 0 && tb_errors == 0) begin
      $display("[%0d] %s: no errors", cycle, name);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("[%0d] %s: %0d model errors, %0d testbench errors", cycle, name, model_errors,
               tb_errors);
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
  endtask

  // Queue a request
  task automatic host_issue(input int h, input opcode_e op, input meta_e meta,
                            input hpa_line_t addr, input logic [DataW-1:0] data,
                            input logic [MaskW-1:0] mask, input bit fill, output int tag);
    env.host_issue(h, op, meta, addr, data, mask, fill, tag);
  endtask

  // Non-blocking read, write, partial write
  task automatic host_read(input int h, input hpa_line_t addr, input meta_e meta,
                           output int tag);
    env.host_issue(h, OP_RD, meta, addr, '0, '0, 1'b0, tag);
  endtask

  task automatic host_write(input int h, input hpa_line_t addr, input logic [DataW-1:0] data,
                            output int tag);
    env.host_issue(h, OP_WR, META_NC, addr, data, '1, 1'b0, tag);
  endtask

  task automatic host_write_partial(input int h, input hpa_line_t addr,
                                    input logic [DataW-1:0] data, input logic [MaskW-1:0] mask,
                                    output int tag);
    env.host_issue(h, OP_WRP, META_NC, addr, data, mask, 1'b0, tag);
  endtask

  // Fill the host cache
  task automatic host_fill(input int h, input hpa_line_t addr, input bit exclusive,
                           output int tag);
    env.host_issue(h, OP_RD, exclusive ? META_E : META_S, addr, '0, '0, 1'b1, tag);
  endtask

  // Make an exclusive line modified
  function automatic bit host_cache_write(int h, hpa_line_t addr, logic [DataW-1:0] data,
                                          logic [MaskW-1:0] mask);
    lpc_host_state st = hosts[h];
    if (!st.line_state.exists(addr) || !(st.line_state[addr] inside {LINE_E, LINE_M})) return 0;
    for (int b = 0; b < MaskW; b++) begin
      if (mask[b]) st.line_data[addr][b*8+:8] = data[b*8+:8];
    end
    st.line_state[addr] = LINE_M;
    return 1;
  endfunction

  // Write back and drop
  task automatic host_writeback(input int h, input hpa_line_t addr, input bit partial,
                                input logic [MaskW-1:0] mask, output int tag);
    env.host_writeback(h, addr, partial, mask, tag);
  endtask

  // Send with a chosen tag
  function automatic void host_send_raw(int h, host_req_t req);
    hosts[h].issue_q.push_back(req);
    hosts[h].issued++;
  endfunction

  // Wait for one tag
  task automatic host_wait(input int h, input int tag, output logic [DataW-1:0] data,
                           output bit poison, output bit ok);
    env.host_wait(h, tag, data, poison, ok);
  endtask

  // Blocking read and writes
  task automatic host_read_wait(input int h, input hpa_line_t addr, input meta_e meta,
                                output logic [DataW-1:0] data, output bit poison);
    env.host_access_wait(h, OP_RD, meta, addr, '0, '0, data, poison);
  endtask

  task automatic host_write_wait(input int h, input hpa_line_t addr,
                                 input logic [DataW-1:0] data, output bit poison);
    logic [DataW-1:0] unused;
    env.host_access_wait(h, OP_WR, META_NC, addr, data, '1, unused, poison);
  endtask

  task automatic host_write_partial_wait(input int h, input hpa_line_t addr,
                                         input logic [DataW-1:0] data,
                                         input logic [MaskW-1:0] mask, output bit poison);
    logic [DataW-1:0] unused;
    env.host_access_wait(h, OP_WRP, META_NC, addr, data, mask, unused, poison);
  endtask

  // Set the stream mix of one host: read, full write and partial write weights
  function automatic void host_mix(int h, int unsigned reads, int unsigned writes,
                                   int unsigned partials);
    hosts[h].read_weight = reads;
    hosts[h].write_weight = writes;
    hosts[h].partial_weight = partials;
  endfunction

  // Random request stream
  task automatic host_stream(int h, longint unsigned count);
    env.host_stream(h, count);
  endtask

  // Set advertised credits
  function automatic void host_credits(int h, int unsigned ndr, int unsigned drs,
                                       int unsigned bireq);
    hosts[h].ndr_credits = ndr;
    hosts[h].drs_credits = drs;
    hosts[h].bireq_credits = bireq;
  endfunction

  // Media model settings
  function automatic void media_latency(int m, int unsigned lat_min, int unsigned lat_max);
    medias[m].lat_min = lat_min;
    medias[m].lat_max = lat_max;
  endfunction

  function automatic void media_stall(int m, int unsigned aw, int unsigned w, int unsigned b,
                                      int unsigned ar, int unsigned r);
    medias[m].aw_stall_pct = aw;
    medias[m].w_stall_pct = w;
    medias[m].b_stall_pct = b;
    medias[m].ar_stall_pct = ar;
    medias[m].r_stall_pct = r;
  endfunction

  function automatic void media_all(int unsigned lat_min, int unsigned lat_max,
                                    int unsigned stall_pct, bit reorder);
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      media_latency(m, lat_min, lat_max);
      media_stall(m, stall_pct, stall_pct, stall_pct, stall_pct, stall_pct);
      medias[m].reorder = reorder;
    end
  endfunction

  // Fail reads of a line
  function automatic void media_poison(int m, longint line, media_err_e kind);
    env.media_poison(m, line, kind);
  endfunction

  // Correct reads of a line
  function automatic void media_corrected(int m, longint line, bit corrected);
    medias[m].corrected[line] = corrected;
  endfunction

  // Fail writes of a line
  function automatic void media_write_error(int m, longint line, bit error);
    env.media_write_error(m, line, error);
  endfunction

  // Address arithmetic
  function automatic ways_e ways_code(int unsigned ways);
    return env.ways_code(ways);
  endfunction

  function automatic gran_e gran_code(int unsigned bytes);
    return env.gran_code(bytes);
  endfunction

  function automatic bit decode_hpa(int h, longint unsigned hpa, output int port,
                                    output longint unsigned local_addr);
    return env.decode_hpa(h, hpa, port, local_addr);
  endfunction

  function automatic longint unsigned hpa_at(int h, int d, int unsigned pos,
                                             longint unsigned port_offset);
    return env.hpa_at(h, d, pos, port_offset);
  endfunction

  // Line at a way position
  function automatic hpa_line_t line_at(int h, int d, int unsigned pos, longint unsigned line);
    return hpa_line_t'(env.hpa_at(h, d, pos, line << LineOffsetW) >> LineOffsetW);
  endfunction

  // Bring up and zero
  task automatic bring_up();
    env.bring_up();
  endtask

  // Give host h a region through decoder d: extents on each target, then commit
  task automatic setup_region(int h, int d, longint unsigned hpa_base, int unsigned ways,
                              int unsigned gran, int unsigned first_target,
                              longint unsigned dpa_base, int unsigned extents_per_port,
                              bit shared = 1'b0, logic [MaxHosts-1:0] mask = '0);
    env.setup_region(h, d, hpa_base, ways, gran, first_target, dpa_base, extents_per_port,
                     shared, mask);
  endtask

  // Private region per host
  task automatic setup_private(int unsigned ways, int unsigned gran,
                               int unsigned extents_per_port,
                               longint unsigned hpa_base = 64'h4_0000_0000);
    env.setup_private(ways, gran, extents_per_port, hpa_base);
  endtask

  // Widest legal way count
  function automatic int unsigned default_ways();
    int unsigned legal[8] = '{16, 12, 8, 6, 4, 3, 2, 1};
    foreach (legal[i]) if (legal[i] <= NUM_MEDIA) return legal[i];
    return 1;
  endfunction

  // Extents per port
  function automatic int unsigned default_extents();
    int unsigned per_host = MEDIA_EXTENTS / NUM_HOSTS;
    if (per_host > 2) per_host = 2;
    return per_host;
  endfunction

  // Granularity from +GRAN
  function automatic int unsigned plusarg_gran();
    int unsigned gran = 256;
    void'($value$plusargs("GRAN=%d", gran));
    return gran;
  endfunction

  // Widest private bring-up
  task automatic setup_default(int unsigned gran = 0);
    env.bring_up();
    env.setup_private(default_ways(), (gran == 0) ? plusarg_gran() : gran, default_extents(),
                      64'h4_0000_0000);
  endtask

  // Expected private contents
  function automatic logic [DataW-1:0] shadow_get(int h, hpa_line_t addr);
    return env.shadow_get(h, addr);
  endfunction

  function automatic void shadow_write(int h, hpa_line_t addr, logic [DataW-1:0] data,
                                       logic [MaskW-1:0] mask);
    env.shadow_write(h, addr, data, mask);
  endfunction

  // Read and compare
  task automatic check_read(int h, hpa_line_t addr, meta_e meta = META_NC);
    env.check_read(h, addr, meta);
  endtask

  // Write and record
  task automatic shadow_full_write(int h, hpa_line_t addr, logic [DataW-1:0] data);
    env.shadow_access(h, addr, data, '1, 1'b0);
  endtask

  task automatic shadow_partial_write(int h, hpa_line_t addr, logic [DataW-1:0] data,
                                      logic [MaskW-1:0] mask);
    env.shadow_access(h, addr, data, mask, 1'b1);
  endtask
