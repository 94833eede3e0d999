// Capacity table, RTL against netlist

`timescale 1ns / 1ps

module tb_gls_capacity;

  logic        clk;
  logic        rst_n;
  logic [ 1:0] home_cap_cfg_ready;
  logic [ 1:0] san_cap_req_valid;
  logic [ 1:0] san_cap_req_done;
  logic [19:0] san_cap_req_extent;
  logic [ 1:0] rtl_ack;
  logic [ 1:0] gate_ack;
  logic [ 1:0] rtl_cfg_valid;
  logic [ 1:0] gate_cfg_valid;
  logic [41:0] rtl_cfg;
  logic [41:0] gate_cfg;
  logic        rtl_init_done;
  logic        gate_init_done;
  int          cycle;
  int          errors;
  int          acks;

  // Both copies see the same inputs, every other input idle. Icarus cannot
  // compile the RTL, so under GLS_NETLIST_ONLY it runs the netlist alone and
  // its trace is compared with the netlist trace of the Verilator run.
`ifdef GLS_NETLIST_ONLY
  assign rtl_ack       = gate_ack;
  assign rtl_cfg_valid = gate_cfg_valid;
  assign rtl_cfg       = gate_cfg;
  assign rtl_init_done = gate_init_done;
`else
  lpc_capacity #(
    .NUM_MEDIA    (2),
    .MEDIA_EXTENTS(16)
  ) u_rtl (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .mb_cap_valid             (1'b0),
    .mb_cap_command           (lpc_pkg::mb_command_e'(0)),
    .mb_cap_first             ('0),
    .mb_cap_last              ('0),
    .mb_cap_hosts             ('0),
    .mb_cap_shared            (1'b0),
    .cap_mb_accept            (),
    .cap_mb_done              (),
    .cap_mb_rc                (),
    .cap_mb_state             (),
    .cap_mb_hosts             (),
    .cap_mb_shared            (),
    .regs_cap_check_valid     (1'b0),
    .regs_cap_check_targets   ('0),
    .regs_cap_check_ways      ('0),
    .regs_cap_check_dpa_extent('0),
    .regs_cap_check_size      ('0),
    .cap_regs_check_accept    (),
    .cap_regs_check_done      (),
    .cap_regs_check_busy      (),
    .regs_cap_check_release   (1'b0),
    .cap_home_cfg_valid       (rtl_cfg_valid),
    .cap_home_cfg             (rtl_cfg),
    .home_cap_cfg_ready       (home_cap_cfg_ready),
    .home_cap_drain_valid     (2'b00),
    .home_cap_drain_extent    ('0),
    .cap_san_push_valid       (),
    .cap_san_push_marked      (),
    .cap_san_push_extent      (),
    .san_cap_req_valid        (san_cap_req_valid),
    .san_cap_req_done         (san_cap_req_done),
    .san_cap_req_extent       (san_cap_req_extent),
    .cap_san_req_ack          (rtl_ack),
    .cap_port_init_done       (rtl_init_done),
    .cap_regs_san_done        ()
  );
`endif

  lpc_capacity_gate u_gate (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .mb_cap_valid             (1'b0),
    .mb_cap_command           (8'd0),
    .mb_cap_first             (14'd0),
    .mb_cap_last              (14'd0),
    .mb_cap_hosts             (8'd0),
    .mb_cap_shared            (1'b0),
    .cap_mb_accept            (),
    .cap_mb_done              (),
    .cap_mb_rc                (),
    .cap_mb_state             (),
    .cap_mb_hosts             (),
    .cap_mb_shared            (),
    .regs_cap_check_valid     (1'b0),
    .regs_cap_check_targets   (64'd0),
    .regs_cap_check_ways      (5'd0),
    .regs_cap_check_dpa_extent(24'd0),
    .regs_cap_check_size      (38'd0),
    .cap_regs_check_accept    (),
    .cap_regs_check_done      (),
    .cap_regs_check_busy      (),
    .regs_cap_check_release   (1'b0),
    .cap_home_cfg_valid       (gate_cfg_valid),
    .cap_home_cfg             (gate_cfg),
    .home_cap_cfg_ready       (home_cap_cfg_ready),
    .home_cap_drain_valid     (2'b00),
    .home_cap_drain_extent    (20'd0),
    .cap_san_push_valid       (),
    .cap_san_push_marked      (),
    .cap_san_push_extent      (),
    .san_cap_req_valid        (san_cap_req_valid),
    .san_cap_req_done         (san_cap_req_done),
    .san_cap_req_extent       (san_cap_req_extent),
    .cap_san_req_ack          (gate_ack),
    .cap_port_init_done       (gate_init_done),
    .cap_regs_san_done        ()
  );

  always #5 clk = ~clk;

  // Compare mid-cycle
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if ($test$plusargs("trace") && rst_n) begin
      $display("cycle %0d: request %b, RTL ack %b cfg_valid %b, netlist ack %b cfg_valid %b",
               cycle, san_cap_req_valid, rtl_ack, rtl_cfg_valid, gate_ack, gate_cfg_valid);
    end
    if (rst_n && {rtl_ack, rtl_cfg_valid, rtl_init_done} !== {gate_ack, gate_cfg_valid, gate_init_done}) begin
      errors <= errors + 1;
      $display("cycle %0d: RTL ack %b cfg_valid %b init_done %b, netlist ack %b cfg_valid %b init_done %b",
               cycle, rtl_ack, rtl_cfg_valid, rtl_init_done, gate_ack, gate_cfg_valid,
               gate_init_done);
    end
    if (rtl_cfg_valid != 2'b00 && rtl_cfg !== gate_cfg) begin
      errors <= errors + 1;
      $display("cycle %0d: RTL cfg %h, netlist cfg %h", cycle, rtl_cfg, gate_cfg);
    end
  end

  // Hold a done request
  task automatic lane_done(int lane, int extent);
    san_cap_req_valid[lane] = 1'b1;
    san_cap_req_done[lane] = 1'b1;
    san_cap_req_extent[lane*10+:10] = 10'(extent);
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      @(posedge clk);
      if (rtl_ack[lane]) begin
        acks++;
        break;
      end
    end
    #1;
    san_cap_req_valid[lane] = 1'b0;
    $display("cycle %0d: lane %0d done for extent %0d sent", cycle, lane, extent);
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    acks = 0;
    home_cap_cfg_ready = 2'b11;
    san_cap_req_valid = '0;
    san_cap_req_done = '0;
    san_cap_req_extent = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Walk, then one extent per lane
    repeat (60) @(posedge clk);
    #1;
    lane_done(0, 0);
    repeat (10) @(posedge clk);
    #1;
    lane_done(1, 0);
    repeat (10) @(posedge clk);
    #1;
    lane_done(0, 1);
    repeat (10) @(posedge clk);
    #1;
    lane_done(1, 1);
    repeat (10) @(posedge clk);
    if (acks != 4) begin
      errors++;
      $display("the RTL acknowledged %0d of 4 requests", acks);
    end
    if (errors == 0) $display("GLS CAPACITY PASSED");
    else $display("GLS CAPACITY FAILED, %0d mismatches", errors);
    $finish;
  end

endmodule
