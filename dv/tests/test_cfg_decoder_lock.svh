// CONTROL writes to a locked decoder

  // Apply the action table to a committed decoder
  function automatic void cfgt_lock_action(input bit commit, input bit lock,
                                           inout bit locked, inout dec_status_e status);
    if (locked) begin
      if (!commit) status = DEC_ST_LOCKED;
    end else if (commit && lock) begin
      locked = 1'b1;
      status = DEC_ST_OK;
    end
  endfunction

  // Write CONTROL and check the decoder at once
  task automatic cfgt_lock_step(input int h, input int d, input logic [1:0] control,
                                inout bit locked, inout dec_status_e status,
                                inout int unsigned step);
    logic [31:0] expected;
    hpa_line_t   line = hpa_line_t'((dec_info[h][d].hpa_base >> LineOffsetW) + step);
    string       what = $sformatf("CONTROL = %0d, step %0d", control, step);
    logic [DataW-1:0] data = cfgt_pattern(40 + step, line);

    cfg_write(dec_reg(h, d, DecControl), {30'b0, control});
    cfgt_lock_action(control[0], control[1], locked, status);
    expected = {20'b0, 4'(status), 5'b0, 1'b0, locked, 1'b1};
    cfgt_expect_reg(dec_reg(h, d, DecStatus), expected, 32'h0000_0F07, what);
    cfgt_expect_reg(dec_reg(h, d, DecControl), {30'b0, locked, 1'b1}, '1, what);
    $display("[%0d] %s: DEC_STATUS expected 0x%03h", cycle, what, expected[11:0]);

    // Check decode through the decoder
    cfgt_write_expect(h, line, data, 1'b0, what);
    cfgt_read_expect(h, line, data, 1'b0, what);
    step++;
  endtask

  task automatic test_cfg_decoder_lock();
    int               h = 0;
    int               d = 0;
    int unsigned      t[MaxWays];
    longint unsigned  e = EXTENT_BYTES;
    longint unsigned  base = 64'h2_0000_0000;
    dec_status_e      status;
    dec_status_e      expected_status;
    bit               locked;
    int unsigned      step = 0;
    logic [1:0]       sequence_values[$] = '{2'd0, 2'd1, 2'd3, 2'd2, 2'd3, 2'd1, 2'd0, 2'd3};

    bring_up();
    cfgt_targets(0, t);
    if (FEATURE_DC) cfgt_add(t[0] * MEDIA_EXTENTS, 1, MaxHosts'(1) << h, 1'b0);

    // Commit with lock
    $display("[%0d] commit and lock decoder %0d of host %0d", cycle, d, h);
    cfgt_decoder(h, d, base, e, 0, WAYS_1, GRAN_256B, t, 1'b1, status);
    tb_check(status == DEC_ST_OK, $sformatf("commit with lock returned %s", status.name()));
    cfgt_expect_reg(dec_reg(h, d, DecStatus), 32'h003, 32'h0000_0F07, "after CONTROL = 3");
    locked = 1'b1;
    expected_status = DEC_ST_OK;

    // Walk the CONTROL values
    foreach (sequence_values[i]) begin
      cfgt_lock_step(h, d, sequence_values[i], locked, expected_status, step);
    end
    $display("[%0d] cfg_decoder_lock: %0d CONTROL writes checked", cycle, step);
  endtask
