// Tree pseudo-LRU over N entries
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

  localparam int LEAVES = 1 << IDX_W;

  // Node k has children 2k+1 and 2k+2; a set bit points the victim to the upper half
  logic [LEAVES-2:0] tree_r;
  logic [LEAVES-2:0] tree_nxt;
  logic [LEAVES-2:0] tree_view;

  // A touch already decided for the end of this cycle turns the victim away early, so
  // that back-to-back fills never pick the slot that the one ahead is writing
  always_comb begin
    int node;
    tree_view = tree_r;
    node = 0;
    if (i_ahead_valid) begin
      for (int level = 0; level < IDX_W; level++) begin
        tree_view[node] = !i_ahead_idx[IDX_W-1-level];
        node = 2 * node + 1 + int'(i_ahead_idx[IDX_W-1-level]);
      end
    end
  end

  always_comb begin
    int node;
    node = 0;
    o_victim = '0;
    for (int level = 0; level < IDX_W; level++) begin
      o_victim[IDX_W-1-level] = tree_view[node];
      node = 2 * node + 1 + int'(tree_view[node]);
    end
    // A victim past N folds back into range
    if (32'(o_victim) >= N) o_victim = o_victim - IDX_W'(LEAVES - N);
  end

  always_comb begin
    int node;
    tree_nxt = tree_r;
    node = 0;
    for (int level = 0; level < IDX_W; level++) begin
      tree_nxt[node] = !i_touch_idx[IDX_W-1-level];
      node = 2 * node + 1 + int'(i_touch_idx[IDX_W-1-level]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tree_r <= '0;
    else if (i_touch) tree_r <= tree_nxt;
  end

  a_victim_range : assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_victim) < N);

endmodule
