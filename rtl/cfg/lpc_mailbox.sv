// Mailbox command sequencing

module lpc_mailbox
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS     = 4,
  parameter int unsigned NUM_MEDIA     = 8,
  parameter int unsigned MEDIA_EXTENTS = 256,
  parameter bit          FEATURE_DC    = 1'b1,
  parameter bit          FEATURE_SF    = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // Doorbell and arguments
  input  logic                                       regs_mb_doorbell,
  input  logic          [ MbCodeW-1:0]               regs_mb_command,
  input  logic          [  MbArgs-1:0][ApbDataW-1:0] regs_mb_args,
  output logic                                       mb_regs_busy,
  output logic                                       mb_regs_done,
  output mb_rc_e                                     mb_regs_rc,
  output extent_state_e                              mb_regs_state,
  output logic          [MaxHosts-1:0]               mb_regs_hosts,
  output logic                                       mb_regs_shared,

  // Extent commands
  output logic                              mb_cap_valid,
  output mb_command_e                       mb_cap_command,
  output logic          [GlobalExtentW-1:0] mb_cap_first,
  output logic          [GlobalExtentW-1:0] mb_cap_last,
  output logic          [     MaxHosts-1:0] mb_cap_hosts,
  output logic                              mb_cap_shared,
  input  logic                              cap_mb_accept,
  input  logic                              cap_mb_done,
  input  mb_rc_e                            cap_mb_rc,
  input  extent_state_e                     cap_mb_state,
  input  logic          [     MaxHosts-1:0] cap_mb_hosts,
  input  logic                              cap_mb_shared
);

  localparam int unsigned TableDepth = NUM_MEDIA * MEDIA_EXTENTS;
  localparam logic [MaxHosts-1:0] HostsLegal = MaxHosts'((1 << NUM_HOSTS) - 1);

  // Argument words
  localparam int unsigned ArgFirst = 0;
  localparam int unsigned ArgCount = 1;
  localparam int unsigned ArgHosts = 2;
  localparam int unsigned ArgShared = 3;

  typedef enum logic [2:0] {
    MB_IDLE,
    MB_CHECK,
    MB_ISSUE,
    MB_WAIT,
    MB_FINISH
  } mb_state_e;

  mb_state_e                         state_q;
  logic          [      MbCodeW-1:0] command_q;
  logic          [     ApbDataW-1:0] first_q;
  logic          [     ApbDataW-1:0] count_q;
  logic          [     MaxHosts-1:0] hosts_q;
  logic                              shared_q;
  mb_rc_e                            rc_q;
  mb_rc_e                            check_rc;
  logic                              is_range;
  logic                              is_extent;
  logic          [     ApbDataW-1:0] room;
  logic          [GlobalExtentW-1:0] last_index;

  extent_state_e                     result_state_q;
  logic          [     MaxHosts-1:0] result_hosts_q;
  logic                              result_shared_q;

  // Check command and arguments
  assign is_range   = (command_q == MB_ADD_EXTENT) || (command_q == MB_RELEASE_EXTENT);
  assign is_extent  = is_range || (command_q == MB_GET_EXTENT);
  assign room       = ApbDataW'(TableDepth) - first_q;
  assign last_index = first_q[GlobalExtentW-1:0] + count_q[GlobalExtentW-1:0] - 1'b1;

  always_comb begin
    check_rc = MB_RC_OK;
    if (!is_extent && command_q != MB_NOP) begin
      check_rc = MB_RC_BAD_COMMAND;
    end else if (is_extent && !FEATURE_DC) begin
      check_rc = MB_RC_UNSUPPORTED;
    end else if (command_q == MB_ADD_EXTENT && !FEATURE_SF && shared_q &&
                 (hosts_q & (hosts_q - 1'b1)) != '0) begin
      // Without the snoop filter no extent may be shared by two hosts
      check_rc = MB_RC_UNSUPPORTED;
    end else if (is_range && count_q == '0) begin
      check_rc = MB_RC_BAD_ARGUMENT;
    end else if (command_q == MB_ADD_EXTENT &&
                 (hosts_q == '0 || (hosts_q & ~HostsLegal) != '0)) begin
      check_rc = MB_RC_BAD_ARGUMENT;
    end else if (command_q == MB_ADD_EXTENT && !shared_q &&
                 (hosts_q & (hosts_q - 1'b1)) != '0) begin
      check_rc = MB_RC_BAD_ARGUMENT;
    end else if (is_extent && first_q >= ApbDataW'(TableDepth)) begin
      check_rc = MB_RC_BAD_INDEX;
    end else if (is_range && count_q > room) begin
      check_rc = MB_RC_BAD_INDEX;
    end
  end

  // Sequence the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= MB_IDLE;
      command_q       <= '0;
      first_q         <= '0;
      count_q         <= '0;
      hosts_q         <= '0;
      shared_q        <= 1'b0;
      rc_q            <= MB_RC_OK;
      result_state_q  <= EXT_FREE;
      result_hosts_q  <= '0;
      result_shared_q <= 1'b0;
    end else begin
      case (state_q)
        MB_IDLE: begin
          if (regs_mb_doorbell) begin
            command_q <= regs_mb_command;
            first_q   <= regs_mb_args[ArgFirst];
            count_q   <= regs_mb_args[ArgCount];
            hosts_q   <= regs_mb_args[ArgHosts][MaxHosts-1:0];
            shared_q  <= regs_mb_args[ArgShared][0];
            state_q   <= MB_CHECK;
          end
        end
        MB_CHECK: begin
          rc_q <= check_rc;
          if (check_rc != MB_RC_OK || command_q == MB_NOP) begin
            state_q <= MB_FINISH;
          end else begin
            state_q <= MB_ISSUE;
          end
        end
        MB_ISSUE: begin
          if (cap_mb_accept) begin
            state_q <= MB_WAIT;
          end
        end
        MB_WAIT: begin
          if (cap_mb_done) begin
            rc_q <= cap_mb_rc;
            if (command_q == MB_GET_EXTENT && cap_mb_rc == MB_RC_OK) begin
              result_state_q  <= cap_mb_state;
              result_hosts_q  <= cap_mb_hosts;
              result_shared_q <= cap_mb_shared;
            end
            state_q <= MB_FINISH;
          end
        end
        MB_FINISH: begin
          state_q <= MB_IDLE;
        end
        default: begin
          state_q <= MB_IDLE;
        end
      endcase
    end
  end

  assign mb_regs_busy   = (state_q != MB_IDLE);
  assign mb_regs_done   = (state_q == MB_FINISH);
  assign mb_regs_rc     = rc_q;
  assign mb_regs_state  = result_state_q;
  assign mb_regs_hosts  = result_hosts_q;
  assign mb_regs_shared = result_shared_q;

  assign mb_cap_valid   = (state_q == MB_ISSUE);
  assign mb_cap_command = mb_command_e'(command_q);
  assign mb_cap_first   = first_q[GlobalExtentW-1:0];
  assign mb_cap_last    = last_index;
  assign mb_cap_hosts   = hosts_q;
  assign mb_cap_shared  = shared_q;

endmodule
