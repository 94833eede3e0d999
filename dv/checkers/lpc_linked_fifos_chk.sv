// Linked FIFOs checker

module lpc_linked_fifos_chk #(
  parameter  int unsigned KEYS   = 16,
  parameter  int unsigned NODES  = 64,
  localparam int unsigned KeyW   = (KEYS > 1) ? $clog2(KEYS) : 1,
  localparam int unsigned NodeW  = (NODES > 1) ? $clog2(NODES) : 1,
  localparam int unsigned SeqW   = NodeW + 1,
  localparam int unsigned CountW = $clog2(NODES + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push_valid,
  input logic [ KeyW-1:0] push_key,
  input logic [NodeW-1:0] push_node,
  input logic             pop_valid,
  input logic [ KeyW-1:0] pop_key,
  input logic [NodeW-1:0] pop_node,
  input logic [ KEYS-1:0] nonempty,
  input logic [NodeW-1:0] head_q    [ KEYS],
  input logic [NodeW-1:0] tail_q    [ KEYS],
  input logic [NodeW-1:0] next_q    [NODES]
);

  // Reference lists
  // Every node in a list carries its key and its place in that key's push
  // order, so the head, the link behind it and the tail can each be checked
  // with one lookup and no walk along the list.
  logic [NODES-1:0] held_q;
  logic [ KeyW-1:0] node_key_q [NODES];
  logic [ SeqW-1:0] node_seq_q [NODES];
  logic [ SeqW-1:0] push_seq_q [ KEYS];
  logic [ SeqW-1:0] pop_seq_q  [ KEYS];
  logic             pop_take;
  logic             push_free;

  assign pop_take  = pop_valid && nonempty[pop_key];
  assign push_free = !held_q[push_node] || (pop_take && (pop_node == push_node));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      for (int unsigned k = 0; k < KEYS; k++) begin
        push_seq_q[k] <= '0;
        pop_seq_q[k]  <= '0;
      end
    end else begin
      if (pop_take) begin
        held_q[pop_node]   <= 1'b0;
        pop_seq_q[pop_key] <= pop_seq_q[pop_key] + 1'b1;
      end
      if (push_valid) begin
        held_q[push_node]    <= 1'b1;
        push_seq_q[push_key] <= push_seq_q[push_key] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      node_key_q[push_node] <= push_key;
      node_seq_q[push_node] <= push_seq_q[push_key];
    end
  end

  // Count listed nodes
  logic [CountW-1:0] held_count;
  logic [CountW-1:0] listed_count;
  logic [  SeqW-1:0] key_count    [KEYS];

  always_comb begin
    listed_count = '0;
    for (int unsigned k = 0; k < KEYS; k++) begin
      key_count[k] = push_seq_q[k] - pop_seq_q[k];
      listed_count = listed_count + CountW'(key_count[k]);
    end
    held_count = CountW'($countones(held_q));
  end

  // Pops and pushes
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> nonempty[pop_key])
  else $error("%m: pop of key %0d while its list is empty", pop_key);

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_take |-> held_q[pop_node] && (node_key_q[pop_node] == pop_key) &&
                 (node_seq_q[pop_node] == pop_seq_q[pop_key]))
  else $error("%m: key %0d popped node %0d, not the oldest node pushed to it", pop_key, pop_node);

  a_push_node_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> 32'(push_node) < NODES)
  else $error("%m: node %0d pushed, the lists have %0d nodes", push_node, NODES);

  a_push_free_node :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_free)
  else $error("%m: node %0d pushed to key %0d while it is in a list", push_node, push_key);

  // Node count
  a_node_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (listed_count == held_count) && (32'(held_count) <= NODES))
  else $error("%m: %0d nodes in the lists, %0d nodes held", listed_count, held_count);

  // Per-key list state
  for (genvar k = 0; k < KEYS; k++) begin : g_key
    logic [NodeW-1:0] head;
    logic [NodeW-1:0] second;
    logic [NodeW-1:0] tail;

    assign head   = head_q[k];
    assign second = next_q[head_q[k]];
    assign tail   = tail_q[k];

    a_nonempty_count :
    assert property (@(posedge clk) disable iff (!rst_n) nonempty[k] == (key_count[k] != '0))
    else $error("%m: key %0d nonempty %0d with %0d nodes", k, nonempty[k], key_count[k]);

    a_head_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
      nonempty[k] |-> held_q[head] && (node_key_q[head] == KeyW'(k)) &&
                      (node_seq_q[head] == pop_seq_q[k]))
    else $error("%m: key %0d head %0d is not its oldest node", k, head);

    a_head_link :
    assert property (@(posedge clk) disable iff (!rst_n)
      (key_count[k] > SeqW'(1)) |-> held_q[second] && (node_key_q[second] == KeyW'(k)) &&
                                    (node_seq_q[second] == pop_seq_q[k] + 1'b1))
    else $error("%m: key %0d head %0d links to %0d, not its second node", k, head, second);

    a_tail_newest :
    assert property (@(posedge clk) disable iff (!rst_n)
      nonempty[k] |-> held_q[tail] && (node_key_q[tail] == KeyW'(k)) &&
                      (node_seq_q[tail] == push_seq_q[k] - 1'b1))
    else $error("%m: key %0d tail %0d is not its newest node", k, tail);

    a_head_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      nonempty[k] |-> ((head == tail) == (key_count[k] == SeqW'(1))))
    else $error("%m: key %0d head %0d and tail %0d disagree with %0d nodes", k, head, tail,
                key_count[k]);
  end

endmodule
