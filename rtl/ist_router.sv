// Router between the core ports, the slices and the walker pool.
// Probes cross from the port miss queues to their slices through an iSLIP allocator and
// one register per slice, picking up any giant-array match on the way. Results return
// through a crossbar with one register per port, and walker fills are sent to their
// slice or written into the giant array.
module ist_router
  import ist_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int NUM_SLICES = 8,
    parameter int GIANT_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_global_mode,
    input logic i_ctrl_global_mode,

    // Ports
    input  logic        [NUM_SLICES-1:0] i_port_probe_req[NUM_PORTS],
    input  ist_probe_t  [NUM_SLICES-1:0] i_port_probe    [NUM_PORTS],
    output logic        [NUM_SLICES-1:0] o_port_accept   [NUM_PORTS],
    output logic                         o_port_res_valid[NUM_PORTS],
    output ist_result_t                  o_port_res      [NUM_PORTS],
    input  logic                         i_port_res_ready[NUM_PORTS],

    // Slices
    output logic             o_slice_probe_valid    [NUM_SLICES],
    output ist_slice_probe_t o_slice_probe          [NUM_SLICES],
    input  logic             i_slice_probe_ready    [NUM_SLICES],
    input  logic             i_slice_res_valid      [NUM_SLICES],
    input  ist_result_t      i_slice_res            [NUM_SLICES],
    output logic             o_slice_res_ready      [NUM_SLICES],
    input  logic             i_slice_giant_fix_valid[NUM_SLICES],
    input  ist_giant_fix_t   i_slice_giant_fix      [NUM_SLICES],
    output logic             o_slice_fill_valid     [NUM_SLICES],
    output ist_entry_t       o_slice_fill           [NUM_SLICES],
    input  logic             i_slice_fill_ready     [NUM_SLICES],
    input  logic             i_slice_fill_busy      [NUM_SLICES],

    // Walker pool
    input  logic        i_walk_res_valid,
    input  ist_result_t i_walk_res,
    output logic        o_walk_res_ready,
    input  logic        i_walk_fill_valid,
    input  ist_entry_t  i_walk_fill,
    output logic        o_walk_fill_ready,
    output logic        o_fill_idle,

    // Fence phase 2
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    // Errors, retire list and injection
    input  ist_retire_list_t i_giant_retire,
    output ist_err_t o_giant_err,
    input  ist_inj_t i_giant_inj,
    output logic     o_giant_inj_taken
);

  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int SLICE_IDX_W = NUM_SLICES > 1 ? $clog2(NUM_SLICES) : 1;
  localparam int NUM_SOURCES = NUM_SLICES + 1;

  // Probe path
  logic             [   NUM_SLICES-1:0] slice_free;
  logic             [   NUM_SLICES-1:0] slice_take;
  logic             [   PORT_IDX_W-1:0] slice_port       [ NUM_SLICES];
  ist_probe_t                           chosen_probe     [ NUM_SLICES];
  ist_key_t                             chosen_key       [ NUM_SLICES];
  logic             [   NUM_SLICES-1:0] giant_hit;
  logic             [      GIANT_W-1:0] giant_idx        [ NUM_SLICES];
  logic             [ GIANT_DATA_W-1:0] giant_data       [ NUM_SLICES];
  logic             [GIANT_CHECK_W-1:0] giant_check      [ NUM_SLICES];
  logic             [   NUM_SLICES-1:0] probe_valid_r;
  ist_slice_probe_t                     probe_r          [ NUM_SLICES];
  logic             [       SEEN_W-1:0] giant_seen_count;
  logic             [   NUM_SLICES-1:0] take_r;
  logic             [   NUM_SLICES-1:0] giant_touch;
  logic             [      GIANT_W-1:0] giant_touch_idx  [ NUM_SLICES];

  // Fill path
  logic                                 hold_valid_r;
  ist_entry_t                           hold_r;
  logic                                 hold_giant;
  logic             [  SLICE_IDX_W-1:0] hold_slice;
  logic                                 hold_leave;
  logic                                 giant_fill_taken;
  logic             [   NUM_SLICES-1:0] fill_valid_r;
  ist_entry_t                           fill_r           [ NUM_SLICES];
  logic             [   NUM_SLICES-1:0] fill_free;
  logic             [   NUM_SLICES-1:0] fill_busy;

  // Result sources
  logic                                 src_valid        [NUM_SOURCES];
  ist_result_t                          src_res          [NUM_SOURCES];
  logic                                 src_ready        [NUM_SOURCES];

  // Request allocation
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_free
    assign slice_free[s] = !probe_valid_r[s] || i_slice_probe_ready[s];
  end

  ist_router_alloc #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES),
      .PORT_IDX_W(PORT_IDX_W)
  ) u_alloc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(i_port_probe_req),
      .i_slice_free(slice_free),
      .o_accept(o_port_accept),
      .o_slice_take(slice_take),
      .o_slice_port(slice_port)
  );

  // Probe of the granted port, slice s taking candidate s of that port
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_choose
    assign chosen_probe[s] = i_port_probe[slice_port[s]][s];
    assign chosen_key[s]   = chosen_probe[s].key;
  end

  // Giant array
  ist_router_giant #(
      .NUM_SLICES(NUM_SLICES),
      .GIANT_ENTRIES(GIANT_ENTRIES)
  ) u_giant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_global_mode(i_global_mode),
      .i_ctrl_global_mode(i_ctrl_global_mode),
      .i_lookup_key(chosen_key),
      .o_lookup_hit(giant_hit),
      .o_lookup_idx(giant_idx),
      .o_lookup_data(giant_data),
      .o_lookup_check(giant_check),
      .i_touch_valid(giant_touch),
      .i_touch_idx(giant_touch_idx),
      .i_fill_valid(hold_valid_r && hold_giant),
      .i_fill(hold_r),
      .o_fill_taken(giant_fill_taken),
      .i_fix_valid(i_slice_giant_fix_valid),
      .i_fix(i_slice_giant_fix),
      .i_fence_start(i_fence_start),
      .i_fence_op(i_fence_op),
      .o_fence_done(o_fence_done),
      .o_seen_count(giant_seen_count),
      .i_retire(i_giant_retire),
      .o_err(o_giant_err),
      .i_inj(i_giant_inj),
      .o_inj_taken(o_giant_inj_taken)
  );

  // Slice probe registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (slice_take[s]) probe_valid_r[s] <= 1'b1;
        else if (i_slice_probe_ready[s]) probe_valid_r[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_take[s]) begin
        probe_r[s].probe <= chosen_probe[s];
        probe_r[s].giant_hit <= giant_hit[s];
        probe_r[s].giant_idx <= giant_idx[s];
        probe_r[s].giant_data <= giant_data[s];
        probe_r[s].giant_check <= giant_check[s];
        probe_r[s].seen.too_old <= 1'b0;
        probe_r[s].seen.count <= giant_seen_count;
      end
    end
  end

  // Giant hits touch the pseudo-LRU from the probe registers, a cycle after the lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) take_r <= '0;
    else take_r <= slice_take;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_giant_touch
    assign giant_touch[s] = take_r[s] && probe_r[s].giant_hit;
    assign giant_touch_idx[s] = probe_r[s].giant_idx;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_probe_out
    assign o_slice_probe_valid[s] = probe_valid_r[s];
    assign o_slice_probe[s] = probe_r[s];
  end

  // Walker fills: one holding register, then a slice register or the giant array
  assign hold_giant = (hold_r.size == SZ_1G) || (hold_r.size == SZ_512G);
  assign hold_slice = SLICE_IDX_W'(ist_slice_hash(hold_r.vpn));

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fill_free
    assign fill_free[s] = !fill_valid_r[s] || i_slice_fill_ready[s];
    assign fill_busy[s] = i_slice_fill_busy[s];
  end

  assign hold_leave = hold_valid_r && (hold_giant ? giant_fill_taken : fill_free[hold_slice]);
  assign o_walk_fill_ready = !hold_valid_r || hold_leave;
  assign o_fill_idle = !hold_valid_r && (fill_valid_r == '0) && (fill_busy == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      fill_valid_r <= '0;
    end else begin
      if (i_walk_fill_valid && o_walk_fill_ready) hold_valid_r <= 1'b1;
      else if (hold_leave) hold_valid_r <= 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (hold_leave && !hold_giant && (32'(hold_slice) == s)) fill_valid_r[s] <= 1'b1;
        else if (i_slice_fill_ready[s]) fill_valid_r[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk_fill_valid && o_walk_fill_ready) hold_r <= i_walk_fill;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (hold_leave && !hold_giant && (32'(hold_slice) == s)) fill_r[s] <= hold_r;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fill_out
    assign o_slice_fill_valid[s] = fill_valid_r[s];
    assign o_slice_fill[s] = fill_r[s];
  end

  // Result crossbar, walker pool last
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_src
    assign src_valid[s] = i_slice_res_valid[s];
    assign src_res[s] = i_slice_res[s];
    assign o_slice_res_ready[s] = src_ready[s];
  end

  assign src_valid[NUM_SLICES] = i_walk_res_valid;
  assign src_res[NUM_SLICES] = i_walk_res;
  assign o_walk_res_ready = src_ready[NUM_SLICES];

  ist_router_xbar #(
      .NUM_SOURCES(NUM_SOURCES),
      .NUM_PORTS  (NUM_PORTS)
  ) u_xbar (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_src_valid(src_valid),
      .i_src_res(src_res),
      .o_src_ready(src_ready),
      .o_port_valid(o_port_res_valid),
      .o_port_res(o_port_res),
      .i_port_ready(i_port_res_ready)
  );

  // Channel checks. Stability is checked against explicit copies, because Verilator
  // mixes up the sampled values of $stable across generate instances.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_checks
    logic             [NUM_PORTS-1:0] takers;
    ist_slice_probe_t                 probe_out;
    ist_entry_t                       fill_out;
    logic                             probe_stall_r;
    ist_slice_probe_t                 probe_seen_r;
    logic                             fill_stall_r;
    ist_entry_t                       fill_seen_r;

    assign probe_out = o_slice_probe[s];
    assign fill_out  = o_slice_fill[s];
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_takers
      assign takers[p] = o_port_accept[p][s];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        probe_stall_r <= 1'b0;
        fill_stall_r  <= 1'b0;
      end else begin
        probe_stall_r <= o_slice_probe_valid[s] && !i_slice_probe_ready[s];
        fill_stall_r  <= o_slice_fill_valid[s] && !i_slice_fill_ready[s];
      end
      probe_seen_r <= probe_out;
      fill_seen_r  <= fill_out;
    end

    a_one_probe_per_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(takers));
    a_probe_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        probe_stall_r |-> o_slice_probe_valid[s] && (probe_out == probe_seen_r));
    a_probe_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_slice_probe_valid[s] |-> 32'(SLICE_IDX_W'(ist_slice_hash(
        probe_out.probe.key.vpn
    ))) == s);
    a_fill_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_stall_r |-> o_slice_fill_valid[s] && (fill_out == fill_seen_r));
    a_fill_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_slice_fill_valid[s] |-> 32'(SLICE_IDX_W'(ist_slice_hash(
        fill_out.vpn
    ))) == s);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_one_accept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_port_accept[p]));
  end

  a_walk_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_fill_valid && !o_walk_fill_ready |=> i_walk_fill_valid && $stable(
      i_walk_fill
  ));

  if ((NUM_SLICES & (NUM_SLICES - 1)) != 0 || NUM_SLICES > 8) begin : g_bad_slices
    $error("NUM_SLICES must be a power of two up to 8");
  end

endmodule
