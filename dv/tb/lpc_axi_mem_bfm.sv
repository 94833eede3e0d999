// Lena-PMC media port memory model

module lpc_axi_mem_bfm
  import lpc_pkg::*;
  import lpc_tb_pkg::*;
#(
  parameter int unsigned PORT   = 0,
  parameter int unsigned ID_W   = 4,
  parameter int unsigned ADDR_W = 18
) (
  input  logic              clk,
  input  logic              rst_n,
  input  longint            cycle,

  input  logic              awvalid,
  output logic              awready,
  input  logic [ID_W-1:0]   awid,
  input  logic [ADDR_W-1:0] awaddr,
  input  logic [7:0]        awlen,
  input  logic [2:0]        awsize,
  input  logic [1:0]        awburst,

  input  logic              wvalid,
  output logic              wready,
  input  logic [DataW-1:0]  wdata,
  input  logic [MaskW-1:0]  wstrb,
  input  logic              wlast,
  input  logic              wuser,

  output logic              bvalid,
  input  logic              bready,
  output logic [ID_W-1:0]   bid,
  output logic [1:0]        bresp,

  input  logic              arvalid,
  output logic              arready,
  input  logic [ID_W-1:0]   arid,
  input  logic [ADDR_W-1:0] araddr,
  input  logic [7:0]        arlen,
  input  logic [2:0]        arsize,
  input  logic [1:0]        arburst,

  output logic              rvalid,
  input  logic              rready,
  output logic [ID_W-1:0]   rid,
  output logic [DataW-1:0]  rdata,
  output logic [1:0]        rresp,
  output logic              rlast,
  output logic [1:0]        ruser
);

  localparam int unsigned NumIds = 1 << ID_W;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef struct {
    logic [ID_W-1:0]  id;
    longint           line;
  } addr_item_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [MaskW-1:0] strb;
    logic             poison;
  } data_item_t;

  typedef struct {
    longint           due;
    longint           order;
    longint           line;
    logic [1:0]       resp;
    logic [DataW-1:0] data;
    logic [1:0]       user;
  } rsp_item_t;

  addr_item_t aw_q[$];
  bit         ready_slot;
  data_item_t w_q[$];
  rsp_item_t  b_q[NumIds][$];
  rsp_item_t  r_q[NumIds][$];
  longint     order_count;

  // Previous manager channel values
  logic              aw_prev_wait;
  logic [ID_W-1:0]   aw_prev_id;
  logic [ADDR_W-1:0] aw_prev_addr;
  logic              w_prev_wait;
  logic [DataW-1:0]  w_prev_data;
  logic [MaskW-1:0]  w_prev_strb;
  logic              w_prev_user;
  logic              ar_prev_wait;
  logic [ID_W-1:0]   ar_prev_id;
  logic [ADDR_W-1:0] ar_prev_addr;

  // Draw a latency
  function automatic longint latency();
    lpc_media_state st = medias[PORT];
    if (st.lat_max <= st.lat_min) return longint'(st.lat_min);
    return longint'($urandom_range(st.lat_min, st.lat_max));
  endfunction

  // Pick a due response
  function automatic int pick_head(bit write);
    lpc_media_state st = medias[PORT];
    int     pick = -1;
    int     count = 0;
    longint oldest = 0;
    for (int id = 0; id < int'(NumIds); id++) begin
      longint due;
      longint order;
      if (write) begin
        if (b_q[id].size() == 0) continue;
        due = b_q[id][0].due;
        order = b_q[id][0].order;
      end else begin
        if (r_q[id].size() == 0) continue;
        due = r_q[id][0].due;
        order = r_q[id][0].order;
        if (st.hold_r.exists(r_q[id][0].line) && st.hold_r[r_q[id][0].line]) continue;
      end
      if (due > cycle + 1) continue;
      if (st.reorder) begin
        count++;
        if ($urandom_range(1, count) == 1) pick = id;
      end else if (pick < 0 || order < oldest) begin
        pick = id;
        oldest = order;
      end
    end
    return pick;
  endfunction

  // Check one address channel beat
  function automatic void check_addr(string name, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, logic [ADDR_W-1:0] addr);
    if (len !== 8'd0) tb_fail($sformatf("media %0d: %s LEN %0d, not 0", PORT, name, len));
    if (size !== 3'd6) tb_fail($sformatf("media %0d: %s SIZE %0d, not 6", PORT, name, size));
    if (burst !== BurstIncr) begin
      tb_fail($sformatf("media %0d: %s BURST %0d, not INCR", PORT, name, burst));
    end
    if (addr[LineOffsetW-1:0] !== '0) begin
      tb_fail($sformatf("media %0d: %s address 0x%0x not line aligned", PORT, name, addr));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      aw_q.delete();
      w_q.delete();
      for (int id = 0; id < int'(NumIds); id++) begin
        b_q[id].delete();
        r_q[id].delete();
      end
      aw_prev_wait = 1'b0;
      w_prev_wait = 1'b0;
      ar_prev_wait = 1'b0;
      if (medias[PORT] != null) begin
        medias[PORT].reads_out = 0;
        medias[PORT].pending = 0;
      end
    end else if (medias[PORT] != null) begin
      automatic lpc_media_state st = medias[PORT];

      // Check valid and payload stability
      if (aw_prev_wait && (awvalid !== 1'b1 || awid !== aw_prev_id || awaddr !== aw_prev_addr)) begin
        tb_fail($sformatf("media %0d: AW dropped or changed before AWREADY", PORT));
      end
      if (w_prev_wait && (wvalid !== 1'b1 || wdata !== w_prev_data || wstrb !== w_prev_strb ||
                          wuser !== w_prev_user)) begin
        tb_fail($sformatf("media %0d: W dropped or changed before WREADY", PORT));
      end
      if (ar_prev_wait && (arvalid !== 1'b1 || arid !== ar_prev_id || araddr !== ar_prev_addr)) begin
        tb_fail($sformatf("media %0d: AR dropped or changed before ARREADY", PORT));
      end
      aw_prev_wait = (awvalid === 1'b1) && !awready;
      aw_prev_id = awid;
      aw_prev_addr = awaddr;
      w_prev_wait = (wvalid === 1'b1) && !wready;
      w_prev_data = wdata;
      w_prev_strb = wstrb;
      w_prev_user = wuser;
      ar_prev_wait = (arvalid === 1'b1) && !arready;
      ar_prev_id = arid;
      ar_prev_addr = araddr;
      if (arvalid === 1'b1 && st.first_ar_valid_cycle < 0) st.first_ar_valid_cycle = cycle;

      // Take address and data beats
      if (awvalid === 1'b1 && awready) begin
        automatic addr_item_t a;
        check_addr("AW", awlen, awsize, awburst, awaddr);
        a.id = awid;
        a.line = longint'(awaddr) >> LineOffsetW;
        aw_q.push_back(a);
        st.aw_count++;
        st.last_aw_line = a.line;
      end
      if (wvalid === 1'b1 && wready) begin
        automatic data_item_t d;
        if (wlast !== 1'b1) tb_fail($sformatf("media %0d: WLAST low on a single-beat write", PORT));
        d.data = wdata;
        d.strb = wstrb;
        d.poison = wuser;
        w_q.push_back(d);
        st.w_count++;
      end

      // Apply complete writes
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic addr_item_t a = aw_q.pop_front();
        automatic data_item_t d = w_q.pop_front();
        automatic rsp_item_t  b;
        b.resp = RespOkay;
        if (st.write_error.exists(a.line) && st.write_error[a.line]) b.resp = RespSlverr;
        else st.write_line(a.line, d.data, d.strb, d.poison);
        b.due = cycle + latency();
        b.order = order_count++;
        b.line = a.line;
        b_q[a.id].push_back(b);
      end

      // Take a read
      if (arvalid === 1'b1 && arready) begin
        automatic rsp_item_t r;
        automatic longint    line;
        check_addr("AR", arlen, arsize, arburst, araddr);
        line = longint'(araddr) >> LineOffsetW;
        r.data = st.line_value(line);
        r.resp = RespOkay;
        r.user = 2'b00;
        if (st.read_error.exists(line)) begin
          case (st.read_error[line])
            MEDIA_POISON: r.user[0] = 1'b1;
            MEDIA_SLVERR: r.resp = RespSlverr;
            MEDIA_DECERR: r.resp = RespDecerr;
            default: ;
          endcase
        end
        if (st.corrected.exists(line) && st.corrected[line]) r.user[1] = 1'b1;
        r.due = cycle + latency();
        r.order = order_count++;
        r.line = line;
        r_q[arid].push_back(r);
        st.ar_count++;
        st.last_ar_cycle = cycle;
        st.last_ar_line = line;
        st.reads_out++;
        if (st.reads_out > st.reads_out_max) st.reads_out_max = st.reads_out;
      end

      // Retire responses taken this cycle
      if (bvalid && bready === 1'b1) begin
        void'(b_q[bid].pop_front());
        st.b_count++;
      end
      if (rvalid && rready === 1'b1) begin
        void'(r_q[rid].pop_front());
        st.r_count++;
        st.reads_out--;
        st.last_r_cycle = cycle;
      end

      // Offer the next B
      if (!bvalid || bready === 1'b1) begin
        automatic int id = pick_head(1'b1);
        bvalid <= 1'b0;
        bid <= ID_W'($urandom);
        bresp <= 2'($urandom);
        if (id >= 0 && !(st.b_stall_pct != 0 && $urandom_range(0, 99) < st.b_stall_pct)) begin
          bvalid <= 1'b1;
          bid <= ID_W'(id);
          bresp <= b_q[id][0].resp;
        end
      end

      // Offer the next R
      if (!rvalid || rready === 1'b1) begin
        automatic int id = pick_head(1'b0);
        rvalid <= 1'b0;
        rid <= ID_W'($urandom);
        rresp <= 2'($urandom);
        ruser <= 2'($urandom);
        rlast <= 1'($urandom);
        if (id >= 0 && !(st.r_stall_pct != 0 && $urandom_range(0, 99) < st.r_stall_pct)) begin
          rvalid <= 1'b1;
          rid <= ID_W'(id);
          rdata <= r_q[id][0].data;
          rresp <= r_q[id][0].resp;
          ruser <= r_q[id][0].user;
          rlast <= 1'b1;
        end
      end

      // Count open transfers
      st.pending = aw_q.size() + w_q.size();
      for (int id = 0; id < int'(NumIds); id++) st.pending += b_q[id].size() + r_q[id].size();

      // Draw next-cycle readies
      ready_slot = (st.ready_period == 0) || ((cycle + 1) % longint'(st.ready_period) == 0);
      awready <= !st.freeze_aw && ready_slot &&
                 !(st.aw_stall_pct != 0 && $urandom_range(0, 99) < st.aw_stall_pct);
      wready <= !st.freeze_aw && ready_slot &&
                !(st.w_stall_pct != 0 && $urandom_range(0, 99) < st.w_stall_pct);
      arready <= !st.freeze_ar && ready_slot &&
                 !(st.ar_stall_pct != 0 && $urandom_range(0, 99) < st.ar_stall_pct);
    end
  end

endmodule
