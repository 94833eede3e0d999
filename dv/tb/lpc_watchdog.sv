// Lena-PMC test cycle watchdog

module lpc_watchdog
  import lpc_tb_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4,
  parameter int unsigned NUM_MEDIA = 8
) (
  input logic   clk,
  input longint cycle
);

  string test_name = "";

  // Move the limit
  function automatic void set_limit(longint cycles);
    watchdog_limit = cycle + cycles;
  endfunction

  always @(posedge clk) begin
    // Flush the log now and then, so a run cut off by a time limit still shows its progress
    if (cycle % 5000 == 0) $fflush();
    if (cycle >= watchdog_limit) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      tb_dump_state(NUM_HOSTS, NUM_MEDIA);
      $display("TEST FAILED %s", test_name);
      $fatal(1, "watchdog");
    end
  end

endmodule
