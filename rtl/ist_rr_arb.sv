// Round-robin arbiter; the pointer moves past the winner when i_advance is set
module ist_rr_arb #(
    parameter int N = 8,
    parameter int IDX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [N-1:0]     i_req,
    input  logic             i_advance,
    output logic [N-1:0]     o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_plain;

  assign masked = i_req & mask_r;
  assign pick_masked = masked & (~masked + 1'b1);
  assign pick_plain = i_req & (~i_req + 1'b1);
  assign o_grant = (masked != '0) ? pick_masked : pick_plain;
  assign o_valid = i_req != '0;

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) o_grant_idx = IDX_W'(i);
    end
  end

  // Requests above the last winner go first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_r <= '1;
    else if (i_advance && o_valid) mask_r <= ~((o_grant << 1) - 1'b1) & ~o_grant;
  end

  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

endmodule
