// Mailbox cover points

module lpc_mailbox_cov
  import lpc_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          done,
  input logic          busy,
  input logic [7:0]    command,
  input mb_rc_e        rc,
  input extent_state_e state
);

  logic finish;

  assign finish = rst_n && done;

  // Commands
  mailbox_nop : cover property (@(posedge clk) finish && (command == MB_NOP));
  mailbox_add : cover property (@(posedge clk) finish && (command == MB_ADD_EXTENT));
  mailbox_release : cover property (@(posedge clk) finish && (command == MB_RELEASE_EXTENT));
  mailbox_get : cover property (@(posedge clk) finish && (command == MB_GET_EXTENT));
  mailbox_unknown : cover property (@(posedge clk)
    finish && (command > MB_GET_EXTENT));

  // Return codes
  mailbox_ok : cover property (@(posedge clk) finish && (rc == MB_RC_OK));
  mailbox_bad_command : cover property (@(posedge clk) finish && (rc == MB_RC_BAD_COMMAND));
  mailbox_bad_index : cover property (@(posedge clk) finish && (rc == MB_RC_BAD_INDEX));
  mailbox_bad_state : cover property (@(posedge clk) finish && (rc == MB_RC_BAD_STATE));
  mailbox_bad_argument : cover property (@(posedge clk) finish && (rc == MB_RC_BAD_ARGUMENT));
  mailbox_unsupported : cover property (@(posedge clk) finish && (rc == MB_RC_UNSUPPORTED));

  // ADD on a busy extent
  mailbox_add_bad_state : cover property (@(posedge clk)
    finish && (command == MB_ADD_EXTENT) && (rc == MB_RC_BAD_STATE));

  // Extent states read by GET_EXTENT
  get_free : cover property (@(posedge clk)
    finish && (command == MB_GET_EXTENT) && (rc == MB_RC_OK) && (state == EXT_FREE));
  get_allocated : cover property (@(posedge clk)
    finish && (command == MB_GET_EXTENT) && (rc == MB_RC_OK) && (state == EXT_ALLOCATED));
  get_releasing : cover property (@(posedge clk)
    finish && (command == MB_GET_EXTENT) && (rc == MB_RC_OK) && (state == EXT_RELEASING));
  get_sanitizing : cover property (@(posedge clk)
    finish && (command == MB_GET_EXTENT) && (rc == MB_RC_OK) && (state == EXT_SANITIZING));

  // Reset mid-command
  reset_mailbox : cover property (@(posedge clk) rst_n && busy ##1 !rst_n);

endmodule
