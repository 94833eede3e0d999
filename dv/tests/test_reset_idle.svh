// Idle power-up with every input at 0

  longint          idle_release_cycle = -1;
  longint unsigned idle_signature;

  // Fold data outputs
  function automatic longint unsigned idle_fold();
    longint unsigned folded = 0;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      folded = {folded[62:0], folded[63]} ^ longint'(media_araddr[m]) ^
               (longint'(media_awaddr[m]) << 20);
      for (int w = 0; w < DataW / 64; w++) folded ^= media_wdata[m][64*w+:64];
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int w = 0; w < DataW / 64; w++) folded ^= host_drs[h].data[64*w+:64];
      folded ^= longint'(host_ndr[h]) ^ (longint'(host_bireq[h]) << 8);
    end
    return folded ^ (longint'(apb_prdata) << 32);
  endfunction

  // Hold every input at 0 from power-up
  // The forces are placed at time 0, before the power-on reset, so the device
  // never sees a BFM output until the test lets it go.
  initial begin : idle_inputs
    string name;
    if ($value$plusargs("TEST=%s", name) && name == "reset_idle") begin
      force host_req_valid = '0;
      force host_req = '0;
      force host_ndr_credit = '0;
      force host_drs_credit = '0;
      force host_bireq_credit = '0;
      force host_birsp_valid = '0;
      force host_birsp = '0;
      force media_awready = '0;
      force media_wready = '0;
      force media_bvalid = '0;
      force media_bid = '0;
      force media_bresp = '0;
      force media_arready = '0;
      force media_rvalid = '0;
      force media_rid = '0;
      force media_rdata = '0;
      force media_rresp = '0;
      force media_rlast = '0;
      force media_ruser = '0;
      force apb_psel = '0;
      force apb_penable = '0;
      force apb_pwrite = '0;
      force apb_paddr = '0;
      force apb_pwdata = '0;
      force apb_pstrb = '0;
      force apb_pprot = '0;
      @(negedge rst_n);
      @(posedge rst_n);
      @(posedge clk);
      idle_release_cycle = cycle;
      idle_signature = idle_fold();
    end
  end

  // Let the BFMs drive the device again
  task automatic idle_release_inputs();
    release host_req_valid;
    release host_req;
    release host_ndr_credit;
    release host_drs_credit;
    release host_bireq_credit;
    release host_birsp_valid;
    release host_birsp;
    release media_awready;
    release media_wready;
    release media_bvalid;
    release media_bid;
    release media_bresp;
    release media_arready;
    release media_rvalid;
    release media_rid;
    release media_rdata;
    release media_rresp;
    release media_rlast;
    release media_ruser;
    release apb_psel;
    release apb_penable;
    release apb_pwrite;
    release apb_paddr;
    release apb_pwdata;
    release apb_pstrb;
    release apb_pprot;
  endtask

  task automatic test_reset_idle();
    int unsigned idle_cycles = 4 * (NUM_MEDIA * MEDIA_EXTENTS + SF_ENTRIES / 16 / NUM_MEDIA);
    int unsigned req_credit_cycles = 0;
    hpa_line_t   line;

    int unsigned credits[MaxHosts][3];

    // Quiet the BFMs behind the forces, so they take nothing the device never sent
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      credits[h] = '{hosts[h].ndr_credits, hosts[h].drs_credits, hosts[h].bireq_credits};
      host_credits(h, 0, 0, 0);
    end
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      medias[m].freeze_aw = 1'b1;
      medias[m].freeze_ar = 1'b1;
    end

    // Idle from the random power-up state
    wait (idle_release_cycle >= 0);
    $display("[%0d] reset released at cycle %0d, data outputs fold to 0x%016h", cycle,
             idle_release_cycle, idle_signature);
    $display("[%0d] idling %0d cycles with every input at 0", cycle, idle_cycles);
    for (int i = 0; i < int'(idle_cycles); i++) begin
      @(posedge clk);
      if (|host_req_credit) req_credit_cycles++;
      tb_check(!(|host_ndr_valid || |host_drs_valid || |host_bireq_valid),
               $sformatf("cycle %0d: response sent to a host without credits", cycle));
    end
    tb_check(req_credit_cycles == REQ_CREDITS,
             $sformatf("%0d cycles with a REQ credit while idle, expected %0d",
                       req_credit_cycles, REQ_CREDITS));

    // Reset again with the BFMs connected and check one write and read
    // The BFMs took credits that the device never saw, so a reset starts them again.
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      host_credits(h, credits[h][0], credits[h][1], credits[h][2]);
    end
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      medias[m].freeze_aw = 1'b0;
      medias[m].freeze_ar = 1'b0;
    end
    idle_release_inputs();
    $display("[%0d] inputs released, reset with the BFMs connected", cycle);
    reset_dut();
    setup_default();
    line = line_at(0, 0, 0, 3);
    shadow_full_write(0, line, random_line());
    check_read(0, line);
    $display("[%0d] reset_idle: write and read after the idle power-up", cycle);
  endtask
