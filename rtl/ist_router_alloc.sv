// Probe allocator between the port miss queues and the slices.
// We run one iSLIP request, grant and accept iteration per cycle. Every free slice
// grants one requesting port by its round-robin pointer, every port accepts one of its
// grants by its own pointer, and both pointers move past the winner only on an accept.
module ist_router_alloc #(
    parameter int NUM_PORTS  = 8,
    parameter int NUM_SLICES = 8,
    parameter int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [NUM_SLICES-1:0] i_req       [ NUM_PORTS],
    input  logic [NUM_SLICES-1:0] i_slice_free,
    output logic [NUM_SLICES-1:0] o_accept    [ NUM_PORTS],
    output logic [NUM_SLICES-1:0] o_slice_take,
    output logic [PORT_IDX_W-1:0] o_slice_port[NUM_SLICES]
);

  localparam int SLICE_IDX_W = NUM_SLICES > 1 ? $clog2(NUM_SLICES) : 1;

  logic [  NUM_PORTS-1:0] grant_req           [NUM_SLICES];
  logic [  NUM_PORTS-1:0] grant               [NUM_SLICES];
  logic [ PORT_IDX_W-1:0] grant_idx           [NUM_SLICES];
  logic [ NUM_SLICES-1:0] grant_valid;
  logic [ NUM_SLICES-1:0] grant_accepted;
  logic [ NUM_SLICES-1:0] offer               [ NUM_PORTS];
  logic [ NUM_SLICES-1:0] accept              [ NUM_PORTS];
  logic [  NUM_PORTS-1:0] unused_accept_valid;
  logic [SLICE_IDX_W-1:0] unused_accept_idx   [ NUM_PORTS];

  // Grant
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_grant
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign grant_req[s][p] = i_req[p][s] && i_slice_free[s];
    end

    ist_rr_arb #(
        .N(NUM_PORTS),
        .IDX_W(PORT_IDX_W)
    ) u_grant_arb (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req(grant_req[s]),
        .i_advance(grant_accepted[s]),
        .o_grant(grant[s]),
        .o_grant_idx(grant_idx[s]),
        .o_valid(grant_valid[s])
    );
  end

  // Accept
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_accept
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_offer
      assign offer[p][s] = grant[s][p];
    end

    ist_rr_arb #(
        .N(NUM_SLICES),
        .IDX_W(SLICE_IDX_W)
    ) u_accept_arb (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req(offer[p]),
        .i_advance(1'b1),
        .o_grant(accept[p]),
        .o_grant_idx(unused_accept_idx[p]),
        .o_valid(unused_accept_valid[p])
    );

    assign o_accept[p] = accept[p];
  end

  // A slice pointer moves only when its grant was taken
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      grant_accepted[s] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) grant_accepted[s] |= accept[p][s];
    end
  end

  assign o_slice_take = grant_accepted;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port_idx
    assign o_slice_port[s] = grant_idx[s];
  end

  // Allocation checks
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    logic [NUM_PORTS-1:0] takers;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_takers
      assign takers[p] = accept[p][s];
    end
    a_one_port_per_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(takers));
    a_take_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slice_take[s] |-> i_slice_free[s]);
    a_take_from_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_slice_take[s] |-> grant_valid[s] && takers[grant_idx[s]]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_one_slice_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_accept[p]));
    a_accept_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_accept[p] & ~i_req[p]) == '0);
  end

endmodule
