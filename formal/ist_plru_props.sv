// ist_plru victim rules, for SymbiYosys and the Verilator run
module ist_plru_props #(
    parameter int N = 6,
    parameter int IDX_W = $clog2(N)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_touch,
    input logic [IDX_W-1:0] i_touch_idx,
    input logic             i_ahead_valid,
    input logic [IDX_W-1:0] i_ahead_idx
);

  localparam int RUN_W = $clog2(N);

  logic [IDX_W-1:0] victim;

  ist_plru #(
      .N(N)
  ) u_plru (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_touch(i_touch),
      .i_touch_idx(i_touch_idx),
      .i_ahead_valid(i_ahead_valid),
      .i_ahead_idx(i_ahead_idx),
      .o_victim(victim)
  );

  // Entry touched last
  logic             last_valid_r;
  logic [IDX_W-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      last_r <= '0;
    end else if (i_touch) begin
      last_valid_r <= 1'b1;
      last_r <= i_touch_idx;
    end
  end

  // Runs of N fills that each take the victim. Any other touch starts a new run.
  logic             victim_fill;
  logic [RUN_W-1:0] run_r;
  logic [    N-1:0] seen_r;
  logic [    N-1:0] chosen;
  logic             round_done;

  assign victim_fill = i_touch && !i_ahead_valid && i_touch_idx == victim;
  assign round_done  = victim_fill && run_r == RUN_W'(N - 1);

  always_comb begin
    chosen = '0;
    chosen[victim] = victim_fill;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_touch && !victim_fill) || round_done) begin
      run_r  <= '0;
      seen_r <= '0;
    end else if (victim_fill) begin
      run_r  <= run_r + 1'b1;
      seen_r <= seen_r | chosen;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle, and every index names an entry
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_touch_range :
  assume property (@(posedge i_clk) 32'(i_touch_idx) < N);
  m_ahead_range :
  assume property (@(posedge i_clk) 32'(i_ahead_idx) < N);

  a_range :
  assert property (@(posedge i_clk) !i_rst_n || 32'(victim) < N);
  a_not_last :
  assert property (@(posedge i_clk) !i_rst_n || !last_valid_r || victim != last_r);
  a_not_ahead :
  assert property (@(posedge i_clk) !i_rst_n || !i_ahead_valid || victim != i_ahead_idx);
  a_no_repeat :
  assert property (@(posedge i_clk) !i_rst_n || !victim_fill || !seen_r[victim]);
  a_round :
  assert property (@(posedge i_clk) !i_rst_n || !round_done || (seen_r | chosen) == '1);
  c_round :
  cover property (@(posedge i_clk) i_rst_n && round_done && last_valid_r);
`else
  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(victim) < N);
  a_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_valid_r |-> victim != last_r);
  a_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_valid |-> victim != i_ahead_idx);
  a_no_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_fill |-> !seen_r[victim]);
  a_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_done |-> (seen_r | chosen) == '1);
  c_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) round_done);
`endif

endmodule
