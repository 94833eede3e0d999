// Lena-PMC APB requester model

module lpc_apb_master
  import lpc_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [15:0] paddr,
  output logic [31:0] pwdata,
  output logic [3:0]  pstrb,
  output logic [2:0]  pprot,
  input  logic [31:0] prdata,
  input  logic        pready,
  input  logic        pslverr
);

  // Most idle cycles between transfers
  int unsigned gap_max = 2;

  // PREADY wait limit
  int unsigned ready_limit = 1000;

  // Hold access through reset
  bit hold_in_reset;

  bit busy;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Run one transfer, with ok low when reset cut it or PREADY never came
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata,
                          output bit slverr, output bit ok);
    int unsigned waited = 0;
    while (busy) @(posedge clk);
    busy = 1'b1;
    repeat ($urandom_range(0, gap_max)) @(posedge clk);

    // Setup phase
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'($urandom);
    pstrb <= write ? strb : 4'b0000;
    pprot <= 3'b000;

    // Access phase until PREADY
    @(posedge clk);
    penable <= 1'b1;
    ok = 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n && !hold_in_reset) begin
        ok = 1'b0;
        break;
      end
      if (pready === 1'b1) break;
      waited++;
      if (waited >= ready_limit) begin
        ok = 1'b0;
        break;
      end
    end
    rdata = prdata;
    slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwdata <= 32'($urandom);
    paddr <= 16'($urandom);
    busy = 1'b0;
  endtask

  // Serve queued transfers
  initial begin : serve
    static longint served = 0;
    forever begin
      apb_req_t req;
      apb_rsp_t rsp;
      while (apb_q.size() == 0) @(posedge clk);
      req = apb_q.pop_front();
      transfer(req.write, req.addr, req.wdata, req.strb, rsp.rdata, rsp.slverr, rsp.ok);
      apb_results[served] = rsp;
      served++;
    end
  end

endmodule
