// Home pipeline stages P0 to P4

module lpc_home_pipe
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_INDEX      = 0,
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned LINE_W          = 32,
  parameter  bit          FEATURE_DC      = 1'b1,
  localparam int unsigned HomeEntries     = home_entries(TRACKER_ENTRIES, NUM_MEDIA),
  localparam int unsigned EntryW          = $clog2(HomeEntries)
) (
  input logic clk,
  input logic rst_n,

  // Op entering P0
  input  logic                 arb_pipe_valid_p0,
  input  home_op_t             arb_pipe_op_p0,
  input  logic                 arb_pipe_background_p0,
  input  logic                 arb_pipe_new_p0,
  input  logic     [DataW-1:0] arb_pipe_data_p0,
  input  logic     [MaskW-1:0] arb_pipe_mask_p0,
  output logic                 pipe_arb_busy,
  output logic     [      2:0] pipe_arb_claims,

  // Firewall bank
  output logic [   LINE_W-1:0] pipe_fw_line_p0,
  input  logic [NUM_HOSTS-1:0] fw_pipe_mask_p1,

  // Tracker
  output logic     [LINE_W-1:0] pipe_trk_line_p0,
  input  logic                  trk_pipe_hit_p1,
  input  logic     [EntryW-1:0] trk_pipe_hit_entry_p1,
  input  logic     [EntryW-1:0] trk_pipe_free_entry_p1,
  output logic                  pipe_trk_alloc_valid_p2,
  output logic     [EntryW-1:0] pipe_trk_alloc_entry_p2,
  output home_op_t              pipe_trk_op_p2,
  output logic                  pipe_trk_background_p2,
  output logic                  pipe_trk_denied_p2,
  output logic                  pipe_trk_pred_valid_p2,
  output logic     [EntryW-1:0] pipe_trk_pred_entry_p2,
  input  logic                  trk_pipe_start_p2,
  output logic                  pipe_trk_replay_valid_p2,
  output logic     [EntryW-1:0] pipe_trk_replay_entry_p2,

  // Media side
  output logic                         pipe_disp_valid,
  output disp_op_t                     pipe_disp,
  output logic                         pipe_wbuf_valid,
  output logic     [TrackerIndexW-1:0] pipe_wbuf_entry,
  output logic     [        DataW-1:0] pipe_wbuf_data,
  output logic     [        MaskW-1:0] pipe_wbuf_mask,

  // Error records
  output logic     pipe_ras_err_valid,
  output err_rec_t pipe_ras_err
);

  // A BIRSP with no BI outstanding has no type of its own in the package yet
  localparam err_type_e ErrBiUnexpected = ERR_BI_UNEXPECTED;

  // Stage registers
  logic                    p1_valid_q;
  home_op_t                p1_op_q;
  logic                    p1_background_q;
  logic                    p1_new_q;
  logic     [   DataW-1:0] p1_data_q;
  logic     [   MaskW-1:0] p1_mask_q;
  logic                    p1_ahead1_q;
  logic                    p1_ahead2_q;

  logic                    p2_valid_q;
  home_op_t                p2_op_q;
  logic                    p2_background_q;
  logic                    p2_new_q;
  logic                    p2_denied_q;
  logic     [  EntryW-1:0] p2_entry_q;
  logic                    p2_pred_valid_q;
  logic     [  EntryW-1:0] p2_pred_entry_q;
  logic     [   DataW-1:0] p2_data_q;
  logic     [   MaskW-1:0] p2_mask_q;

  logic                    p3_valid_q;
  logic                    p3_new_q;
  logic                    p3_alloc_q;
  logic     [  EntryW-1:0] p3_entry_q;
  logic                    p4_valid_q;
  logic                    p4_new_q;

  logic     [MaxHosts-1:0] p1_mask;
  logic                    p1_denied;
  logic                    p1_pred_valid;
  logic     [  EntryW-1:0] p1_pred_entry;
  logic                    p2_alloc;
  logic                    p2_write;
  logic                    p2_replay;

  logic                    disp_valid_q;
  disp_op_t                disp_q;
  logic                    err_valid_q;
  err_rec_t                err_q;

  assign pipe_fw_line_p0 = arb_pipe_op_p0.line[LINE_W-1:0];
  assign pipe_trk_line_p0 = arb_pipe_op_p0.line[LINE_W-1:0];

  assign pipe_arb_busy = p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q;
  // Count allocations the free count of the tracker does not show yet
  assign pipe_arb_claims = 3'(p1_valid_q && p1_new_q) + 3'(p2_valid_q && p2_new_q) +
                           3'(p3_new_q) + 3'(p4_new_q);

  // P0 to P1, compare with the allocations ahead in the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q  <= 1'b0;
      p1_ahead1_q <= 1'b0;
      p1_ahead2_q <= 1'b0;
    end else begin
      p1_valid_q <= arb_pipe_valid_p0;
      p1_ahead1_q <= p1_valid_q && p1_new_q &&
                     (p1_op_q.line[LINE_W-1:0] == arb_pipe_op_p0.line[LINE_W-1:0]);
      p1_ahead2_q <= p2_valid_q && p2_new_q && !p2_denied_q &&
                     (p2_op_q.line[LINE_W-1:0] == arb_pipe_op_p0.line[LINE_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (arb_pipe_valid_p0) begin
      p1_op_q         <= arb_pipe_op_p0;
      p1_background_q <= arb_pipe_background_p0;
      p1_new_q        <= arb_pipe_new_p0;
      p1_data_q       <= arb_pipe_data_p0;
      p1_mask_q       <= arb_pipe_mask_p0;
    end
  end

  // Decide access at P1, background ops skip the host check
  always_comb begin
    p1_mask                = '0;
    p1_mask[NUM_HOSTS-1:0] = fw_pipe_mask_p1;
    p1_denied              = 1'b0;
    if (p1_new_q && !p1_background_q) begin
      p1_denied = (p1_op_q.opcode == OP_RSV) || (FEATURE_DC && !p1_mask[p1_op_q.host]);
    end
  end

  // Choose the youngest older op on the line
  always_comb begin
    p1_pred_valid = 1'b0;
    p1_pred_entry = trk_pipe_hit_entry_p1;
    if (p1_ahead1_q && p2_valid_q && p2_new_q && !p2_denied_q) begin
      p1_pred_valid = 1'b1;
      p1_pred_entry = p2_entry_q;
    end else if (p1_ahead2_q && p3_alloc_q) begin
      p1_pred_valid = 1'b1;
      p1_pred_entry = p3_entry_q;
    end else if (trk_pipe_hit_p1) begin
      p1_pred_valid = 1'b1;
    end
  end

  // P1 to P2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_op_q         <= p1_op_q;
      p2_background_q <= p1_background_q;
      p2_new_q        <= p1_new_q;
      p2_denied_q     <= p1_denied;
      p2_entry_q      <= trk_pipe_free_entry_p1;
      p2_pred_valid_q <= p1_pred_valid;
      p2_pred_entry_q <= p1_pred_entry;
      p2_data_q       <= p1_background_q ? '0 : p1_data_q;
      p2_mask_q       <= p1_mask_q;
    end
  end

  // Allocate, link or issue at P2
  assign p2_alloc                 = p2_valid_q && p2_new_q;
  assign p2_replay                = p2_valid_q && (p2_op_q.source == SRC_OP_REPLAY);
  assign p2_write                 = (p2_op_q.opcode != OP_RD);

  assign pipe_trk_alloc_valid_p2  = p2_alloc;
  assign pipe_trk_alloc_entry_p2  = p2_entry_q;
  assign pipe_trk_op_p2           = p2_op_q;
  assign pipe_trk_background_p2   = p2_background_q;
  assign pipe_trk_denied_p2       = p2_denied_q;
  assign pipe_trk_pred_valid_p2   = p2_pred_valid_q;
  assign pipe_trk_pred_entry_p2   = p2_pred_entry_q;
  assign pipe_trk_replay_valid_p2 = p2_replay;
  assign pipe_trk_replay_entry_p2 = p2_op_q.entry[EntryW-1:0];

  // Write the slot of a new write
  assign pipe_wbuf_valid          = p2_alloc && !p2_denied_q && p2_write;
  assign pipe_wbuf_entry          = TrackerIndexW'(p2_entry_q);
  assign pipe_wbuf_data           = p2_data_q;
  assign pipe_wbuf_mask           = p2_mask_q;

  // Queue the media op
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_q <= 1'b0;
    end else begin
      disp_valid_q <= (p2_alloc && trk_pipe_start_p2) || p2_replay;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      disp_q.entry      <= p2_replay ? p2_op_q.entry : TrackerIndexW'(p2_entry_q);
      disp_q.host       <= p2_op_q.host;
      disp_q.tag        <= p2_op_q.tag;
      disp_q.write      <= p2_write;
      disp_q.background <= p2_background_q;
      disp_q.poison     <= 1'b0;
      disp_q.line       <= p2_op_q.line;
    end
  end

  assign pipe_disp_valid = disp_valid_q;
  assign pipe_disp       = disp_q;

  // Log a denial or a BIRSP that no BI is waiting for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= p2_valid_q && ((p2_new_q && p2_denied_q) || (p2_op_q.source == SRC_OP_BIRSP));
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      err_q.source <= SRC_HOME;
      err_q.kind   <= (p2_op_q.source == SRC_OP_BIRSP) ? ErrBiUnexpected : ERR_DENIED;
      err_q.host   <= p2_op_q.host;
      err_q.tag    <= p2_op_q.tag;
      err_q.port   <= MediaW'(HOME_INDEX);
      err_q.addr   <= HpaW'({p2_op_q.line, LineOffsetW'(0)});
    end
  end

  assign pipe_ras_err_valid = err_valid_q;
  assign pipe_ras_err       = err_q;

  // P3 and P4 carry occupancy for configuration ops and the snoop filter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
      p3_new_q   <= 1'b0;
      p3_alloc_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p4_new_q   <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
      p3_new_q   <= p2_alloc;
      p3_alloc_q <= p2_alloc && !p2_denied_q;
      p4_valid_q <= p3_valid_q;
      p4_new_q   <= p3_new_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_alloc) begin
      p3_entry_q <= p2_entry_q;
    end
  end

endmodule
