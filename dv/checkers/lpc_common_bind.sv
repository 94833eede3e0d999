// Common cell checker bindings

bind lpc_fifo lpc_fifo_chk #(
  .DEPTH(DEPTH)
) u_lpc_fifo_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .push (push),
  .pop  (pop),
  .full (full),
  .empty(empty),
  .level(level)
);

bind lpc_credit_tx lpc_credit_tx_chk #(
  .MAX_CREDITS(MAX_CREDITS)
) u_lpc_credit_tx_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .credit_in(credit_in),
  .consume  (consume),
  .available(available),
  .count    (count)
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
