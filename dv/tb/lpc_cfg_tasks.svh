// Configuration tasks

  // Address of a decoder register
  function automatic logic [15:0] dec_reg(int h, int d, logic [15:0] offset);
    return env.dec_reg(h, d, offset);
  endfunction

  // APB access with PSLVERR
  task automatic cfg_write_status(input logic [15:0] addr, input logic [31:0] data,
                                  output bit slverr);
    env.cfg_write_status(addr, data, slverr);
  endtask

  task automatic cfg_read_status(input logic [15:0] addr, output logic [31:0] data,
                                 output bit slverr);
    env.cfg_read_status(addr, data, slverr);
  endtask

  // APB access without PSLVERR
  task automatic cfg_write(input logic [15:0] addr, input logic [31:0] data);
    env.cfg_write(addr, data);
  endtask

  task automatic cfg_read(input logic [15:0] addr, output logic [31:0] data);
    env.cfg_read(addr, data);
  endtask

  // Wait for STATUS.READY after reset
  task automatic cfg_wait_ready();
    env.cfg_wait_ready();
  endtask

  // Wait for zeroing to end
  task automatic cfg_wait_sanitize_idle();
    env.cfg_wait_sanitize_idle();
  endtask

  // Run one mailbox command
  task automatic cfg_mailbox(input mb_command_e command, input logic [31:0] arg0,
                             input logic [31:0] arg1, input logic [31:0] arg2,
                             input logic [31:0] arg3, output mb_rc_e rc);
    env.cfg_mailbox(command, arg0, arg1, arg2, arg3, rc);
  endtask

  // Extent commands
  task automatic cfg_add_extent(input int unsigned first, input int unsigned count,
                                input logic [MaxHosts-1:0] host_mask, input bit shared,
                                output mb_rc_e rc);
    env.cfg_add_extent(first, count, host_mask, shared, rc);
  endtask

  task automatic cfg_release_extent(input int unsigned first, input int unsigned count,
                                    output mb_rc_e rc);
    env.cfg_release_extent(first, count, rc);
  endtask

  task automatic cfg_get_extent(input int unsigned index, output extent_state_e state,
                                output logic [MaxHosts-1:0] host_mask, output bit shared,
                                output mb_rc_e rc);
    env.cfg_get_extent(index, state, host_mask, shared, rc);
  endtask

  // Wait for a FREE extent
  task automatic cfg_wait_extent_free(input int unsigned index);
    env.cfg_wait_extent_free(index);
  endtask

  // Program and commit a decoder
  task automatic cfg_commit_decoder(input int h, input int d, input longint unsigned hpa_base,
                                    input longint unsigned size,
                                    input longint unsigned dpa_base, input ways_e ways,
                                    input gran_e gran, input int unsigned targets[MaxWays],
                                    input bit lock, output dec_status_e status);
    env.cfg_commit_decoder(h, d, hpa_base, size, dpa_base, ways, gran, targets, lock, status);
  endtask

  // Write decoder CONTROL
  task automatic cfg_decoder_control(input int h, input int d, input bit commit,
                                     input bit lock, output dec_status_e status);
    env.cfg_decoder_control(h, d, commit, lock, status);
  endtask

  // Uncommit a decoder
  task automatic cfg_uncommit_decoder(input int h, input int d, output dec_status_e status);
    env.cfg_uncommit_decoder(h, d, status);
  endtask

  // Pop the oldest record
  task automatic cfg_pop_error(output err_rec_t rec, output bit valid);
    env.cfg_pop_error(rec, valid);
  endtask

  // Pop every record
  task automatic cfg_drain_errors(output err_rec_t recs[$]);
    env.cfg_drain_errors(recs);
  endtask
