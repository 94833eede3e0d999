// Home response stage

module lpc_home_rsp
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS)
) (
  input logic clk,
  input logic rst_n,

  // Local NDR and DRS
  input  logic                     pipe_rsp_ndr_valid,
  input  ndr_msg_t                 pipe_rsp_ndr,
  output logic     [NUM_HOSTS-1:0] rsp_pipe_ndr_ready,
  input  logic                     pipe_rsp_drs_valid,
  input  drs_msg_t                 pipe_rsp_drs,
  output logic     [NUM_HOSTS-1:0] rsp_pipe_drs_ready,

  // Filled read-buffer slots
  input  logic             buf_rsp_fill_valid,
  input  logic [SlotW-1:0] buf_rsp_fill_slot,
  input  logic [HostW-1:0] buf_rsp_fill_host,
  input  logic [ TagW-1:0] buf_rsp_fill_tag,
  input  logic             buf_rsp_fill_poison,
  input  logic [DataW-1:0] buf_rsp_fill_data,
  output logic             rsp_buf_fill_bypass,

  // Read-buffer read for the DRS
  output logic             rsp_buf_rread_valid,
  output logic [SlotW-1:0] rsp_buf_rread_slot,
  input  logic [DataW-1:0] buf_rsp_rread_data,
  input  logic [ TagW-1:0] buf_rsp_rread_tag,
  input  logic             buf_rsp_rread_poison,

  // Home load level
  input logic [LoadW-1:0] level_rsp_load,

  // Responses to the crossbar
  output logic                     home_xbar_ndr_valid,
  output ndr_msg_t                 home_xbar_ndr,
  input  logic     [NUM_HOSTS-1:0] xbar_home_ndr_ready,
  output logic                     home_xbar_drs_valid,
  output drs_msg_t                 home_xbar_drs,
  input  logic     [NUM_HOSTS-1:0] xbar_home_drs_ready
);

  localparam int unsigned HostIndexW = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int unsigned PipeDepth = 2;
  localparam int unsigned PipeLevelW = $clog2(PipeDepth + 1);
  localparam int unsigned ShortW = TagW + 1;

  typedef enum logic [1:0] {
    STAGE_EMPTY,
    STAGE_FULL,
    STAGE_FILL_READ
  } stage_e;

  typedef enum logic [1:0] {
    SOURCE_READ,
    SOURCE_PIPE,
    SOURCE_NONE
  } source_e;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            poison;
  } short_rsp_t;

  // Pick the first source
  function automatic source_e first_source(source_e first, logic read, logic pipe);
    if (first == SOURCE_PIPE) begin
      return pipe ? SOURCE_PIPE : (read ? SOURCE_READ : SOURCE_NONE);
    end
    return read ? SOURCE_READ : (pipe ? SOURCE_PIPE : SOURCE_NONE);
  endfunction

  logic       [     LoadW-1:0] load_level;

  logic       [ NUM_HOSTS-1:0] ndr_push;
  logic       [ NUM_HOSTS-1:0] ndr_pop;
  logic       [ NUM_HOSTS-1:0] ndr_empty;
  logic       [ NUM_HOSTS-1:0] ndr_ready_q;
  short_rsp_t                  ndr_head         [NUM_HOSTS];
  logic       [ NUM_HOSTS-1:0] ndr_eligible;
  logic       [ NUM_HOSTS-1:0] ndr_grant;
  logic       [HostIndexW-1:0] ndr_index;
  logic                        ndr_any;

  logic       [ NUM_HOSTS-1:0] pipe_drs_push;
  logic       [ NUM_HOSTS-1:0] pipe_drs_pop;
  logic       [ NUM_HOSTS-1:0] pipe_drs_empty;
  logic       [ NUM_HOSTS-1:0] pipe_drs_ready_q;
  short_rsp_t                  pipe_drs_head    [NUM_HOSTS];

  stage_e                      stage_q          [NUM_HOSTS];
  logic       [      TagW-1:0] stage_tag_q      [NUM_HOSTS];
  logic                        stage_poison_q   [NUM_HOSTS];
  logic       [     DataW-1:0] stage_data_q     [NUM_HOSTS];
  logic       [ NUM_HOSTS-1:0] stage_busy;
  logic       [ NUM_HOSTS-1:0] stage_free;
  logic       [ NUM_HOSTS-1:0] stage_empty;
  source_e                     first_q          [NUM_HOSTS];
  source_e                     want             [NUM_HOSTS];
  logic       [ NUM_HOSTS-1:0] want_read;
  logic       [ NUM_HOSTS-1:0] want_pipe;
  logic       [ NUM_HOSTS-1:0] refill_load;

  logic       [ NUM_HOSTS-1:0] drs_eligible;
  logic       [ NUM_HOSTS-1:0] drs_grant;
  logic       [HostIndexW-1:0] drs_index;
  logic                        drs_any;
  logic       [ NUM_HOSTS-1:0] drs_pop;
  stage_e                      drs_stage;
  logic       [     DataW-1:0] drs_stage_data;

  logic       [HostIndexW-1:0] fill_host;
  logic       [ NUM_HOSTS-1:0] bypass_load;
  logic                        read_push;
  logic       [ NUM_HOSTS-1:0] read_nonempty;
  logic       [ NUM_HOSTS-1:0] read_grant;
  logic       [HostIndexW-1:0] read_index;
  logic                        read_any;
  logic       [ NUM_HOSTS-1:0] read_load;

  logic       [ NUM_HOSTS-1:0] pipe_load;

  assign load_level = level_rsp_load;

  // Local queues per host
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_fifo
    logic [PipeLevelW-1:0] ndr_level;
    logic [PipeLevelW-1:0] pipe_drs_level;
    logic                  unused_full;
    logic                  unused_pipe_drs_full;

    assign ndr_push[h]      = pipe_rsp_ndr_valid && (pipe_rsp_ndr.host == HostW'(h));
    assign pipe_drs_push[h] = pipe_rsp_drs_valid && (pipe_rsp_drs.host == HostW'(h));

    lpc_fifo #(
      .WIDTH(ShortW),
      .DEPTH(PipeDepth)
    ) u_ndr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ndr_push[h]),
      .push_data({pipe_rsp_ndr.tag, pipe_rsp_ndr.poison}),
      .pop      (ndr_pop[h]),
      .pop_data (ndr_head[h]),
      .full     (unused_full),
      .empty    (ndr_empty[h]),
      .level    (ndr_level)
    );

    lpc_fifo #(
      .WIDTH(ShortW),
      .DEPTH(PipeDepth)
    ) u_drs_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pipe_drs_push[h]),
      .push_data({pipe_rsp_drs.tag, pipe_rsp_drs.poison}),
      .pop      (pipe_drs_pop[h]),
      .pop_data (pipe_drs_head[h]),
      .full     (unused_pipe_drs_full),
      .empty    (pipe_drs_empty[h]),
      .level    (pipe_drs_level)
    );

    // Register room flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ndr_ready_q[h]      <= 1'b0;
        pipe_drs_ready_q[h] <= 1'b0;
      end else begin
        ndr_ready_q[h]      <= (ndr_level + PipeLevelW'(ndr_push[h]) -
                                PipeLevelW'(ndr_pop[h])) < PipeLevelW'(PipeDepth);
        pipe_drs_ready_q[h] <= (pipe_drs_level + PipeLevelW'(pipe_drs_push[h]) -
                                PipeLevelW'(pipe_drs_pop[h])) < PipeLevelW'(PipeDepth);
      end
    end
  end

  assign rsp_pipe_ndr_ready = ndr_ready_q;
  assign rsp_pipe_drs_ready = pipe_drs_ready_q;

  // Send one NDR
  assign ndr_eligible = ~ndr_empty & xbar_home_ndr_ready;

  lpc_rr_arb #(
    .N(NUM_HOSTS)
  ) u_ndr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (ndr_eligible),
    .advance    (1'b1),
    .grant      (ndr_grant),
    .grant_valid(ndr_any),
    .grant_index(ndr_index)
  );

  assign ndr_pop              = ndr_grant;
  assign home_xbar_ndr_valid  = ndr_any;
  assign home_xbar_ndr.host   = HostW'(ndr_index);
  assign home_xbar_ndr.tag    = ndr_head[ndr_index].tag;
  assign home_xbar_ndr.poison = ndr_head[ndr_index].poison;
  assign home_xbar_ndr.load   = load_level;

  // Send one staged DRS
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_busy
    assign stage_busy[h] = (stage_q[h] != STAGE_EMPTY);
  end

  assign drs_eligible = stage_busy & xbar_home_drs_ready;

  lpc_rr_arb #(
    .N(NUM_HOSTS)
  ) u_drs_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (drs_eligible),
    .advance    (1'b1),
    .grant      (drs_grant),
    .grant_valid(drs_any),
    .grant_index(drs_index)
  );

  assign drs_pop   = drs_grant;
  assign drs_stage = stage_q[drs_index];

  // Send from the RAM output
  always_comb begin
    drs_stage_data = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (drs_grant[h]) begin
        drs_stage_data = drs_stage_data | stage_data_q[h];
      end
    end
  end

  always_comb begin
    home_xbar_drs_valid  = drs_any;
    home_xbar_drs.host   = HostW'(drs_index);
    home_xbar_drs.tag    = stage_tag_q[drs_index];
    home_xbar_drs.poison = stage_poison_q[drs_index];
    home_xbar_drs.load   = load_level;
    home_xbar_drs.data   = drs_stage_data;
    if (drs_stage == STAGE_FILL_READ) begin
      home_xbar_drs.tag    = buf_rsp_rread_tag;
      home_xbar_drs.poison = buf_rsp_rread_poison;
      home_xbar_drs.data   = buf_rsp_rread_data;
    end
  end

  // Refill empty stages in turn
  // The choice uses registered state only, so the RAM read addresses start early.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_want
    assign stage_empty[h] = !stage_busy[h];
    assign want[h] = stage_empty[h] ? first_source(
      first_q[h], read_nonempty[h], !pipe_drs_empty[h]
    ) : SOURCE_NONE;
    assign want_read[h] = (want[h] == SOURCE_READ);
    assign want_pipe[h] = (want[h] == SOURCE_PIPE);

    // Rotate the first source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_q[h] <= SOURCE_READ;
      end else if (refill_load[h]) begin
        first_q[h] <= read_load[h] ? SOURCE_PIPE : SOURCE_READ;
      end
    end
  end

  assign refill_load = read_load | pipe_load;

  // Bypass R data into a stage
  // Only a free stage that is not refilled this cycle takes it.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_free
    assign stage_free[h] = (!stage_busy[h] || drs_pop[h]) && !refill_load[h];
  end

  assign fill_host = HostIndexW'(buf_rsp_fill_host);
  assign bypass_load         = (buf_rsp_fill_valid && stage_free[fill_host]) ?
                               NUM_HOSTS'(1) << fill_host : '0;
  assign rsp_buf_fill_bypass = (bypass_load != '0);
  assign read_push = buf_rsp_fill_valid && !rsp_buf_fill_bypass;

  lpc_linked_fifos #(
    .KEYS (NUM_HOSTS),
    .NODES(READ_BUF_SLOTS)
  ) u_read_lists (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(read_push),
    .push_key  (fill_host),
    .push_node (buf_rsp_fill_slot),
    .pop_valid (read_any),
    .pop_key   (read_index),
    .pop_node  (rsp_buf_rread_slot),
    .nonempty  (read_nonempty)
  );

  // Read one listed slot
  lpc_rr_arb #(
    .N(NUM_HOSTS)
  ) u_read_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (want_read),
    .advance    (1'b1),
    .grant      (read_grant),
    .grant_valid(read_any),
    .grant_index(read_index)
  );

  assign read_load           = read_grant;
  assign rsp_buf_rread_valid = read_any;

  // Zero-data responses from the pipeline
  assign pipe_load           = want_pipe;
  assign pipe_drs_pop        = pipe_load;

  // Advance each stage
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[h] <= STAGE_EMPTY;
      end else if (bypass_load[h] || pipe_load[h]) begin
        stage_q[h] <= STAGE_FULL;
      end else if (read_load[h]) begin
        stage_q[h] <= STAGE_FILL_READ;
      end else if (drs_pop[h]) begin
        stage_q[h] <= STAGE_EMPTY;
      end else if (stage_q[h] != STAGE_EMPTY) begin
        stage_q[h] <= STAGE_FULL;
      end
    end

    always_ff @(posedge clk) begin
      if (bypass_load[h]) begin
        stage_tag_q[h]    <= buf_rsp_fill_tag;
        stage_poison_q[h] <= buf_rsp_fill_poison;
        stage_data_q[h]   <= buf_rsp_fill_data;
      end else if (pipe_load[h]) begin
        stage_tag_q[h]    <= pipe_drs_head[h].tag;
        stage_poison_q[h] <= pipe_drs_head[h].poison;
        stage_data_q[h]   <= '0;
      end else if (!drs_pop[h] && (stage_q[h] == STAGE_FILL_READ)) begin
        stage_tag_q[h]    <= buf_rsp_rread_tag;
        stage_poison_q[h] <= buf_rsp_rread_poison;
        stage_data_q[h]   <= buf_rsp_rread_data;
      end
    end
  end

  // Unused local fields and hosts
  logic unused_fields;
  assign unused_fields = (^pipe_rsp_ndr.load) ^ (^pipe_rsp_drs.load) ^ (^pipe_rsp_drs.data) ^
                         (^buf_rsp_fill_host);

endmodule
