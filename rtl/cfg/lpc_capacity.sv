// Master extent table

module lpc_capacity
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_MEDIA     = 8,
  parameter  int unsigned MEDIA_EXTENTS = 256,
  localparam int unsigned CheckExtW     = MaxLocalAddrW - MinExtentShift,
  localparam int unsigned CheckSizeW    = HpaW - MinExtentShift
) (
  input logic clk,
  input logic rst_n,

  // Mailbox commands, arguments already checked
  input  logic                              mb_cap_valid,
  input  mb_command_e                       mb_cap_command,
  input  logic          [GlobalExtentW-1:0] mb_cap_first,
  input  logic          [GlobalExtentW-1:0] mb_cap_last,
  input  logic          [     MaxHosts-1:0] mb_cap_hosts,
  input  logic                              mb_cap_shared,
  output logic                              cap_mb_accept,
  output logic                              cap_mb_done,
  output mb_rc_e                            cap_mb_rc,
  output extent_state_e                     cap_mb_state,
  output logic          [     MaxHosts-1:0] cap_mb_hosts,
  output logic                              cap_mb_shared,

  // Shared-extent check
  input  logic                              regs_cap_check_valid,
  input  logic [   MaxWays-1:0][MediaW-1:0] regs_cap_check_targets,
  input  logic [ WayCountW-1:0]             regs_cap_check_ways,
  input  logic [ CheckExtW-1:0]             regs_cap_check_dpa_extent,
  input  logic [CheckSizeW-1:0]             regs_cap_check_size,
  output logic                              cap_regs_check_accept,
  output logic                              cap_regs_check_done,
  output logic                              cap_regs_check_busy,
  input  logic                              regs_cap_check_release,

  // Home firewall banks
  output logic    [NUM_MEDIA-1:0]                   cap_home_cfg_valid,
  output cfg_op_t [NUM_MEDIA-1:0]                   cap_home_cfg,
  input  logic    [NUM_MEDIA-1:0]                   home_cap_cfg_ready,
  input  logic    [NUM_MEDIA-1:0]                   home_cap_drain_valid,
  input  logic    [NUM_MEDIA-1:0][ExtentIndexW-1:0] home_cap_drain_extent,

  // Sanitize lanes
  output logic [NUM_MEDIA-1:0]                   cap_san_push_valid,
  output logic [NUM_MEDIA-1:0]                   cap_san_push_marked,
  output logic [NUM_MEDIA-1:0][ExtentIndexW-1:0] cap_san_push_extent,
  input  logic [NUM_MEDIA-1:0]                   san_cap_req_valid,
  input  logic [NUM_MEDIA-1:0]                   san_cap_req_done,
  input  logic [NUM_MEDIA-1:0][ExtentIndexW-1:0] san_cap_req_extent,
  output logic [NUM_MEDIA-1:0]                   cap_san_req_ack,

  output logic cap_port_init_done,
  output logic cap_regs_san_done
);

  localparam int unsigned LocalExtW = $clog2(MEDIA_EXTENTS);
  localparam int unsigned TableDepth = NUM_MEDIA * MEDIA_EXTENTS;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned LaneW = (NUM_MEDIA > 1) ? $clog2(NUM_MEDIA) : 1;
  localparam int unsigned AccW = 16;
  localparam int unsigned PosW = $clog2(MaxWays);
  localparam int unsigned MediaCountW = $clog2(MaxMedia + 1);

  typedef struct packed {
    extent_state_e       state;
    logic [MaxHosts-1:0] hosts;
    logic                shared;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef enum logic [3:0] {
    ST_WALK,
    ST_IDLE,
    ST_SCAN,
    ST_ADD,
    ST_REL_READ,
    ST_REL_WRITE,
    ST_GET_READ,
    ST_GET_DONE,
    ST_MB_DONE,
    ST_LANE_READ,
    ST_LANE_WRITE,
    ST_LANE_FREE,
    ST_CHECK,
    ST_CHECK_DONE,
    ST_HOLD
  } cap_state_e;

  cap_state_e                                  state_q;
  logic        [   TableAddrW-1:0]             walk_addr_q;
  logic                                        init_done_q;

  mb_command_e                                 command_q;
  logic        [GlobalExtentW-1:0]             last_q;
  logic        [GlobalExtentW-1:0]             index_q;
  logic        [     MaxHosts-1:0]             hosts_q;
  logic                                        shared_q;
  mb_rc_e                                      rc_q;
  entry_t                                      result_q;

  logic        [GlobalExtentW-1:0]             scan_index_q;
  logic                                        scan_issued_q;
  logic                                        scan_issue;
  logic                                        eval_valid_q;
  logic                                        eval_last_q;
  logic                                        scan_bad;

  logic        [        LaneW-1:0]             lane_q;
  logic        [    LocalExtW-1:0]             lane_extent_q;
  logic        [    NUM_MEDIA-1:0]             lane_grant;
  logic                                        lane_grant_valid;
  logic        [        LaneW-1:0]             lane_grant_index;
  logic                                        lane_pick;
  logic                                        lane_pick_done;

  logic        [      MaxWays-1:0][MediaW-1:0] check_targets_q;
  logic        [    WayCountW-1:0]             check_ways_q;
  logic        [    CheckExtW-1:0]             check_row_q;
  logic        [   CheckSizeW-1:0]             check_size_q;
  logic        [         AccW-1:0]             check_acc_q;
  logic        [         PosW-1:0]             check_pos_q;
  logic                                        check_found_q;
  logic                                        check_end;
  logic                                        check_issue;
  logic        [       MediaW-1:0]             check_port;

  logic                                        ram_en;
  logic                                        ram_wr;
  logic        [   TableAddrW-1:0]             ram_addr;
  entry_t                                      ram_wdata;
  entry_t                                      ram_rdata;
  logic        [       EntryW-1:0]             ram_rdata_raw;
  logic                                        ram_read_seen_q;

  logic                                        cfg_valid;
  logic        [       MediaW-1:0]             cfg_port;
  cfg_op_t                                     cfg_op;
  logic                                        cfg_fire;

  // Table address of an extent
  function automatic logic [TableAddrW-1:0] table_addr(logic [MediaW-1:0] port,
                                                       logic [LocalExtW-1:0] extent);
    return TableAddrW'({port, extent});
  endfunction

  function automatic logic [MediaW-1:0] index_port(logic [GlobalExtentW-1:0] index);
    return MediaW'(index >> LocalExtW);
  endfunction

  // Master extent table
  lpc_ram_1rw #(
    .WIDTH(EntryW),
    .DEPTH(TableDepth)
  ) u_table (
    .clk    (clk),
    .en     (ram_en),
    .wr     (ram_wr),
    .addr   (ram_addr),
    .wr_data(ram_wdata),
    .rd_data(ram_rdata_raw)
  );

  // Show zero until the first read
  // The read register of the table has no reset, and the sequencer decodes
  // the word in the states that follow a read. A flag of its own masks the
  // word before the first read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_seen_q <= 1'b0;
    end else if (ram_en && !ram_wr) begin
      ram_read_seen_q <= 1'b1;
    end
  end

  assign ram_rdata = ram_read_seen_q ? entry_t'(ram_rdata_raw) : '0;

  // Pick a sanitize lane request
  lpc_rr_arb #(
    .N(NUM_MEDIA)
  ) u_lane_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (san_cap_req_valid),
    .advance    (lane_pick),
    .grant      (lane_grant),
    .grant_valid(lane_grant_valid),
    .grant_index(lane_grant_index)
  );

  assign lane_pick = (state_q == ST_IDLE) && lane_grant_valid;
  assign lane_pick_done = |(lane_grant & san_cap_req_done);
  assign cap_regs_check_accept = (state_q == ST_IDLE) && !lane_grant_valid && regs_cap_check_valid;
  assign cap_mb_accept         = (state_q == ST_IDLE) && !lane_grant_valid &&
                                 !regs_cap_check_valid && mb_cap_valid;

  // Scan before any change
  assign scan_issue = (state_q == ST_SCAN) && !scan_issued_q;
  assign scan_bad   = (command_q == MB_ADD_EXTENT) ? (ram_rdata.state != EXT_FREE)
                                                   : (ram_rdata.state != EXT_ALLOCATED);

  // Walk a decoder range
  assign check_end   = (check_ways_q == '0) ||
                       ((check_size_q >> AccW) == '0 && check_acc_q >= check_size_q[AccW-1:0]) ||
                       (check_row_q >= CheckExtW'(MEDIA_EXTENTS));
  assign check_port = check_targets_q[check_pos_q];
  assign check_issue = (state_q == ST_CHECK) && !check_end &&
                       (MediaCountW'(check_port) < MediaCountW'(NUM_MEDIA));

  // Drive the table port
  always_comb begin
    ram_en    = 1'b0;
    ram_wr    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    case (state_q)
      ST_WALK: begin
        ram_en          = 1'b1;
        ram_wr          = 1'b1;
        ram_addr        = walk_addr_q;
        ram_wdata.state = EXT_SANITIZING;
      end
      ST_SCAN: begin
        ram_en   = scan_issue;
        ram_addr = scan_index_q[TableAddrW-1:0];
      end
      ST_ADD: begin
        ram_en           = cfg_fire;
        ram_wr           = 1'b1;
        ram_addr         = index_q[TableAddrW-1:0];
        ram_wdata.state  = EXT_ALLOCATED;
        ram_wdata.hosts  = hosts_q;
        ram_wdata.shared = shared_q;
      end
      ST_REL_READ, ST_GET_READ: begin
        ram_en   = 1'b1;
        ram_addr = index_q[TableAddrW-1:0];
      end
      ST_REL_WRITE: begin
        ram_en          = cfg_fire;
        ram_wr          = 1'b1;
        ram_addr        = index_q[TableAddrW-1:0];
        ram_wdata       = ram_rdata;
        ram_wdata.state = EXT_RELEASING;
        ram_wdata.hosts = '0;
      end
      ST_LANE_READ: begin
        ram_en   = 1'b1;
        ram_addr = table_addr(MediaW'(lane_q), lane_extent_q);
      end
      ST_LANE_WRITE: begin
        ram_en          = 1'b1;
        ram_wr          = 1'b1;
        ram_addr        = table_addr(MediaW'(lane_q), lane_extent_q);
        ram_wdata       = ram_rdata;
        ram_wdata.state = EXT_SANITIZING;
      end
      ST_LANE_FREE: begin
        ram_en          = cfg_fire;
        ram_wr          = 1'b1;
        ram_addr        = table_addr(MediaW'(lane_q), lane_extent_q);
        ram_wdata.state = EXT_FREE;
      end
      ST_CHECK: begin
        ram_en   = check_issue;
        ram_addr = table_addr(check_port, check_row_q[LocalExtW-1:0]);
      end
      default: begin
        ram_en = 1'b0;
      end
    endcase
  end

  // Offer firewall ops
  always_comb begin
    cfg_valid     = 1'b0;
    cfg_port      = index_port(index_q);
    cfg_op        = '0;
    cfg_op.extent = ExtentIndexW'(index_q[LocalExtW-1:0]);
    case (state_q)
      ST_ADD: begin
        cfg_valid     = 1'b1;
        cfg_op.kind   = CFG_ALLOCATE;
        cfg_op.hosts  = hosts_q;
        cfg_op.shared = shared_q;
      end
      ST_REL_WRITE: begin
        cfg_valid     = 1'b1;
        cfg_op.kind   = CFG_RELEASE;
        cfg_op.shared = ram_rdata.shared;
      end
      ST_LANE_FREE: begin
        cfg_valid     = 1'b1;
        cfg_port      = MediaW'(lane_q);
        cfg_op.kind   = CFG_FREE;
        cfg_op.extent = ExtentIndexW'(lane_extent_q);
      end
      default: begin
        cfg_valid = 1'b0;
      end
    endcase
  end

  assign cfg_fire = cfg_valid && home_cap_cfg_ready[cfg_port[LaneW-1:0]];

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    assign cap_home_cfg_valid[m] = cfg_valid && (cfg_port == MediaW'(m));
    assign cap_home_cfg[m]       = cfg_op;

    // Queue extents for zeroing
    always_comb begin
      cap_san_push_valid[m]  = home_cap_drain_valid[m];
      cap_san_push_marked[m] = 1'b0;
      cap_san_push_extent[m] = home_cap_drain_extent[m];
      if (state_q == ST_WALK && index_port(GlobalExtentW'(walk_addr_q)) == MediaW'(m)) begin
        cap_san_push_valid[m]  = 1'b1;
        cap_san_push_marked[m] = 1'b1;
        cap_san_push_extent[m] = ExtentIndexW'(walk_addr_q[LocalExtW-1:0]);
      end
    end

    assign cap_san_req_ack[m] = (LaneW'(m) == lane_q) &&
                                ((state_q == ST_LANE_WRITE) ||
                                 (state_q == ST_LANE_FREE && cfg_fire));
  end

  // Sequence the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_WALK;
      walk_addr_q     <= '0;
      init_done_q     <= 1'b0;
      command_q       <= MB_NOP;
      last_q          <= '0;
      index_q         <= '0;
      hosts_q         <= '0;
      shared_q        <= 1'b0;
      rc_q            <= MB_RC_OK;
      result_q        <= '0;
      scan_index_q    <= '0;
      scan_issued_q   <= 1'b0;
      eval_valid_q    <= 1'b0;
      eval_last_q     <= 1'b0;
      lane_q          <= '0;
      lane_extent_q   <= '0;
      check_targets_q <= '0;
      check_ways_q    <= '0;
      check_row_q     <= '0;
      check_size_q    <= '0;
      check_acc_q     <= '0;
      check_pos_q     <= '0;
      check_found_q   <= 1'b0;
    end else begin
      eval_valid_q <= scan_issue || check_issue;
      eval_last_q  <= scan_issue && (scan_index_q == last_q);

      case (state_q)
        ST_WALK: begin
          walk_addr_q <= walk_addr_q + 1'b1;
          if (walk_addr_q == TableAddrW'(TableDepth - 1)) begin
            init_done_q <= 1'b1;
            state_q     <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (lane_pick) begin
            lane_q        <= lane_grant_index;
            lane_extent_q <= san_cap_req_extent[lane_grant_index][LocalExtW-1:0];
            state_q       <= lane_pick_done ? ST_LANE_FREE : ST_LANE_READ;
          end else if (cap_regs_check_accept) begin
            check_targets_q <= regs_cap_check_targets;
            check_ways_q    <= regs_cap_check_ways;
            check_row_q     <= regs_cap_check_dpa_extent;
            check_size_q    <= regs_cap_check_size;
            check_acc_q     <= '0;
            check_pos_q     <= '0;
            check_found_q   <= 1'b0;
            state_q         <= ST_CHECK;
          end else if (cap_mb_accept) begin
            command_q     <= mb_cap_command;
            last_q        <= mb_cap_last;
            index_q       <= mb_cap_first;
            hosts_q       <= mb_cap_hosts;
            shared_q      <= mb_cap_shared;
            scan_index_q  <= mb_cap_first;
            scan_issued_q <= 1'b0;
            case (mb_cap_command)
              MB_ADD_EXTENT, MB_RELEASE_EXTENT: state_q <= ST_SCAN;
              MB_GET_EXTENT: state_q <= ST_GET_READ;
              default: begin
                rc_q    <= MB_RC_BAD_COMMAND;
                state_q <= ST_MB_DONE;
              end
            endcase
          end
        end

        ST_SCAN: begin
          if (scan_issue) begin
            scan_index_q <= scan_index_q + 1'b1;
            if (scan_index_q == last_q) begin
              scan_issued_q <= 1'b1;
            end
          end
          if (eval_valid_q && scan_bad) begin
            rc_q    <= MB_RC_BAD_STATE;
            state_q <= ST_MB_DONE;
          end else if (eval_valid_q && eval_last_q) begin
            state_q <= (command_q == MB_ADD_EXTENT) ? ST_ADD : ST_REL_READ;
          end
        end

        ST_ADD: begin
          if (cfg_fire) begin
            index_q <= index_q + 1'b1;
            if (index_q == last_q) begin
              rc_q    <= MB_RC_OK;
              state_q <= ST_MB_DONE;
            end
          end
        end

        ST_REL_READ: begin
          state_q <= ST_REL_WRITE;
        end

        ST_REL_WRITE: begin
          if (cfg_fire) begin
            index_q <= index_q + 1'b1;
            if (index_q == last_q) begin
              rc_q    <= MB_RC_OK;
              state_q <= ST_MB_DONE;
            end else begin
              state_q <= ST_REL_READ;
            end
          end
        end

        ST_GET_READ: begin
          state_q <= ST_GET_DONE;
        end

        ST_GET_DONE: begin
          result_q <= ram_rdata;
          rc_q     <= MB_RC_OK;
          state_q  <= ST_MB_DONE;
        end

        ST_MB_DONE: begin
          state_q <= ST_IDLE;
        end

        ST_LANE_READ: begin
          state_q <= ST_LANE_WRITE;
        end

        ST_LANE_WRITE: begin
          state_q <= ST_IDLE;
        end

        ST_LANE_FREE: begin
          if (cfg_fire) begin
            state_q <= ST_IDLE;
          end
        end

        ST_CHECK: begin
          if (!check_end) begin
            if (check_pos_q == PosW'(check_ways_q - 1'b1)) begin
              check_pos_q <= '0;
              check_row_q <= check_row_q + 1'b1;
              check_acc_q <= check_acc_q + AccW'(check_ways_q);
            end else begin
              check_pos_q <= check_pos_q + 1'b1;
            end
          end
          if (eval_valid_q && ram_rdata.shared && ram_rdata.state != EXT_FREE) begin
            check_found_q <= 1'b1;
          end
          if (check_end && !eval_valid_q) begin
            state_q <= ST_CHECK_DONE;
          end
        end

        ST_CHECK_DONE: begin
          state_q <= check_found_q ? ST_IDLE : ST_HOLD;
        end

        ST_HOLD: begin
          if (regs_cap_check_release) begin
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign cap_port_init_done  = init_done_q;
  assign cap_regs_san_done   = (state_q == ST_LANE_FREE) && cfg_fire;
  assign cap_regs_check_done = (state_q == ST_CHECK_DONE);
  assign cap_regs_check_busy = check_found_q;

  assign cap_mb_done         = (state_q == ST_MB_DONE);
  assign cap_mb_rc           = rc_q;
  assign cap_mb_state        = result_q.state;
  assign cap_mb_hosts        = result_q.hosts;
  assign cap_mb_shared       = result_q.shared;

endmodule
