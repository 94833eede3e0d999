// Credits spent in the cycle of their wire

  // Wait for a host out of REQ credits with requests queued
  task automatic cw_wait_no_req_credit(input int h, input int cycles, output bit stalled);
    int unsigned quiet = 0;
    stalled = 1'b0;
    for (int waited = 0; waited < 20000; waited++) begin
      if (hosts[h].req_credits_held == 0 && hosts[h].issue_q.size() != 0) quiet++;
      else quiet = 0;
      if (quiet >= cycles) begin
        stalled = 1'b1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // REQ sent on the credit wire after a stall behind port 0
  task automatic test_req_on_credit();
    int               h = 0;
    int               tags[$];
    int               tag;
    int unsigned      reads = 160;
    longint unsigned  sent_before;
    bit               stalled;

    media_all(40, 40, 0, 1'b1);
    bring_up();
    setup_region(h, 0, 64'h4_0000_0000, 1, 256, 0, 0, 1);
    hosts[h].max_in_flight = 512;
    hosts[h].send_on_credit = 1'b1;

    // Stall port 0 until decode stops
    $display("[%0d] %0d reads of host %0d to port 0 with arready low", cycle, reads, h);
    medias[0].freeze_ar = 1'b1;
    for (int i = 0; i < int'(reads); i++) begin
      host_read(h, hpa_line_t'((64'h4_0000_0000 >> LineOffsetW) + (i % 256)), META_NC, tag);
      tags.push_back(tag);
    end
    cw_wait_no_req_credit(h, 200, stalled);
    tb_check(stalled, $sformatf("host %0d never ran out of REQ credits behind port 0", h));
    $display("[%0d] host %0d holds no REQ credit, %0d requests queued", cycle, h,
             hosts[h].issue_q.size());

    // Let port 0 go
    sent_before = hosts[h].req_on_credit_count;
    medias[0].freeze_ar = 1'b0;
    foreach (tags[i]) begin
      logic [DataW-1:0] data;
      bit               poison;
      bit               ok;
      host_wait(h, tags[i], data, poison, ok);
      tb_check(ok && !poison, $sformatf("read %0d (tag 0x%0h) ok %0d poison %0d", i, tags[i],
                                        ok, poison));
    end
    $display("[%0d] %0d REQs sent in the cycle of their credit", cycle,
             hosts[h].req_on_credit_count - sent_before);
    tb_check(hosts[h].req_on_credit_count - sent_before >= 8,
             $sformatf("only %0d REQs sent in the cycle of their credit",
                       hosts[h].req_on_credit_count - sent_before));
    hosts[h].send_on_credit = 1'b0;
  endtask

  // BIRSP sent on the credit wire after the host ran out of BIRSP credits
  task automatic test_birsp_on_credit();
    int               reader = 0;
    int               writer = (NUM_HOSTS > 1) ? 1 : 0;
    int unsigned      ways = default_ways();
    int unsigned      count = 24;
    int               tags[$];
    logic [DataW-1:0] values[$];
    longint unsigned  sent_before;

    if (!FEATURE_SF || NUM_HOSTS < 2) begin
      tb_fail("birsp_on_credit needs FEATURE_SF and two hosts");
      return;
    end
    media_all(10, 30, 0, 1'b1);
    sf_setup(ways, 1);

    // Fill shared copies on every port
    $display("[%0d] host %0d reads %0d shared lines with RD S", cycle, reader, count);
    for (int i = 0; i < int'(count); i++) begin
      sf_fill(reader, sf_line(reader, i % ways, i / ways), 1'b0);
    end

    // Write every line from another host
    hosts[reader].bi_delay_min = 1;
    hosts[reader].bi_delay_max = 1;
    hosts[reader].send_on_credit = 1'b1;
    sent_before = hosts[reader].birsp_on_credit_count;
    $display("[%0d] host %0d writes the %0d lines", cycle, writer, count);
    for (int i = 0; i < int'(count); i++) begin
      int tag;
      values.push_back(random_line());
      host_write(writer, sf_line(writer, i % ways, i / ways), values[i], tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) begin
      logic [DataW-1:0] unused;
      bit               poison;
      bit               ok;
      host_wait(writer, tags[i], unused, poison, ok);
      tb_check(ok && !poison, $sformatf("write %0d ok %0d poison %0d", i, ok, poison));
    end
    $display("[%0d] %0d BIRSPs sent in the cycle of their credit, %0d BIREQs seen", cycle,
             hosts[reader].birsp_on_credit_count - sent_before, hosts[reader].bireq_seen);
    tb_check(hosts[reader].birsp_on_credit_count - sent_before >= 4,
             $sformatf("only %0d BIRSPs sent in the cycle of their credit",
                       hosts[reader].birsp_on_credit_count - sent_before));
    hosts[reader].send_on_credit = 1'b0;

    // Read the new data back
    for (int i = 0; i < int'(count); i++) begin
      sf_expect_line(reader, sf_line(reader, i % ways, i / ways), values[i], "read after write");
    end
    hosts[reader].bi_delay_min = 0;
    hosts[reader].bi_delay_max = 8;
  endtask
