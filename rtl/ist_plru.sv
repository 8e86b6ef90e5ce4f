// Pseudo-LRU over N entries that need not be a power of two.
// The entries form SUBS subtrees of SIZE entries, SIZE being the largest power of two that
// divides N (half of N when N is one), so 48 entries are three trees of 16. The root keeps the
// true use order of the subtrees, one bit per pair, and each subtree is a plain binary tree,
// so fills that take only the victim go round all N entries in N fills. The victims of the
// oldest and second oldest subtrees are registered from the state after each touch, and a
// fill ahead in the oldest subtree moves the victim to the second one.
module ist_plru #(
    parameter int N = 32,
    parameter int IDX_W = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_touch,
    input  logic [IDX_W-1:0] i_touch_idx,
    input  logic             i_ahead_valid,
    input  logic [IDX_W-1:0] i_ahead_idx,
    output logic [IDX_W-1:0] o_victim
);

  function automatic int subtree_size(int n);
    int size;
    size = 1;
    while (n % (2 * size) == 0) size = 2 * size;
    return size == n ? n / 2 : size;
  endfunction

  localparam int SIZE = subtree_size(N);
  localparam int SUBS = N / SIZE;
  localparam int LEAF_W = $clog2(SIZE);
  localparam int LEAF_B = LEAF_W > 0 ? LEAF_W : 1;
  localparam int SUB_W = $clog2(SUBS);
  localparam int PAIRS = SUBS * (SUBS - 1) / 2;
  localparam int NODES = SIZE > 1 ? SIZE - 1 : 1;

  // Two entries cannot keep both the last touched one and a fill ahead out of the victim
  if (N < 3) begin : g_size_check
    $error("ist_plru needs at least three entries");
  end

  // Bit of the pair i < j, set when subtree i was used after subtree j
  function automatic int pair(int i, int j);
    return i * SUBS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  function automatic logic older(logic [PAIRS-1:0] order, int i, int j);
    return i < j ? !order[pair(i, j)] : order[pair(j, i)];
  endfunction

  // Node k has children 2k+1 and 2k+2, and a set bit points the victim to the upper half
  function automatic logic [NODES-1:0] tree_touch(logic [NODES-1:0] tree, logic [LEAF_B-1:0] leaf);
    int node;
    node = 0;
    for (int level = 0; level < LEAF_W; level++) begin
      tree[node] = !leaf[LEAF_W-1-level];
      node = 2 * node + 1 + int'(leaf[LEAF_W-1-level]);
    end
    return tree;
  endfunction

  function automatic logic [LEAF_B-1:0] tree_victim(logic [NODES-1:0] tree);
    logic [LEAF_B-1:0] leaf;
    int node;
    leaf = '0;
    node = 0;
    for (int level = 0; level < LEAF_W; level++) begin
      leaf[LEAF_W-1-level] = tree[node];
      node = 2 * node + 1 + int'(tree[node]);
    end
    return leaf;
  endfunction

  function automatic logic [IDX_W-1:0] index_of(int sub, logic [LEAF_B-1:0] leaf);
    return IDX_W'(sub * SIZE) | IDX_W'(leaf & LEAF_B'(SIZE - 1));
  endfunction

  logic [ PAIRS-1:0]            order_r;
  logic [ PAIRS-1:0]            order_nxt;
  logic [  SUBS-1:0][NODES-1:0] tree_r;
  logic [  SUBS-1:0][NODES-1:0] tree_nxt;
  logic [ SUB_W-1:0]            touch_sub;
  logic [LEAF_B-1:0]            touch_leaf;
  logic [  SUBS-1:0]            is_oldest;
  logic [  SUBS-1:0]            is_second;
  logic [ IDX_W-1:0]            first_nxt;
  logic [ IDX_W-1:0]            second_nxt;
  logic [ IDX_W-1:0]            first_r;
  logic [ IDX_W-1:0]            second_r;
  logic [ SUB_W-1:0]            first_sub;
  logic [ SUB_W-1:0]            ahead_sub;

  assign touch_sub  = SUB_W'(i_touch_idx >> LEAF_W);
  assign touch_leaf = LEAF_B'(i_touch_idx);

  // Touch: the subtree becomes the newest, and its tree turns away from the entry
  always_comb begin
    order_nxt = order_r;
    tree_nxt  = tree_r;
    if (i_touch) begin
      for (int i = 0; i < SUBS; i++) begin
        for (int j = i + 1; j < SUBS; j++) begin
          if (32'(touch_sub) == i) order_nxt[pair(i, j)] = 1'b1;
          if (32'(touch_sub) == j) order_nxt[pair(i, j)] = 1'b0;
        end
        if (32'(touch_sub) == i) tree_nxt[i] = tree_touch(tree_r[i], touch_leaf);
      end
    end
  end

  // Oldest and second oldest subtree after the touch
  always_comb begin
    for (int s = 0; s < SUBS; s++) begin
      is_oldest[s] = 1'b1;
      for (int j = 0; j < SUBS; j++) begin
        if (j != s && !older(order_nxt, s, j)) is_oldest[s] = 1'b0;
      end
    end
    for (int s = 0; s < SUBS; s++) begin
      is_second[s] = !is_oldest[s];
      for (int j = 0; j < SUBS; j++) begin
        if (j != s && !older(order_nxt, s, j) && !is_oldest[j]) is_second[s] = 1'b0;
      end
    end
  end

  always_comb begin
    first_nxt  = '0;
    second_nxt = '0;
    for (int s = 0; s < SUBS; s++) begin
      if (is_oldest[s]) first_nxt = first_nxt | index_of(s, tree_victim(tree_nxt[s]));
      if (is_second[s]) second_nxt = second_nxt | index_of(s, tree_victim(tree_nxt[s]));
    end
  end

  // Reset order: subtree 0 oldest, every tree pointing at its first entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r  <= '0;
      tree_r   <= '0;
      first_r  <= '0;
      second_r <= IDX_W'(SIZE);
    end else begin
      order_r  <= order_nxt;
      tree_r   <= tree_nxt;
      first_r  <= first_nxt;
      second_r <= second_nxt;
    end
  end

  // A fill ahead is written at the end of this cycle, so the victim leaves its subtree
  assign first_sub = SUB_W'(first_r >> LEAF_W);
  assign ahead_sub = SUB_W'(i_ahead_idx >> LEAF_W);
  assign o_victim  = (i_ahead_valid && ahead_sub == first_sub) ? second_r : first_r;

  a_victim_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_victim) < N);
  a_victim_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_valid |-> o_victim != i_ahead_idx);
  a_victim_not_touched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_touch
  ) |-> o_victim != $past(
      i_touch_idx
  ));
  a_order_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(is_oldest) && $onehot(is_second));

endmodule
