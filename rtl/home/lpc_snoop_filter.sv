// Home snoop filter

module lpc_snoop_filter
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS = 4,
  parameter  int unsigned SF_SETS   = 512,
  parameter  int unsigned LINE_W    = 30,
  localparam int unsigned SetW      = $clog2(SF_SETS),
  localparam int unsigned SfTagW    = (LINE_W > SetW) ? LINE_W - SetW : 1
) (
  input logic clk,
  input logic rst_n,

  output logic sf_pipe_ready,

  // Set read at P1
  input  logic              pipe_sf_read_p1,
  input  logic [LINE_W-1:0] pipe_sf_line_p1,
  output logic              sf_pipe_stall_p1,

  // Decision and set write
  input  logic       pipe_sf_turn_p3,
  input  sf_op_t     pipe_sf_op_p3,
  output sf_result_t sf_pipe_result_p3
);

  typedef struct packed {
    logic                 valid;
    logic [SfTagW-1:0]    tag;
    logic [NUM_HOSTS-1:0] sharers;
    logic                 excl;
    logic                 busy;
    logic                 victim;
  } way_t;

  typedef way_t [SfWays-1:0] set_t;

  localparam int unsigned SetBits = $bits(set_t);
  localparam int unsigned TaggedLineW = SetW + SfTagW;

  // Reset walk
  logic                     init_q;
  logic       [   SetW-1:0] init_set_q;

  // Set-reading stage shadows
  logic                     valid_p2_q;
  logic       [ LINE_W-1:0] line_p2_q;
  logic                     valid_p3_q;
  logic       [ LINE_W-1:0] line_p3_q;
  set_t                     set_p3_q;
  logic       [ SfWays-1:0] hit_p3_q;
  logic       [ SfWays-1:0] free_p3_q;
  logic       [ SfWays-1:0] idle_p3_q;
  logic       [ SfWays-1:0] open_p3_q;
  logic                     write_p4_q;
  logic       [   SetW-1:0] index_p4_q;
  set_t                     set_p4_q;

  logic                     read_go;
  logic       [   SetW-1:0] read_index;
  set_t                     set_p2;
  logic       [SetBits-1:0] ram_rd_data;
  logic                     ram_wr_en;
  logic       [   SetW-1:0] ram_wr_addr;
  logic       [SetBits-1:0] ram_wr_data;

  // P3 decision
  logic                     hit_any;
  logic       [ SfWayW-1:0] hit_way;
  logic                     free_any;
  logic       [ SfWayW-1:0] free_way;
  logic                     victim_any;
  logic       [ SfWayW-1:0] victim_way;
  way_t                     way;
  way_t                     way_new;
  logic       [ SfWayW-1:0] way_index;
  logic                     way_write;
  set_t                     set_new;
  sf_result_t               result;

  // Lowest way and index
  function automatic logic [SfWayW-1:0] lowest_index(logic [SfWays-1:0] value);
    logic [SfWays-1:0] below;
    logic [SfWayW-1:0] index;
    below = '0;
    index = '0;
    for (int unsigned w = 1; w < SfWays; w++) begin
      below[w] = below[w-1] | value[w-1];
    end
    for (int unsigned w = 0; w < SfWays; w++) begin
      index |= (value[w] && !below[w]) ? SfWayW'(w) : '0;
    end
    return index;
  endfunction

  function automatic logic [NUM_HOSTS-1:0] host_bit(logic [HostW-1:0] host);
    logic [NUM_HOSTS-1:0] value;
    value = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      value[h] = (host == HostW'(h));
    end
    return value;
  endfunction

  // Clear every set after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == SetW'(SF_SETS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign sf_pipe_ready = !init_q;

  // Stall on a pending set write
  assign read_index = pipe_sf_line_p1[SetW-1:0];
  assign sf_pipe_stall_p1 = pipe_sf_read_p1 &&
                            (init_q ||
                             (valid_p2_q && (line_p2_q[SetW-1:0] == read_index)) ||
                             (valid_p3_q && (line_p3_q[SetW-1:0] == read_index)) ||
                             (write_p4_q && (index_p4_q == read_index)));
  assign read_go = pipe_sf_read_p1 && !sf_pipe_stall_p1;

  // P2 registers the set at once, and the stall keeps reads off the set written.
  lpc_ram_1r1w #(
    .WIDTH    (SetBits),
    .DEPTH    (SF_SETS),
    .READ_HOLD(1'b0)
  ) u_set_ram (
    .clk    (clk),
    .wr_en  (ram_wr_en),
    .wr_addr(ram_wr_addr),
    .wr_data(ram_wr_data),
    .rd_en  (read_go),
    .rd_addr(read_index),
    .rd_data(ram_rd_data)
  );

  assign ram_wr_en   = init_q || write_p4_q;
  assign ram_wr_addr = init_q ? init_set_q : index_p4_q;
  assign ram_wr_data = init_q ? '0 : SetBits'(set_p4_q);

  // P1 to P2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2_q <= 1'b0;
      valid_p3_q <= 1'b0;
    end else begin
      valid_p2_q <= read_go;
      valid_p3_q <= valid_p2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_p2_q <= '0;
    end else if (read_go) begin
      line_p2_q <= pipe_sf_line_p1;
    end
  end

  // Compare the ways at P2
  assign set_p2 = set_t'(ram_rd_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_p3_q <= '0;
      set_p3_q  <= '0;
      hit_p3_q  <= '0;
      free_p3_q <= '0;
      idle_p3_q <= '0;
      open_p3_q <= '0;
    end else if (valid_p2_q) begin
      line_p3_q <= line_p2_q;
      set_p3_q  <= set_p2;
      for (int unsigned w = 0; w < SfWays; w++) begin
        hit_p3_q[w]  <= set_p2[w].valid &&
                        (set_p2[w].tag == SfTagW'(TaggedLineW'(line_p2_q) >> SetW));
        free_p3_q[w] <= !set_p2[w].valid;
        idle_p3_q[w] <= set_p2[w].valid && !set_p2[w].victim && !set_p2[w].busy;
        open_p3_q[w] <= set_p2[w].valid && !set_p2[w].victim;
      end
    end
  end

  // Pick the ways at P3
  assign hit_any    = |hit_p3_q;
  assign hit_way    = lowest_index(hit_p3_q);
  assign free_any   = |free_p3_q;
  assign free_way   = lowest_index(free_p3_q);
  assign victim_any = |open_p3_q;
  assign victim_way = (|idle_p3_q) ? lowest_index(idle_p3_q) : lowest_index(open_p3_q);

  // Decide the turn
  always_comb begin
    logic     [NUM_HOSTS-1:0] self;
    logic     [NUM_HOSTS-1:0] owner_self;
    logic     [NUM_HOSTS-1:0] others;
    logic                     finish;
    sf_kind_e                 finish_kind;
    logic     [NUM_HOSTS-1:0] finish_self;

    self               = host_bit(pipe_sf_op_p3.host);
    owner_self         = host_bit(pipe_sf_op_p3.owner_host);
    way                = set_p3_q[hit_way];
    way_new            = way;
    way_index          = hit_way;
    way_write          = 1'b0;
    others             = way.sharers & ~self;
    finish             = 1'b0;
    finish_kind        = pipe_sf_op_p3.kind;
    finish_self        = self;

    result             = '0;
    result.tracked     = hit_any;
    result.victim_line = LocalLineW'({set_p3_q[victim_way].tag, line_p3_q[SetW-1:0]});

    case (pipe_sf_op_p3.kind)
      SF_RD_NC, SF_RD_S: begin
        if (hit_any && way.excl && ((way.sharers & self) == '0) && (way.sharers != '0)) begin
          result.targets[NUM_HOSTS-1:0] = way.sharers;
        end else if (hit_any) begin
          finish = 1'b1;
        end
      end
      SF_RD_E, SF_WR: begin
        if (hit_any && (others != '0)) begin
          result.targets[NUM_HOSTS-1:0] = others;
        end else if (hit_any) begin
          finish = 1'b1;
        end
      end
      SF_ZERO: begin
        if (hit_any && (way.sharers != '0)) begin
          result.targets[NUM_HOSTS-1:0] = way.sharers;
        end else if (hit_any) begin
          finish = 1'b1;
        end
      end
      SF_WB: begin
        result.owner = hit_any && way.excl && (way.sharers == self);
        if (result.owner) begin
          way_new.sharers = '0;
          way_new.excl    = 1'b0;
          way_new.valid   = way.victim;
          way_write       = 1'b1;
        end
      end
      SF_EVICT: begin
        if (way.sharers != '0) begin
          result.targets[NUM_HOSTS-1:0] = way.sharers;
        end else begin
          finish = 1'b1;
        end
      end
      default: begin
        // Remove answering hosts, the last one ending the BI phase
        way_new.sharers = way.sharers & ~self;
        way_new.excl    = way.excl && (way_new.sharers != '0);
        way_write       = 1'b1;
        if (pipe_sf_op_p3.last) begin
          way_new.busy = 1'b0;
          finish       = 1'b1;
          finish_kind  = pipe_sf_op_p3.owner_kind;
          finish_self  = owner_self;
        end
      end
    endcase

    // Launch BIs or wait
    if (result.targets != '0) begin
      if (pipe_sf_op_p3.kind == SF_EVICT || pipe_sf_op_p3.bi_ok) begin
        result.bi    = 1'b1;
        way_new.busy = 1'b1;
        way_write    = 1'b1;
      end else begin
        result.targets   = '0;
        result.slot_wait = 1'b1;
      end
    end

    // End turns without BIs
    if (finish) begin
      way_write = 1'b1;
      case (finish_kind)
        SF_RD_S: begin
          way_new.sharers = way_new.sharers | finish_self;
          way_new.excl    = 1'b0;
        end
        SF_RD_E: begin
          way_new.sharers = finish_self;
          way_new.excl    = 1'b1;
        end
        SF_WR: begin
          way_new.sharers = way_new.sharers & finish_self;
          way_new.excl    = 1'b0;
          way_new.valid   = (way_new.sharers != '0) || way.victim;
        end
        SF_ZERO: begin
          way_new.sharers = '0;
          way_new.excl    = 1'b0;
          way_new.valid   = way.victim;
        end
        SF_EVICT: begin
          // Hand over the way
          way_new         = '0;
          way_new.valid   = 1'b1;
          way_new.tag     = SfTagW'(TaggedLineW'(pipe_sf_op_p3.hand_line) >> SetW);
          result.handover = 1'b1;
        end
        default: begin
        end
      endcase
    end

    // Allocate a way for RD S and RD E on an untracked line
    if (!hit_any && (pipe_sf_op_p3.kind == SF_RD_S || pipe_sf_op_p3.kind == SF_RD_E)) begin
      if (free_any) begin
        way_index       = free_way;
        way_new         = '0;
        way_new.valid   = 1'b1;
        way_new.tag     = SfTagW'(TaggedLineW'(line_p3_q) >> SetW);
        way_new.sharers = self;
        way_new.excl    = (pipe_sf_op_p3.kind == SF_RD_E);
        way_write       = 1'b1;
      end else if (pipe_sf_op_p3.evict_ok && victim_any) begin
        way_index      = victim_way;
        way_new        = set_p3_q[victim_way];
        way_new.victim = 1'b1;
        way_write      = 1'b1;
        result.evict   = 1'b1;
        result.park    = 1'b1;
      end else begin
        result.park = 1'b1;
      end
    end

    set_new            = set_p3_q;
    set_new[way_index] = way_new;
  end

  assign sf_pipe_result_p3 = result;

  // Register the set write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_p4_q <= 1'b0;
    end else begin
      write_p4_q <= pipe_sf_turn_p3 && valid_p3_q && way_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_p4_q <= '0;
    end else if (pipe_sf_turn_p3 && valid_p3_q) begin
      index_p4_q <= line_p3_q[SetW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_sf_turn_p3 && valid_p3_q) begin
      set_p4_q <= set_new;
    end
  end

endmodule
