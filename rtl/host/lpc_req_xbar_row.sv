// Request crossbar row, one host to every home

module lpc_req_xbar_row
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_MEDIA  = 8,
  parameter int unsigned XBAR_DEPTH = 2
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       dec_xbar_req_valid,
  input  dec_req_t                   dec_xbar_req,
  output logic       [NUM_MEDIA-1:0] xbar_dec_req_full,
  input  logic                       port_xbar_birsp_valid,
  input  birsp_msg_t                 port_xbar_birsp,
  output logic       [NUM_MEDIA-1:0] xbar_port_birsp_full,
  output logic       [NUM_MEDIA-1:0] xbar_home_req_valid,
  output dec_req_t   [NUM_MEDIA-1:0] xbar_home_req,
  input  logic       [NUM_MEDIA-1:0] home_xbar_req_pop,
  output logic       [NUM_MEDIA-1:0] xbar_home_birsp_valid,
  output birsp_msg_t [NUM_MEDIA-1:0] xbar_home_birsp,
  input  logic       [NUM_MEDIA-1:0] home_xbar_birsp_pop
);

  // Simulate apart from the parent to keep the generated code short
  /*verilator no_inline_module*/

  localparam int unsigned BirspControlW = $bits(birsp_msg_t) - DataW;

  logic                           birsp_valid_q;
  birsp_msg_t                     birsp_q;
  logic       [BirspControlW-1:0] birsp_control_q;
  logic       [        DataW-1:0] birsp_data_q;
  logic                           birsp_taken;

  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    logic req_room;

    // Queue requests for home m
    lpc_xbar_queue #(
      .WIDTH    ($bits(dec_req_t)),
      .DEPTH    (XBAR_DEPTH),
      .PAYLOAD_W(MaskW + DataW)
    ) u_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (dec_xbar_req_valid && (dec_xbar_req.home == MediaW'(m))),
      .push_data (dec_xbar_req),
      .pop       (home_xbar_req_pop[m]),
      .head_valid(xbar_home_req_valid[m]),
      .head      (xbar_home_req[m]),
      .room      (req_room)
    );

    assign xbar_dec_req_full[m]     = !req_room;

    // Offer BIRSP to its home
    assign xbar_home_birsp_valid[m] = birsp_valid_q && (birsp_q.id[BiIdW-1-:MediaW] == MediaW'(m));
    assign xbar_home_birsp[m]       = birsp_q;
  end

  // Hold one BIRSP until its home pops it. Homes always pop BIRSP heads, so
  // one register per host replaces a queue for every home.
  assign birsp_taken          = (home_xbar_birsp_pop != '0);
  assign xbar_port_birsp_full = birsp_valid_q ? '1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      birsp_valid_q <= 1'b0;
    end else if (port_xbar_birsp_valid || birsp_taken) begin
      birsp_valid_q <= port_xbar_birsp_valid;
    end
  end

  // Reset the fields above the data, because the BI id names the home
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      birsp_control_q <= '0;
    end else if (port_xbar_birsp_valid) begin
      birsp_control_q <= port_xbar_birsp[DataW+:BirspControlW];
    end
  end

  always_ff @(posedge clk) begin
    if (port_xbar_birsp_valid) begin
      birsp_data_q <= port_xbar_birsp.data;
    end
  end

  assign birsp_q = {birsp_control_q, birsp_data_q};

endmodule
