// Release past the drain queue

  task automatic test_cfg_release_drain();
    int                  h = 0;
    int unsigned         extents = 6;
    int unsigned         t[MaxWays];
    longint unsigned     e = EXTENT_BYTES;
    longint unsigned     base = 64'h1_0000_0000;
    hpa_line_t           first_line[$];
    int                  tags[$];
    hpa_line_t           addrs[$];
    int                  tag;
    bit                  ok;
    bit                  poison;
    logic [DataW-1:0]    data;
    longint unsigned     ar_before;
    int unsigned         seen;

    if (!FEATURE_DC) begin
      tb_fail("cfg_release_drain needs FEATURE_DC");
      return;
    end
    bring_up();

    // Map and fill six extents
    cfgt_targets(0, t);
    cfgt_decoder_ok(h, 0, base, extents * e, 0, WAYS_1, GRAN_256B, t);
    cfgt_add(0, extents, 1, 1'b0);
    for (int x = 0; x < int'(extents); x++) begin
      first_line.push_back(hpa_line_t'((base + x * e) >> LineOffsetW));
      for (int i = 0; i < 2; i++) begin
        cfgt_write_expect(h, first_line[x] + hpa_line_t'(i), cfgt_pattern(1, first_line[x] + i),
                          1'b0, "fill");
      end
    end

    // Hold reads at slow media
    media_latency(0, 600, 600);
    ar_before = medias[0].ar_count;
    for (int x = 0; x < int'(extents); x++) begin
      for (int i = 0; i < 2; i++) begin
        host_read(h, first_line[x] + hpa_line_t'(i), META_NC, tag);
        tags.push_back(tag);
        addrs.push_back(first_line[x] + hpa_line_t'(i));
      end
    end
    while (medias[0].ar_count < ar_before + 2 * extents) @(posedge clk);
    $display("[%0d] %0d reads at media, releasing %0d extents of port 0", cycle, 2 * extents,
             extents);

    // Release all six
    cfgt_release(0, extents);
    $display("[%0d] release command done", cycle);

    // Early reads return data
    foreach (tags[i]) begin
      host_wait(h, tags[i], data, poison, ok);
      tb_check(ok && !poison && data == cfgt_pattern(1, addrs[i]),
               $sformatf("read accepted before the release, hpa 0x%013h: poison %0d data %016h..",
                         longint'(addrs[i]) << LineOffsetW, poison, data[63:0]));
    end
    $display("[%0d] reads accepted before the release served", cycle);

    // Every extent FREE and closed
    media_latency(0, 40, 40);
    for (int x = 0; x < int'(extents); x++) begin
      cfgt_wait_free_ordered(x, seen);
      cfgt_read_expect(h, first_line[x], '0, 1'b1, "old owner after FREE");
    end
    $display("[%0d] cfg_release_drain done", cycle);
  endtask
