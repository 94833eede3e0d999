// Home read-buffer quotas

module lpc_home_rbuf_quota
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned READ_BUF_SLOTS = 64
) (
  input logic                          clk,
  input logic                          rst_n,
  input qos_host_cfg_t [NUM_HOSTS-1:0] regs_home_qos,

  // Heads popped
  input logic    [NUM_HOSTS-1:0] arb_rquota_pop,
  input opcode_e [NUM_HOSTS-1:0] xbar_rquota_opcode,

  // Slots given back
  input logic [NUM_HOSTS-1:0] buf_rquota_fill_free,
  input logic [NUM_HOSTS-1:0] buf_rquota_read_free,

  // Slotless DRS from the tracker
  input logic             trk_rquota_drs_valid,
  input logic [HostW-1:0] trk_rquota_drs_host,

  // Full flags
  output logic [NUM_HOSTS-1:0] rquota_arb_full
);

  localparam int unsigned FreeW = 2;

  logic [NUM_HOSTS-1:0]                 read_take;
  logic [NUM_HOSTS-1:0]                 read_drop;
  logic [NUM_HOSTS-1:0][     FreeW-1:0] read_free_q;
  logic                                 unused_background_full;
  logic [NUM_HOSTS-1:0][RbufQuotaW-1:0] cfg_quota;
  logic [NUM_HOSTS-1:0][RbufQuotaW-1:0] cfg_reserve;

  // Decode the events per host
  // A read holds its room from the take until its slot is given back, or until
  // the tracker forms its DRS when it never took one.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_event
    assign read_take[h] = arb_rquota_pop[h] && (xbar_rquota_opcode[h] == OP_RD);
    assign read_drop[h] = trk_rquota_drs_valid && (trk_rquota_drs_host == HostW'(h));
  end

  // Register the room given back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_free_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        read_free_q[h] <= FreeW'(buf_rquota_fill_free[h]) + FreeW'(buf_rquota_read_free[h]) +
                          FreeW'(read_drop[h]);
      end
    end
  end

  // Share the read-buffer slots
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cfg
    assign cfg_quota[h]   = regs_home_qos[h].rbuf_quota;
    assign cfg_reserve[h] = regs_home_qos[h].rbuf_reserve;
  end

  lpc_home_reserve #(
    .NUM_HOSTS    (NUM_HOSTS),
    .CAPACITY     (READ_BUF_SLOTS),
    .LIMIT_W      (RbufQuotaW),
    .FREE_W       (FreeW),
    .RESERVE_RESET(reserve_reset(READ_BUF_SLOTS, NUM_HOSTS))
  ) u_reserve (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_quota      (cfg_quota),
    .cfg_reserve    (cfg_reserve),
    .unit_take      (read_take),
    .unit_free      (read_free_q),
    .background_take(1'b0),
    .background_free('0),
    .reserve_full   (rquota_arb_full),
    .background_full(unused_background_full)
  );

  // Unused tracker limits and background flag
  // Scrub reads take no slot, so the background class stays empty.
  logic unused_rquota_cfg;
  assign unused_rquota_cfg = ^{regs_home_qos[NUM_HOSTS-1].tracker_quota,
                               regs_home_qos[NUM_HOSTS-1].tracker_reserve,
                               regs_home_qos[NUM_HOSTS-1].weight,
                               unused_background_full};

endmodule
