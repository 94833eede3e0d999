// Lena-PMC reference model and scoreboard

// The support classes share this file with the model, and Verilator lint flags
// class members and unneeded API arguments as unused or undriven.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package lpc_ref_pkg;

  import lpc_pkg::*;

  // Firewall outcome at the ports
  typedef enum int {
    OUT_ALLOW,
    OUT_DENY,
    OUT_EITHER,
    OUT_UNSURE
  } ref_outcome_e;

  // Extent states of the model, RELEASED covers RELEASING, SANITIZING and FREE
  typedef enum int {
    REF_FREE,
    REF_ALLOCATED,
    REF_RELEASED
  } ref_extent_e;

  typedef bit [DataW-1:0] line_data_t;
  typedef bit [MaskW-1:0] line_mask_t;

  localparam line_mask_t FullMask = '1;

  // Register map
  localparam bit [15:0] RegId            = 16'h0000;
  localparam bit [15:0] RegVersion       = 16'h0004;
  localparam bit [15:0] RegBuildSize     = 16'h0008;
  localparam bit [15:0] RegBuildTable    = 16'h000C;
  localparam bit [15:0] RegBuildFeatures = 16'h0010;
  localparam bit [15:0] RegBuildSf       = 16'h0014;
  localparam bit [15:0] RegScratch       = 16'h0018;
  localparam bit [15:0] RegStatus        = 16'h001C;
  localparam bit [15:0] RegIrqStatus     = 16'h0020;
  localparam bit [15:0] RegIrqEnable     = 16'h0024;
  localparam bit [15:0] RegWeight        = 16'h0100;
  localparam bit [15:0] RegTrackerQuota  = 16'h0120;
  localparam bit [15:0] RegRbufQuota     = 16'h0140;
  localparam bit [15:0] RegRegRate       = 16'h0160;
  localparam bit [15:0] RegRegControl    = 16'h0180;
  localparam bit [15:0] RegLevelTracker  = 16'h01A0;
  localparam bit [15:0] RegLevelQueue    = 16'h01A4;
  localparam bit [15:0] RegMbCommand     = 16'h0200;
  localparam bit [15:0] RegMbArg0        = 16'h0204;
  localparam bit [15:0] RegMbArg1        = 16'h0208;
  localparam bit [15:0] RegMbArg2        = 16'h020C;
  localparam bit [15:0] RegMbArg3        = 16'h0210;
  localparam bit [15:0] RegMbDoorbell    = 16'h0214;
  localparam bit [15:0] RegMbStatus      = 16'h0218;
  localparam bit [15:0] RegMbResult      = 16'h021C;
  localparam bit [15:0] RegErrLevel      = 16'h0300;
  localparam bit [15:0] RegErrPop        = 16'h0304;
  localparam bit [15:0] RegErrRecord0    = 16'h0308;
  localparam bit [15:0] RegErrRecord1    = 16'h030C;
  localparam bit [15:0] RegErrRecord2    = 16'h0310;
  localparam bit [15:0] RegErrDrops      = 16'h0314;
  localparam bit [15:0] RegCorrected     = 16'h0380;
  localparam bit [15:0] RegDecoder       = 16'h1000;
  localparam bit [15:0] RegScrubControl  = 16'h0400;
  localparam bit [15:0] RegScrubInterval = 16'h0404;
  localparam bit [15:0] RegScrubStatus   = 16'h0408;
  localparam bit [15:0] RegScrubProgress = 16'h040C;
  localparam bit [15:0] RegScrubPasses   = 16'h0410;
  localparam bit [15:0] RegCeClear       = 16'h0420;
  localparam bit [15:0] RegCeCrossed     = 16'h0424;
  localparam bit [15:0] RegCeThreshold   = 16'h0440;
  localparam bit [15:0] RegCeCount       = 16'h0480;

  localparam bit [31:0] IdValue      = 32'h4C50_4D43;
  localparam bit [31:0] VersionValue = 32'h0001_0000;

  // Decoder register offsets, in words
  localparam int DecHpaBaseLo = 0;
  localparam int DecHpaBaseHi = 1;
  localparam int DecHpaSizeLo = 2;
  localparam int DecHpaSizeHi = 3;
  localparam int DecDpaBaseLo = 4;
  localparam int DecDpaBaseHi = 5;
  localparam int DecWays      = 6;
  localparam int DecGran      = 7;
  localparam int DecTargetsLo = 8;
  localparam int DecTargetsHi = 9;
  localparam int DecControl   = 10;
  localparam int DecStatus    = 11;
  localparam int DecFields    = 10;

  // Decoder writable bits
  function automatic bit [31:0] dec_field_mask(int word);
    case (word)
      DecHpaBaseHi, DecHpaSizeHi: return 32'h000F_FFFF;
      DecDpaBaseHi:               return 32'h0000_003F;
      DecWays:                    return 32'h0000_000F;
      DecGran:                    return 32'h0000_0007;
      default:                    return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Way count of a code
  function automatic int ref_ways(int code);
    case (code)
      0:       return 1;
      1:       return 2;
      2:       return 4;
      3:       return 8;
      4:       return 16;
      8:       return 3;
      9:       return 6;
      10:      return 12;
      default: return 0;
    endcase
  endfunction

  // One decoder of one host
  typedef struct {
    bit [31:0] regs[DecFields];
    bit        committed;
    bit        locked;
    int        last_status;
    longint    base;
    longint    size;
    longint    dpa;
    int        ways;
    longint    gran;
    int        targets[MaxWays];
  } ref_decoder_t;

  // Open decoder command
  typedef struct {
    bit     active;
    int     index;
    bit     commit;
    bit     lock;
    bit     allowed[16];
    longint cycle;
    bit     changes;
    int     serial;
  } ref_dec_cmd_t;

  // One decode a request may have taken, command -1 for the state before every
  // command still open for it
  typedef struct {
    longint       key;
    int           extent;
    ref_outcome_e outcome;
    bit           poison_at_send;
    bit           shared;
    bit           wb_owner;
    int           command;
  } ref_decode_t;

  // Master table extent
  class lpc_ref_extent;
    ref_extent_e state;
    bit [7:0]    hosts;
    bit          shared;
    bit          seen_sanitizing;
    bit          known_free;
    int          pending;
    longint      zero_epoch;
    bit          zeroed[longint];

    function new();
      state = REF_FREE;
      known_free = 1'b1;
    endfunction
  endclass

  // One host transaction
  class lpc_ref_txn;
    int           host;
    int           tag;
    opcode_e      opcode;
    longint       hpa;
    longint       key;
    int           extent;
    ref_outcome_e outcome;
    longint       sent;
    longint       ndr;
    line_data_t   data;
    line_mask_t   mask;
    int           pos;
    bit           poison_at_send;
    bit           error_at_place;
    bit           at_media;

    // Allowed and taken decodes
    ref_decode_t  decodes[$];
    bit           race;
    bit           raced;
    int           race_command;

    // Shared-line fields: meta, writeback and BI history, and dirty BI data
    meta_e        meta;
    bit           shared;
    bit           wb;
    bit           wb_owner;
    bit           wb_crossed;
    bit           bi_seen;
    bit           dirty;
    int           bi_host;
    bit           poison;
    bit           refused_may;
    bit           refused_must;

    function new();
      key = -1;
      extent = -1;
      ndr = -1;
      pos = -1;
      race_command = -1;
    endfunction

    function bit is_read();
      return opcode == OP_RD;
    endfunction

    function bit is_full();
      return opcode == OP_WR || (opcode == OP_WRP && mask == FullMask);
    endfunction
  endclass

  // Serial line history
  class lpc_ref_line;
    line_data_t base;
    line_mask_t base_known;
    longint     epoch;
    line_data_t hist_data[$];
    line_mask_t hist_known[$];
    longint     hist_cycle[$];
    lpc_ref_txn writes[$];
    lpc_ref_txn reads[$];
    int         active;

    function void state_at(int k, output line_data_t data, output line_mask_t known);
      if (k == 0) begin
        data = base;
        known = base_known;
      end else begin
        data = hist_data[k-1];
        known = hist_known[k-1];
      end
    endfunction

    // A write that media answers with an error leaves the line unchanged
    function void place(line_data_t data, line_mask_t mask, bit error, longint cycle);
      line_data_t last;
      line_mask_t known;
      state_at(hist_data.size(), last, known);
      for (int b = 0; b < MaskW; b++) begin
        if (mask[b] && !error) begin
          last[b*8+:8] = data[b*8+:8];
          known[b] = 1'b1;
        end
      end
      hist_data.push_back(last);
      hist_known.push_back(known);
      hist_cycle.push_back(cycle);
    endfunction

    function void collapse();
      lpc_ref_txn keep[$];
      state_at(hist_data.size(), base, base_known);
      foreach (writes[i]) begin
        if (writes[i].dirty && writes[i].pos < 0) keep.push_back(writes[i]);
      end
      hist_data.delete();
      hist_known.delete();
      hist_cycle.delete();
      writes = keep;
      reads.delete();
    endfunction

    function void set_zero(longint new_epoch);
      base = '0;
      base_known = FullMask;
      epoch = new_epoch;
      hist_data.delete();
      hist_known.delete();
      hist_cycle.delete();
      writes.delete();
      reads.delete();
    endfunction
  endclass

  // Half-arrived media write
  typedef struct {
    longint addr;
    longint cycle;
  } ref_aw_t;

  typedef struct {
    line_data_t data;
    line_mask_t strb;
    bit         poison;
    longint     cycle;
  } ref_w_t;

  // Expected error record
  typedef struct {
    err_type_e kind;
    int        host;
    int        port;
    int        tag;
    longint    addr;
    longint    cycle;
  } ref_record_t;

  // Cycles after a stray BIRSP in which a BIREQ of the same id to the same host
  // leaves the stray's outcome free, because the home may have launched the BI
  // before the stray entered it
  localparam longint StrayWindow = 32;

  class lpc_ref_model;

    // Build
    int num_hosts;
    int num_media;
    int num_decoders;
    int extent_shift;
    int media_extents;
    bit feature_dc;
    int lines_per_extent;
    int total_extents;

    // Scoreboard state
    int     errors;
    int     max_printed = 50;
    bit     verbose;
    bit     init_zero;
    longint now;
    longint epoch_count;

    // Counters
    int count_reads;
    int count_writes;
    int count_denied;
    int count_media_writes;
    int count_zero_writes;
    int count_media_reads;
    int count_apb_checked;
    int count_unchecked_data;

    // Shared lines: each host's copy as granted by the device, and BIs outstanding
    bit         feature_sf;
    int         copy_state[][longint];
    line_data_t copy_data[][longint];
    longint     copy_cycle[][longint];
    bit         copy_poison[][longint];
    longint     last_sent[][longint];
    int         bi_line_id[][longint];
    longint     bi_id_line[][int];
    int count_bireq;
    int count_birsp_dirty;
    int count_grants;
    int count_unexpected_birsp;
    int count_bi_poison;

    // Seen BI cases
    int count_dirty_poison_or;
    int count_refused_read;
    int count_poison_holder_bi;

    // Error records expected from BIRSPs, in the order they were sent, and the
    // last stray BIRSP of each host and id
    ref_record_t expect_records[$];
    longint      stray_cycle[][int];
    bit          bi_free[][longint];
    int          count_free_birsp;
    int          count_stray_taken;

    // Unmatched expected records
    int          records_unmatched;
    int count_stale_wb;

    // Host side
    lpc_ref_txn   tags[][int];

    // A REQ whose tag was outstanding when it was sent, held to the end of its
    // cycle, because a response of that tag in the same cycle makes it new
    bit           held_valid[];
    host_req_t    held_req[];
    int count_duplicates;
    int count_same_cycle_reuse;

    // Duplicate drop records
    ref_record_t dup_records[$];
    ref_decoder_t decoders[][];
    ref_dec_cmd_t dec_cmd[];
    int           dec_serial[];

    // Requests that raced a decoder command and were accepted, the decode each
    // took, and those that took the new decode before the command's status was read
    int           count_race_inside;
    int           count_race_old;
    int           count_race_new;
    lpc_ref_txn   race_new_early[][$];

    // Held writeback line
    bit           held_owner[];
    longint       held_key[];

    // A check run only to choose among allowed decodes counts its failures here
    bit           probing;
    int           probe_fails;

    // Capacity and memory
    lpc_ref_extent extents[];
    lpc_ref_line   lines[longint];
    bit            media_poison[longint];
    bit            media_error[longint];

    // Media write pairing per port
    ref_aw_t aw_queue[][$];
    ref_w_t  w_queue[][$];

    // Registers
    bit [31:0] scratch;
    bit [31:0] irq_enable;
    bit [31:0] weights[];

    // QoS build and registers
    int        tracker_entries = 512;
    int        read_buf_slots = 64;
    bit        feature_qos_reg = 1'b1;
    bit        feature_scrub = 1'b1;
    bit [31:0] tracker_quota[];
    bit [31:0] rbuf_quota[];
    bit [31:0] tracker_reserve[];
    bit [31:0] rbuf_reserve[];
    bit [31:0] reg_rate[];
    bit [31:0] reg_control[];
    bit [31:0] level_tracker;
    bit [31:0] level_queue;

    // RAS registers, and whether the scrub has run since reset
    bit [31:0] scrub_control;
    bit [31:0] scrub_interval;
    bit [31:0] ce_threshold[];
    bit        scrub_seen;
    bit [31:0] mb_regs[5];
    bit        ready_seen;
    bit [3:0]  strobe_hint;
    bit        strobe_hint_valid;

    // Mailbox command in flight
    bit        mb_active;
    bit [31:0] mb_snapshot[5];
    longint    mb_cycle;
    bit        mb_last_known;
    bit [7:0]  mb_last_rc;
    bit        mb_result_known;
    int        mb_result_extent;

    // The argument names are those of the published API
    /* verilator lint_off VARHIDDEN */
    function new(int num_hosts, int num_media, int num_decoders, int extent_shift,
                 int media_extents, bit feature_dc);
    /* verilator lint_on VARHIDDEN */
      this.num_hosts = num_hosts;
      this.num_media = num_media;
      this.num_decoders = num_decoders;
      this.extent_shift = extent_shift;
      this.media_extents = media_extents;
      this.feature_dc = feature_dc;
      lines_per_extent = 1 << (extent_shift - LineOffsetW);
      total_extents = num_media * media_extents;
      tags = new[num_hosts];
      held_valid = new[num_hosts];
      held_req = new[num_hosts];
      copy_state = new[num_hosts];
      copy_data = new[num_hosts];
      copy_cycle = new[num_hosts];
      copy_poison = new[num_hosts];
      last_sent = new[num_hosts];
      bi_line_id = new[num_hosts];
      bi_id_line = new[num_hosts];
      stray_cycle = new[num_hosts];
      bi_free = new[num_hosts];
      decoders = new[num_hosts];
      dec_cmd = new[num_hosts];
      dec_serial = new[num_hosts];
      race_new_early = new[num_hosts];
      held_owner = new[num_hosts];
      held_key = new[num_hosts];
      weights = new[num_hosts];
      tracker_quota = new[num_hosts];
      rbuf_quota = new[num_hosts];
      tracker_reserve = new[num_hosts];
      rbuf_reserve = new[num_hosts];
      reg_rate = new[num_hosts];
      reg_control = new[num_hosts];
      ce_threshold = new[num_media];
      for (int h = 0; h < num_hosts; h++) begin
        decoders[h] = new[num_decoders];
      end
      extents = new[total_extents];
      for (int e = 0; e < total_extents; e++) begin
        extents[e] = new();
      end
      aw_queue = new[num_media];
      w_queue = new[num_media];
      if ($test$plusargs("ref_verbose")) begin
        verbose = 1'b1;
      end
      reset();
    endfunction

    // Reporting

    function void fail(string text);
      if (probing) begin
        probe_fails++;
        return;
      end
      errors++;
      if (errors <= max_printed) begin
        $display("[ref] ERROR at cycle %0d: %s", now, text);
      end else if (errors == max_printed + 1) begin
        $display("[ref] further errors are counted, not printed");
      end
    endfunction

    function void fail_txn(lpc_ref_txn txn, string what, string expected, string seen);
      fail($sformatf("host %0d tag 0x%03h hpa 0x%013h %s: expected %s, seen %s",
                     txn.host, txn.tag, txn.hpa, what, expected, seen));
    endfunction

    function string short_data(line_data_t data);
      return $sformatf("%016h..%016h", data[511:448], data[63:0]);
    endfunction

    function string first_diff(line_data_t seen, line_data_t expected, line_mask_t known);
      for (int b = 0; b < MaskW; b++) begin
        if (known[b] && seen[b*8+:8] != expected[b*8+:8]) begin
          return $sformatf("byte %0d 0x%02h", b, seen[b*8+:8]);
        end
      end
      return "no difference";
    endfunction

    // Reset

    function void reset();
      lpc_ref_line line;
      expect_records.delete();
      dup_records.delete();
      for (int h = 0; h < num_hosts; h++) begin
        tags[h].delete();
        held_valid[h] = 1'b0;
        copy_state[h].delete();
        copy_data[h].delete();
        copy_cycle[h].delete();
        copy_poison[h].delete();
        last_sent[h].delete();
        bi_line_id[h].delete();
        bi_id_line[h].delete();
        stray_cycle[h].delete();
        bi_free[h].delete();
        dec_cmd[h] = '{default: 0};
        race_new_early[h].delete();
        for (int d = 0; d < num_decoders; d++) begin
          decoders[h][d] = '{default: 0};
        end
      end
      foreach (lines[key]) begin
        line = lines[key];
        line.collapse();
        line.active = 0;
      end
      for (int m = 0; m < num_media; m++) begin
        aw_queue[m].delete();
        w_queue[m].delete();
      end

      // Queue every extent for zeroing
      for (int e = 0; e < total_extents; e++) begin
        extents[e].hosts = '0;
        extents[e].shared = 1'b0;
        extents[e].pending = 0;
        if (feature_dc) begin
          extents[e].state = REF_RELEASED;
          extents[e].seen_sanitizing = 1'b1;
          extents[e].known_free = 1'b0;
          extents[e].zeroed.delete();
        end else begin
          extents[e].state = REF_FREE;
          extents[e].known_free = 1'b1;
        end
      end

      scratch = '0;
      irq_enable = '0;
      qos_reset();
      ras_reset();
      mb_regs = '{default: 0};
      mb_active = 1'b0;
      mb_last_known = 1'b1;
      mb_last_rc = '0;
      mb_result_known = 1'b1;
      mb_result_extent = -1;
      ready_seen = 1'b0;
    endfunction

    // Decode

    function bit dec_fields(int h, int d, output longint base, output longint size,
                            output longint dpa, output int ways, output longint gran,
                            output int targets[MaxWays]);
      bit [31:0] r[DecFields];
      r = decoders[h][d].regs;
      base = {12'h0, r[DecHpaBaseHi][19:0], r[DecHpaBaseLo]};
      size = {12'h0, r[DecHpaSizeHi][19:0], r[DecHpaSizeLo]};
      dpa = {26'h0, r[DecDpaBaseHi][5:0], r[DecDpaBaseLo]};
      ways = ref_ways(int'(r[DecWays][3:0]));
      gran = 64'd256 << r[DecGran][2:0];
      for (int i = 0; i < 8; i++) begin
        targets[i] = int'(r[DecTargetsLo][4*i+:4]);
        targets[8+i] = int'(r[DecTargetsHi][4*i+:4]);
      end
      return 1'b1;
    endfunction

    // Decode after the open command
    function bit decode_after(int h, longint hpa, output int port, output longint local_addr);
      ref_decoder_t saved;
      int           d;
      bit           hit;
      d = dec_cmd[h].index;
      saved = decoders[h][d];
      if (!saved.committed) begin
        void'(dec_fields(h, d, decoders[h][d].base, decoders[h][d].size, decoders[h][d].dpa,
                         decoders[h][d].ways, decoders[h][d].gran, decoders[h][d].targets));
        decoders[h][d].committed = 1'b1;
      end else begin
        decoders[h][d].committed = 1'b0;
      end
      hit = decode(h, hpa, port, local_addr);
      decoders[h][d] = saved;
      return hit;
    endfunction

    // Add one allowed decode to a request and enter it in its line, unless an
    // equal one is there already
    function void decode_add(lpc_ref_txn txn, bit hit, int port, longint local_addr,
                             int command);
      ref_decode_t dec;
      lpc_ref_line line;
      dec.key = -1;
      dec.extent = -1;
      dec.outcome = OUT_DENY;
      dec.command = command;
      if (hit) begin
        dec.key = line_key(port, local_addr);
        dec.extent = extent_of(port, local_addr);
        dec.outcome = firewall(txn.host, dec.extent);
      end
      foreach (txn.decodes[i]) begin
        if (txn.decodes[i].key == dec.key && txn.decodes[i].outcome == dec.outcome) return;
      end
      if (dec.outcome != OUT_DENY) begin
        line = get_line(dec.key, dec.extent);
        line.active++;
        dec.poison_at_send = media_poison.exists(dec.key) && media_poison[dec.key];
        if (txn.is_read()) line.reads.push_back(txn);
        else line.writes.push_back(txn);
        txn.key = dec.key;
        txn.extent = dec.extent;
        shared_req(txn);
        dec.shared = txn.shared;
        dec.wb_owner = txn.wb_owner;
      end
      txn.decodes.push_back(dec);
    endfunction

    // Take decode k
    function void decode_take(lpc_ref_txn txn, int k);
      ref_decode_t dec;
      dec = txn.decodes[k];
      foreach (txn.decodes[i]) begin
        if (i == k || txn.decodes[i].outcome == OUT_DENY) continue;
        txn.key = txn.decodes[i].key;
        txn.outcome = txn.decodes[i].outcome;
        release_line(txn);
        drop_write(txn);
      end
      txn.key = dec.key;
      txn.extent = dec.extent;
      txn.outcome = dec.outcome;
      txn.poison_at_send = dec.poison_at_send;
      txn.shared = dec.shared;
      txn.wb_owner = dec.wb_owner;
      txn.race_command = dec.command;
      if (txn.race) begin
        if (dec.command < 0) count_race_old++;
        else count_race_new++;
        if (dec.command >= 0 && dec_cmd[txn.host].active
            && dec.command == dec_cmd[txn.host].serial) begin
          race_new_early[txn.host].push_back(txn);
        end
      end
      txn.race = 1'b0;
      txn.decodes.delete();
      txn.decodes.push_back(dec);
    endfunction

    // Decode a new request
    function void decode_request(lpc_ref_txn txn);
      int     port;
      longint local_addr;
      bit     hit;
      hit = decode(txn.host, txn.hpa, port, local_addr);
      decode_add(txn, hit, port, local_addr, -1);
      if (dec_cmd[txn.host].active && dec_cmd[txn.host].changes) begin
        hit = decode_after(txn.host, txn.hpa, port, local_addr);
        decode_add(txn, hit, port, local_addr, dec_cmd[txn.host].serial);
      end
      decode_settle(txn);
    endfunction

    // A request with one allowed decode takes it, one with several waits for the ports
    function void decode_settle(lpc_ref_txn txn);
      if (txn.decodes.size() == 1) begin
        decode_take(txn, 0);
      end else begin
        txn.race = 1'b1;
        txn.raced = 1'b1;
        txn.key = -1;
        txn.extent = -1;
        txn.outcome = OUT_UNSURE;
      end
    endfunction

    // Requests of the host still without a response when a decoder command is
    // written may take the state before or after it
    function void race_open(int h);
      int     port;
      longint local_addr;
      bit     hit;
      foreach (tags[h][tag]) begin
        lpc_ref_txn txn;
        txn = tags[h][tag];
        if (txn.opcode == OP_RSV || txn.pos >= 0) continue;
        hit = decode_after(h, txn.hpa, port, local_addr);
        if (!txn.race) begin
          txn.decodes[0].key = txn.key;
          txn.decodes[0].outcome = txn.outcome;
        end
        decode_add(txn, hit, port, local_addr, dec_cmd[h].serial);
        decode_settle(txn);
      end
    endfunction

    // A refused command left decode as it was, so its new decodes are withdrawn
    function void race_close(int h, bit carried_out);
      int serial;
      serial = dec_cmd[h].serial;
      if (!carried_out) begin
        foreach (race_new_early[h][i]) begin
          fail_txn(race_new_early[h][i], "decode racing a refused decoder command",
                   "the decoder state before it", "the state the command would have made");
        end
        foreach (tags[h][tag]) begin
          lpc_ref_txn txn;
          txn = tags[h][tag];
          if (!txn.race) begin
            if (txn.race_command == serial) begin
              fail_txn(txn, "decode racing a refused decoder command",
                       "the decoder state before it", "the state the command would have made");
            end
            continue;
          end
          for (int i = txn.decodes.size() - 1; i >= 0; i--) begin
            if (txn.decodes[i].command != serial) continue;
            if (txn.decodes[i].outcome != OUT_DENY) begin
              txn.key = txn.decodes[i].key;
              txn.outcome = txn.decodes[i].outcome;
              release_line(txn);
              drop_write(txn);
            end
            txn.decodes.delete(i);
          end
          if (txn.decodes.size() == 1) begin
            txn.race = 1'b0;
            decode_take(txn, 0);
          end else begin
            txn.key = -1;
            txn.outcome = OUT_UNSURE;
          end
        end
      end
      race_new_early[h].delete();
    endfunction

    // A racing write seen at media took the decode of that line
    function void race_media(lpc_ref_txn txn, longint key);
      foreach (txn.decodes[i]) begin
        if (txn.decodes[i].key == key && txn.decodes[i].outcome != OUT_DENY) begin
          decode_take(txn, i);
          return;
        end
      end
    endfunction

    // Racing write decode from NDR
    function void race_ndr(lpc_ref_txn txn, host_ndr_t rsp);
      int pick;
      pick = 0;
      foreach (txn.decodes[i]) begin
        if (rsp.poison && txn.decodes[i].outcome == OUT_DENY) begin
          pick = i;
          break;
        end
        if (txn.decodes[i].outcome == OUT_EITHER
            || (txn.wb && txn.decodes[i].shared && txn.decodes[i].outcome != OUT_DENY)) begin
          pick = i;
        end
      end
      decode_take(txn, pick);
    endfunction

    // Racing read decode from DRS
    function void race_drs(lpc_ref_txn txn, host_drs_t rsp);
      int pick;
      int saved_denied;
      int saved_unchecked;
      pick = -1;
      saved_denied = count_denied;
      saved_unchecked = count_unchecked_data;
      foreach (txn.decodes[i]) begin
        txn.key = txn.decodes[i].key;
        txn.extent = txn.decodes[i].extent;
        txn.outcome = txn.decodes[i].outcome;
        txn.poison_at_send = txn.decodes[i].poison_at_send;
        txn.shared = txn.decodes[i].shared;
        probing = 1'b1;
        probe_fails = 0;
        drs_check(txn, rsp);
        probing = 1'b0;
        if (probe_fails == 0) begin
          pick = i;
          break;
        end
      end
      count_denied = saved_denied;
      count_unchecked_data = saved_unchecked;
      if (pick < 0) begin
        fail_txn(txn, "read racing a decoder command", "the response of one allowed decode",
                 "none, the first decode's check follows");
        pick = 0;
      end
      decode_take(txn, pick);
    endfunction

    // Map an HPA
    function bit decode(int h, longint hpa, output int port, output longint local_addr);
      longint offset;
      longint chunk;
      longint row;
      int     position;
      for (int d = 0; d < num_decoders; d++) begin
        ref_decoder_t dec;
        dec = decoders[h][d];
        if (!dec.committed) continue;
        if (hpa < dec.base || hpa >= dec.base + dec.size) continue;
        offset = hpa - dec.base;
        chunk = offset / dec.gran;
        position = int'(chunk % longint'(dec.ways));
        row = chunk / longint'(dec.ways);
        port = dec.targets[position];
        local_addr = dec.dpa + row * dec.gran + offset % dec.gran;
        return 1'b1;
      end
      port = -1;
      local_addr = -1;
      return 1'b0;
    endfunction

    function longint line_key(int port, longint local_addr);
      return (longint'(port) << 48) | (local_addr >> LineOffsetW);
    endfunction

    function int extent_of(int port, longint local_addr);
      return port * media_extents + int'(local_addr >> extent_shift);
    endfunction

    // Line of the memory
    function lpc_ref_line get_line(longint key, int extent);
      lpc_ref_line line;
      if (!lines.exists(key)) begin
        line = new();
        line.base = '0;
        line.base_known = init_zero ? FullMask : '0;
        lines[key] = line;
      end
      line = lines[key];
      if (extent >= 0 && feature_dc && line.epoch < extents[extent].zero_epoch) begin
        if (line.active == 0) begin
          line.set_zero(extents[extent].zero_epoch);
        end
      end
      return line;
    endfunction

    // Firewall outcome of a request
    function ref_outcome_e firewall(int h, int extent);
      lpc_ref_extent ext;
      if (!feature_dc) return OUT_ALLOW;
      ext = extents[extent];
      if (ext.pending != 0) return OUT_EITHER;
      if (ext.state == REF_ALLOCATED && ext.hosts[h]) return OUT_ALLOW;
      return OUT_DENY;
    endfunction

    // Host channels

    function void req_sent(int host, host_req_t req, longint cycle);
      now = cycle;
      if (host < 0 || host >= num_hosts) begin
        fail($sformatf("request on host %0d outside the build", host));
        return;
      end

      // Hold a REQ of a busy tag
      if (tags[host].exists(int'(req.tag))) begin
        if (held_valid[host]) begin
          fail($sformatf("host %0d: two REQs held in one cycle, cycle_end not called", host));
        end
        held_valid[host] = 1'b1;
        held_req[host] = req;
        held_owner[host] = 1'b0;
        held_key[host] = -1;
        if (req.opcode inside {OP_WR, OP_WRP} && req.meta == META_WB) begin
          int     port;
          longint local_addr;
          if (decode(host, longint'(req.addr) << LineOffsetW, port, local_addr)) begin
            held_key[host] = line_key(port, local_addr);
            held_owner[host] = copy_state[host].exists(held_key[host])
                               && copy_state[host][held_key[host]] == 2;
          end
        end
        return;
      end
      take_request(host, req, cycle);
    endfunction

    // Open a held REQ as new in the cycle of the response that frees its tag, so it
    // meets the BIREQs of that cycle as a REQ with a free tag does. A BIRSP of the
    // cycle was reported before it, so an owner's writeback that lost its copy to
    // that BIRSP is marked as answered through the BI.
    function void open_held(int host);
      lpc_ref_txn txn;
      bit         crossed;
      held_valid[host] = 1'b0;
      crossed = held_owner[host] && !(copy_state[host].exists(held_key[host])
                                      && copy_state[host][held_key[host]] == 2);
      count_same_cycle_reuse++;
      if (verbose) begin
        $display("[ref] host %0d tag 0x%03h reused beside its response", host,
                 held_req[host].tag);
      end
      take_request(host, held_req[host], now);
      txn = tags[host][int'(held_req[host].tag)];
      if (crossed && txn.wb && txn.shared && txn.key == held_key[host]) begin
        txn.wb_owner = 1'b1;
        txn.wb_crossed = 1'b1;
      end
    endfunction

    // Decide the held REQs once every transfer of the cycle has been reported.
    // The tag is free in the cycle in which the valid of its response is high, so
    // a REQ beside that response is a new request and any earlier one a duplicate.
    function void cycle_end(longint cycle);
      now = cycle;
      for (int h = 0; h < num_hosts; h++) begin
        if (!held_valid[h]) continue;
        held_valid[h] = 1'b0;
        if (tags[h].exists(int'(held_req[h].tag))) begin
          ref_record_t rec;
          rec.kind = ERR_TAG_DUPLICATE;
          rec.host = h;
          rec.port = 0;
          rec.tag = int'(held_req[h].tag);
          rec.addr = longint'(held_req[h].addr) << LineOffsetW;
          rec.cycle = cycle;
          dup_records.push_back(rec);
          count_duplicates++;
          if (verbose) begin
            $display("[ref] host %0d tag 0x%03h duplicate, dropped", h, held_req[h].tag);
          end
        end else begin
          count_same_cycle_reuse++;
          if (verbose) begin
            $display("[ref] host %0d tag 0x%03h reused beside its response", h,
                     held_req[h].tag);
          end
          take_request(h, held_req[h], cycle);
        end
      end
    endfunction

    // Open a transaction
    function void take_request(int host, host_req_t req, longint cycle);
      lpc_ref_txn  txn;

      txn = new();
      txn.host = host;
      txn.tag = int'(req.tag);
      txn.opcode = req.opcode;
      txn.hpa = longint'(req.addr) << LineOffsetW;
      txn.sent = cycle;
      txn.data = req.data;
      txn.mask = (req.opcode == OP_WRP) ? req.mask : FullMask;
      txn.meta = req.meta;
      if (req.opcode == OP_RD && req.meta == META_WB) txn.meta = META_NC;
      if (req.opcode != OP_RD && req.meta != META_WB) txn.meta = META_NC;
      txn.wb = (req.opcode inside {OP_WR, OP_WRP}) && req.meta == META_WB;
      tags[host][txn.tag] = txn;

      if (req.opcode == OP_RSV) begin
        txn.outcome = OUT_DENY;
        return;
      end
      decode_request(txn);
    endfunction

    // Close a tag
    function lpc_ref_txn complete(int host, int tag, bit read_channel);
      lpc_ref_txn txn;
      if (host < 0 || host >= num_hosts || !tags[host].exists(tag)) begin
        fail($sformatf("host %0d tag 0x%03h %s with no request outstanding", host, tag,
                       read_channel ? "DRS" : "NDR"));
        return null;
      end
      txn = tags[host][tag];
      tags[host].delete(tag);
      if (held_valid[host] && int'(held_req[host].tag) == tag) open_held(host);
      if (txn.is_read() != read_channel) begin
        fail_txn(txn, "response channel", txn.is_read() ? "DRS" : "NDR",
                 read_channel ? "DRS" : "NDR");
        release_line(txn);
        return null;
      end
      return txn;
    endfunction

    function void release_line(lpc_ref_txn txn);
      lpc_ref_line line;
      if (txn.key < 0 || !lines.exists(txn.key)) return;
      if (txn.outcome == OUT_DENY) return;
      line = lines[txn.key];
      foreach (line.reads[i]) begin
        if (line.reads[i] == txn) begin
          line.reads.delete(i);
          break;
        end
      end
      line.active--;
      if (line.active <= 0) begin
        line.active = 0;
        line.collapse();
      end
    endfunction

    function void ndr_seen(int host, host_ndr_t rsp, longint cycle);
      lpc_ref_txn txn;
      bit         raced;
      int         errors_before;
      now = cycle;
      txn = complete(host, int'(rsp.tag), 1'b0);
      if (txn == null) return;
      count_writes++;
      txn.ndr = cycle;
      raced = txn.raced;
      errors_before = errors;
      if (txn.race) race_ndr(txn, rsp);
      case (txn.outcome)
        OUT_DENY: begin
          count_denied++;
          if (!rsp.poison) fail_txn(txn, "denied write", "NDR with poison", "no poison");
        end
        OUT_UNSURE: begin
        end
        OUT_EITHER: begin
          if (txn.pos < 0) begin
            if (!rsp.poison && !(txn.wb && txn.shared)) begin
              fail_txn(txn, "write", "media write or poison", "NDR without either");
            end
            drop_write(txn);
          end else if (rsp.poison != txn.error_at_place) begin
            fail_txn(txn, "write poison", $sformatf("%0d", txn.error_at_place),
                     $sformatf("%0d", rsp.poison));
          end
        end
        default: begin
          if (txn.pos < 0 && txn.wb && txn.shared) begin
            count_stale_wb++;
            if (txn.wb_owner && !txn.wb_crossed && !rsp.poison) begin
              fail_txn(txn, "writeback of the exclusive owner", "media write before NDR",
                       "NDR with no media write and no BI since it was sent");
            end
            drop_write(txn);
          end else if (txn.pos < 0) begin
            fail_txn(txn, "write", "media write before NDR", "no media write");
            drop_write(txn);
          end else if (rsp.poison != txn.error_at_place) begin
            fail_txn(txn, "write poison", $sformatf("%0d", txn.error_at_place),
                     $sformatf("%0d", rsp.poison));
          end
        end
      endcase
      if (raced && errors == errors_before) count_race_inside++;
      release_line(txn);
    endfunction

    // Forget a write that never reached media
    function void drop_write(lpc_ref_txn txn);
      lpc_ref_line line;
      if (txn.key < 0 || !lines.exists(txn.key)) return;
      line = lines[txn.key];
      foreach (line.writes[i]) begin
        if (line.writes[i] == txn) begin
          line.writes.delete(i);
          break;
        end
      end
    endfunction

    function void drs_seen(int host, host_drs_t rsp, longint cycle);
      lpc_ref_txn txn;
      bit         raced;
      int         errors_before;
      now = cycle;
      txn = complete(host, int'(rsp.tag), 1'b1);
      if (txn == null) return;
      count_reads++;
      raced = txn.raced;
      errors_before = errors;
      if (txn.race) race_drs(txn, rsp);
      drs_check(txn, rsp);
      if (txn.outcome != OUT_DENY && txn.outcome != OUT_UNSURE) shared_grant(txn, rsp);
      if (raced && errors == errors_before) count_race_inside++;
      release_line(txn);
    endfunction

    // Check a DRS
    function void drs_check(lpc_ref_txn txn, host_drs_t rsp);
      case (txn.outcome)
        OUT_DENY: begin
          count_denied++;
          if (!rsp.poison || rsp.data != '0) begin
            fail_txn(txn, "denied read", "zero data with poison",
                     $sformatf("poison %0d data %s", rsp.poison, short_data(rsp.data)));
          end
        end
        OUT_UNSURE: begin
        end
        OUT_EITHER: begin
          if (!(rsp.poison && rsp.data == '0)) check_read(txn, rsp);
        end
        default: begin
          if (txn.refused_may && rsp.poison && rsp.data == '0) begin
            refused_read(txn);
          end else if (txn.refused_must) begin
            fail_txn(txn, "read whose dirty BI data media refused", "zero data with poison",
                     $sformatf("poison %0d data %s", rsp.poison, short_data(rsp.data)));
          end else begin
            check_read(txn, rsp);
          end
        end
      endcase
    endfunction

    // Check read data
    function void check_read(lpc_ref_txn txn, host_drs_t rsp);
      lpc_ref_line line;
      lpc_ref_txn  w;
      lpc_ref_txn  own_last;
      int          k_min;
      int          k_max;
      bit          must_unplaced;
      line_data_t  data;
      line_mask_t  known;
      line_data_t  best_data;
      line_mask_t  best_known;
      bit          found;
      bit          poison_now;

      // Media write errors affect writes only, read errors arrive as poison
      line = lines[txn.key];
      poison_now = media_poison.exists(txn.key) && media_poison[txn.key];
      if (rsp.poison) begin
        if (!(poison_now || txn.poison_at_send || dirty_poison(line))) begin
          fail_txn(txn, "read poison", "no poison", "poison");
        end
        return;
      end

      // Bound the serial position
      k_min = 0;
      k_max = line.hist_data.size();
      must_unplaced = 1'b0;
      own_last = null;
      foreach (line.writes[i]) begin
        w = line.writes[i];
        if (w.race) continue;
        if (w.host == txn.host && w.sent < txn.sent) begin
          own_last = w;
          if (w.pos < 0) must_unplaced = 1'b1;
          else if (w.pos + 1 > k_min) k_min = w.pos + 1;
        end else if (w.host != txn.host && w.ndr >= 0 && w.ndr < txn.sent) begin
          if (w.pos < 0) must_unplaced = 1'b1;
          else if (w.pos + 1 > k_min) k_min = w.pos + 1;
        end else if (w.host == txn.host && w.sent > txn.sent && w.pos >= 0) begin
          if (w.pos < k_max) k_max = w.pos;
        end
      end

      found = 1'b0;
      best_known = '0;
      if (!must_unplaced) begin
        for (int k = k_min; k <= k_max && !found; k++) begin
          line.state_at(k, data, known);
          if ((rsp.data & mask_bits(known)) == (data & mask_bits(known))) begin
            found = 1'b1;
            if (known != FullMask) count_unchecked_data++;
          end else if (k == k_max) begin
            best_data = data;
            best_known = known;
          end
        end
      end

      // Accept forwarded data
      foreach (line.writes[i]) begin
        if (found) break;
        w = line.writes[i];
        if (w.pos >= 0 || !w.is_full() || w.wb) continue;
        if (txn.shared && !w.dirty) continue;
        if (w.host == txn.host && w != own_last && !(w.race && w.sent < txn.sent)) continue;
        if (must_unplaced && !txn.shared && !(w == own_last && only_unplaced(line, txn, w))) begin
          continue;
        end
        if (rsp.data == w.data) found = 1'b1;
      end

      if (!found) begin
        if (must_unplaced) begin
          fail_txn(txn, "read", "data of a write that reached media first",
                   short_data(rsp.data));
        end else if (k_min > k_max) begin
          fail_txn(txn, "read order", $sformatf("serial position %0d..%0d", k_min, k_max),
                   short_data(rsp.data));
        end else begin
          fail_txn(txn, "read data",
                   $sformatf("%s (positions %0d..%0d)", short_data(best_data), k_min, k_max),
                   $sformatf("%s, first bad %s", short_data(rsp.data),
                             first_diff(rsp.data, best_data, best_known)));
        end
      end else if (txn.poison_at_send && poison_now && line.hist_data.size() == k_min
                   && k_min == 0) begin
        fail_txn(txn, "read of a poisoned line", "poison", "no poison");
      end
    endfunction

    // A read whose write of dirty BI data media refused is not read again. Its
    // DRS has zero data and poison, and media logs the write with its host and tag.
    function void refused_read(lpc_ref_txn txn);
      count_refused_read++;
      expect_record(ERR_MEDIA_WRITE, txn.host, int'(txn.key >> 48), txn.tag,
                    (txn.key & ((longint'(1) << 48) - 1)) << LineOffsetW);
      if (verbose) begin
        $display("[ref] host %0d tag 0x%03h zero DRS with poison after a refused dirty write",
                 txn.host, txn.tag);
      end
    endfunction

    // Only required write missing
    function bit only_unplaced(lpc_ref_line line, lpc_ref_txn txn, lpc_ref_txn w);
      foreach (line.writes[i]) begin
        lpc_ref_txn other;
        other = line.writes[i];
        if (other == w || other.pos >= 0 || other.race) continue;
        if (other.host == txn.host && other.sent < txn.sent) return 1'b0;
        if (other.host != txn.host && other.ndr >= 0 && other.ndr < txn.sent) return 1'b0;
      end
      return 1'b1;
    endfunction

    function line_data_t mask_bits(line_mask_t mask);
      line_data_t bits;
      for (int b = 0; b < MaskW; b++) bits[b*8+:8] = {8{mask[b]}};
      return bits;
    endfunction

    // Shared lines

    function bit line_shared(int extent);
      return feature_sf && feature_dc && extent >= 0 && extents[extent].shared;
    endfunction

    function string state_name(int state);
      case (state)
        1: return "S";
        2: return "E";
        default: return "I";
      endcase
    endfunction

    // A request gives up the requester's own copy, and a writeback records its ownership
    function void shared_req(lpc_ref_txn txn);
      txn.shared = line_shared(txn.extent);
      txn.bi_host = -1;
      if (!txn.shared) return;
      if (!last_sent[txn.host].exists(txn.key) || last_sent[txn.host][txn.key] < txn.sent) begin
        last_sent[txn.host][txn.key] = txn.sent;
      end
      if (txn.wb) begin
        txn.wb_owner = copy_state[txn.host].exists(txn.key) && copy_state[txn.host][txn.key] == 2;
      end
      copy_state[txn.host].delete(txn.key);
      copy_data[txn.host].delete(txn.key);
      copy_poison[txn.host].delete(txn.key);
    endfunction

    // A read with meta S or E makes its host a holder unless a BI for the line met
    // it, also when its DRS carries poison. A zero DRS with poison of a request
    // that raced an extent command may be a denial, which makes no holder.
    function void shared_grant(lpc_ref_txn txn, host_drs_t rsp);
      int want;
      if (!txn.shared || !txn.is_read()) return;

      // An owner granted before the read was sent must have been invalidated first
      for (int g = 0; g < num_hosts; g++) begin
        if (g == txn.host || !copy_state[g].exists(txn.key)) continue;
        if (copy_state[g][txn.key] == 2 && copy_cycle[g][txn.key] < txn.sent
            && !(rsp.poison && rsp.data == '0)) begin
          fail_txn(txn, "read", $sformatf("a BI to host %0d, which held the line exclusive", g),
                   "a response without one");
        end
      end
      if (txn.bi_seen) return;
      if (txn.outcome == OUT_EITHER && rsp.poison && rsp.data == '0) return;

      // A later request of the same host to the line supersedes the fill
      if (last_sent[txn.host].exists(txn.key) && last_sent[txn.host][txn.key] > txn.sent) return;
      if (txn.meta == META_S) want = 1;
      else if (txn.meta == META_E) want = 2;
      else return;
      count_grants++;
      for (int g = 0; g < num_hosts; g++) begin
        int other;
        if (g == txn.host || !copy_state[g].exists(txn.key)) continue;
        other = copy_state[g][txn.key];
        if (want == 2 || other == 2) begin
          fail_txn(txn, $sformatf("grant of %s", state_name(want)),
                   "every other host without write permission",
                   $sformatf("host %0d still holds %s", g, state_name(other)));
        end else if (copy_data[g][txn.key] != rsp.data && !rsp.poison
                     && !copy_poison[g].exists(txn.key)) begin
          fail_txn(txn, "grant of S", $sformatf("the data host %0d holds S", g),
                   short_data(rsp.data));
        end
      end
      copy_state[txn.host][txn.key] = want;
      copy_data[txn.host][txn.key] = rsp.data;
      copy_cycle[txn.host][txn.key] = now;
      if (rsp.poison) copy_poison[txn.host][txn.key] = 1'b1;
    endfunction

    // Every copy still held when a new value enters the line must already hold it
    function void shared_place(longint key, line_data_t value, line_mask_t known, string what);
      for (int g = 0; g < num_hosts; g++) begin
        if (!copy_state[g].exists(key)) continue;
        if ((copy_data[g][key] & mask_bits(known)) != (value & mask_bits(known))) begin
          fail($sformatf("line 0x%0h %s placed while host %0d holds %s of an older value",
                         key, what, g, state_name(copy_state[g][key])));
        end
      end
    endfunction

    function bit dirty_poison(lpc_ref_line line);
      foreach (line.writes[i]) begin
        if (line.writes[i].dirty && line.writes[i].poison) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Whether a BIRSP logs poison
    // Poison is logged for a dirty answer only, because a clean answer carries no data.
    function bit bi_poison_logged(host_birsp_t msg);
      return msg.dirty && msg.poison;
    endfunction

    function void expect_record(err_type_e kind, int host, int port, int tag, longint addr);
      ref_record_t rec;
      rec.kind = kind;
      rec.host = host;
      rec.port = port;
      rec.tag = tag;
      rec.addr = addr;
      rec.cycle = now;
      expect_records.push_back(rec);
    endfunction

    // Match the APB records with the expected ones, each once
    // When lossy is set, an expected record that nothing matches is counted in
    // records_unmatched, for the test to compare with ERR_DROPS.
    function int check_records(err_rec_t seen[$], bit lossy = 1'b0);
      int matched = 0;
      bit used[] = new[expect_records.size()];
      foreach (seen[i]) begin
        int hit = -1;
        if (!(seen[i].kind inside {ERR_BI_UNEXPECTED, ERR_BI_POISON, ERR_MEDIA_WRITE})) continue;
        foreach (expect_records[j]) begin
          if (used[j] || expect_records[j].kind != seen[i].kind) continue;
          if (expect_records[j].host != int'(seen[i].host)) continue;
          if (expect_records[j].port != int'(seen[i].port)) continue;
          if (expect_records[j].tag != int'(seen[i].tag)) continue;
          if (expect_records[j].addr != longint'(seen[i].addr)) continue;
          if (seen[i].source != ((seen[i].kind == ERR_MEDIA_WRITE) ? SRC_MEDIA : SRC_HOME)) begin
            continue;
          end
          hit = j;
          break;
        end

        // Write errors of requests are left to the tests
        if (hit < 0 && seen[i].kind == ERR_MEDIA_WRITE) continue;
        if (hit < 0) begin
          fail($sformatf("error record %s source %s host %0d tag 0x%0h port %0d address 0x%0h expected by no BIRSP",
                         seen[i].kind.name(), seen[i].source.name(), seen[i].host, seen[i].tag,
                         seen[i].port, seen[i].addr));
        end else begin
          used[hit] = 1'b1;
          matched++;
        end
      end
      records_unmatched = 0;
      foreach (expect_records[j]) begin
        if (used[j]) continue;
        if (lossy) begin
          records_unmatched++;
          continue;
        end
        fail($sformatf("no %s record with host %0d, tag 0x%0h, port %0d, address 0x%0h (expected at cycle %0d)",
                       expect_records[j].kind.name(), expect_records[j].host,
                       expect_records[j].tag, expect_records[j].port, expect_records[j].addr,
                       expect_records[j].cycle));
      end
      expect_records.delete();
      return matched;
    endfunction

    // End a BI whose answer was free, and keep the next BI of its id free as well,
    // because the host's own answer to it is still to come
    function void free_close(int host, longint key, longint cycle);
      int id = bi_line_id[host][key];
      bi_free[host].delete(key);
      bi_line_id[host].delete(key);
      bi_id_line[host].delete(id);
      stray_cycle[host][id] = cycle;
      stray_taken(host, id);
    endfunction

    // Withdraw the record of a stray that the home took as an answer. A BI that
    // ends before its host has answered it was ended by a stray of its id, and
    // that stray leaves no record. The host's own answer is counted as the stray
    // instead, when it comes.
    function void stray_taken(int host, int id);
      for (int j = expect_records.size() - 1; j >= 0; j--) begin
        if (expect_records[j].kind != ERR_BI_UNEXPECTED || expect_records[j].host != host) continue;
        if (expect_records[j].tag != id) continue;
        expect_records.delete(j);
        count_stray_taken++;
        if (verbose) $display("[ref] host %0d stray id 0x%02h taken as an answer", host, id);
        return;
      end
      fail($sformatf("host %0d BI id 0x%02h ended before its answer, and no stray of the id is pending",
                     host, id));
    endfunction

    function void bireq_seen(int host, host_bireq_t msg, longint cycle);
      longint hpa;
      int     port;
      longint local_addr;
      longint key;
      int     extent;
      int     id;
      now = cycle;
      hpa = longint'(msg.addr) << LineOffsetW;
      id = int'(msg.id);
      if (!feature_sf) begin
        fail($sformatf("host %0d BIREQ hpa 0x%013h in a build without the snoop filter", host,
                       hpa));
        return;
      end
      count_bireq++;
      if (!decode(host, hpa, port, local_addr)) begin
        fail($sformatf("host %0d BIREQ hpa 0x%013h maps through no decoder of the host", host,
                       hpa));
        return;
      end
      key = line_key(port, local_addr);
      extent = extent_of(port, local_addr);
      if (!extents[extent].shared) begin
        fail($sformatf("host %0d BIREQ hpa 0x%013h on extent %0d, which is not shared", host,
                       hpa, extent));
      end
      if ((id >> BiSlotW) != port) begin
        fail($sformatf("host %0d BIREQ hpa 0x%013h id 0x%02h names home %0d, the line is at port %0d",
                       host, hpa, id, id >> BiSlotW, port));
      end
      // A BI whose answer was free may have ended on a stray, or on an answer sent
      // for another BI of the id, so a new BI of its id or line closes it
      if (bi_id_line[host].exists(id) && bi_free[host].exists(bi_id_line[host][id])) begin
        free_close(host, bi_id_line[host][id], cycle);
      end
      if (bi_line_id[host].exists(key) && bi_free[host].exists(key)) begin
        free_close(host, key, cycle);
      end
      if (bi_line_id[host].exists(key)) begin
        fail($sformatf("host %0d BIREQ hpa 0x%013h id 0x%02h: second BI to the host and line, id 0x%02h still open",
                       host, hpa, id, bi_line_id[host][key]));
        return;
      end
      if (bi_id_line[host].exists(id)) begin
        fail($sformatf("host %0d BIREQ hpa 0x%013h id 0x%02h: id already open at the host",
                       host, hpa, id));
        return;
      end
      bi_line_id[host][key] = id;
      bi_id_line[host][id] = key;
      if (copy_poison[host].exists(key)) count_poison_holder_bi++;

      // A stray of this id just before leaves the answer free, because the home may take
      // the stray, so the copy counts as given up now and its data as unused
      if (stray_cycle[host].exists(id) && cycle - stray_cycle[host][id] <= StrayWindow) begin
        count_free_birsp++;
        bi_free[host][key] = 1'b1;
        copy_state[host].delete(key);
        copy_data[host].delete(key);
        copy_poison[host].delete(key);
        if (verbose) begin
          $display("[ref] host %0d BIREQ id 0x%02h %0d cycles after a stray of that id", host,
                   id, cycle - stray_cycle[host][id]);
        end
      end

      // A fill of this line still outstanding at the host is used once
      foreach (tags[host][tag]) begin
        if (tags[host][tag].key == key && tags[host][tag].is_read()) tags[host][tag].bi_seen = 1'b1;
      end
    endfunction

    function void birsp_sent(int host, host_birsp_t msg, longint cycle);
      int          id;
      longint      key;
      lpc_ref_txn  dirty;
      lpc_ref_line line;
      now = cycle;
      id = int'(msg.id);
      if (!bi_id_line[host].exists(id)) begin
        count_unexpected_birsp++;
        if (verbose) $display("[ref] host %0d BIRSP id 0x%02h expected by no BI", host, id);

        // An id naming a home outside the build is dropped without a record
        if ((id >> BiSlotW) < num_media) begin
          expect_record(ERR_BI_UNEXPECTED, host, id >> BiSlotW, id, 0);
        end
        stray_cycle[host][id] = cycle;
        return;
      end
      key = bi_id_line[host][id];
      bi_id_line[host].delete(id);
      bi_line_id[host].delete(key);
      copy_state[host].delete(key);
      copy_data[host].delete(key);
      copy_poison[host].delete(key);

      // A writeback still outstanding has now been answered through the BI
      foreach (tags[host][tag]) begin
        if (tags[host][tag].key == key && tags[host][tag].wb) tags[host][tag].wb_crossed = 1'b1;
      end
      if (bi_poison_logged(msg)) begin
        count_bi_poison++;
        expect_record(ERR_BI_POISON, host, int'(key >> 48), id,
                      (key & ((longint'(1) << 48) - 1)) << LineOffsetW);
      end

      // The home may have taken an earlier stray of this id as the answer, so the
      // data of this one may be dropped, and this answer may meet the next BI of
      // its id as a stray does
      if (bi_free[host].exists(key)) begin
        bi_free[host].delete(key);
        stray_cycle[host][id] = cycle;
        return;
      end
      if (!msg.dirty) return;
      line = get_line(key, -1);

      // Dirty data joins the line as a write the home must place or overwrite
      count_birsp_dirty++;
      dirty = new();
      dirty.host = -1;
      dirty.bi_host = host;
      dirty.tag = id;
      dirty.opcode = OP_WR;
      dirty.key = key;
      dirty.hpa = -1;
      dirty.outcome = OUT_ALLOW;
      dirty.sent = cycle;
      dirty.ndr = cycle;
      dirty.data = msg.data;
      dirty.mask = FullMask;
      dirty.dirty = 1'b1;
      dirty.shared = 1'b1;
      dirty.poison = msg.poison;
      dirty.meta = META_NC;
      line.writes.push_back(dirty);
    endfunction

    // Media refused the write of dirty BI data. The read that took the data gets a
    // zero DRS with poison. The model cannot see which read that is, so every read
    // of the line sent before the answer and not yet at media may get it, and the
    // only such read must.
    function void refused_dirty(lpc_ref_line line, lpc_ref_txn dirty);
      int          count;
      lpc_ref_txn  only;
      count = 0;
      only = null;
      foreach (line.reads[i]) begin
        lpc_ref_txn r;
        r = line.reads[i];
        if (!r.shared || r.at_media || r.sent >= dirty.sent) continue;
        r.refused_may = 1'b1;
        count++;
        only = r;
      end
      if (count == 1) only.refused_must = 1'b1;
      if (verbose) begin
        $display("[ref] line 0x%0h dirty data of host %0d refused by media, %0d reads may take it",
                 dirty.key, dirty.bi_host, count);
      end
    endfunction

    // Drop dirty data that an older BI returned once a later value reaches media
    function void retire_dirty(lpc_ref_line line, lpc_ref_txn placed, longint cycle);
      lpc_ref_txn keep[$];
      foreach (line.writes[i]) begin
        lpc_ref_txn w;
        w = line.writes[i];
        if (w.dirty && w.pos < 0 && w != placed && w.sent < cycle) continue;
        keep.push_back(w);
      end
      line.writes = keep;
    endfunction

    // Media channels

    function bit media_addr_ok(int port, longint addr, string what);
      if (port < 0 || port >= num_media) begin
        fail($sformatf("%s on port %0d outside the build", what, port));
        return 1'b0;
      end
      if (addr[LineOffsetW-1:0] != 0) begin
        fail($sformatf("%s port %0d address 0x%0h not line aligned", what, port, addr));
        return 1'b0;
      end
      if ((addr >> extent_shift) >= longint'(media_extents)) begin
        fail($sformatf("%s port %0d address 0x%0h beyond the port", what, port, addr));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void media_aw(int port, longint addr, int id, longint cycle);
      ref_aw_t aw;
      now = cycle;
      if (!media_addr_ok(port, addr, "AW")) return;
      aw.addr = addr;
      aw.cycle = cycle;
      aw_queue[port].push_back(aw);
      pair_writes(port);
    endfunction

    function void media_w(int port, bit [511:0] data, bit [63:0] strb, bit poison,
                          longint cycle);
      ref_w_t w;
      now = cycle;
      if (port < 0 || port >= num_media) return;
      w.data = data;
      w.strb = strb;
      w.poison = poison;
      w.cycle = cycle;
      w_queue[port].push_back(w);
      pair_writes(port);
    endfunction

    function void pair_writes(int port);
      while (aw_queue[port].size() != 0 && w_queue[port].size() != 0) begin
        ref_aw_t aw;
        ref_w_t  w;
        aw = aw_queue[port].pop_front();
        w = w_queue[port].pop_front();
        media_write(port, aw.addr, w);
      end
    endfunction

    // Place a media write
    function void media_write(int port, longint addr, ref_w_t w);
      longint      key;
      int          extent;
      lpc_ref_line line;
      lpc_ref_txn  match;
      lpc_ref_txn  merged;
      lpc_ref_txn  cand;
      bit          error;
      bit          poison_ok;
      bit          answers_poison;
      int          answers;
      int          answers_poisoned;
      key = line_key(port, addr);
      extent = extent_of(port, addr);
      line = get_line(key, extent);
      error = media_error.exists(key) && media_error[key];
      count_media_writes++;

      // Find dirty BI data first, else the oldest request write with this data and mask
      match = null;
      foreach (line.writes[i]) begin
        cand = line.writes[i];
        if (cand.pos >= 0) continue;
        if (w.strb != cand.mask) continue;
        if ((w.data & mask_bits(w.strb)) != (cand.data & mask_bits(w.strb))) continue;
        if (match == null || (cand.dirty && !match.dirty)
            || (cand.dirty == match.dirty && cand.sent < match.sent)) begin
          match = cand;
        end
      end

      // A partial write merged over dirty BI data reaches media as a full line
      merged = null;
      if (match == null && w.strb == FullMask) begin
        foreach (line.writes[i]) begin
          lpc_ref_txn d;
          d = line.writes[i];
          if (!d.dirty || d.pos >= 0) continue;
          foreach (line.writes[j]) begin
            line_data_t value;
            cand = line.writes[j];
            if (cand.pos >= 0 || cand.dirty || cand.opcode != OP_WRP) continue;
            value = (d.data & ~mask_bits(cand.mask)) | (cand.data & mask_bits(cand.mask));
            if (value == w.data && match == null) begin
              match = cand;
              merged = d;
            end
          end
        end
      end

      if (match != null) begin
        if (match.race) race_media(match, key);
        foreach (line.writes[i]) begin
          cand = line.writes[i];
          if (cand.pos < 0 && !cand.dirty && !cand.race && cand.host == match.host
              && cand.sent < match.sent) begin
            fail_txn(match, "media write order", $sformatf("after tag 0x%03h", cand.tag),
                     "before it");
            break;
          end
        end

        // Gather the dirty answers to the BI of this data, which are every dirty answer
        // of the line since its last write. When several hosts answer dirty, one write
        // carries the data of any of them and the OR of their poison.
        answers = 0;
        answers_poisoned = 0;
        if (match.dirty) begin
          foreach (line.writes[i]) begin
            cand = line.writes[i];
            if (!cand.dirty || cand.pos >= 0) continue;
            answers++;
            if (cand.poison) answers_poisoned++;
          end
        end
        answers_poison = answers_poisoned != 0;
        if (answers > 1 && answers_poisoned != 0 && answers_poisoned != answers) begin
          count_dirty_poison_or++;
        end

        // Poison only on data that came poisoned from a host. A request write with
        // every strobe set clears the poison of the line, also over dirty data.
        poison_ok = match.dirty ? (w.poison == answers_poison)
                                : (!w.poison || (merged != null && merged.poison)
                                   || (match.shared && dirty_poison(line)
                                       && w.strb != FullMask));
        if (!poison_ok) begin
          if (match.dirty) begin
            fail($sformatf("media write port %0d address 0x%0h of dirty BI data from host %0d, %0d dirty answers, %0d poisoned: expected WUSER %0d, seen %0d",
                           port, addr, match.bi_host, answers, answers_poisoned, answers_poison,
                           w.poison));
          end else begin
            fail_txn(match, "media write", "WUSER clear", "poison");
          end
        end

        // A partial write that got dirty data must write the merged line
        if (match.shared && !match.dirty && match.mask != FullMask) begin
          foreach (line.writes[i]) begin
            if (line.writes[i].dirty && line.writes[i].pos < 0
                && line.writes[i].sent > match.sent) begin
              fail_txn(match, "partial write after a dirty BIRSP",
                       "the dirty data merged into a full-line write", "the partial write alone");
              break;
            end
          end
        end

        // A stale writeback must complete without a media write
        if (match.wb && match.shared && match.wb_crossed) begin
          fail_txn(match, "writeback", "no media write, a BI answered it first",
                   "media write");
        end
        match.pos = line.hist_data.size();
        match.error_at_place = error;
        if (match.dirty && error) refused_dirty(line, match);

        // The written dirty data carries the poison of every answer, and a partial
        // write merged over it later may carry it too
        if (match.dirty) match.poison = answers_poison;
        if (match.outcome == OUT_EITHER) match.outcome = OUT_ALLOW;
        if (merged != null) merged.pos = match.pos;
        line.place(w.data, w.strb, error, w.cycle);
        if (w.strb == FullMask && !w.poison && !error) media_poison.delete(key);
        if (w.poison && !error) media_poison[key] = 1'b1;
        if (line_shared(extent)) begin
          line_data_t value;
          line_mask_t known;
          line.state_at(line.hist_data.size(), value, known);
          shared_place(key, value, known, match.dirty ? "dirty BI data" : "a write");
          retire_dirty(line, match, w.cycle);
        end
        return;
      end

      // Otherwise it must be a zero write of an extent being sanitized
      if (feature_dc && w.data == '0 && w.strb == FullMask
          && (extents[extent].state == REF_RELEASED || extents[extent].pending != 0)) begin
        count_zero_writes++;
        extents[extent].zeroed[addr >> LineOffsetW] = 1'b1;
        line.place(w.data, w.strb, error, w.cycle);
        media_poison.delete(key);
        if (w.poison) fail($sformatf("zero write port %0d address 0x%0h with WUSER set", port, addr));
        if (extents[extent].shared) begin
          shared_place(key, '0, FullMask, "a zero write");
          retire_dirty(line, null, w.cycle);
        end
        return;
      end

      fail($sformatf("media write port %0d address 0x%0h strb %016h data %s matches no request",
                     port, addr, w.strb, short_data(w.data)));
      line.place(w.data, w.strb, 1'b1, w.cycle);
    endfunction

    function void media_ar(int port, longint addr, int id, longint cycle);
      int extent;
      now = cycle;
      if (!media_addr_ok(port, addr, "AR")) return;
      count_media_reads++;
      extent = extent_of(port, addr);
      // Scrub reads cover every line of every extent and serve no host
      if (scrub_seen) return;
      note_media_read(line_key(port, addr));
      if (feature_dc && extents[extent].state == REF_FREE && extents[extent].pending == 0) begin
        fail($sformatf("media read port %0d address 0x%0h of free extent %0d", port, addr,
                       extent));
      end
    endfunction

    // Mark the served read
    function void note_media_read(longint key);
      lpc_ref_line line;
      lpc_ref_txn  only;
      int          count;
      if (!lines.exists(key)) return;
      line = lines[key];
      count = 0;
      only = null;
      foreach (line.reads[i]) begin
        if (!line.reads[i].at_media) begin
          count++;
          only = line.reads[i];
        end
      end
      if (count == 1) only.at_media = 1'b1;
    endfunction

    function void set_media_poison(int port, longint line_addr, bit poison);
      longint key;
      key = line_key(port, line_addr);
      if (poison) media_poison[key] = 1'b1;
      else media_poison.delete(key);
    endfunction

    function void set_media_error(int port, longint line_addr, bit error);
      longint key;
      key = line_key(port, line_addr);
      if (error) media_error[key] = 1'b1;
      else media_error.delete(key);
    endfunction

    function void media_init(int port, longint line_addr, bit [511:0] data);
      lpc_ref_line line;
      longint      key;
      key = line_key(port, line_addr);
      line = get_line(key, -1);
      if (line.active != 0) return;
      line.collapse();
      line.base = data;
      line.base_known = FullMask;
    endfunction

    // Registers

    function bit reg_mapped(bit [15:0] addr);
      int h;
      int d;
      int offset;
      if (addr <= RegIrqEnable) return 1'b1;
      if (addr >= RegWeight && addr < RegMbCommand) return qos_mapped(addr);
      if (addr >= RegMbCommand && addr <= RegMbResult) return 1'b1;
      if (addr >= RegErrLevel && addr <= RegErrDrops) return 1'b1;
      if (addr >= RegCorrected && addr < RegCorrected + 16'(4 * num_media)) return 1'b1;
      if (addr >= RegScrubControl && addr < RegScrubControl + 16'h100) return ras_mapped(addr);
      if (addr >= RegDecoder && addr < 16'h2000) begin
        h = (int'(addr) - int'(RegDecoder)) / 'h200;
        d = ((int'(addr) - int'(RegDecoder)) % 'h200) / 'h40;
        offset = int'(addr) % 'h40;
        return h < num_hosts && d < num_decoders && offset < 'h30;
      end
      return 1'b0;
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb,
                              bit [31:0] field);
      bit [31:0] result;
      result = old;
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) result[b*8+:8] = data[b*8+:8];
      end
      return result & field;
    endfunction

    function void apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                            bit slverr = 1'b0);
      addr[1:0] = 2'b00;
      if (strobe_hint_valid) begin
        strb = strb & strobe_hint;
        strobe_hint_valid = 1'b0;
      end
      if (slverr) return;
      if (!reg_mapped(addr)) return;
      case (addr)
        RegScratch: scratch = merge(scratch, data, strb, '1);
        RegIrqEnable: irq_enable = merge(irq_enable, data, strb, 32'h3F);
        RegMbCommand: mb_regs[0] = merge(mb_regs[0], data, strb, 32'hFF);
        RegMbArg0: mb_regs[1] = merge(mb_regs[1], data, strb, '1);
        RegMbArg1: mb_regs[2] = merge(mb_regs[2], data, strb, '1);
        RegMbArg2: mb_regs[3] = merge(mb_regs[3], data, strb, 32'hFF);
        RegMbArg3: mb_regs[4] = merge(mb_regs[4], data, strb, 32'h1);
        RegMbDoorbell: if (data[0] && strb[0]) mb_doorbell();
        default: begin
          if (addr >= RegWeight && addr < RegMbCommand) begin
            qos_write(addr, data, strb);
          end else if (addr >= RegScrubControl && addr < RegScrubControl + 16'h100) begin
            ras_write(addr, data, strb);
          end else if (addr >= RegDecoder) begin
            dec_write(addr, data, strb);
          end
        end
      endcase
    endfunction

    // Next write strobes
    function void expect_strobe(bit [3:0] strb);
      strobe_hint = strb;
      strobe_hint_valid = 1'b1;
    endfunction

    function void apb_read(bit [15:0] addr, bit [31:0] data, bit slverr);
      bit [31:0] expected;
      bit        check;
      addr[1:0] = 2'b00;
      count_apb_checked++;
      if (!reg_mapped(addr)) begin
        if (!slverr || data != '0) begin
          fail($sformatf("APB read 0x%04h unmapped: expected PSLVERR and zero, seen %0d 0x%08h",
                         addr, slverr, data));
        end
        return;
      end
      if (slverr) begin
        fail($sformatf("APB read 0x%04h: expected no PSLVERR, seen PSLVERR", addr));
        return;
      end

      check = 1'b1;
      expected = '0;
      case (addr)
        RegId: expected = IdValue;
        RegVersion: expected = VersionValue;
        RegBuildSize: begin
          expected = {8'(extent_shift), 8'(num_decoders), 8'(num_media), 8'(num_hosts)};
        end
        RegBuildTable: begin
          check = 1'b0;
          check_bits(addr, data, 32'h0000_FFFF, 32'(media_extents));
        end
        RegBuildFeatures: begin
          check = 1'b0;
          check_bits(addr, data, 32'hFFFF_F0F2, {30'h0, feature_dc, 1'b0});
        end
        RegBuildSf: check = 1'b0;
        RegScratch: expected = scratch;
        RegStatus: begin
          check = 1'b0;
          check_bits(addr, data, 32'hFFFF_FFFC, '0);
          if (ready_seen && !data[0]) fail("STATUS.READY cleared without a reset");
          if (data[0]) ready_seen = 1'b1;
        end
        RegIrqStatus: begin
          check = 1'b0;
          check_bits(addr, data, 32'hFFFF_FFC0, '0);
        end
        RegIrqEnable: expected = irq_enable;
        RegMbCommand: expected = mb_regs[0];
        RegMbArg0: expected = mb_regs[1];
        RegMbArg1: expected = mb_regs[2];
        RegMbArg2: expected = mb_regs[3];
        RegMbArg3: expected = mb_regs[4];
        RegMbDoorbell: expected = '0;
        RegMbStatus: begin
          check = 1'b0;
          mb_status_read(data);
        end
        RegMbResult: begin
          check = 1'b0;
          mb_result_read(data);
        end
        RegErrLevel: begin
          check = 1'b0;
          check_bits(addr, data, 32'hFFFF_FFC0, '0);
          if (data > 32) fail($sformatf("ERR_LEVEL %0d above the FIFO depth", data));
        end
        RegErrPop: expected = '0;
        RegErrRecord0: begin
          check = 1'b0;
          check_bits(addr, data, 32'h7000_0000, '0);
        end
        RegErrRecord2: begin
          check = 1'b0;
          check_bits(addr, data, 32'hFFF0_0000, '0);
        end
        RegErrRecord1, RegErrDrops: check = 1'b0;
        default: begin
          if (addr >= RegWeight && addr < RegMbCommand) begin
            expected = qos_read(addr);
          end else if (addr >= RegScrubControl && addr < RegScrubControl + 16'h100) begin
            expected = ras_read(addr, data, check);
          end else if (addr >= RegCorrected && addr < RegDecoder) begin
            check = 1'b0;
            check_bits(addr, data, 32'hFFFF_0000, '0);
          end else begin
            check = 1'b0;
            dec_read(addr, data);
          end
        end
      endcase
      if (check && data != expected) begin
        fail($sformatf("APB read 0x%04h: expected 0x%08h, seen 0x%08h", addr, expected, data));
      end
    endfunction

    function void check_bits(bit [15:0] addr, bit [31:0] data, bit [31:0] mask,
                             bit [31:0] expected);
      if ((data & mask) != (expected & mask)) begin
        fail($sformatf("APB read 0x%04h: expected 0x%08h under mask 0x%08h, seen 0x%08h",
                       addr, expected & mask, mask, data));
      end
    endfunction

    // QoS registers

    // QoS and RAS parameters
    function void set_qos_ras_build(int tracker_entries_in, int read_buf_slots_in,
                                    bit feature_qos_reg_in, bit feature_scrub_in);
      tracker_entries = tracker_entries_in;
      read_buf_slots = read_buf_slots_in;
      feature_qos_reg = feature_qos_reg_in;
      feature_scrub = feature_scrub_in;
      qos_reset();
    endfunction

    function void ras_reset();
      scrub_control = '0;
      scrub_interval = 32'h0000_1000;
      scrub_seen = 1'b0;
      foreach (ce_threshold[m]) ce_threshold[m] = '0;
    endfunction

    function bit ras_mapped(bit [15:0] addr);
      if (addr >= RegScrubControl && addr <= RegScrubPasses) return feature_scrub;
      if (addr == RegCeClear || addr == RegCeCrossed) return 1'b1;
      if (addr >= RegCeThreshold && addr < RegCeThreshold + 16'(4 * num_media)) return 1'b1;
      if (addr >= RegCeCount && addr < RegCeCount + 16'(4 * num_media)) return 1'b1;
      return 1'b0;
    endfunction

    function void ras_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      if (addr == RegScrubControl) begin
        scrub_control = merge(scrub_control, data, strb, 32'h1);
        if (scrub_control[0]) scrub_seen = 1'b1;
      end else if (addr == RegScrubInterval) begin
        scrub_interval = merge(scrub_interval, data, strb, 32'h00FF_FFFF);
      end else if (addr >= RegCeThreshold && addr < RegCeCount) begin
        int m;
        m = (int'(addr) - int'(RegCeThreshold)) / 4;
        ce_threshold[m] = merge(ce_threshold[m], data, strb, 32'hFFFF);
      end
    endfunction

    // Expected value of a RAS register, check low for the registers that only have
    // reserved bits to check
    function bit [31:0] ras_read(bit [15:0] addr, bit [31:0] data, output bit check);
      check = 1'b1;
      case (addr)
        RegScrubControl: return scrub_control;
        RegScrubInterval: return scrub_interval;
        RegScrubStatus: begin
          check = 1'b0;
          check_bits(addr, data, 32'hFFFF_FFFE, '0);
        end
        RegScrubProgress: begin
          check = 1'b0;
          if (data >= 32'(media_extents * lines_per_extent)) begin
            fail($sformatf("SCRUB_PROGRESS 0x%08h past the last line of a port", data));
          end
        end
        RegScrubPasses: check = 1'b0;
        RegCeClear: return '0;
        RegCeCrossed: begin
          check = 1'b0;
          if (num_media < 32) check_bits(addr, data, ~((32'h1 << num_media) - 1), '0);
        end
        default: begin
          if (addr >= RegCeThreshold && addr < RegCeCount) begin
            int m;
            bit [31:0] value;
            m = (int'(addr) - int'(RegCeThreshold)) / 4;
            value = ce_threshold[m];
            return value;
          end
          check = 1'b0;
          check_bits(addr, data, 32'hFFFF_0000, '0);
        end
      endcase
      return '0;
    endfunction

    function int home_entries_of();
      int entries;
      entries = tracker_entries / num_media;
      return (entries < 8) ? 8 : entries;
    endfunction

    function void qos_reset();
      int entries;
      entries = home_entries_of();
      for (int h = 0; h < num_hosts; h++) begin
        weights[h] = 32'h1;
        tracker_reserve[h] = (entries / (2 * num_hosts) < 1) ? 32'd1 :
                             32'(entries / (2 * num_hosts));
        rbuf_reserve[h] = (read_buf_slots / (2 * num_hosts) < 1) ? 32'd1 :
                          32'(read_buf_slots / (2 * num_hosts));
        tracker_quota[h] = 32'(entries / num_hosts) + tracker_reserve[h];
        rbuf_quota[h] = 32'(read_buf_slots / num_hosts) + rbuf_reserve[h];
        reg_rate[h] = 32'h0001_0000;
        reg_control[h] = 32'h0000_1000;
      end
      level_tracker = 32'h00E0_C080;
      level_queue = 32'h00E0_C080;
    endfunction

    // QoS address decode
    function int qos_decode(bit [15:0] addr, output int h);
      int group;
      h = 0;
      if (addr >= 16'h01C0 && addr < 16'h0200) begin
        h = (int'(addr) % 'h20) / 4;
        if (h >= num_hosts) return -1;
        return (addr < 16'h01E0) ? 7 : 8;
      end
      if (addr == RegLevelTracker) return 5;
      if (addr == RegLevelQueue) return 6;
      if (addr < RegWeight || addr >= RegLevelTracker) return -1;
      group = (int'(addr) - int'(RegWeight)) / 'h20;
      h = ((int'(addr) - int'(RegWeight)) % 'h20) / 4;
      if (h >= num_hosts) return -1;
      if (group >= 3 && !feature_qos_reg) return -1;
      return group;
    endfunction

    function bit qos_mapped(bit [15:0] addr);
      int h;
      return qos_decode(addr, h) >= 0;
    endfunction

    function void qos_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      int        h;
      bit [31:0] value;
      case (qos_decode(addr, h))
        0: weights[h] = merge(weights[h], data, strb, 32'hF);
        1: tracker_quota[h] = merge(tracker_quota[h], data, strb, 32'hFFF);
        2: rbuf_quota[h] = merge(rbuf_quota[h], data, strb, 32'h1FF);
        3: begin
          value = merge(reg_rate[h], data, strb, '1);
          reg_rate[h] = (value > 32'h0001_0000) ? 32'h0001_0000 : value;
        end
        4: reg_control[h] = merge(reg_control[h], data, strb, 32'h0000_FF01);
        5: level_tracker = merge(level_tracker, data, strb, 32'h00FF_FFFF);
        6: level_queue = merge(level_queue, data, strb, 32'h00FF_FFFF);
        7: tracker_reserve[h] = reserve_clamp(tracker_reserve, h,
                                              merge(tracker_reserve[h], data, strb, 32'hFFF),
                                              home_entries_of());
        8: rbuf_reserve[h] = reserve_clamp(rbuf_reserve, h,
                                           merge(rbuf_reserve[h], data, strb, 32'h1FF),
                                           read_buf_slots);
        default: ;
      endcase
    endfunction

    // A reserve is clamped to what the other hosts' reserves leave
    function bit [31:0] reserve_clamp(bit [31:0] reserves[], int h, bit [31:0] value,
                                      int capacity);
      int others;
      others = 0;
      for (int j = 0; j < num_hosts; j++) begin
        if (j != h) others += int'(reserves[j]);
      end
      return (int'(value) > capacity - others) ? 32'(capacity - others) : value;
    endfunction

    function bit [31:0] qos_read(bit [15:0] addr);
      int h;
      case (qos_decode(addr, h))
        0: return weights[h];
        1: return tracker_quota[h];
        2: return rbuf_quota[h];
        3: return reg_rate[h];
        4: return reg_control[h];
        5: return level_tracker;
        6: return level_queue;
        7: return tracker_reserve[h];
        8: return rbuf_reserve[h];
        default: return '0;
      endcase
    endfunction

    // Decoder registers

    function void dec_address(bit [15:0] addr, output int h, output int d, output int word);
      h = (int'(addr) - int'(RegDecoder)) / 'h200;
      d = ((int'(addr) - int'(RegDecoder)) % 'h200) / 'h40;
      word = (int'(addr) % 'h40) / 4;
    endfunction

    function void dec_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      int h;
      int d;
      int word;
      dec_address(addr, h, d, word);
      if (word < DecFields) begin
        if (!decoders[h][d].committed && !dec_cmd[h].active) begin
          decoders[h][d].regs[word] = merge(decoders[h][d].regs[word], data, strb,
                                            dec_field_mask(word));
        end
        return;
      end
      if (word != DecControl || !strb[0]) return;

      // A write while a command of this host runs is refused
      if (dec_cmd[h].active) return;
      dec_control(h, d, data[0], data[1]);
    endfunction

    function void dec_control(int h, int d, bit commit, bit lock);
      ref_dec_cmd_t cmd;
      ref_decoder_t dec;
      dec = decoders[h][d];
      cmd = '{default: 0};
      cmd.index = d;
      cmd.commit = commit;
      cmd.lock = lock;
      cmd.cycle = now;

      if (!dec.committed) begin
        if (!commit) return;
        cmd.active = 1'b1;
        commit_checks(h, d, cmd.allowed);
      end else if (dec.locked) begin
        if (commit) return;
        cmd.active = 1'b1;
        cmd.allowed[DEC_ST_LOCKED] = 1'b1;
      end else if (commit) begin
        if (!lock) return;
        cmd.active = 1'b1;
        cmd.allowed[DEC_ST_OK] = 1'b1;
      end else begin
        cmd.active = 1'b1;
        uncommit_checks(h, d, cmd.allowed);
      end

      // A commit or uncommit that may be carried out opens the race window
      cmd.changes = cmd.allowed[DEC_ST_OK] && (!dec.committed || (!dec.locked && !commit));
      dec_serial[h]++;
      cmd.serial = dec_serial[h];
      dec_cmd[h] = cmd;
      if (cmd.changes) race_open(h);
    endfunction

    // Allowed commit codes
    function void commit_checks(int h, int d, ref bit allowed[16]);
      longint base;
      longint size;
      longint dpa;
      longint gran;
      longint extent_size;
      int     ways;
      int     targets[MaxWays];
      bit     any;
      void'(dec_fields(h, d, base, size, dpa, ways, gran, targets));
      extent_size = 64'd1 << extent_shift;
      any = 1'b0;

      if (base % extent_size != 0 || size % extent_size != 0 || dpa % extent_size != 0) begin
        allowed[DEC_ST_ALIGN] = 1'b1;
        any = 1'b1;
      end
      if (ways == 0) begin
        allowed[DEC_ST_WAYS] = 1'b1;
        any = 1'b1;
      end
      if (decoders[h][d].regs[DecGran][2:0] > 3'd6) begin
        allowed[DEC_ST_GRAN] = 1'b1;
        any = 1'b1;
      end
      if (ways != 0) begin
        if (size == 0 || size % (longint'(ways) * extent_size) != 0
            || base + size > (64'd1 << HpaW)
            || dpa + size / longint'(ways) > (longint'(media_extents) << extent_shift)) begin
          allowed[DEC_ST_SIZE] = 1'b1;
          any = 1'b1;
        end
        for (int i = 0; i < ways; i++) begin
          if (targets[i] >= num_media) begin
            allowed[DEC_ST_TARGET] = 1'b1;
            any = 1'b1;
          end
          for (int j = 0; j < i; j++) begin
            if (targets[i] == targets[j]) begin
              allowed[DEC_ST_REPEAT] = 1'b1;
              any = 1'b1;
            end
          end
        end

        // Overlap with other decoders
        for (int e = 0; e < num_decoders; e++) begin
          ref_decoder_t other;
          if (e == d || !decoders[h][e].committed) continue;
          other = decoders[h][e];
          if (base < other.base + other.size && other.base < base + size) begin
            allowed[DEC_ST_OVERLAP_HPA] = 1'b1;
            any = 1'b1;
          end
          if (dpa < other.dpa + other.size / longint'(other.ways)
              && other.dpa < dpa + size / longint'(ways)) begin
            for (int i = 0; i < ways; i++) begin
              for (int j = 0; j < other.ways; j++) begin
                if (targets[i] == other.targets[j]) begin
                  allowed[DEC_ST_OVERLAP_DPA] = 1'b1;
                  any = 1'b1;
                end
              end
            end
          end
        end
      end
      if (!any) allowed[DEC_ST_OK] = 1'b1;
    endfunction

    // An uncommit waits for every shared extent in its range to be FREE
    function void uncommit_checks(int h, int d, ref bit allowed[16]);
      ref_decoder_t dec;
      int           first;
      int           last;
      bit           busy;
      bit           maybe;
      dec = decoders[h][d];
      busy = 1'b0;
      maybe = 1'b0;
      if (feature_dc) begin
        first = int'(dec.dpa >> extent_shift);
        last = int'((dec.dpa + dec.size / longint'(dec.ways) - 1) >> extent_shift);
        for (int i = 0; i < dec.ways; i++) begin
          for (int x = first; x <= last && x < media_extents; x++) begin
            lpc_ref_extent ext;
            ext = extents[dec.targets[i] * media_extents + x];
            if (!ext.shared) continue;
            if (ext.state == REF_ALLOCATED || ext.pending != 0) busy = 1'b1;
            else if (ext.state == REF_RELEASED && !ext.known_free) begin
              if (fully_zeroed(ext)) maybe = 1'b1;
              else busy = 1'b1;
            end
          end
        end
      end
      if (busy) begin
        allowed[DEC_ST_SHARED_BUSY] = 1'b1;
      end else begin
        allowed[DEC_ST_OK] = 1'b1;
        if (maybe) allowed[DEC_ST_SHARED_BUSY] = 1'b1;
      end
    endfunction

    function bit fully_zeroed(lpc_ref_extent ext);
      return ext.zeroed.num() >= lines_per_extent;
    endfunction

    // Finish a decoder command
    function void dec_finish(int h, int status);
      ref_dec_cmd_t cmd;
      int           d;
      cmd = dec_cmd[h];
      d = cmd.index;
      dec_cmd[h].active = 1'b0;
      race_close(h, status == int'(DEC_ST_OK) || !cmd.changes);
      decoders[h][d].last_status = status;
      if (status < 0 || status > 15 || !cmd.allowed[status]) begin
        string allowed_text;
        allowed_text = "";
        for (int s = 0; s < 16; s++) begin
          if (cmd.allowed[s]) allowed_text = {allowed_text, $sformatf(" %0d", s)};
        end
        fail($sformatf("host %0d decoder %0d %s: expected status%s, seen %0d", h, d,
                       cmd.commit ? "commit" : "uncommit", allowed_text, status));
      end
      if (status != int'(DEC_ST_OK)) return;
      if (!decoders[h][d].committed) begin
        longint base;
        longint size;
        longint dpa;
        longint gran;
        int     ways;
        int     targets[MaxWays];
        void'(dec_fields(h, d, base, size, dpa, ways, gran, targets));
        decoders[h][d].base = base;
        decoders[h][d].size = size;
        decoders[h][d].dpa = dpa;
        decoders[h][d].ways = ways;
        decoders[h][d].gran = gran;
        decoders[h][d].targets = targets;
        decoders[h][d].committed = 1'b1;
        decoders[h][d].locked = cmd.lock;
      end else if (cmd.commit) begin
        decoders[h][d].locked = 1'b1;
      end else begin
        decoders[h][d].committed = 1'b0;
      end
    endfunction

    function void dec_read(bit [15:0] addr, bit [31:0] data);
      int h;
      int d;
      int word;
      ref_decoder_t dec;
      dec_address(addr, h, d, word);
      if (word == DecStatus) begin
        check_bits(addr, data, 32'hFFFF_F0F8, '0);
        if (dec_cmd[h].active && !data[2] && dec_cmd[h].index == d) begin
          dec_finish(h, int'(data[11:8]));
        end
      end
      dec = decoders[h][d];
      if (word < DecFields) begin
        if (data != dec.regs[word]) begin
          fail($sformatf("host %0d decoder %0d register %0d: expected 0x%08h, seen 0x%08h",
                         h, d, word, dec.regs[word], data));
        end
      end else if (!dec_cmd[h].active) begin
        if (data[1:0] != {dec.locked, dec.committed}) begin
          fail($sformatf("host %0d decoder %0d %s: expected committed %0d locked %0d, seen 0x%08h",
                         h, d, word == DecControl ? "CONTROL" : "DEC_STATUS", dec.committed,
                         dec.locked, data));
        end
        if (word == DecControl) check_bits(addr, data, 32'hFFFF_FFFC, '0);
        if (word == DecStatus && data[2]) begin
          fail($sformatf("host %0d decoder %0d busy with no command", h, d));
        end
        if (word == DecStatus && int'(data[11:8]) != dec.last_status) begin
          fail($sformatf("host %0d decoder %0d last status: expected %0d, seen %0d", h, d,
                         dec.last_status, data[11:8]));
        end
      end
    endfunction

    // Mailbox

    function void mb_doorbell();
      if (mb_active || !ready_seen) return;
      mb_active = 1'b1;
      mb_snapshot = mb_regs;
      mb_cycle = now;

      // Requests to the extents in range may meet the command either way
      if (feature_dc && (mb_regs[0][7:0] == MB_ADD_EXTENT
                         || mb_regs[0][7:0] == MB_RELEASE_EXTENT)) begin
        for (longint e = longint'(mb_regs[1]); e < longint'(mb_regs[1]) + longint'(mb_regs[2])
             && e < longint'(total_extents); e++) begin
          extents[e].pending++;
          if (mb_regs[0][7:0] == MB_RELEASE_EXTENT
              && extents[e].state == REF_ALLOCATED) begin
            extents[e].zeroed.delete();
          end
        end
        reclassify_in_flight();
      end
    endfunction

    // Requests not yet checked by their home may fall on either side of the command
    function void reclassify_in_flight();
      lpc_ref_line line;
      for (int h = 0; h < num_hosts; h++) begin
        foreach (tags[h][tag]) begin
          lpc_ref_txn txn;
          txn = tags[h][tag];
          if (txn.extent < 0 || extents[txn.extent].pending == 0) continue;
          if (txn.outcome == OUT_ALLOW && !txn.at_media && txn.pos < 0) begin
            txn.outcome = OUT_EITHER;
          end else if (txn.outcome == OUT_DENY) begin
            txn.outcome = OUT_EITHER;
            line = get_line(txn.key, txn.extent);
            line.active++;
            if (txn.is_read()) line.reads.push_back(txn);
            else line.writes.push_back(txn);
          end
        end
      end
    endfunction

    // Allowed return codes
    function void mb_expect(ref bit allowed[256]);
      bit [7:0] command;
      longint   first;
      longint   count;
      longint   last;
      bit [7:0] hosts;
      bit       must_fail;
      bit       may_fail;
      command = mb_snapshot[0][7:0];
      first = longint'(mb_snapshot[1]);
      count = longint'(mb_snapshot[2]);
      hosts = mb_snapshot[3][7:0];
      last = first + count - 1;

      if (command > MB_GET_EXTENT) begin
        allowed[MB_RC_BAD_COMMAND] = 1'b1;
        return;
      end
      if (command == MB_NOP) begin
        allowed[MB_RC_OK] = 1'b1;
        return;
      end
      if (!feature_dc) begin
        allowed[MB_RC_UNSUPPORTED] = 1'b1;
        return;
      end
      if (command == MB_ADD_EXTENT && !feature_sf && mb_snapshot[4][0]
          && $countones(mb_snapshot[3][7:0]) > 1) begin
        allowed[MB_RC_UNSUPPORTED] = 1'b1;
        return;
      end
      if (command != MB_GET_EXTENT && count == 0) begin
        allowed[MB_RC_BAD_ARGUMENT] = 1'b1;
        return;
      end
      if (command == MB_ADD_EXTENT
          && (hosts == 0 || (num_hosts < 8 && (hosts >> num_hosts) != 0)
              || ($countones(hosts) > 1 && !mb_snapshot[4][0]))) begin
        allowed[MB_RC_BAD_ARGUMENT] = 1'b1;
        return;
      end
      if (first >= longint'(total_extents)
          || (command != MB_GET_EXTENT && last >= longint'(total_extents))) begin
        allowed[MB_RC_BAD_INDEX] = 1'b1;
        return;
      end
      if (command == MB_GET_EXTENT) begin
        allowed[MB_RC_OK] = 1'b1;
        return;
      end

      must_fail = 1'b0;
      may_fail = 1'b0;
      for (longint e = first; e <= last; e++) begin
        lpc_ref_extent ext;
        ext = extents[e];
        if (command == MB_ADD_EXTENT) begin
          if (ext.state == REF_ALLOCATED) must_fail = 1'b1;
          else if (ext.state == REF_RELEASED && !ext.known_free) begin
            if (fully_zeroed(ext)) may_fail = 1'b1;
            else must_fail = 1'b1;
          end
        end else if (ext.state != REF_ALLOCATED) begin
          must_fail = 1'b1;
        end
      end
      if (must_fail || may_fail) allowed[MB_RC_BAD_STATE] = 1'b1;
      if (!must_fail) allowed[MB_RC_OK] = 1'b1;
    endfunction

    function void mb_status_read(bit [31:0] data);
      bit allowed[256];
      check_bits(RegMbStatus, data, 32'hFFFF_00FC, '0);
      if (ready_seen && !data[1]) fail("MB_STATUS.READY cleared without a reset");
      if (data[1]) ready_seen = 1'b1;
      if (data[0]) return;
      if (!mb_active) begin
        if (mb_last_known && data[15:8] != mb_last_rc) begin
          fail($sformatf("MB_STATUS return code: expected 0x%02h, seen 0x%02h", mb_last_rc,
                         data[15:8]));
        end
        return;
      end

      // Check and apply the command
      allowed = '{default: 0};
      mb_expect(allowed);
      mb_active = 1'b0;
      mb_last_known = 1'b1;
      mb_last_rc = data[15:8];
      if (!allowed[data[15:8]]) begin
        string text;
        text = "";
        for (int rc = 0; rc < 256; rc++) begin
          if (allowed[rc]) text = {text, $sformatf(" 0x%02h", rc)};
        end
        fail($sformatf("mailbox command 0x%02h arg0 %0d arg1 %0d: expected return code%s, seen 0x%02h",
                       mb_snapshot[0][7:0], mb_snapshot[1], mb_snapshot[2], text, data[15:8]));
      end
      mb_apply(data[15:8]);
    endfunction

    function void mb_apply(bit [7:0] rc);
      bit [7:0] command;
      longint   first;
      longint   last;
      command = mb_snapshot[0][7:0];
      first = longint'(mb_snapshot[1]);
      last = first + longint'(mb_snapshot[2]) - 1;

      // Clear the doorbell marks
      if (feature_dc && (command == MB_ADD_EXTENT || command == MB_RELEASE_EXTENT)) begin
        for (longint e = first; e <= last && e < longint'(total_extents); e++) begin
          if (extents[e].pending > 0) extents[e].pending--;
        end
      end
      if (command == MB_GET_EXTENT && rc == MB_RC_OK) begin
        mb_result_known = 1'b1;
        mb_result_extent = int'(first);
      end
      if (rc != MB_RC_OK) return;

      if (command == MB_ADD_EXTENT) begin
        epoch_count++;
        for (longint e = first; e <= last; e++) begin
          extents[e].state = REF_ALLOCATED;
          extents[e].hosts = mb_snapshot[3][7:0];
          extents[e].shared = mb_snapshot[4][0];
          extents[e].known_free = 1'b0;
          extents[e].seen_sanitizing = 1'b0;
          extents[e].zero_epoch = epoch_count;
          extents[e].zeroed.delete();
        end
      end else if (command == MB_RELEASE_EXTENT) begin
        for (longint e = first; e <= last; e++) begin
          extents[e].state = REF_RELEASED;
          extents[e].hosts = '0;
          extents[e].known_free = 1'b0;
          extents[e].seen_sanitizing = 1'b0;
        end
      end
    endfunction

    // Check GET_EXTENT
    function void mb_result_read(bit [31:0] data);
      lpc_ref_extent ext;
      bit [1:0]      state;
      check_bits(RegMbResult, data, 32'hFFFE_00FC, '0);
      if (!mb_result_known || mb_result_extent < 0) return;
      ext = extents[mb_result_extent];
      state = data[1:0];
      case (ext.state)
        REF_ALLOCATED: begin
          if (state != EXT_ALLOCATED || data[15:8] != ext.hosts || data[16] != ext.shared) begin
            fail($sformatf("GET_EXTENT %0d: expected ALLOCATED hosts 0x%02h shared %0d, seen 0x%08h",
                           mb_result_extent, ext.hosts, ext.shared, data));
          end
        end
        REF_FREE: begin
          if (data[16:0] != 0) begin
            fail($sformatf("GET_EXTENT %0d: expected FREE, seen 0x%08h", mb_result_extent, data));
          end
        end
        default: begin
          if (state == EXT_ALLOCATED
              || (state == EXT_RELEASING && ext.seen_sanitizing)
              || (state == EXT_FREE && !fully_zeroed(ext))
              || data[15:8] != 0 || (state != EXT_FREE && data[16] != ext.shared)
              || (state == EXT_FREE && data[16])) begin
            string states;
            if (fully_zeroed(ext)) states = "SANITIZING or FREE";
            else if (ext.seen_sanitizing) states = "SANITIZING";
            else states = "RELEASING or SANITIZING";
            fail($sformatf("GET_EXTENT %0d: expected %s with mask 0 and shared %0d, seen 0x%08h",
                           mb_result_extent, states, ext.shared, data));
          end
          if (state == EXT_SANITIZING) ext.seen_sanitizing = 1'b1;
          if (state == EXT_FREE) begin
            ext.state = REF_FREE;
            ext.known_free = 1'b1;
            ext.shared = 1'b0;
          end
        end
      endcase
    endfunction

    // End of test

    function int final_check();
      for (int h = 0; h < num_hosts; h++) begin
        foreach (tags[h][tag]) begin
          fail_txn(tags[h][tag], "completion", "one response", "none");
        end
      end

      // An AW may still wait for its W while background zeroing runs
      for (int m = 0; m < num_media; m++) begin
        if (aw_queue[m].size() != 0 || w_queue[m].size() != 0) begin
          $display("[ref] media port %0d: %0d AW and %0d W in flight at the end", m,
                   aw_queue[m].size(), w_queue[m].size());
        end
      end
      $display("[ref] checked %0d reads, %0d writes, %0d denied, %0d media writes, %0d zero writes, %0d media reads, %0d APB reads",
               count_reads, count_writes, count_denied, count_media_writes, count_zero_writes,
               count_media_reads, count_apb_checked);
      if (count_duplicates != 0 || count_same_cycle_reuse != 0) begin
        $display("[ref] %0d duplicate tags dropped, %0d tags reused in the cycle of their response",
                 count_duplicates, count_same_cycle_reuse);
      end
      if (count_unchecked_data != 0) begin
        $display("[ref] %0d reads had bytes of unknown initial content", count_unchecked_data);
      end
      if (feature_sf) begin
        $display("[ref] shared lines: %0d BIREQ, %0d dirty BIRSP, %0d copies granted, %0d writebacks not written, %0d unexpected BIRSP",
                 count_bireq, count_birsp_dirty, count_grants, count_stale_wb,
                 count_unexpected_birsp);
        for (int h = 0; h < num_hosts; h++) begin
          foreach (bi_line_id[h][key]) begin
            fail($sformatf("host %0d: BI id 0x%02h for line 0x%0h never answered", h,
                           bi_line_id[h][key], key));
          end
        end
      end
      $display("[ref] %0d errors", errors);
      return errors;
    endfunction

  endclass

endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
