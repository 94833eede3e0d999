// Lena-PMC testbench procedures

// The procedures live in a class because Verilator copies a module task into
// every call site, and the nested configuration steps would multiply the code.
package lpc_tb_env_pkg;
  import lpc_pkg::*;
  import lpc_tb_pkg::*;

  class lpc_tb_env;
    int unsigned NUM_HOSTS;
    int unsigned NUM_MEDIA;
    int unsigned NUM_DECODERS;
    int unsigned MEDIA_EXTENTS;
    int unsigned EXTENT_SHIFT;
    int unsigned REQ_CREDITS;
    int unsigned READ_BUF_SLOTS;
    bit          FEATURE_DC;
    longint unsigned EXTENT_BYTES;

    lpc_ref_pkg::lpc_ref_model model;

    function new(int unsigned num_hosts, int unsigned num_media, int unsigned num_decoders,
                 int unsigned media_extents, int unsigned extent_shift,
                 int unsigned req_credits, int unsigned read_buf_slots, bit feature_dc);
      NUM_HOSTS = num_hosts;
      NUM_MEDIA = num_media;
      NUM_DECODERS = num_decoders;
      MEDIA_EXTENTS = media_extents;
      EXTENT_SHIFT = extent_shift;
      REQ_CREDITS = req_credits;
      READ_BUF_SLOTS = read_buf_slots;
      FEATURE_DC = feature_dc;
      EXTENT_BYTES = 64'd1 << extent_shift;
    endfunction

    // Time

    task tick();
      @(clk_tick);
    endtask

    task wait_cycles(int n);
      repeat (n) @(clk_tick);
    endtask

    // APB

    // Queue and wait one transfer
    task apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
             input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
             output bit ok);
      apb_req_t req;
      longint   ticket = apb_tickets;
      apb_tickets += 1;
      req.write = write;
      req.addr = addr;
      req.wdata = wdata;
      req.strb = strb;
      apb_q.push_back(req);
      while (!apb_results.exists(ticket)) @(clk_tick);
      rdata = apb_results[ticket].rdata;
      slverr = apb_results[ticket].slverr;
      ok = apb_results[ticket].ok;
      apb_results.delete(ticket);
    endtask

    task cfg_write_status(input logic [15:0] addr, input logic [31:0] data, output bit slverr);
      logic [31:0] unused;
      bit          ok;
      apb(1'b1, addr, data, 4'hF, unused, slverr, ok);
      if (!ok) tb_fail($sformatf("APB write 0x%04x did not complete", addr));
    endtask

    task cfg_read_status(input logic [15:0] addr, output logic [31:0] data, output bit slverr);
      bit ok;
      apb(1'b0, addr, '0, 4'h0, data, slverr, ok);
      if (!ok) tb_fail($sformatf("APB read 0x%04x did not complete", addr));
    endtask

    task cfg_write(input logic [15:0] addr, input logic [31:0] data);
      bit slverr;
      cfg_write_status(addr, data, slverr);
      if (slverr) tb_fail($sformatf("APB write 0x%04x = 0x%08x got PSLVERR", addr, data));
    endtask

    task cfg_read(input logic [15:0] addr, output logic [31:0] data);
      bit slverr;
      cfg_read_status(addr, data, slverr);
      if (slverr) tb_fail($sformatf("APB read 0x%04x got PSLVERR", addr));
    endtask

    // Configuration

    function logic [15:0] dec_reg(int h, int d, logic [15:0] offset);
      return RegDecBase + 16'(h) * 16'h200 + 16'(d) * 16'h40 + offset;
    endfunction

    // Wait for STATUS.READY after reset
    task cfg_wait_ready();
      logic [31:0] value;
      longint      start = now;
      forever begin
        cfg_read(RegStatus, value);
        if (value[StatusReady]) break;
        if (now - start > cfg_poll_limit) begin
          tb_fail("STATUS.READY never set");
          break;
        end
        wait_cycles(16);
      end
    endtask

    // Wait for zeroing to end
    task cfg_wait_sanitize_idle();
      logic [31:0] value;
      longint      start = now;
      forever begin
        cfg_read(RegStatus, value);
        if (!value[StatusSanitizeBusy]) break;
        if (now - start > cfg_poll_limit) begin
          tb_fail("STATUS.SANITIZE_BUSY never cleared");
          break;
        end
        wait_cycles(64);
      end
    endtask

    // Run one mailbox command
    task cfg_mailbox(input mb_command_e command, input logic [31:0] arg0,
                     input logic [31:0] arg1, input logic [31:0] arg2,
                     input logic [31:0] arg3, output mb_rc_e rc);
      logic [31:0] value;
      longint      start = now;

      // Wait for the mailbox
      forever begin
        cfg_read(RegMbStatus, value);
        if (!value[MbStatusBusy] && value[MbStatusReady]) break;
        if (now - start > cfg_poll_limit) begin
          tb_fail("mailbox never idle");
          rc = MB_RC_BAD_STATE;
          return;
        end
        wait_cycles(4);
      end

      // Write the command and ring
      cfg_write(RegMbCommand, 32'(command));
      cfg_write(RegMbArg0, arg0);
      cfg_write(RegMbArg1, arg1);
      cfg_write(RegMbArg2, arg2);
      cfg_write(RegMbArg3, arg3);
      cfg_write(RegMbDoorbell, 32'h1);

      // Poll for completion
      start = now;
      forever begin
        cfg_read(RegMbStatus, value);
        if (!value[MbStatusBusy]) break;
        if (now - start > cfg_poll_limit) begin
          tb_fail($sformatf("mailbox command %s never finished", command.name()));
          rc = MB_RC_BAD_STATE;
          return;
        end
      end
      rc = mb_rc_e'(value[15:8]);
    endtask

    task cfg_add_extent(input int unsigned first, input int unsigned count,
                        input logic [MaxHosts-1:0] host_mask, input bit shared,
                        output mb_rc_e rc);
      cfg_mailbox(MB_ADD_EXTENT, first, count, 32'(host_mask), 32'(shared), rc);
    endtask

    task cfg_release_extent(input int unsigned first, input int unsigned count,
                            output mb_rc_e rc);
      cfg_mailbox(MB_RELEASE_EXTENT, first, count, '0, '0, rc);
    endtask

    task cfg_get_extent(input int unsigned index, output extent_state_e state,
                        output logic [MaxHosts-1:0] host_mask, output bit shared,
                        output mb_rc_e rc);
      logic [31:0] value;
      cfg_mailbox(MB_GET_EXTENT, index, '0, '0, '0, rc);
      cfg_read(RegMbResult, value);
      state = extent_state_e'(value[1:0]);
      host_mask = value[15:8];
      shared = value[16];
    endtask

    // Wait for a FREE extent
    task cfg_wait_extent_free(input int unsigned index);
      extent_state_e       state;
      logic [MaxHosts-1:0] host_mask;
      bit                  shared;
      mb_rc_e              rc;
      longint              start = now;
      forever begin
        cfg_get_extent(index, state, host_mask, shared, rc);
        if (rc == MB_RC_OK && state == EXT_FREE) break;
        if (rc != MB_RC_OK || now - start > cfg_poll_limit) begin
          tb_fail($sformatf("extent %0d never FREE (rc %s, state %s)", index, rc.name(),
                            state.name()));
          break;
        end
        wait_cycles(64);
      end
    endtask

    // Write decoder CONTROL
    task cfg_decoder_control(input int h, input int d, input bit commit, input bit lock,
                             output dec_status_e status);
      logic [31:0] value;
      longint      start = now;
      cfg_write(dec_reg(h, d, DecControl), {30'b0, lock, commit});
      forever begin
        cfg_read(dec_reg(h, d, DecStatus), value);
        if (!value[DecStBusy]) break;
        if (now - start > cfg_poll_limit) begin
          tb_fail($sformatf("decoder %0d of host %0d stayed BUSY", d, h));
          break;
        end
      end
      status = dec_status_e'(value[11:8]);
    endtask

    // Program and commit a decoder
    task cfg_commit_decoder(input int h, input int d, input longint unsigned hpa_base,
                            input longint unsigned size, input longint unsigned dpa_base,
                            input ways_e ways, input gran_e gran,
                            input int unsigned targets[MaxWays], input bit lock,
                            output dec_status_e status);
      logic [31:0] targets_lo = '0;
      logic [31:0] targets_hi = '0;
      for (int i = 0; i < 8; i++) begin
        targets_lo[4*i+:4] = 4'(targets[i]);
        targets_hi[4*i+:4] = 4'(targets[8+i]);
      end
      cfg_write(dec_reg(h, d, DecHpaBaseLo), hpa_base[31:0]);
      cfg_write(dec_reg(h, d, DecHpaBaseHi), 32'(hpa_base[51:32]));
      cfg_write(dec_reg(h, d, DecHpaSizeLo), size[31:0]);
      cfg_write(dec_reg(h, d, DecHpaSizeHi), 32'(size[51:32]));
      cfg_write(dec_reg(h, d, DecDpaBaseLo), dpa_base[31:0]);
      cfg_write(dec_reg(h, d, DecDpaBaseHi), 32'(dpa_base[37:32]));
      cfg_write(dec_reg(h, d, DecWays), 32'(ways));
      cfg_write(dec_reg(h, d, DecGran), 32'(gran));
      cfg_write(dec_reg(h, d, DecTargetsLo), targets_lo);
      cfg_write(dec_reg(h, d, DecTargetsHi), targets_hi);
      cfg_decoder_control(h, d, 1'b1, lock, status);
    endtask

    task cfg_uncommit_decoder(input int h, input int d, output dec_status_e status);
      cfg_decoder_control(h, d, 1'b0, 1'b0, status);
      if (status == DEC_ST_OK) dec_info[h][d].valid = 1'b0;
    endtask

    // Pop the oldest record
    task cfg_pop_error(output err_rec_t rec, output bit valid);
      logic [31:0] level;
      logic [31:0] word0;
      logic [31:0] word1;
      logic [31:0] word2;
      rec = '0;
      cfg_read(RegErrLevel, level);
      valid = (level[5:0] != 0);
      if (!valid) return;
      cfg_read(RegErrRecord0, word0);
      cfg_read(RegErrRecord1, word1);
      cfg_read(RegErrRecord2, word2);
      cfg_write(RegErrPop, 32'h1);
      if (!word0[31]) tb_fail("error record read while ERR_LEVEL nonzero is not marked valid");
      rec.source = err_source_e'(word0[3:0]);
      rec.kind = err_type_e'(word0[7:4]);
      rec.host = word0[10:8];
      rec.tag = word0[23:12];
      rec.port = word0[27:24];
      rec.addr = {word2[19:0], word1};
    endtask

    task cfg_drain_errors(output err_rec_t recs[$]);
      err_rec_t rec;
      bit       valid;
      recs.delete();
      forever begin
        cfg_pop_error(rec, valid);
        if (!valid) break;
        recs.push_back(rec);
      end
    endtask

    // Hosts

    // Queue a request
    task host_issue(input int h, input opcode_e op, input meta_e meta, input hpa_line_t addr,
                    input logic [DataW-1:0] data, input logic [MaskW-1:0] mask,
                    input bit fill, output int tag);
      lpc_host_state st = hosts[h];
      int unsigned   epoch = st.epoch;
      host_req_t     req;
      tag = -1;
      while (st.in_flight >= st.max_in_flight || st.free_tags.size() == 0 ||
             st.wb_pending(addr) || !rst_n_now) begin
        @(clk_tick);
        if (st.epoch != epoch) return;
      end
      tag = st.take_tag();

      // Give up a cached copy
      if (meta != META_WB && st.line_state.exists(addr)) begin
        if (st.line_state[addr] == LINE_M) begin
          tb_fail($sformatf("host %0d: request to HPA 0x%0x while holding it modified", h,
                            longint'(addr) << LineOffsetW));
        end
        st.line_state.delete(addr);
        st.line_data.delete(addr);
        st.line_dirty.delete(addr);
      end
      req.opcode = op;
      req.meta = meta;
      req.addr = addr;
      req.tag = TagW'(tag);
      req.mask = (op == OP_WRP) ? mask : (op == OP_WR ? '1 : MaskW'({$urandom, $urandom}));
      req.data = (op == OP_RD) ? random_line() : data;
      st.push(req, 1'b1, fill);
    endtask

    // Write back and drop
    task host_writeback(input int h, input hpa_line_t addr, input bit partial,
                        input logic [MaskW-1:0] mask, output int tag);
      lpc_host_state    st = hosts[h];
      logic [DataW-1:0] data;

      // Take the data only once the request can be queued, because a BI may take the line first
      while (st.in_flight >= st.max_in_flight || st.free_tags.size() == 0 ||
             st.wb_pending(addr) || !rst_n_now) begin
        @(clk_tick);
      end
      data = st.line_data.exists(addr) ? st.line_data[addr] : random_line();
      host_issue(h, partial ? OP_WRP : OP_WR, META_WB, addr, data, partial ? mask : '1, 1'b0,
                 tag);
      if (tag >= 0) begin
        st.wb_tag[addr] = tag;
        st.wb_data[addr] = data;
        st.line_state.delete(addr);
        st.line_data.delete(addr);
      end
    endtask

    // Wait for one tag
    task host_wait(input int h, input int tag, output logic [DataW-1:0] data,
                   output bit poison, output bit ok);
      lpc_host_state st = hosts[h];
      int unsigned   epoch = st.epoch;
      ok = 1'b0;
      data = '0;
      poison = 1'b0;
      if (tag < 0) return;
      while (!st.done[tag]) begin
        @(clk_tick);
        if (st.epoch != epoch) return;
      end
      data = st.rsp_data[tag];
      poison = st.rsp_poison[tag];
      ok = 1'b1;
    endtask

    task host_access_wait(input int h, input opcode_e op, input meta_e meta,
                          input hpa_line_t addr, input logic [DataW-1:0] data,
                          input logic [MaskW-1:0] mask, output logic [DataW-1:0] rsp_data,
                          output bit poison);
      int tag;
      bit ok;
      host_issue(h, op, meta, addr, data, mask, 1'b0, tag);
      host_wait(h, tag, rsp_data, poison, ok);
    endtask

    // Wait for idle hosts
    task hosts_wait_idle(longint limit);
      longint start = now;
      forever begin
        int busy = 0;
        for (int h = 0; h < int'(NUM_HOSTS); h++) busy += int'(hosts[h].in_flight);
        if (busy == 0) break;
        if (now - start > limit) begin
          for (int h = 0; h < int'(NUM_HOSTS); h++) begin
            if (hosts[h].in_flight != 0) begin
              tb_fail($sformatf("host %0d: %0d requests never answered", h,
                                hosts[h].in_flight));
            end
          end
          break;
        end
        @(clk_tick);
      end
    endtask

    // Random request stream
    task host_stream(int h, longint unsigned count);
      lpc_host_state   st = hosts[h];
      int unsigned     epoch = st.epoch;
      longint unsigned issued = 0;
      int unsigned     total = st.read_weight + st.write_weight + st.partial_weight;
      if (st.region_lines.size() == 0 || total == 0) begin
        tb_fail($sformatf("host %0d: stream with no region or no mix", h));
        return;
      end
      while ((count == 0 || issued < count) && !stream_stop && st.epoch == epoch) begin
        int          tag;
        int unsigned pick;
        hpa_line_t   addr;
        if (st.issue_q.size() >= 2 || !rst_n_now) begin
          @(clk_tick);
          continue;
        end
        addr = st.random_addr();
        pick = $urandom_range(0, total - 1);
        if (pick < st.read_weight) begin
          host_issue(h, OP_RD, meta_e'($urandom_range(0, 2)), addr, '0, '0, 1'b0, tag);
        end else if (pick < st.read_weight + st.write_weight) begin
          host_issue(h, OP_WR, META_NC, addr, random_line(), '1, 1'b0, tag);
        end else begin
          host_issue(h, OP_WRP, META_NC, addr, random_line(), random_mask(), 1'b0, tag);
        end
        issued++;
        if (issued % 1000 == 0) $display("[%0d] host %0d: %0d requests issued", now, h, issued);
      end
    endtask

    // Media

    function void media_poison(int m, longint line, media_err_e kind);
      if (kind == MEDIA_OK) medias[m].read_error.delete(line);
      else medias[m].read_error[line] = kind;
      model.set_media_poison(m, line << LineOffsetW, kind != MEDIA_OK);
    endfunction

    function void media_write_error(int m, longint line, bit error);
      medias[m].write_error[line] = error;
      model.set_media_error(m, line << LineOffsetW, error);
    endfunction

    // Address arithmetic

    function ways_e ways_code(int unsigned ways);
      case (ways)
        1: return WAYS_1;
        2: return WAYS_2;
        3: return WAYS_3;
        4: return WAYS_4;
        6: return WAYS_6;
        8: return WAYS_8;
        12: return WAYS_12;
        default: return WAYS_16;
      endcase
    endfunction

    function gran_e gran_code(int unsigned bytes);
      for (int c = 0; c <= 6; c++) begin
        if ((256 << c) == bytes) return gran_e'(c);
      end
      return GRAN_256B;
    endfunction

    // Decode an HPA
    function bit decode_hpa(int h, longint unsigned hpa, output int port,
                            output longint unsigned local_addr);
      port = -1;
      local_addr = 0;
      for (int d = 0; d < MaxDecoders; d++) begin
        dec_info_t       di = dec_info[h][d];
        longint unsigned offset;
        longint unsigned chunk;
        if (!di.valid || hpa < di.hpa_base || hpa >= di.hpa_base + di.size) continue;
        offset = hpa - di.hpa_base;
        chunk = offset / di.gran;
        port = int'(di.targets[int'(chunk % di.ways)]);
        local_addr = di.dpa_base + (chunk / di.ways) * di.gran + offset % di.gran;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // HPA at a way position
    function longint unsigned hpa_at(int h, int d, int unsigned pos,
                                     longint unsigned port_offset);
      dec_info_t       di = dec_info[h][d];
      longint unsigned row = port_offset / di.gran;
      return di.hpa_base + (row * di.ways + longint'(pos)) * di.gran + port_offset % di.gran;
    endfunction

    // Bring-up and regions

    task bring_up();
      cfg_wait_ready();
      if (FEATURE_DC) cfg_wait_sanitize_idle();
      $display("[%0d] device ready", now);
    endtask

    // Give host h a region through decoder d: extents on each target, then commit
    task setup_region(int h, int d, longint unsigned hpa_base, int unsigned ways,
                      int unsigned gran, int unsigned first_target, longint unsigned dpa_base,
                      int unsigned extents_per_port, bit shared,
                      logic [MaxHosts-1:0] mask);
      int unsigned     targets[MaxWays];
      longint unsigned size = longint'(ways) * extents_per_port * EXTENT_BYTES;
      dec_status_e     status;
      for (int i = 0; i < MaxWays; i++) targets[i] = (first_target + i) % NUM_MEDIA;
      if (mask == '0) mask = MaxHosts'(1) << h;

      // Give target port extents
      if (FEATURE_DC) begin
        for (int i = 0; i < int'(ways); i++) begin
          int unsigned first = targets[i] * MEDIA_EXTENTS + int'(dpa_base >> EXTENT_SHIFT);
          mb_rc_e      rc;
          cfg_add_extent(first, extents_per_port, mask, shared, rc);
          if (rc == MB_RC_BAD_STATE) begin
            cfg_wait_sanitize_idle();
            cfg_add_extent(first, extents_per_port, mask, shared, rc);
          end
          if (rc != MB_RC_OK) begin
            tb_fail($sformatf("ADD_EXTENT %0d+%0d for host %0d returned %s", first,
                              extents_per_port, h, rc.name()));
          end
        end
      end

      // Commit the decoder
      cfg_commit_decoder(h, d, hpa_base, size, dpa_base, ways_code(ways), gran_code(gran),
                         targets, 1'b0, status);
      if (status != DEC_ST_OK) begin
        tb_fail($sformatf("commit of decoder %0d of host %0d returned %s", d, h,
                          status.name()));
      end
      dec_info[h][d].valid = (status == DEC_ST_OK);
      dec_info[h][d].hpa_base = hpa_base;
      dec_info[h][d].size = size;
      dec_info[h][d].dpa_base = dpa_base;
      dec_info[h][d].ways = longint'(ways);
      dec_info[h][d].gran = longint'(gran);
      dec_info[h][d].targets = targets;
      hosts[h].region_base.push_back(hpa_base >> LineOffsetW);
      hosts[h].region_lines.push_back(size >> LineOffsetW);
    endtask

    // Private region per host
    task setup_private(int unsigned ways, int unsigned gran, int unsigned extents_per_port,
                       longint unsigned hpa_base);
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        setup_region(h, 0, hpa_base, ways, gran, (h * ways) % NUM_MEDIA,
                     longint'(h * extents_per_port) << EXTENT_SHIFT, extents_per_port, 1'b0,
                     '0);
      end
      $display("[%0d] %0d private regions set up, %0d ways at %0d B, %0d extents per port",
               now, NUM_HOSTS, ways, gran, extents_per_port);
    endtask

    // Shared region

    // Top extents, decoder 1
    int unsigned     shared_targets[MaxWays];
    longint unsigned shared_dpa;
    longint unsigned shared_lines;

    task setup_shared(int unsigned ways, int unsigned extents_per_port,
                      logic [MaxHosts-1:0] mask);
      longint unsigned size = longint'(ways) * extents_per_port * EXTENT_BYTES;
      dec_status_e     status;
      shared_dpa = (longint'(MEDIA_EXTENTS) - longint'(extents_per_port)) << EXTENT_SHIFT;
      shared_lines = longint'(extents_per_port) * EXTENT_BYTES >> LineOffsetW;
      for (int i = 0; i < MaxWays; i++) shared_targets[i] = i % NUM_MEDIA;

      // Give shared extents
      if (FEATURE_DC) begin
        for (int i = 0; i < int'(ways); i++) begin
          mb_rc_e rc;
          cfg_add_extent(shared_targets[i] * MEDIA_EXTENTS + MEDIA_EXTENTS - extents_per_port,
                         extents_per_port, mask, 1'b1, rc);
          if (rc != MB_RC_OK) tb_fail($sformatf("shared ADD_EXTENT returned %s", rc.name()));
        end
      end

      // Map at per-host HPAs
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        longint unsigned base = 64'h10_0000_0000 + longint'(h) * 64'h1_0000_0000;
        cfg_commit_decoder(h, 1, base, size, shared_dpa, ways_code(ways), gran_code(256),
                           shared_targets, 1'b0, status);
        if (status != DEC_ST_OK) begin
          tb_fail($sformatf("host %0d: shared commit returned %s", h, status.name()));
        end
        dec_info[h][1].valid = (status == DEC_ST_OK);
        dec_info[h][1].hpa_base = base;
        dec_info[h][1].size = size;
        dec_info[h][1].dpa_base = shared_dpa;
        dec_info[h][1].ways = longint'(ways);
        dec_info[h][1].gran = 256;
        dec_info[h][1].targets = shared_targets;
      end
      $display("[%0d] shared region of %0d ways, %0d lines per port, given to hosts 0x%02x",
               now, ways, shared_lines, mask);
    endtask

    // HPA of a shared line
    function hpa_line_t shared_line(int h, int unsigned pos, longint unsigned line);
      return hpa_line_t'(hpa_at(h, 1, pos, line << LineOffsetW) >> LineOffsetW);
    endfunction

    // Local index of a shared line
    function longint shared_media_line(longint unsigned line);
      return longint'((shared_dpa >> LineOffsetW) + line);
    endfunction

    // Snoop-filter sets per home
    function longint unsigned sf_sets(int unsigned sf_entries);
      longint unsigned sets = 1;
      while (sets * 2 * 16 * NUM_MEDIA <= longint'(sf_entries)) sets *= 2;
      return sets;
    endfunction

    // Shared line k of a set
    function longint unsigned shared_set_line(int unsigned sf_entries, longint unsigned set,
                                              int unsigned k);
      longint unsigned sets = sf_sets(sf_entries);
      longint unsigned first = (sets - ((shared_dpa >> LineOffsetW) % sets) + set) % sets;
      return first + longint'(k) * sets;
    endfunction

    // Hold or release BI answers
    function void bi_hold(int h, bit hold);
      hosts[h].bi_hold = hold;
    endfunction

    // Send one chosen BIRSP
    task inject_birsp(int h, host_birsp_t rsp, int limit = 1000);
      lpc_host_state   st = hosts[h];
      longint unsigned sent = st.birsp_sent;
      st.birsp_inject.push_back(rsp);
      for (int waited = 0; st.birsp_sent == sent; waited++) begin
        if (waited >= limit) begin
          tb_fail($sformatf("host %0d: injected BIRSP id 0x%02h not sent within %0d cycles", h,
                            rsp.id, limit));
          return;
        end
        @(clk_tick);
      end
    endtask

    // Fill a modified line
    task make_modified(int h, hpa_line_t addr, logic [DataW-1:0] data);
      int               tag;
      bit               ok;
      bit               poison;
      logic [DataW-1:0] unused;
      lpc_host_state    st = hosts[h];
      host_issue(h, OP_RD, META_E, addr, '0, '0, 1'b1, tag);
      host_wait(h, tag, unused, poison, ok);
      if (!ok || poison || !st.line_state.exists(addr)) begin
        tb_fail($sformatf("host %0d: exclusive fill of HPA 0x%0x failed", h,
                          longint'(addr) << LineOffsetW));
        return;
      end
      st.line_data[addr] = data;
      st.line_dirty[addr] = '1;
      st.line_state[addr] = LINE_M;
    endtask

    // Fill and wait
    task fill_wait(int h, hpa_line_t addr, bit exclusive);
      int               tag;
      bit               ok;
      bit               poison;
      logic [DataW-1:0] unused;
      host_issue(h, OP_RD, exclusive ? META_E : META_S, addr, '0, '0, 1'b1, tag);
      host_wait(h, tag, unused, poison, ok);
      if (!ok || poison || !hosts[h].line_state.exists(addr)) begin
        tb_fail($sformatf("host %0d: fill of HPA 0x%0x failed or was not kept", h,
                          longint'(addr) << LineOffsetW));
      end
    endtask

    // Issue random shared traffic
    task shared_stream(int h, longint unsigned count, int unsigned pos[$],
                       longint unsigned idx[$]);
      lpc_host_state   st = hosts[h];
      int unsigned     epoch = st.epoch;
      longint unsigned done_ops = 0;
      while (done_ops < count && st.epoch == epoch) begin
        int               pick = $urandom_range(0, pos.size() - 1);
        hpa_line_t        addr = shared_line(h, pos[pick], idx[pick]);
        line_state_e      state = st.line_state.exists(addr) ? st.line_state[addr] : LINE_I;
        int unsigned      r = $urandom_range(0, 99);
        int               tag;
        logic [MaskW-1:0] mask;
        if (st.issue_q.size() >= 2 || st.line_out.exists(addr) || st.wb_pending(addr)
            || st.in_flight >= st.max_in_flight || !rst_n_now) begin
          @(clk_tick);
          continue;
        end
        done_ops++;
        if (done_ops % 500 == 0) $display("[%0d] host %0d: %0d shared ops", now, h, done_ops);

        // Store, write back or drop
        if (state == LINE_M || state == LINE_E) begin
          if (r < 45) begin
            mask = random_mask();
            for (int b = 0; b < MaskW; b++) begin
              if (mask[b]) st.line_data[addr][b*8+:8] = 8'($urandom);
            end
            st.line_dirty[addr] = (st.line_dirty.exists(addr) ? st.line_dirty[addr] : '0) | mask;
            st.line_state[addr] = LINE_M;
            if ($urandom_range(0, 3) == 0) @(clk_tick);
            continue;
          end
          if (state == LINE_E && r < 70) begin
            st.line_state.delete(addr);
            st.line_data.delete(addr);
            continue;
          end
          if (state == LINE_M) begin
            bit partial = (r >= 85);
            mask = st.line_dirty[addr] | (partial ? random_mask() : '1);
            host_writeback(h, addr, partial, mask, tag);
            continue;
          end
        end

        // Give up a clean copy
        st.line_state.delete(addr);
        st.line_data.delete(addr);
        r = $urandom_range(0, 99);
        if (r < 30) host_issue(h, OP_RD, META_S, addr, '0, '0, 1'b1, tag);
        else if (r < 55) host_issue(h, OP_RD, META_E, addr, '0, '0, 1'b1, tag);
        else if (r < 70) host_issue(h, OP_RD, META_NC, addr, '0, '0, 1'b0, tag);
        else if (r < 85) host_issue(h, OP_WR, META_NC, addr, random_line(), '1, 1'b0, tag);
        else host_issue(h, OP_WRP, META_NC, addr, random_line(), random_mask(), 1'b0, tag);
        if ($urandom_range(0, 1) == 0) @(clk_tick);
      end
    endtask

    // Expected private contents

    function longint shadow_key(int h, hpa_line_t addr);
      return (longint'(h) << 48) | longint'(addr);
    endfunction

    function logic [DataW-1:0] shadow_get(int h, hpa_line_t addr);
      longint key = shadow_key(h, addr);
      return shadow.exists(key) ? shadow[key] : '0;
    endfunction

    function void shadow_write(int h, hpa_line_t addr, logic [DataW-1:0] data,
                               logic [MaskW-1:0] mask);
      logic [DataW-1:0] value = shadow_get(h, addr);
      for (int b = 0; b < MaskW; b++) begin
        if (mask[b]) value[b*8+:8] = data[b*8+:8];
      end
      shadow[shadow_key(h, addr)] = value;
    endfunction

    // Read and compare
    task check_read(int h, hpa_line_t addr, meta_e meta);
      logic [DataW-1:0] data;
      bit               poison;
      logic [DataW-1:0] expected = shadow_get(h, addr);
      host_access_wait(h, OP_RD, meta, addr, '0, '0, data, poison);
      if (poison || data !== expected) begin
        tb_fail($sformatf("host %0d: read of HPA 0x%0x returned poison %0d, data %s expected",
                          h, longint'(addr) << LineOffsetW, poison,
                          (data === expected) ? "as" : "not as"));
      end
    endtask

    // Write and record
    task shadow_access(int h, hpa_line_t addr, logic [DataW-1:0] data,
                       logic [MaskW-1:0] mask, bit partial);
      logic [DataW-1:0] unused;
      bit               poison;
      host_access_wait(h, partial ? OP_WRP : OP_WR, META_NC, addr, data, mask, unused, poison);
      if (poison) begin
        tb_fail($sformatf("host %0d: write of HPA 0x%0x poisoned", h,
                          longint'(addr) << LineOffsetW));
      end
      shadow_write(h, addr, data, partial ? mask : '1);
    endtask
  endclass

endpackage
