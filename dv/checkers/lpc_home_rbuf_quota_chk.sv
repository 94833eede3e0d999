// Read-buffer quota checker

module lpc_home_rbuf_quota_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  parameter  int unsigned FREE_W         = 2,
  localparam int unsigned HeldW          = $clog2(READ_BUF_SLOTS + 1) + 2
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic    [NUM_HOSTS-1:0]            arb_rquota_pop,
  input opcode_e [NUM_HOSTS-1:0]            xbar_rquota_opcode,
  input logic    [NUM_HOSTS-1:0]            buf_rquota_fill_free,
  input logic    [NUM_HOSTS-1:0]            buf_rquota_read_free,
  input logic                               trk_rquota_drs_valid,
  input logic    [    HostW-1:0]            trk_rquota_drs_host,
  input logic    [NUM_HOSTS-1:0][FREE_W-1:0] unit_free
);

  logic [NUM_HOSTS-1:0][ HeldW-1:0] held_q;
  logic [NUM_HOSTS-1:0][ HeldW-1:0] taken;
  logic [NUM_HOSTS-1:0][ HeldW-1:0] returned;
  logic [NUM_HOSTS-1:0][FREE_W-1:0] returned_q;
  logic [     HeldW-1:0]            held_total;

  // Count takes and returns per host
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      taken[h]    = HeldW'(arb_rquota_pop[h] && xbar_rquota_opcode[h] == OP_RD);
      returned[h] = HeldW'(buf_rquota_fill_free[h]) + HeldW'(buf_rquota_read_free[h]) +
                    HeldW'(trk_rquota_drs_valid && trk_rquota_drs_host == HostW'(h));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      returned_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        held_q[h]     <= held_q[h] + taken[h] - returned[h];
        returned_q[h] <= FREE_W'(returned[h]);
      end
    end
  end

  always_comb begin
    held_total = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      held_total += held_q[h];
    end
  end

  // Room is given back only by a host that holds it
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_return_held :
    assert property (@(posedge clk) disable iff (!rst_n) returned[h] <= held_q[h])
    else $error("%m: host %0d gives back %0d slots and holds %0d", h, returned[h], held_q[h]);

    // Returned room reaches the count one cycle later
    a_return_counted :
    assert property (@(posedge clk) disable iff (!rst_n) unit_free[h] == returned_q[h])
    else $error("%m: host %0d frees %0d units, %0d were given back", h, unit_free[h], returned_q[h]);
  end

  // Reads held within the buffer
  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= HeldW'(READ_BUF_SLOTS))
  else $error("%m: %0d reads hold read-buffer room, %0d slots", held_total, READ_BUF_SLOTS);

  a_drs_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rquota_drs_valid |-> int'(trk_rquota_drs_host) < NUM_HOSTS)
  else $error("%m: slotless DRS for host %0d", trk_rquota_drs_host);

endmodule
