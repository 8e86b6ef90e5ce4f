// Result crossbar from the slices and the walker pool to the ports.
// Each port has a round-robin arbiter over the sources that target it and one output
// register. Every source has a one-entry skid register, so its ready is a flop and a
// result that loses arbitration waits there, ahead of anything newer from that source.
module ist_router_xbar
  import ist_pkg::*;
#(
    parameter int NUM_SOURCES = 9,
    parameter int NUM_PORTS   = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sources
    input  logic        i_src_valid[NUM_SOURCES],
    input  ist_result_t i_src_res  [NUM_SOURCES],
    output logic        o_src_ready[NUM_SOURCES],

    // Ports
    output logic        o_port_valid[NUM_PORTS],
    output ist_result_t o_port_res  [NUM_PORTS],
    input  logic        i_port_ready[NUM_PORTS]
);

  localparam int SRC_IDX_W = NUM_SOURCES > 1 ? $clog2(NUM_SOURCES) : 1;

  logic        [NUM_SOURCES-1:0] skid_valid_r;
  ist_result_t                   skid_r        [NUM_SOURCES];
  logic        [NUM_SOURCES-1:0] head_valid;
  ist_result_t                   head          [NUM_SOURCES];
  logic        [NUM_SOURCES-1:0] won;
  logic        [NUM_SOURCES-1:0] take_new;
  logic        [NUM_SOURCES-1:0] skid_load;

  logic        [  NUM_PORTS-1:0] out_valid_r;
  ist_result_t                   out_r         [  NUM_PORTS];
  logic        [  NUM_PORTS-1:0] out_free;
  logic        [NUM_SOURCES-1:0] port_req      [  NUM_PORTS];
  logic        [NUM_SOURCES-1:0] port_grant    [  NUM_PORTS];
  logic        [  SRC_IDX_W-1:0] port_grant_idx[  NUM_PORTS];
  logic        [  NUM_PORTS-1:0] port_load;

  // Source heads: the skid entry, else the incoming result
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_src
    assign o_src_ready[i] = !skid_valid_r[i];
    assign head_valid[i] = skid_valid_r[i] || i_src_valid[i];
    assign head[i] = skid_valid_r[i] ? skid_r[i] : i_src_res[i];
    assign take_new[i] = i_src_valid[i] && !skid_valid_r[i];
    assign skid_load[i] = take_new[i] && !won[i];
  end

  // Port arbitration
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign out_free[p] = !out_valid_r[p] || i_port_ready[p];

    for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_req
      assign port_req[p][i] = head_valid[i] && (32'(head[i].port) == p) && out_free[p];
    end

    ist_rr_arb #(
        .N(NUM_SOURCES),
        .IDX_W(SRC_IDX_W)
    ) u_arb (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req(port_req[p]),
        .i_advance(1'b1),
        .o_grant(port_grant[p]),
        .o_grant_idx(port_grant_idx[p]),
        .o_valid(port_load[p])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      won[i] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) won[i] |= port_grant[p][i];
    end
  end

  // Skid and output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= '0;
      out_valid_r  <= '0;
    end else begin
      for (int i = 0; i < NUM_SOURCES; i++) begin
        if (skid_load[i]) skid_valid_r[i] <= 1'b1;
        else if (won[i]) skid_valid_r[i] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_load[p]) out_valid_r[p] <= 1'b1;
        else if (i_port_ready[p]) out_valid_r[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      if (skid_load[i]) skid_r[i] <= i_src_res[i];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_load[p]) out_r[p] <= head[port_grant_idx[p]];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out
    assign o_port_valid[p] = out_valid_r[p];
    assign o_port_res[p]   = out_r[p];
  end

  // Conservation: results inside equal results taken minus results delivered
  logic [7:0] held_r;
  logic [7:0] taken_count;
  logic [7:0] given_count;
  logic [7:0] inside_count;

  always_comb begin
    taken_count  = '0;
    given_count  = '0;
    inside_count = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      taken_count += 8'(take_new[i]);
      inside_count += 8'(skid_valid_r[i]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      given_count += 8'(out_valid_r[p] && i_port_ready[p]);
      inside_count += 8'(out_valid_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held_r + taken_count - given_count;
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r == inside_count);

  // Stability is checked against explicit copies, because Verilator mixes up the sampled
  // values of $stable across generate instances.
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_src_checks
    ist_result_t src_res;
    logic        src_stall_r;
    ist_result_t src_seen_r;

    assign src_res = i_src_res[i];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) src_stall_r <= 1'b0;
      else src_stall_r <= i_src_valid[i] && !o_src_ready[i];
      src_seen_r <= src_res;
    end

    a_src_port_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid[i] |-> 32'(head[i].port) < NUM_PORTS);
    a_skid_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r[i] && !won[i] |=> skid_valid_r[i]);
    a_src_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        src_stall_r |-> i_src_valid[i] && (src_res == src_seen_r));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    ist_result_t port_res;
    logic        out_stall_r;
    ist_result_t out_seen_r;

    assign port_res = o_port_res[p];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) out_stall_r <= 1'b0;
      else out_stall_r <= o_port_valid[p] && !i_port_ready[p];
      out_seen_r <= port_res;
    end

    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_grant[p]));
    a_out_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_stall_r |-> o_port_valid[p] && (port_res == out_seen_r));
    a_out_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_port_valid[p] |-> 32'(port_res.port) == p);
  end

endmodule
