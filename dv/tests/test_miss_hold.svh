// Decode misses with held credits

task automatic test_miss_hold();
  longint unsigned  miss_base = 64'h8_0000_0000_0000;
  int               tags[$];
  bit               reads[$];
  int               tag;
  bit               ok;
  bit               poison;
  logic [DataW-1:0] data;
  longint unsigned  done_before;

  // Four NDR and four DRS credits, so that the held credits run out early
  hosts[0].ndr_credits = 4;
  hosts[0].drs_credits = 4;
  media_all(1, 30, 0, 1'b1);
  setup_default();

  // Misses with credits held
  hosts[0].withhold_pct = 100;
  for (int i = 0; i < 24; i++) begin
    hpa_line_t addr = hpa_line_t'((miss_base >> LineOffsetW) + longint'(i));
    host_read(0, addr, META_NC, tag);
    tags.push_back(tag);
    reads.push_back(1'b1);
    host_write(0, addr, random_line(), tag);
    tags.push_back(tag);
    reads.push_back(1'b0);
  end
  $display("[%0d] host 0: 48 decode misses sent with its response credits held", cycle);
  wait_cycles(600);
  done_before = hosts[0].drs_seen;

  // Return the credits
  hosts[0].withhold_pct = 0;
  foreach (tags[i]) begin
    host_wait(0, tags[i], data, poison, ok);
    tb_check(ok && poison && (!reads[i] || data === '0),
             $sformatf("decode miss %0d (%s): ok %0d poison %0d", i, reads[i] ? "read" : "write",
                       ok, poison));
  end
  $display("[%0d] host 0: every miss answered with poison, %0d DRS before the credits returned",
           cycle, done_before);
  hosts_wait_idle();
  $display("[%0d] miss_hold done", cycle);
endtask
