// Requests racing a decoder command

  // First access cycles of the CONTROL writes, last access cycles of the
  // DEC_STATUS reads that returned BUSY 0, and the responses to the window
  typedef struct {
    longint sent;
    longint seen;
    bit     miss;
  } dr_rsp_t;

  logic [15:0]     dr_control_addr = '1;
  logic [15:0]     dr_status_addr = '1;
  int              dr_host = -1;
  longint unsigned dr_window_lo;
  longint unsigned dr_window_hi;
  longint          dr_writes[$];
  longint          dr_idles[$];
  dr_rsp_t         dr_rsps[$];

  always @(posedge clk) begin
    if (rst_n && apb_psel && apb_penable && apb_pready === 1'b1) begin
      if (apb_pwrite && apb_paddr == dr_control_addr) dr_writes.push_back(cycle - 1);
      if (!apb_pwrite && apb_paddr == dr_status_addr && !apb_prdata[DecStBusy]) begin
        dr_idles.push_back(cycle);
      end
    end
    if (rst_n && dr_host >= 0) begin
      automatic lpc_host_state st = hosts[dr_host];
      automatic bit            valid[2] = '{host_ndr_valid[dr_host], host_drs_valid[dr_host]};
      automatic int            tag[2] = '{int'(host_ndr[dr_host].tag),
                                          int'(host_drs[dr_host].tag)};
      automatic bit            miss[2] = '{host_ndr[dr_host].poison,
                                           host_drs[dr_host].poison &&
                                           host_drs[dr_host].data == '0};
      for (int c = 0; c < 2; c++) begin
        automatic longint unsigned addr = longint'(st.tag_addr[tag[c]]) << LineOffsetW;
        if (valid[c] && addr >= dr_window_lo && addr < dr_window_hi) begin
          dr_rsps.push_back('{st.sent_cycle[tag[c]], cycle, miss[c]});
        end
      end
    end
  end

  // One request per cycle
  bit dr_stop;

  task automatic dr_stream(int h, hpa_line_t window[$], hpa_line_t fixed[$]);
    while (!dr_stop) begin
      int        tag;
      int        pick = $urandom_range(0, 9);
      hpa_line_t addr = (pick < 7) ? window[$urandom_range(0, window.size() - 1)]
                                   : fixed[$urandom_range(0, fixed.size() - 1)];
      case ($urandom_range(0, 3))
        0, 1: host_read(h, addr, META_NC, tag);
        2: host_write(h, addr, random_line(), tag);
        default: host_write_partial(h, addr, random_line(), random_mask(), tag);
      endcase
      @(clk_tick);
    end
  endtask

  // Race one decoder command
  task automatic dr_phase(int h, int d, bit commit, bit lock, dec_status_e expected,
                          bit race, string what, hpa_line_t window[$], hpa_line_t fixed[$]);
    dec_status_e status;
    int          races = model.count_race_inside;
    int          old_side = model.count_race_old;
    int          new_side = model.count_race_new;
    longint      write_cycle = -1;
    longint      idle_cycle = -1;
    int unsigned count[3][2] = '{default: 0};
    dr_writes.delete();
    dr_idles.delete();
    dr_rsps.delete();
    dr_control_addr = dec_reg(h, d, DecControl);
    dr_status_addr = dec_reg(h, d, DecStatus);
    dr_host = h;
    dr_stop = 1'b0;
    fork
      dr_stream(h, window, fixed);
    join_none
    wait_cycles(150);
    cfg_decoder_control(h, d, commit, lock, status);
    tb_check(status == expected, $sformatf("%s: status %s, expected %s", what, status.name(),
                                           expected.name()));
    wait_cycles(150);
    dr_stop = 1'b1;
    wait fork;
    hosts_wait_idle();
    dr_host = -1;

    // Sort the window responses: answered in or before the write's first access
    // cycle, sent in or after the BUSY read's last access cycle, or in the race
    tb_check(dr_writes.size() == 1, $sformatf("%s: %0d CONTROL writes seen", what,
                                              dr_writes.size()));
    if (dr_writes.size() != 0) write_cycle = dr_writes[0];
    foreach (dr_idles[i]) begin
      if (dr_idles[i] > write_cycle) begin
        idle_cycle = dr_idles[i];
        break;
      end
    end
    foreach (dr_rsps[i]) begin
      int side = 1;
      if (dr_rsps[i].seen <= write_cycle) side = 0;
      else if (idle_cycle >= 0 && dr_rsps[i].sent >= idle_cycle) side = 2;
      count[side][dr_rsps[i].miss]++;
    end
    $display("[%0d] %s: write at %0d, BUSY 0 read at %0d", cycle, what, write_cycle, idle_cycle);
    $display("[%0d] %s: window requests before %0d hit %0d miss, inside %0d hit %0d miss, after %0d hit %0d miss",
             cycle, what, count[0][0], count[0][1], count[1][0], count[1][1], count[2][0],
             count[2][1]);
    $display("[%0d] %s: model took %0d racing requests, %0d with the old decode, %0d with the new",
             cycle, what, model.count_race_inside - races, model.count_race_old - old_side,
             model.count_race_new - new_side);
    for (int side = 0; side < 3; side++) begin
      tb_check(count[side][0] + count[side][1] != 0,
               $sformatf("%s: no window request %s", what,
                         (side == 0) ? "before the write" :
                         (side == 1) ? "inside the race" : "after the BUSY read"));
    end
    if (race) begin
      tb_check(model.count_race_inside > races,
               $sformatf("%s: the model took no request as racing", what));
    end else begin
      tb_check(model.count_race_inside == races,
               $sformatf("%s: the model took %0d requests as racing a command that changes no decode",
                         what, model.count_race_inside - races));
    end
  endtask

  task automatic test_decode_race();
    int                h = 0;
    int unsigned       t[MaxWays];
    longint unsigned   e = EXTENT_BYTES;
    longint unsigned   base = 64'h2_0000_0000;
    int unsigned       ways = (NUM_MEDIA > 2) ? 2 : 1;
    hpa_line_t         window[$];
    hpa_line_t         fixed[$];
    mb_rc_e            rc;

    if (!FEATURE_DC) begin
      tb_fail("decode_race needs FEATURE_DC");
      return;
    end
    media_all(20, 40, 0, 1'b1);
    bring_up();

    // Committed region and window
    setup_region(h, 0, 64'h1_0000_0000, 1, 256, 0, 0, 1);
    for (int i = 0; i < MaxWays; i++) t[i] = (1 + i) % NUM_MEDIA;
    for (int i = 0; i < int'(ways); i++) begin
      cfg_add_extent(t[i] * MEDIA_EXTENTS + 1, 1, MaxHosts'(1) << h, 1'b0, rc);
      tb_check(rc == MB_RC_OK, $sformatf("ADD_EXTENT for the window returned %s", rc.name()));
    end
    cfg_write(dec_reg(h, 1, DecHpaBaseLo), base[31:0]);
    cfg_write(dec_reg(h, 1, DecHpaBaseHi), 32'(base[51:32]));
    cfg_write(dec_reg(h, 1, DecHpaSizeLo), 32'(longint'(ways) * e));
    cfg_write(dec_reg(h, 1, DecHpaSizeHi), 32'((longint'(ways) * e) >> 32));
    cfg_write(dec_reg(h, 1, DecDpaBaseLo), 32'(e));
    cfg_write(dec_reg(h, 1, DecDpaBaseHi), 32'(e >> 32));
    cfg_write(dec_reg(h, 1, DecWays), 32'(ways_code(ways)));
    cfg_write(dec_reg(h, 1, DecGran), 32'(GRAN_256B));
    cfg_write(dec_reg(h, 1, DecTargetsLo), {4'(t[7]), 4'(t[6]), 4'(t[5]), 4'(t[4]), 4'(t[3]),
                                            4'(t[2]), 4'(t[1]), 4'(t[0])});
    dr_window_lo = base;
    dr_window_hi = base + longint'(ways) * e;

    // Lines where requests meet
    for (int unsigned i = 0; i < 12; i++) begin
      window.push_back(hpa_line_t'((base >> LineOffsetW) + i * 5));
      fixed.push_back(hpa_line_t'((64'h1_0000_0000 >> LineOffsetW) + i * 3));
    end

    // Commit and uncommit race, a lock and a refused uncommit change no decode
    dr_phase(h, 1, 1'b1, 1'b0, DEC_ST_OK, 1'b1, "commit", window, fixed);
    dr_phase(h, 1, 1'b0, 1'b0, DEC_ST_OK, 1'b1, "uncommit", window, fixed);
    dr_phase(h, 1, 1'b1, 1'b0, DEC_ST_OK, 1'b1, "second commit", window, fixed);
    dr_phase(h, 1, 1'b1, 1'b1, DEC_ST_OK, 1'b0, "lock", window, fixed);
    dr_phase(h, 1, 1'b0, 1'b0, DEC_ST_LOCKED, 1'b0, "uncommit of a locked decoder", window,
             fixed);
    $display("[%0d] decode_race done, %0d racing requests taken, %0d old, %0d new", cycle,
             model.count_race_inside, model.count_race_old, model.count_race_new);
  endtask
