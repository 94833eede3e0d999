// Configuration tests

  // The tests take every output of the configuration tasks, including those
  // they do not check, so unused-variable warnings are off for this file.
  /* verilator lint_off UNUSEDSIGNAL */

  // Check a masked register read
  task automatic cfgt_expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                                 input logic [31:0] mask = '1, input string name = "");
    logic [31:0] value;
    bit          slverr;
    cfg_read_status(addr, value, slverr);
    tb_check(!slverr, $sformatf("%s 0x%04h: PSLVERR on a mapped register", name, addr));
    tb_check((value & mask) == (expected & mask),
             $sformatf("%s 0x%04h: expected 0x%08h under 0x%08h, read 0x%08h", name, addr,
                       expected, mask, value));
  endtask

  // Check an unmapped address
  task automatic cfgt_expect_unmapped(input logic [15:0] addr);
    logic [31:0] value;
    bit          slverr;
    cfg_read_status(addr, value, slverr);
    tb_check(slverr && value == '0,
             $sformatf("unmapped 0x%04h read: PSLVERR %0d data 0x%08h", addr, slverr, value));
    cfg_write_status(addr, 32'hFFFF_FFFF, slverr);
    tb_check(slverr, $sformatf("unmapped 0x%04h write: no PSLVERR", addr));
  endtask

  // Check one mailbox command
  task automatic cfgt_mailbox_expect(input mb_command_e command, input logic [31:0] arg0,
                                     input logic [31:0] arg1, input logic [31:0] arg2,
                                     input logic [31:0] arg3, input mb_rc_e expected,
                                     input string what);
    mb_rc_e rc;
    cfg_mailbox(command, arg0, arg1, arg2, arg3, rc);
    tb_check(rc == expected, $sformatf("mailbox %s: expected %s, returned %s", what,
                                       expected.name(), rc.name()));
    $display("[%0d] mailbox %s: %s", cycle, what, rc.name());
  endtask

  // Read one extent state
  task automatic cfgt_extent_state(input int unsigned index, output extent_state_e state,
                                   output logic [MaxHosts-1:0] mask, output bit shared);
    mb_rc_e rc;
    cfg_get_extent(index, state, mask, shared, rc);
    tb_check(rc == MB_RC_OK, $sformatf("GET_EXTENT %0d returned %s", index, rc.name()));
  endtask

  // Wait for a FREE extent
  task automatic cfgt_wait_free_ordered(input int unsigned index, output int unsigned seen);
    extent_state_e       state;
    extent_state_e       last;
    logic [MaxHosts-1:0] mask;
    bit                  shared;
    longint              start = cycle;
    seen = 0;
    last = EXT_RELEASING;
    forever begin
      cfgt_extent_state(index, state, mask, shared);
      seen |= 1 << int'(state);
      tb_check(state != EXT_ALLOCATED,
               $sformatf("extent %0d ALLOCATED again while being released", index));
      tb_check(!(last == EXT_SANITIZING && state == EXT_RELEASING),
               $sformatf("extent %0d went back from SANITIZING to RELEASING", index));
      tb_check(mask == '0, $sformatf("extent %0d mask 0x%02h while released", index, mask));
      last = state;
      if (state == EXT_FREE) break;
      if (cycle - start > cfg_poll_limit) begin
        tb_fail($sformatf("extent %0d never FREE, last state %s", index, state.name()));
        break;
      end
      wait_cycles(32);
    end
  endtask

  // Commit and record a decoder
  task automatic cfgt_decoder(input int h, input int d, input longint unsigned hpa_base,
                              input longint unsigned size, input longint unsigned dpa_base,
                              input ways_e ways, input gran_e gran,
                              input int unsigned targets[MaxWays], input bit lock,
                              output dec_status_e status);
    cfg_commit_decoder(h, d, hpa_base, size, dpa_base, ways, gran, targets, lock, status);
    if (status == DEC_ST_OK) begin
      dec_info[h][d].valid = 1'b1;
      dec_info[h][d].hpa_base = hpa_base;
      dec_info[h][d].size = size;
      dec_info[h][d].dpa_base = dpa_base;
      dec_info[h][d].ways = ways_count(ways);
      dec_info[h][d].gran = 256 << int'(gran);
      dec_info[h][d].targets = targets;
    end
  endtask

  // Commit a decoder that must be accepted
  task automatic cfgt_decoder_ok(input int h, input int d, input longint unsigned hpa_base,
                                 input longint unsigned size, input longint unsigned dpa_base,
                                 input ways_e ways, input gran_e gran,
                                 input int unsigned targets[MaxWays]);
    dec_status_e status;
    cfgt_decoder(h, d, hpa_base, size, dpa_base, ways, gran, targets, 1'b0, status);
    tb_check(status == DEC_ST_OK, $sformatf("host %0d decoder %0d commit returned %s", h, d,
                                            status.name()));
  endtask

  // Uncommit a decoder
  task automatic cfgt_uncommit_expect(input int h, input int d, input dec_status_e expected,
                                      input string what);
    dec_status_e status;
    cfg_uncommit_decoder(h, d, status);
    tb_check(status == expected, $sformatf("%s: uncommit of host %0d decoder %0d returned %s, expected %s",
                                           what, h, d, status.name(), expected.name()));
    $display("[%0d] %s: uncommit %s", cycle, what, status.name());
  endtask

  // Give extents to hosts
  task automatic cfgt_add(input int unsigned first, input int unsigned count,
                          input logic [MaxHosts-1:0] mask, input bit shared);
    mb_rc_e rc;
    cfg_add_extent(first, count, mask, shared, rc);
    tb_check(rc == MB_RC_OK, $sformatf("ADD_EXTENT %0d+%0d mask 0x%02h returned %s", first,
                                       count, mask, rc.name()));
  endtask

  task automatic cfgt_release(input int unsigned first, input int unsigned count);
    mb_rc_e rc;
    cfg_release_extent(first, count, rc);
    tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT %0d+%0d returned %s", first, count,
                                       rc.name()));
  endtask

  // Consecutive target ports
  function automatic void cfgt_targets(int unsigned first, output int unsigned targets[MaxWays]);
    for (int i = 0; i < MaxWays; i++) targets[i] = (first + i) % NUM_MEDIA;
  endfunction

  // Distinct line data
  function automatic logic [DataW-1:0] cfgt_pattern(int unsigned key, hpa_line_t addr);
    return hash_line(64'h5EED_0000 + longint'(key), longint'(addr), longint'(reset_count));
  endfunction

  // Checked blocking read
  task automatic cfgt_read_expect(input int h, input hpa_line_t addr,
                                  input logic [DataW-1:0] expected, input bit poison,
                                  input string what);
    logic [DataW-1:0] data;
    bit               seen_poison;
    host_read_wait(h, addr, META_NC, data, seen_poison);
    tb_check(seen_poison == poison && (poison ? data == '0 : data == expected),
             $sformatf("%s: host %0d read hpa 0x%013h poison %0d data %016h.., expected poison %0d data %016h..",
                       what, h, longint'(addr) << LineOffsetW, seen_poison, data[63:0],
                       poison, poison ? 64'h0 : expected[63:0]));
  endtask

  // Checked blocking write
  task automatic cfgt_write_expect(input int h, input hpa_line_t addr,
                                   input logic [DataW-1:0] data, input bit poison,
                                   input string what);
    bit seen_poison;
    host_write_wait(h, addr, data, seen_poison);
    tb_check(seen_poison == poison, $sformatf("%s: host %0d write hpa 0x%013h NDR poison %0d, expected %0d",
                                              what, h, longint'(addr) << LineOffsetW,
                                              seen_poison, poison));
  endtask

  // Old and new owner
  function automatic int cfgt_host_a();
    return (NUM_HOSTS > 2) ? 1 : 0;
  endfunction

  function automatic int cfgt_host_b();
    return (NUM_HOSTS > 2) ? 2 : ((NUM_HOSTS > 1) ? 1 : 0);
  endfunction

  `include "test_cfg_regs.svh"
  `include "test_cfg_decoder.svh"
  `include "test_cfg_mailbox.svh"
  `include "test_cfg_release.svh"
  `include "test_cfg_release_drain.svh"
  `include "test_cfg_sanitize.svh"
  `include "test_cfg_reset_stale.svh"
  `include "test_cfg_uncommit.svh"
  `include "test_cfg_errors.svh"
  `include "test_cfg_bg_progress.svh"
  `include "test_cfg_reset_release.svh"
  `include "test_cfg_release_reads.svh"
  `include "test_cfg_decoder_lock.svh"

  /* verilator lint_on UNUSEDSIGNAL */

  // Run a configuration test
  task automatic run_cfg_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "cfg_regs":        test_cfg_regs();
      "cfg_decoder":     test_cfg_decoder();
      "cfg_mailbox":     test_cfg_mailbox();
      "cfg_release":     test_cfg_release();
      "cfg_release_drain": test_cfg_release_drain();
      "cfg_sanitize":    test_cfg_sanitize();
      "cfg_reset_stale": test_cfg_reset_stale();
      "cfg_uncommit":    test_cfg_uncommit();
      "cfg_errors":      test_cfg_errors();
      "cfg_bg_progress": test_cfg_bg_progress();
      "cfg_reset_release": test_cfg_reset_release();
      "cfg_release_reads": test_cfg_release_reads();
      default:           handled = 1'b0;
    endcase
  endtask
