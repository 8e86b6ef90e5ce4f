// ist_rr_arb grant rules and its bound on waiting, for SymbiYosys and the Verilator run
module ist_rr_arb_props #(
    parameter int N = 4,
    parameter int IDX_W = N > 1 ? $clog2(N) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             valid;

  ist_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(i_req),
      .i_advance(i_advance),
      .o_grant(grant),
      .o_grant_idx(grant_idx),
      .o_valid(valid)
  );

  // Grants that passed over each requester since it began to wait
  logic [N-1:0][WAIT_W-1:0] passed_r;
  logic [N-1:0]             index_ok;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || grant[i]) passed_r[i] <= '0;
      else if (i_advance && valid && passed_r[i] != WAIT_W'(N)) passed_r[i] <= passed_r[i] + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) index_ok[i] = !grant[i] || (grant_idx == IDX_W'(i));
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  a_onehot :
  assert property (@(posedge i_clk) !i_rst_n || (grant & (grant - 1'b1)) == '0);
  a_to_requester :
  assert property (@(posedge i_clk) !i_rst_n || (grant & ~i_req) == '0);
  a_busy :
  assert property (@(posedge i_clk) !i_rst_n || (grant != '0) == (i_req != '0));
  a_valid :
  assert property (@(posedge i_clk) !i_rst_n || valid == (i_req != '0));
  a_index :
  assert property (@(posedge i_clk) !i_rst_n || index_ok == '1);
  for (genvar i = 0; i < N; i++) begin : g_wait
    a_bound :
    assert property (@(posedge i_clk) !i_rst_n || passed_r[i] < WAIT_W'(N));
    c_longest :
    cover property (@(posedge i_clk) i_rst_n && grant[i] && passed_r[i] == WAIT_W'(N - 1));
  end
`else
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_to_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req != '0 |-> grant != '0);
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (i_req != '0));
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_ok == '1);
  for (genvar i = 0; i < N; i++) begin : g_wait
    a_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[i] && passed_r[i] == WAIT_W'(N - 1) && i_advance && valid |-> grant[i]);
    c_longest :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) grant[i] && passed_r[i] == WAIT_W'(N - 1));
  end
`endif

endmodule
