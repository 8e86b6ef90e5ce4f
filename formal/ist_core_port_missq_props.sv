// ist_core_port_missq entry life seen from its ports, for SymbiYosys and the Verilator run
module ist_core_port_missq_props
  import ist_pkg::*;
#(
    parameter int NUM_SLICES    = 2,
    parameter int MISSQ_ENTRIES = 4,
    parameter int CTX_ENTRIES   = 2,
    parameter int IDX_W         = MISSQ_ENTRIES > 1 ? $clog2(MISSQ_ENTRIES) : 1,
    parameter int CNT_W         = $clog2(MISSQ_ENTRIES + 1),
    parameter int CTX_W         = CTX_ENTRIES > 1 ? $clog2(CTX_ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests, made legal below
    input logic                           i_request,
    input logic                           i_request_hits,
    input logic          [           1:0] i_root_pick,
    input ist_key_t                       i_key,
    input logic                           i_force_walk,
    input ist_req_attr_t                  i_attr,
    input logic          [      XLEN-1:0] i_va,
    input logic          [NUM_SLICES-1:0] i_accept,
    input logic                           i_done,
    input logic          [     IDX_W-1:0] i_done_pick,
    input logic                           i_done_free,
    input logic                           i_done_force_walk,
    input logic                           i_fence_start,
    input ist_fence_op_t                  i_fence_op,
    input logic          [      MQ_W-1:0] i_look_mq,
    input ist_size_e                      i_look_size,
    input logic          [      MQ_W-1:0] i_ctx_mq
);

  localparam int SLICE_W = NUM_SLICES > 1 ? $clog2(NUM_SLICES) : 1;

  logic       [     CNT_W-1:0] used;
  logic                        ctx_room;
  logic       [     CTX_W-1:0] ctx_take_idx;
  logic       [NUM_SLICES-1:0] probe_req;
  ist_probe_t [NUM_SLICES-1:0] probe;
  logic                        look_issued;

  // A request takes a context use and then, in the next cycle, either allocates an entry
  // with it or gives it back as a hit. Roots come from a set of four.
  logic                        token_r;
  logic       [     CTX_W-1:0] token_ctx_r;
  logic                        ctx_take;
  logic                        alloc;
  logic                        release_use;
  logic       [     CNT_W-1:0] used_r;
  logic       [          63:0] root;

  assign ctx_take = i_request && ctx_room && (!token_r || release_use || alloc);
  assign alloc = token_r && !i_request_hits && used_r != CNT_W'(MISSQ_ENTRIES);
  assign release_use = token_r && !alloc;
  assign root = 64'(i_root_pick) << 44;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) token_r <= 1'b0;
    else token_r <= ctx_take || (token_r && !alloc && !release_use);
  end

  always_ff @(posedge i_clk) begin
    if (ctx_take) token_ctx_r <= ctx_take_idx;
  end

  // Results come back only for issued entries, and the router takes one probe at most
  logic [MISSQ_ENTRIES-1:0] valid_r;
  logic [MISSQ_ENTRIES-1:0] issued_r;
  logic [      SLICE_W-1:0] slice_r   [MISSQ_ENTRIES];
  logic                     done;
  logic [   NUM_SLICES-1:0] accept;
  logic [        IDX_W-1:0] alloc_idx;

  assign done = i_done && issued_r[i_done_pick];

  always_comb begin
    accept = '0;
    for (int s = NUM_SLICES - 1; s >= 0; s--) begin
      if (i_accept[s] && probe_req[s]) accept = NUM_SLICES'(1) << s;
    end
  end

  ist_core_port_missq #(
      .NUM_SLICES(NUM_SLICES),
      .MISSQ_ENTRIES(MISSQ_ENTRIES),
      .CTX_ENTRIES(CTX_ENTRIES),
      .SLOTS(1'b0)
  ) u_missq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_port_id('0),
      .i_alloc_valid(alloc),
      .i_alloc_tag('0),
      .i_alloc_attr(i_attr),
      .i_alloc_key(i_key),
      .i_alloc_force_walk(i_force_walk),
      .i_alloc_va(i_va),
      .i_alloc_ctx(token_ctx_r),
      .o_used(used),
      .i_ctx_take(ctx_take),
      .i_ctx_satp(root),
      .i_ctx_vsatp('0),
      .i_ctx_hgatp('0),
      .o_ctx_room(ctx_room),
      .o_ctx_take_idx(ctx_take_idx),
      .i_ctx_release(release_use),
      .i_ctx_release_idx(token_ctx_r),
      .o_probe_req(probe_req),
      .o_probe(probe),
      .i_probe_accept(accept),
      .i_look_mq(i_look_mq),
      .o_look_va(),
      .o_look_tag(),
      .o_look_attr(),
      .o_look_issued(look_issued),
      .i_look_size(i_look_size),
      .o_look_drop(),
      .o_look_no_fill(),
      .i_done_valid(done),
      .i_done_mq(MQ_W'(i_done_pick)),
      .i_done_free(i_done_free),
      .i_done_force_walk(i_done_force_walk),
      .i_fence_start(i_fence_start),
      .i_fence_op(i_fence_op),
      .i_ctx_mq(i_ctx_mq),
      .o_ctx(),
      .i_slot_view('0),
      .o_slot_req_valid(),
      .o_slot_req_vmid(),
      .o_slot_held()
  );

  // Entries as seen from outside. An allocation takes the lowest free entry, and an entry
  // is issued from the accept of its probe until its result is consumed.
  always_comb begin
    alloc_idx = '0;
    for (int i = MISSQ_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) alloc_idx = IDX_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      issued_r <= '0;
      used_r   <= '0;
    end else begin
      used_r <= used_r + CNT_W'(alloc) - CNT_W'(done && i_done_free);
      if (alloc) valid_r[alloc_idx] <= 1'b1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (accept[s]) issued_r[IDX_W'(probe[s].mq)] <= 1'b1;
      end
      if (done) begin
        issued_r[i_done_pick] <= 1'b0;
        if (i_done_free) valid_r[i_done_pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) slice_r[alloc_idx] <= SLICE_W'(ist_slice_hash(i_key.vpn));
  end

  // Checks of the offers
  logic offer_wrong;
  logic offer_twice;
  logic offer_missing;
  logic look_wrong;

  always_comb begin
    offer_wrong   = 1'b0;
    offer_twice   = 1'b0;
    offer_missing = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (probe_req[s] && (32'(probe[s].mq) >= MISSQ_ENTRIES || !valid_r[IDX_W'(probe[s].mq)] ||
                           issued_r[IDX_W'(probe[s].mq)] || 32'(slice_r[IDX_W'(probe[s].mq)]) != s)) begin
        offer_wrong = 1'b1;
      end
      for (int t = s + 1; t < NUM_SLICES; t++) begin
        if (probe_req[s] && probe_req[t] && probe[s].mq == probe[t].mq) offer_twice = 1'b1;
      end
      for (int i = 0; i < MISSQ_ENTRIES; i++) begin
        if (valid_r[i] && !issued_r[i] && 32'(slice_r[i]) == s && !probe_req[s]) offer_missing = 1'b1;
      end
    end
    look_wrong = 32'(i_look_mq) < MISSQ_ENTRIES && look_issued != (valid_r[IDX_W'(i_look_mq)] &&
                                                                    issued_r[IDX_W'(i_look_mq)]);
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  a_offer_waiting :
  assert property (@(posedge i_clk) !i_rst_n || !offer_wrong);
  a_offer_once :
  assert property (@(posedge i_clk) !i_rst_n || !offer_twice);
  a_offer_every :
  assert property (@(posedge i_clk) !i_rst_n || !offer_missing);
  a_used :
  assert property (@(posedge i_clk) !i_rst_n || used == used_r);
  a_look_issued :
  assert property (@(posedge i_clk) !i_rst_n || !look_wrong);

  c_full_reissue :
  cover property (@(posedge i_clk) i_rst_n && used_r == CNT_W'(MISSQ_ENTRIES) && done && !i_done_free);
`else
  a_offer_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) probe_req != '0 |-> !offer_wrong);
  a_offer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !offer_twice);
  a_offer_every :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !offer_missing);
  a_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used == used_r);
  a_look_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !look_wrong);

  c_full_reissue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) used_r == CNT_W'(MISSQ_ENTRIES) && done && !i_done_free);
`endif

endmodule
