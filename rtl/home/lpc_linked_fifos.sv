// Linked per-key FIFOs

module lpc_linked_fifos #(
  parameter  int unsigned KEYS  = 16,
  parameter  int unsigned NODES = 64,
  localparam int unsigned KeyW  = (KEYS > 1) ? $clog2(KEYS) : 1,
  localparam int unsigned NodeW = (NODES > 1) ? $clog2(NODES) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push_valid,
  input  logic [ KeyW-1:0] push_key,
  input  logic [NodeW-1:0] push_node,
  input  logic             pop_valid,
  input  logic [ KeyW-1:0] pop_key,
  output logic [NodeW-1:0] pop_node,
  output logic [ KEYS-1:0] nonempty
);

  logic [NodeW-1:0] next_q     [NODES];
  logic [NODES-1:0] linked_q;
  logic [NodeW-1:0] head_q     [ KEYS];
  logic [NodeW-1:0] tail_q     [ KEYS];
  logic [ KEYS-1:0] nonempty_q;
  logic [NodeW-1:0] pop_next;
  logic             do_pop;
  logic             pop_last;

  // Read the head
  assign nonempty = nonempty_q;
  assign pop_node = head_q[pop_key];
  assign do_pop   = pop_valid && nonempty_q[pop_key];
  assign pop_last = (head_q[pop_key] == tail_q[pop_key]);

  // Read a written link only
  // The links have no reset. A flag of their own, rather than the pop
  // condition, masks a link that was never written, because synthesis would
  // drop a mask that repeats the condition of its only user.
  assign pop_next = linked_q[pop_node] ? next_q[pop_node] : '0;

  // Move heads and tails
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      for (int unsigned k = 0; k < KEYS; k++) begin
        head_q[k] <= '0;
        tail_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < KEYS; k++) begin
        if (do_pop && (pop_key == KeyW'(k))) begin
          if (pop_last) begin
            nonempty_q[k] <= 1'b0;
          end else begin
            head_q[k] <= pop_next;
          end
        end
        if (push_valid && (push_key == KeyW'(k))) begin
          tail_q[k]     <= push_node;
          nonempty_q[k] <= 1'b1;
          if (!nonempty_q[k] || (do_pop && (pop_key == KeyW'(k)) && pop_last)) begin
            head_q[k] <= push_node;
          end
        end
      end
    end
  end

  // Link behind the tail
  always_ff @(posedge clk) begin
    if (push_valid && nonempty_q[push_key]) begin
      next_q[tail_q[push_key]] <= push_node;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_q <= '0;
    end else if (push_valid && nonempty_q[push_key]) begin
      linked_q[tail_q[push_key]] <= 1'b1;
    end
  end

endmodule
