// Register map dump

  localparam int unsigned MapWords = 1 << 14;

  // Transfer held through reset
  task automatic regmap_transfer(input bit write, input logic [15:0] addr,
                                 output logic [31:0] rdata, output bit slverr);
    @(negedge clk);
    manual_apb = 1'b1;
    rst_n = 1'b0;
    manual_phase(1'b1, 1'b0, write, addr, 32'hFFFF_FFFF);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    manual_phase(1'b1, 1'b1, write, addr, 32'hFFFF_FFFF);
    #1;
    manual_wait_ready(1, $sformatf("transfer at %h after reset", addr));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    manual_phase(1'b0, 1'b0, 1'b0, '0, '0);
  endtask

  // Read back at once
  task automatic regmap_read_next(input logic [15:0] addr, output logic [31:0] rdata,
                                  output bit slverr);
    manual_phase(1'b1, 1'b0, 1'b0, addr, '0);
    @(negedge clk);
    manual_phase(1'b1, 1'b1, 1'b0, addr, '0);
    #1;
    manual_wait_ready(1, $sformatf("read back of %h", addr));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    manual_phase(1'b0, 1'b0, 1'b0, '0, '0);
  endtask

  // Dump one enumeration
`define LPC_DUMP_CODES(TYPE) \
    begin \
      TYPE code; \
      code = code.first(); \
      forever begin \
        $fdisplay(file, "code %s 0x%08h", code.name(), code); \
        if (code == code.last()) break; \
        code = code.next(); \
      end \
    end

  // Write the build parameters, the first read after reset of every mapped
  // address, and what each mapped address reads after a write of all ones
  task automatic dump_registers(input string path);
    int          file;
    logic [15:0] mapped[$];
    logic [31:0] data;
    bit          slverr;

    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    $display("regmap: writing the register map to %s", path);

    // Keep the home models from taking ops, so the resets leave them unchanged
    cfg_ready_pct = 0;
    bg_ready_pct  = 0;

    $fdisplay(file, "param NUM_HOSTS %0d", NUM_HOSTS);
    $fdisplay(file, "param NUM_MEDIA %0d", NUM_MEDIA);
    $fdisplay(file, "param NUM_DECODERS %0d", NUM_DECODERS);
    $fdisplay(file, "param MEDIA_EXTENTS %0d", MEDIA_EXTENTS);
    $fdisplay(file, "param EXTENT_SHIFT %0d", EXTENT_SHIFT);
    $fdisplay(file, "param TRACKER_ENTRIES %0d", TRACKER_ENTRIES);
    $fdisplay(file, "param SF_ENTRIES %0d", SF_ENTRIES);
    $fdisplay(file, "param MEDIA_ID_WIDTH %0d", MEDIA_ID_WIDTH);
    $fdisplay(file, "param READ_BUF_SLOTS %0d", READ_BUF_SLOTS);
    $fdisplay(file, "param FEATURE_SF %0d", FEATURE_SF);
    $fdisplay(file, "param FEATURE_DC %0d", FEATURE_DC);
    $fdisplay(file, "param FEATURE_SCRUB %0d", FEATURE_SCRUB);
    $fdisplay(file, "param FEATURE_QOS_REG %0d", FEATURE_QOS_REG);

    // Dump the package codes
    `LPC_DUMP_CODES(ways_e)
    `LPC_DUMP_CODES(gran_e)
    `LPC_DUMP_CODES(extent_state_e)
    `LPC_DUMP_CODES(mb_command_e)
    `LPC_DUMP_CODES(mb_rc_e)
    `LPC_DUMP_CODES(dec_status_e)
    `LPC_DUMP_CODES(err_source_e)
    `LPC_DUMP_CODES(err_type_e)

    // First read of every address
    /*verilator unroll_disable*/
    for (int unsigned w = 0; w < MapWords; w++) begin
      regmap_transfer(1'b0, 16'(4 * w), data, slverr);
      if (!slverr) begin
        mapped.push_back(16'(4 * w));
        $fdisplay(file, "read 0x%04h 0x%08h", 16'(4 * w), data);
      end else if (data !== '0) begin
        fail($sformatf("unmapped %h reads %h", 16'(4 * w), data));
      end
      if (w % 4096 == 4095) begin
        $display("regmap: read %0d of %0d addresses, %0d mapped", w + 1, MapWords,
                 mapped.size());
      end
    end

    // Write ones, read back
    foreach (mapped[i]) begin
      bit write_error;
      regmap_transfer(1'b1, mapped[i], data, write_error);
      regmap_read_next(mapped[i], data, slverr);
      if (slverr) begin
        fail($sformatf("mapped %h gives PSLVERR on its read back", mapped[i]));
      end
      if (write_error) begin
        $fdisplay(file, "ones 0x%04h 0x%08h slverr", mapped[i], data);
      end else begin
        $fdisplay(file, "ones 0x%04h 0x%08h", mapped[i], data);
      end
    end
    $display("regmap: wrote all ones to %0d mapped addresses", mapped.size());

    @(negedge clk);
    manual_apb = 1'b0;
    $fdisplay(file, "end");
    $fclose(file);
  endtask

`undef LPC_DUMP_CODES
