// Register map against the C header

  // Access types of the interface specification. A clamped register stores a
  // bounded value. Write-only registers and those that start an action are
  // written only with zero, which the specification makes a write that starts
  // nothing.
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_CLAMPED,
    ACCESS_W1C,
    ACCESS_WO,
    ACCESS_ACTION
  } reg_access_e;

  localparam int unsigned AccessTypes = 6;

  // Every window of the map lies below 0x2000, so the addresses above it are sampled
  localparam int unsigned HeaderMapWords = 1 << 14;
  localparam int unsigned HeaderWindowWords = 'h2000 / 4;
  localparam int unsigned HeaderSampleStride = 256;

  // Header registers by offset
  int unsigned hdr_order[$];
  string       hdr_name[int unsigned];
  logic [31:0] hdr_reset[int unsigned];
  logic [31:0] hdr_idle[int unsigned];
  logic [31:0] hdr_ones[int unsigned];
  reg_access_e hdr_access[int unsigned];
  logic [31:0] hdr_code[string];

  // Access type from the tables
  function automatic bit hdr_access_type(input string base, output reg_access_e access);
    case (base)
      "LPC_ID", "LPC_VERSION", "LPC_BUILD_SIZE", "LPC_BUILD_TABLE", "LPC_BUILD_FEATURES",
      "LPC_BUILD_SF", "LPC_STATUS", "LPC_MB_STATUS", "LPC_MB_RESULT", "LPC_ERR_LEVEL",
      "LPC_ERR_RECORD0", "LPC_ERR_RECORD1", "LPC_ERR_RECORD2", "LPC_ERR_DROPS",
      "LPC_CORRECTED", "LPC_SCRUB_STATUS", "LPC_SCRUB_PROGRESS", "LPC_SCRUB_PASSES",
      "LPC_CE_CROSSED", "LPC_CE_COUNT", "LPC_DEC_STATUS":
      access = ACCESS_RO;
      "LPC_SCRATCH", "LPC_IRQ_ENABLE", "LPC_WEIGHT", "LPC_TRACKER_QUOTA", "LPC_RBUF_QUOTA",
      "LPC_REG_CONTROL", "LPC_LEVEL_TRACKER", "LPC_LEVEL_QUEUE", "LPC_MB_COMMAND",
      "LPC_MB_ARG0", "LPC_MB_ARG1", "LPC_MB_ARG2", "LPC_MB_ARG3", "LPC_SCRUB_INTERVAL",
      "LPC_CE_THRESHOLD", "LPC_DEC_HPA_BASE_LO", "LPC_DEC_HPA_BASE_HI", "LPC_DEC_HPA_SIZE_LO",
      "LPC_DEC_HPA_SIZE_HI", "LPC_DEC_DPA_BASE_LO", "LPC_DEC_DPA_BASE_HI", "LPC_DEC_WAYS",
      "LPC_DEC_GRAN", "LPC_DEC_TARGETS_LO", "LPC_DEC_TARGETS_HI":
      access = ACCESS_RW;
      "LPC_REG_RATE", "LPC_TRACKER_RESERVE", "LPC_RBUF_RESERVE": access = ACCESS_CLAMPED;
      "LPC_IRQ_STATUS": access = ACCESS_W1C;
      "LPC_MB_DOORBELL", "LPC_ERR_POP", "LPC_CE_CLEAR": access = ACCESS_WO;
      "LPC_SCRUB_CONTROL", "LPC_DEC_CONTROL": access = ACCESS_ACTION;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Parse a hexadecimal field
  function automatic bit hdr_hex(input string text, input int digits, output logic [31:0] value);
    value = '0;
    if (text.len() != digits + 2 || text.substr(0, 1) != "0x") return 1'b0;
    for (int i = 2; i < text.len(); i++) begin
      byte digit = text[i];
      if (digit >= "0" && digit <= "9") value = {value[27:0], 4'(digit - "0")};
      else if (digit >= "A" && digit <= "F") value = {value[27:0], 4'(digit - "A" + 10)};
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  // Build parameter by name
  function automatic bit hdr_build_value(input string name, output int unsigned value);
    case (name)
      "NUM_HOSTS":       value = NUM_HOSTS;
      "NUM_MEDIA":       value = NUM_MEDIA;
      "NUM_DECODERS":    value = NUM_DECODERS;
      "MEDIA_EXTENTS":   value = MEDIA_EXTENTS;
      "EXTENT_SHIFT":    value = EXTENT_SHIFT;
      "TRACKER_ENTRIES": value = TRACKER_ENTRIES;
      "SF_ENTRIES":      value = SF_ENTRIES;
      "MEDIA_ID_WIDTH":  value = MEDIA_ID_WIDTH;
      "READ_BUF_SLOTS":  value = READ_BUF_SLOTS;
      "FEATURE_SF":      value = FEATURE_SF;
      "FEATURE_DC":      value = FEATURE_DC;
      "FEATURE_SCRUB":   value = FEATURE_SCRUB;
      "FEATURE_QOS_REG": value = FEATURE_QOS_REG;
      default: begin
        value = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  // Read the header listing
  task automatic hdr_read_list(input string path);
    int    file;
    int    number = 0;
    int    params = 0;
    bit    ended = 1'b0;
    string line;
    string absent = "";

    file = $fopen(path, "r");
    if (file == 0) begin
      tb_fail($sformatf("cannot open the header listing %s", path));
      return;
    end
    while ($fgets(line, file) > 0) begin
      string       field[7];
      int          fields = 0;
      logic [31:0] offset;
      logic [31:0] first;
      logic [31:0] reset;
      logic [31:0] idle;
      logic [31:0] ones;
      logic [31:0] code;
      int unsigned value;
      reg_access_e access;
      string       base;
      bit          ok;

      // Split the line
      number++;
      foreach (field[i]) field[i] = "";
      void'($sscanf(line, "%s %s %s %s %s %s %s", field[0], field[1], field[2], field[3],
                    field[4], field[5], field[6]));
      foreach (field[i]) if (field[i] != "") fields++;
      if (ended && fields != 0) begin
        tb_fail($sformatf("%s:%0d: line after the end", path, number));
        continue;
      end
      if (fields == 0) continue;

      // Compare the parameters
      if (field[0] == "param" && fields == 3) begin
        params++;
        if (!hdr_build_value(field[1], value)) begin
          tb_fail($sformatf("%s:%0d: the build has no parameter %s", path, number, field[1]));
        end else begin
          tb_check(field[2] == $sformatf("%0d", value),
                   $sformatf("header listed with %s = %s, the build has %0d", field[1], field[2],
                             value));
        end
      end else if (field[0] == "reg" && fields == 7) begin
        ok = hdr_hex(field[2], 4, offset) && hdr_hex(field[3], 8, reset) &&
             hdr_hex(field[4], 8, first) && hdr_hex(field[5], 8, idle) &&
             (field[6] == "-" || hdr_hex(field[6], 8, ones));
        base = field[1];
        for (int i = 0; i < field[1].len(); i++) begin
          if (field[1][i] == "(") begin
            base = field[1].substr(0, i - 1);
            break;
          end
        end
        if (!ok) begin
          tb_fail($sformatf("%s:%0d: cannot parse: %s", path, number, line));
        end else if (!hdr_access_type(base, access)) begin
          tb_fail($sformatf("%s has no access type in the register tables", field[1]));
        end else if (offset[1:0] != 2'b00 || hdr_name.exists(offset)) begin
          tb_fail($sformatf("%s at 0x%04h is not aligned or repeats an offset", field[1],
                            offset));
        end else begin
          hdr_order.push_back(offset);
          hdr_name[offset] = field[1];
          hdr_reset[offset] = reset;
          hdr_idle[offset] = idle;
          hdr_access[offset] = access;
          if (field[6] != "-") hdr_ones[offset] = ones;
        end
      end else if (field[0] == "absent" && fields == 2) begin
        absent = {absent, " ", field[1]};
      end else if (field[0] == "code" && fields == 3) begin
        if (!hdr_hex(field[2], 8, code)) begin
          tb_fail($sformatf("%s:%0d: cannot parse: %s", path, number, line));
        end else if (hdr_code.exists(field[1])) begin
          tb_fail($sformatf("%s:%0d: code %s is given twice", path, number, field[1]));
        end else begin
          hdr_code[field[1]] = code;
        end
      end else if (field[0] == "end" && fields == 1) begin
        ended = 1'b1;
      end else begin
        tb_fail($sformatf("%s:%0d: cannot parse: %s", path, number, line));
      end
    end
    $fclose(file);
    tb_check(ended, $sformatf("%s has no end line, the listing is cut short", path));
    tb_check(params == 13, $sformatf("%s gives %0d build parameters, not 13", path, params));
    $display("[%0d] regs_header: the header lists %0d registers and %0d codes, left out:%s",
             cycle, hdr_order.size(), hdr_code.size(), absent == "" ? " none" : absent);
  endtask

  // Compare one enumeration with the header codes
`define LPC_HDR_CODES(TYPE) \
    begin \
      TYPE code; \
      code = code.first(); \
      forever begin \
        compared[code.name()] = 1'b1; \
        if (!hdr_code.exists(code.name())) begin \
          tb_fail($sformatf("code %s of the RTL package is not in the header", code.name())); \
        end else begin \
          tb_check(hdr_code[code.name()] == 32'(code), \
                   $sformatf("LPC_%s is 0x%0h in the header and 0x%0h in the RTL package", \
                             code.name(), hdr_code[code.name()], code)); \
        end \
        if (code == code.last()) break; \
        code = code.next(); \
      end \
    end

  // Compare the field codes
  task automatic hdr_compare_codes();
    bit compared[string];
    `LPC_HDR_CODES(ways_e)
    `LPC_HDR_CODES(gran_e)
    `LPC_HDR_CODES(extent_state_e)
    `LPC_HDR_CODES(mb_command_e)
    `LPC_HDR_CODES(mb_rc_e)
    `LPC_HDR_CODES(dec_status_e)
    `LPC_HDR_CODES(err_source_e)
    `LPC_HDR_CODES(err_type_e)
    foreach (hdr_code[name]) begin
      tb_check(compared.exists(name),
               $sformatf("LPC_%s of the header is not a code of the RTL package", name));
    end
    tb_check(hdr_code.size() != 0, "the header listing gives no codes");
    $display("[%0d] regs_header: compared %0d field codes with the RTL package", cycle,
             compared.size());
  endtask

`undef LPC_HDR_CODES

  // Name a PSLVERR mismatch
  function automatic string hdr_slverr(input bit slverr, input bit expected);
    if (slverr == expected) return "";
    if (slverr) return " with PSLVERR";
    return " without PSLVERR";
  endfunction

  // Read and compare a register
  task automatic hdr_expect(input int unsigned offset, input logic [31:0] expected,
                            input string after);
    logic [31:0] value;
    bit          slverr;
    cfg_read_status(16'(offset), value, slverr);
    tb_check(!slverr && value == expected,
             $sformatf("%s at 0x%04h %s: expected 0x%08h, read 0x%08h%s", hdr_name[offset],
                       offset, after, expected, value, hdr_slverr(slverr, 1'b0)));
  endtask

  // Write one register, which must complete without PSLVERR
  task automatic hdr_write(input int unsigned offset, input logic [31:0] data);
    bit slverr;
    cfg_write_status(16'(offset), data, slverr);
    tb_check(!slverr, $sformatf("%s at 0x%04h: write of 0x%08h got PSLVERR", hdr_name[offset],
                                offset, data));
  endtask

  // Write and restore a register
  task automatic hdr_check_access(input int unsigned offset);
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0000};
    logic [31:0] idle = hdr_idle[offset];
    logic [31:0] reset = hdr_reset[offset];
    case (hdr_access[offset])
      ACCESS_RO: begin
        hdr_write(offset, 32'hFFFF_FFFF);
        hdr_expect(offset, idle, "after a write of all ones");
      end
      ACCESS_RW: begin
        if (!hdr_ones.exists(offset)) begin
          tb_fail($sformatf("%s is RW, but the header gives no writable bits", hdr_name[offset]));
          return;
        end
        foreach (patterns[i]) begin
          hdr_write(offset, patterns[i]);
          hdr_expect(offset, patterns[i] & hdr_ones[offset],
                     $sformatf("after a write of 0x%08h", patterns[i]));
        end
        hdr_write(offset, reset);
        hdr_expect(offset, reset, "after a write of its reset value");
      end
      ACCESS_CLAMPED: begin
        if (!hdr_ones.exists(offset)) begin
          tb_fail($sformatf("%s is RW, but the header gives no writable bits", hdr_name[offset]));
          return;
        end
        hdr_write(offset, 32'hFFFF_FFFF);
        hdr_expect(offset, hdr_ones[offset], "after a write of all ones");
        hdr_write(offset, 32'h0000_0000);
        hdr_expect(offset, 32'h0000_0000, "after a write of zero");
        hdr_write(offset, reset);
        hdr_expect(offset, reset, "after a write of its reset value");
      end
      ACCESS_W1C: begin
        hdr_write(offset, 32'h0000_0000);
        hdr_expect(offset, idle, "after a write of zero");
        hdr_write(offset, 32'hFFFF_FFFF);
        hdr_expect(offset, reset, "after a write of all ones");
      end
      default: begin
        hdr_write(offset, 32'h0000_0000);
        hdr_expect(offset, idle, "after a write of zero");
      end
    endcase
  endtask

  task automatic test_regs_header();
    string       path;
    int unsigned addresses = 0;
    int unsigned mapped = 0;
    int unsigned counts[AccessTypes] = '{default: 0};

    // Read the header listing
    if (!$value$plusargs("REG_LIST=%s", path)) begin
      tb_fail("no +REG_LIST given, run the test through scripts/regs_header.py");
      return;
    end
    hdr_read_list(path);
    if (tb_errors != 0 || hdr_order.size() == 0) return;
    hdr_compare_codes();

    // Wait for walk and zeroing
    cfg_wait_ready();
    if (FEATURE_DC) cfg_wait_sanitize_idle();
    $display("[%0d] regs_header: reset walk and zeroing done", cycle);

    // Read every address
    u_watchdog.set_limit(HeaderWindowWords * 16);
    for (int unsigned word = 0; word < HeaderMapWords; word++) begin
      int unsigned offset = 4 * word;
      logic [31:0] value;
      bit          slverr;
      if (word >= HeaderWindowWords && word % HeaderSampleStride != HeaderSampleStride - 1) begin
        continue;
      end
      cfg_read_status(16'(offset), value, slverr);
      addresses++;
      if (hdr_name.exists(offset)) begin
        mapped++;
        tb_check(!slverr && value == hdr_idle[offset],
                 $sformatf("%s at 0x%04h: expected 0x%08h (reset value 0x%08h), read 0x%08h%s",
                           hdr_name[offset], offset, hdr_idle[offset], hdr_reset[offset], value,
                           hdr_slverr(slverr, 1'b0)));
      end else begin
        tb_check(slverr && value == '0,
                 $sformatf("0x%04h is in no register of the header, read 0x%08h%s", offset,
                           value, hdr_slverr(slverr, 1'b1)));
      end
      if (word == HeaderWindowWords - 1 || word == HeaderMapWords - 1) begin
        $display("[%0d] regs_header: read %0d addresses up to 0x%04h, %0d of them registers",
                 cycle, addresses, offset, mapped);
      end
    end
    tb_check(mapped == hdr_order.size(),
             $sformatf("%0d of the %0d registers of the header were read", mapped,
                       hdr_order.size()));

    // Write every register
    u_watchdog.set_limit(hdr_order.size() * 128 + 10000);
    foreach (hdr_order[i]) begin
      hdr_check_access(hdr_order[i]);
      counts[int'(hdr_access[hdr_order[i]])]++;
    end
    $display("[%0d] regs_header: wrote %0d RO, %0d RW, %0d clamped and %0d W1C registers",
             cycle, counts[int'(ACCESS_RO)], counts[int'(ACCESS_RW)], counts[int'(ACCESS_CLAMPED)],
             counts[int'(ACCESS_W1C)]);
    $display("[%0d] regs_header: wrote zero only to %0d WO and %0d action registers", cycle,
             counts[int'(ACCESS_WO)], counts[int'(ACCESS_ACTION)]);

    // Read every register again
    foreach (hdr_order[i]) begin
      int unsigned offset = hdr_order[i];
      hdr_expect(offset, hdr_access[offset] == ACCESS_W1C ? hdr_reset[offset] : hdr_idle[offset],
                 "at the end");
    end
    $display("[%0d] regs_header: %0d registers checked", cycle, hdr_order.size());
  endtask
