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

  // OR of the bits below each bit. A prefix tree of log2(N) levels, because the borrow of
  // a negation or a subtraction is a chain as long as the vector.
  function automatic logic [N-1:0] any_below(input logic [N-1:0] vec);
    logic [N-1:0] below;
    below = vec << 1;
    for (int d = 1; d < N; d = d * 2) below = below | (below << d);
    return below;
  endfunction

  logic [N-1:0] mask_r;
  logic [N-1:0] masked;
  logic [N-1:0] masked_below;
  logic [N-1:0] plain_below;
  logic         masked_any;

  assign masked = i_req & mask_r;
  assign masked_below = any_below(masked);
  assign plain_below = any_below(i_req);
  assign masked_any = masked != '0;
  assign o_grant = masked_any ? (masked & ~masked_below) : (i_req & ~plain_below);
  assign o_valid = i_req != '0;

  // Index bit b is the OR of the grant bits whose index has b set
  always_comb begin
    for (int b = 0; b < IDX_W; b++) begin
      logic [N-1:0] select;
      for (int i = 0; i < N; i++) select[i] = ((i >> b) & 1) != 0;
      o_grant_idx[b] = (o_grant & select) != '0;
    end
  end

  // Requests above the last winner go first. Those are the bits with the winner below
  // them, which is the prefix OR of the vector it was picked from.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_r <= '1;
    else if (i_advance && o_valid) mask_r <= masked_any ? masked_below : plain_below;
  end

  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

endmodule
