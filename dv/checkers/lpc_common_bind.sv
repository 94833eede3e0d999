// Common cell checker bindings

bind lpc_fifo lpc_fifo_chk #(
  .DEPTH(DEPTH)
) u_lpc_fifo_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .push       (push),
  .pop        (pop),
  .full       (full),
  .empty      (empty),
  .level      (level),
  .store_write(store_write),
  .store_read (store_read),
  .wr_ptr     (wr_ptr_q),
  .rd_ptr     (rd_ptr_q)
);

bind lpc_ram_1r1w lpc_ram_1r1w_chk #(
  .WIDTH    (WIDTH),
  .DEPTH    (DEPTH),
  .READ_HOLD(READ_HOLD)
) u_lpc_ram_1r1w_chk (
  .clk    (clk),
  .wr_en  (wr_en),
  .wr_addr(wr_addr),
  .wr_data(wr_data),
  .rd_en  (rd_en),
  .rd_addr(rd_addr),
  .rd_data(rd_data)
);

bind lpc_ram_1rw lpc_ram_1rw_chk #(
  .WIDTH    (WIDTH),
  .READ_HOLD(READ_HOLD)
) u_lpc_ram_1rw_chk (
  .clk    (clk),
  .en     (en),
  .wr     (wr),
  .rd_data(rd_data)
);

bind lpc_credit_tx lpc_credit_tx_chk #(
  .MAX_CREDITS(MAX_CREDITS)
) u_lpc_credit_tx_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .credit_in(credit_in),
  .consume  (consume),
  .available(available),
  .count_q  (count_q)
);

bind lpc_credit_rx lpc_credit_rx_chk #(
  .DEPTH(DEPTH)
) u_lpc_credit_rx_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .enable      (enable),
  .release_slot(release_slot),
  .credit_out  (credit_out),
  .pending_q   (pending_q)
);

bind lpc_rr_arb lpc_rr_arb_chk #(
  .N(N)
) u_lpc_rr_arb_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .req        (req),
  .advance    (advance),
  .grant      (grant),
  .grant_valid(grant_valid),
  .grant_index(grant_index)
);
