// Isolation test monitors

  // Media reads per host
  bit          qh_watch;
  int          qh_owner_q[MaxMedia][1 << MEDIA_ID_WIDTH][$];
  int unsigned qh_reads[MaxHosts][MaxMedia];
  int unsigned qh_reads_max[MaxHosts][MaxMedia];
  int unsigned qh_ars[MaxHosts][MaxMedia];

  // Owner of a local line
  function automatic int qh_owner(longint line);
    longint extent = line >> (EXTENT_SHIFT - LineOffsetW);
    longint owner = extent / longint'(default_extents());
    return (owner < longint'(NUM_HOSTS)) ? int'(owner) : -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MaxMedia; m++) begin
        for (int id = 0; id < (1 << MEDIA_ID_WIDTH); id++) qh_owner_q[m][id].delete();
      end
      qh_reads = '{default: 0};
    end else if (qh_watch) begin
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        // Retire at R, count at AR
        if (media_rvalid[m] && media_rready[m] === 1'b1 &&
            qh_owner_q[m][media_rid[m]].size() != 0) begin
          automatic int owner = qh_owner_q[m][media_rid[m]].pop_front();
          if (owner >= 0) qh_reads[owner][m]--;
        end
        if (media_arvalid[m] && media_arready[m] === 1'b1) begin
          automatic int owner = qh_owner(longint'(media_araddr[m]) >> LineOffsetW);
          qh_owner_q[m][media_arid[m]].push_back(owner);
          if (owner >= 0) begin
            qh_ars[owner][m]++;
            qh_reads[owner][m]++;
            if (qh_reads[owner][m] > qh_reads_max[owner][m]) begin
              qh_reads_max[owner][m] = qh_reads[owner][m];
            end
          end
        end
      end
    end
  end

  // Handshakes at the watched port
  int          bg_port = -1;
  int          bg_host = 0;
  longint      bg_zero_first;
  longint      bg_zero_lines;
  longint      bg_scrub_count;
  longint      bg_read_count;
  longint      bg_zero_count;
  int          bg_line_tag[longint];
  longint      bg_req_cycle[int];
  longint      bg_snap_scrub[int];
  longint      bg_snap_read[int];
  longint      bg_snap_zero[int];
  bit          bg_flagged[int];
  longint      bg_max_scrub;
  longint      bg_max_zero;
  longint      bg_max_read;
  longint      bg_max_wait;
  int          bg_granted;
  int          bg_late;

  // Background ops past one read
  function automatic longint bg_scrub_bound(longint reads);
    return longint'(HOME_ENTRIES) + 6 + reads / 32;
  endfunction

  function automatic longint bg_zero_bound(longint scrubs, longint reads);
    return longint'(HOME_ENTRIES) + 10 + scrubs + reads;
  endfunction

  always @(posedge clk) begin
    if (rst_n && bg_port >= 0) begin
      automatic bit     ar = media_arvalid[bg_port] && media_arready[bg_port] === 1'b1;
      automatic bit     aw = media_awvalid[bg_port] && media_awready[bg_port] === 1'b1;
      automatic longint ar_line = longint'(media_araddr[bg_port]) >> LineOffsetW;
      automatic longint aw_line = longint'(media_awaddr[bg_port]) >> LineOffsetW;

      // Close a host read at AR
      if (ar && bg_line_tag.exists(ar_line)) begin
        automatic int     tag = bg_line_tag[ar_line];
        automatic longint scrubs = bg_scrub_count - bg_snap_scrub[tag];
        automatic longint reads = bg_read_count - bg_snap_read[tag];
        automatic longint zeros = bg_zero_count - bg_snap_zero[tag];
        if (scrubs > bg_max_scrub) bg_max_scrub = scrubs;
        if (zeros > bg_max_zero) bg_max_zero = zeros;
        if (reads > bg_max_read) bg_max_read = reads;
        if (cycle - bg_req_cycle[tag] > bg_max_wait) bg_max_wait = cycle - bg_req_cycle[tag];
        if (!bg_flagged[tag] && (scrubs > bg_scrub_bound(reads) ||
                                 zeros > bg_zero_bound(scrubs, reads))) begin
          bg_late++;
          tb_fail($sformatf("media %0d: host %0d read tag 0x%03x from cycle %0d granted at cycle %0d after %0d scrub reads, %0d zero writes and %0d host reads, bounds %0d and %0d",
                            bg_port, bg_host, tag, bg_req_cycle[tag], cycle, scrubs, zeros,
                            reads, bg_scrub_bound(reads), bg_zero_bound(scrubs, reads)));
        end
        bg_granted++;
        bg_line_tag.delete(ar_line);
        bg_req_cycle.delete(tag);
        bg_snap_scrub.delete(tag);
        bg_snap_read.delete(tag);
        bg_snap_zero.delete(tag);
        bg_flagged.delete(tag);
        bg_read_count++;
      end else if (ar) begin
        bg_scrub_count++;
      end
      if (aw && aw_line >= bg_zero_first && aw_line < bg_zero_first + bg_zero_lines) begin
        bg_zero_count++;
      end

      // Flag overdue host reads
      foreach (bg_req_cycle[tag]) begin
        automatic longint scrubs = bg_scrub_count - bg_snap_scrub[tag];
        automatic longint reads = bg_read_count - bg_snap_read[tag];
        automatic longint zeros = bg_zero_count - bg_snap_zero[tag];
        if (!bg_flagged[tag] && (scrubs > bg_scrub_bound(reads) ||
                                 zeros > bg_zero_bound(scrubs, reads))) begin
          bg_flagged[tag] = 1'b1;
          bg_late++;
          tb_fail($sformatf("media %0d: host %0d read tag 0x%03x from cycle %0d still waits at cycle %0d after %0d scrub reads, %0d zero writes and %0d host reads, bounds %0d and %0d",
                            bg_port, bg_host, tag, bg_req_cycle[tag], cycle, scrubs, zeros,
                            reads, bg_scrub_bound(reads), bg_zero_bound(scrubs, reads)));
        end
      end

      // Open a host read at REQ
      if (host_req_valid[bg_host] && host_req[bg_host].opcode == OP_RD) begin
        automatic int              port;
        automatic longint unsigned local_addr;
        automatic int              tag = int'(host_req[bg_host].tag);
        if (decode_hpa(bg_host, longint'(host_req[bg_host].addr) << LineOffsetW, port,
                       local_addr) && port == bg_port) begin
          bg_line_tag[longint'(local_addr >> LineOffsetW)] = tag;
          bg_req_cycle[tag] = cycle;
          bg_snap_scrub[tag] = bg_scrub_count;
          bg_snap_read[tag] = bg_read_count;
          bg_snap_zero[tag] = bg_zero_count;
          bg_flagged[tag] = 1'b0;
        end
      end
    end
  end
