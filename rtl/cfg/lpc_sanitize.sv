// Sanitize engine

module lpc_sanitize
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA     = 8,
  parameter int unsigned MEDIA_EXTENTS = 256,
  parameter int unsigned EXTENT_SHIFT  = 28
) (
  input logic clk,
  input logic rst_n,

  // Extents queued for zeroing
  input logic [NUM_MEDIA-1:0]                   cap_san_push_valid,
  input logic [NUM_MEDIA-1:0]                   cap_san_push_marked,
  input logic [NUM_MEDIA-1:0][ExtentIndexW-1:0] cap_san_push_extent,

  // Table updates
  // The done flag is 0 to mark SANITIZING and 1 when zeroing is done.
  output logic [NUM_MEDIA-1:0]                   san_cap_req_valid,
  output logic [NUM_MEDIA-1:0]                   san_cap_req_done,
  output logic [NUM_MEDIA-1:0][ExtentIndexW-1:0] san_cap_req_extent,
  input  logic [NUM_MEDIA-1:0]                   cap_san_req_ack,

  // Zero writes
  output logic     [NUM_MEDIA-1:0] san_home_bg_valid,
  output bg_op_t   [NUM_MEDIA-1:0] san_home_bg,
  input  logic     [NUM_MEDIA-1:0] home_san_bg_ready,
  input  logic     [NUM_MEDIA-1:0] home_san_done_valid,
  input  bg_done_t [NUM_MEDIA-1:0] home_san_done,

  output logic san_regs_busy
);

  localparam int unsigned LocalExtW = $clog2(MEDIA_EXTENTS);
  localparam int unsigned QueueLevelW = LocalExtW + 1;
  localparam int unsigned LineW = EXTENT_SHIFT - LineOffsetW;
  localparam int unsigned DoneW = LineW + 1;

  typedef enum logic [2:0] {
    LANE_IDLE,
    LANE_READ,
    LANE_ISSUE,
    LANE_WAIT,
    LANE_DONE
  } lane_state_e;

  typedef enum logic [1:0] {
    MARK_IDLE,
    MARK_READ,
    MARK_REQ
  } mark_state_e;

  logic [NUM_MEDIA-1:0] lane_busy;

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_lane
    lane_state_e                   state_q;
    mark_state_e                   mark_state_q;
    logic        [  LocalExtW-1:0] wr_ptr_q;
    logic        [  LocalExtW-1:0] mark_ptr_q;
    logic        [  LocalExtW-1:0] rd_ptr_q;
    logic        [QueueLevelW-1:0] queued_q;
    logic        [QueueLevelW-1:0] unmarked_q;
    logic                          push;
    logic                          push_marked;
    logic                          mark_read;
    logic                          mark_ack;
    logic                          pop_read;
    logic                          ram_rd_en;
    logic        [  LocalExtW-1:0] ram_rd_addr;
    logic        [  LocalExtW-1:0] queue_rd_data;
    logic        [  LocalExtW-1:0] mark_extent_q;
    logic        [  LocalExtW-1:0] extent_q;
    logic        [      LineW-1:0] line_q;
    logic        [      DoneW-1:0] done_count_q;
    logic                          req_active_q;
    logic                          req_done_q;
    logic        [  LocalExtW-1:0] req_extent_q;
    logic                          done_ack;
    logic                          issue_fire;
    logic                          issue_last;
    logic                          zero_done;

    assign push        = cap_san_push_valid[m];
    assign push_marked = cap_san_push_valid[m] && cap_san_push_marked[m];

    // Queue waiting extents
    // The queue has one read port, shared by marking and popping.
    lpc_ram_1r1w #(
      .WIDTH(LocalExtW),
      .DEPTH(MEDIA_EXTENTS)
    ) u_queue (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(cap_san_push_extent[m][LocalExtW-1:0]),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(queue_rd_data)
    );

    // Mark drained extents first
    // The table then shows SANITIZING while the extents wait.
    assign mark_read   = (mark_state_q == MARK_IDLE) && (unmarked_q != '0);
    assign pop_read    = (state_q == LANE_IDLE) && (queued_q != unmarked_q) && !mark_read;
    assign ram_rd_en   = mark_read || pop_read;
    assign ram_rd_addr = mark_read ? mark_ptr_q : rd_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q   <= '0;
        mark_ptr_q <= '0;
        rd_ptr_q   <= '0;
        queued_q   <= '0;
        unmarked_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (push_marked || mark_ack) begin
          mark_ptr_q <= mark_ptr_q + 1'b1;
        end
        if (pop_read) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        if (push != pop_read) begin
          queued_q <= push ? queued_q + 1'b1 : queued_q - 1'b1;
        end
        if ((push && !push_marked) != mark_ack) begin
          unmarked_q <= mark_ack ? unmarked_q - 1'b1 : unmarked_q + 1'b1;
        end
      end
    end

    // Request the next mark
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_state_q  <= MARK_IDLE;
        mark_extent_q <= '0;
      end else begin
        case (mark_state_q)
          MARK_IDLE: begin
            if (mark_read) begin
              mark_state_q <= MARK_READ;
            end
          end
          MARK_READ: begin
            mark_extent_q <= queue_rd_data;
            mark_state_q  <= MARK_REQ;
          end
          MARK_REQ: begin
            if (mark_ack) begin
              mark_state_q <= MARK_IDLE;
            end
          end
          default: mark_state_q <= MARK_IDLE;
        endcase
      end
    end

    // Hold the table request
    assign done_ack = cap_san_req_ack[m] && req_active_q && req_done_q;
    assign mark_ack = cap_san_req_ack[m] && req_active_q && !req_done_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_active_q <= 1'b0;
        req_done_q   <= 1'b0;
        req_extent_q <= '0;
      end else if (!req_active_q) begin
        if (state_q == LANE_DONE) begin
          req_active_q <= 1'b1;
          req_done_q   <= 1'b1;
          req_extent_q <= extent_q;
        end else if (mark_state_q == MARK_REQ) begin
          req_active_q <= 1'b1;
          req_done_q   <= 1'b0;
          req_extent_q <= mark_extent_q;
        end
      end else if (cap_san_req_ack[m]) begin
        req_active_q <= 1'b0;
      end
    end

    // Step through extent lines
    assign issue_fire = (state_q == LANE_ISSUE) && home_san_bg_ready[m];
    assign issue_last = (line_q == '1);
    assign zero_done  = home_san_done_valid[m] && (home_san_done[m].kind == BG_ZERO_WRITE);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q      <= LANE_IDLE;
        extent_q     <= '0;
        line_q       <= '0;
        done_count_q <= '0;
      end else begin
        case (state_q)
          LANE_IDLE: begin
            if (pop_read) begin
              state_q <= LANE_READ;
            end
          end
          LANE_READ: begin
            extent_q <= queue_rd_data;
            line_q   <= '0;
            state_q  <= LANE_ISSUE;
          end
          LANE_ISSUE: begin
            if (issue_fire) begin
              line_q <= line_q + 1'b1;
              if (issue_last) begin
                state_q <= LANE_WAIT;
              end
            end
          end
          LANE_WAIT: begin
            if (done_count_q == DoneW'(1 << LineW)) begin
              state_q <= LANE_DONE;
            end
          end
          LANE_DONE: begin
            if (done_ack) begin
              state_q <= LANE_IDLE;
            end
          end
          default: state_q <= LANE_IDLE;
        endcase

        // Count zero-write completions
        if (state_q == LANE_READ) begin
          done_count_q <= '0;
        end else if (zero_done) begin
          done_count_q <= done_count_q + 1'b1;
        end
      end
    end

    assign san_cap_req_valid[m] = req_active_q;
    assign san_cap_req_done[m] = req_done_q;
    assign san_cap_req_extent[m] = ExtentIndexW'(req_extent_q);

    assign san_home_bg_valid[m] = (state_q == LANE_ISSUE);
    assign san_home_bg[m].kind = BG_ZERO_WRITE;
    assign san_home_bg[m].line = LocalLineW'({extent_q, line_q});

    assign lane_busy[m] = (state_q != LANE_IDLE) || (queued_q != '0) || req_active_q;
  end

  assign san_regs_busy = |lane_busy;

endmodule
