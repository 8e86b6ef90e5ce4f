// Miss queue of a core port.
// Every L1 miss takes an entry that waits until the router accepts its probe and then
// until its result is consumed. Each slice is offered the oldest waiting entry for it,
// found with an age matrix. Root pointers are kept once per distinct context in a small
// table that counts the uses of each entry, taken when the port accepts a request and given
// back when it hits or its miss is freed. A fence marks every issued entry that it could
// cover: a local fence lets its result answer without filling the L1, and a broadcast
// drops a result read before the broadcast reached its source and sends the probe again.
// Broadcast marks are kept per page size, so an address in the same region but another
// page never costs a second walk. In the full build a guest entry is offered
// only while its VMID slot is live, and an entry whose VMID has none asks for one.
module ist_core_port_missq
  import ist_pkg::*;
#(
    parameter int NUM_SLICES = 8,
    parameter int MISSQ_ENTRIES = 16,
    parameter int CTX_ENTRIES = 4,
    parameter int IDX_W = MISSQ_ENTRIES > 1 ? $clog2(MISSQ_ENTRIES) : 1,
    parameter int CNT_W = $clog2(MISSQ_ENTRIES + 1),
    parameter int CTX_W = CTX_ENTRIES > 1 ? $clog2(CTX_ENTRIES) : 1,
    parameter bit SLOTS = ist_cfg_pkg::FULL_BUILD
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // Allocation from the lookup pipeline
    input logic                      i_alloc_valid,
    input logic          [TAG_W-1:0] i_alloc_tag,
    input ist_req_attr_t             i_alloc_attr,
    input ist_key_t                  i_alloc_key,
    input logic                      i_alloc_force_walk,
    input logic          [ XLEN-1:0] i_alloc_va,
    input logic          [CTX_W-1:0] i_alloc_ctx,

    output logic [CNT_W-1:0] o_used,

    // Context uses, taken at acceptance and given back by a request that allocates nothing
    input  logic             i_ctx_take,
    input  logic [ XLEN-1:0] i_ctx_satp,
    input  logic [ XLEN-1:0] i_ctx_vsatp,
    input  logic [ XLEN-1:0] i_ctx_hgatp,
    output logic             o_ctx_room,
    output logic [CTX_W-1:0] o_ctx_take_idx,
    input  logic             i_ctx_release,
    input  logic [CTX_W-1:0] i_ctx_release_idx,

    // Probes toward the router
    output logic       [NUM_SLICES-1:0] o_probe_req,
    output ist_probe_t [NUM_SLICES-1:0] o_probe,
    input  logic       [NUM_SLICES-1:0] i_probe_accept,

    // Entry of the result at the head of the response buffer
    input  logic          [ MQ_W-1:0] i_look_mq,
    output logic          [ XLEN-1:0] o_look_va,
    output logic          [TAG_W-1:0] o_look_tag,
    output ist_req_attr_t             o_look_attr,
    output logic                      o_look_issued,
    input  logic                      i_look_valid,
    input  ist_size_e                 i_look_size,
    input  ist_seen_t                 i_look_seen,
    output logic                      o_look_drop,
    output logic                      o_look_no_fill,

    // Result consumed: free the entry, or offer its probe again
    input logic            i_done_valid,
    input logic [MQ_W-1:0] i_done_mq,
    input logic            i_done_free,
    input logic            i_done_force_walk,

    // Fence that targets this port
    input logic          i_fence_start,
    input ist_fence_op_t i_fence_op,

    // Context read by the walker pool
    input  logic     [MQ_W-1:0] i_ctx_mq,
    output ist_ctx_t            o_ctx,

    // VMID slots
    input  ist_slot_view_t                      i_slot_view,
    output logic                                o_slot_req_valid,
    output logic           [        VMID_W-1:0] o_slot_req_vmid,
    output logic           [NUM_VMID_SLOTS-1:0] o_slot_held
);

  localparam int SLICE_W = NUM_SLICES > 1 ? $clog2(NUM_SLICES) : 1;
  // Every miss-queue entry and the two lookup cycles can hold a use
  localparam int REF_W = $clog2(MISSQ_ENTRIES + 3);
  localparam int SIZES = int'(SZ_512G) + 1;

  // Root pointers that one context holds
  typedef struct packed {
    logic [XLEN-1:0] satp;
    logic [XLEN-1:0] vsatp;
    logic [XLEN-1:0] hgatp;
  } roots_t;

  typedef struct packed {
    logic      hit;
    ist_size_e size;
  } cover_t;

  // Could a fence cover the translation that an entry waits for, and the smallest
  // page size at which it does. Cover only grows with the size.
  function automatic cover_t fence_could_cover(input ist_key_t k, input ist_fence_op_t f);
    cover_t c;
    ist_entry_t e;
    logic wide;
    e = '0;
    e.vpn = k.vpn;
    e.stage = k.stage;
    e.s_mode = k.s_mode;
    e.g_mode = k.g_mode;
    e.asid = k.asid;
    e.vmid = k.vmid;
    e.slot = k.slot;
    e.core = k.core;
    wide = (k.stage == STG_G) ? k.g_mode : k.s_mode;
    c.hit = 1'b0;
    c.size = SZ_512G;
    for (int z = int'(SZ_512G); z >= int'(SZ_4K); z--) begin
      e.leaf_size = ist_size_e'(z);
      e.size = e.leaf_size;
      if ((wide || (z != int'(SZ_512G))) && ist_fence_covers(e, f)) begin
        c.hit  = 1'b1;
        c.size = ist_size_e'(z);
      end
    end
    return c;
  endfunction

  // Entry state
  logic          [MISSQ_ENTRIES-1:0] valid_r;
  logic          [MISSQ_ENTRIES-1:0] valid_nxt;
  logic          [MISSQ_ENTRIES-1:0] issued_r;
  logic          [MISSQ_ENTRIES-1:0] issued_nxt;
  logic          [        SIZES-1:0] mark_valid_r    [MISSQ_ENTRIES];
  logic          [        SIZES-1:0] mark_valid_nxt  [MISSQ_ENTRIES];
  logic          [        SIZES-1:0] mark_aged_r     [MISSQ_ENTRIES];
  logic          [        SIZES-1:0] mark_aged_nxt   [MISSQ_ENTRIES];
  logic          [       SEEN_W-1:0] mark_count_r    [MISSQ_ENTRIES] [SIZES];
  logic          [       SEEN_W-1:0] mark_count_nxt  [MISSQ_ENTRIES] [SIZES];
  logic          [MISSQ_ENTRIES-1:0] marked;
  logic          [MISSQ_ENTRIES-1:0] no_fill_r;
  logic          [MISSQ_ENTRIES-1:0] no_fill_nxt;
  logic          [MISSQ_ENTRIES-1:0] force_r;
  logic          [MISSQ_ENTRIES-1:0] force_nxt;
  logic          [MISSQ_ENTRIES-1:0] older_r         [MISSQ_ENTRIES];
  logic          [MISSQ_ENTRIES-1:0] older_nxt       [MISSQ_ENTRIES];
  logic          [         XLEN-1:0] va_r            [MISSQ_ENTRIES];
  logic          [        TAG_W-1:0] tag_r           [MISSQ_ENTRIES];
  ist_req_attr_t                     attr_r          [MISSQ_ENTRIES];
  ist_key_t                          key_r           [MISSQ_ENTRIES];
  logic          [      SLICE_W-1:0] slice_r         [MISSQ_ENTRIES];
  logic          [        CTX_W-1:0] ctx_r           [MISSQ_ENTRIES];
  logic          [        CNT_W-1:0] used_r;

  // Context table
  logic          [        REF_W-1:0] ref_r           [  CTX_ENTRIES];
  logic          [        REF_W-1:0] ref_nxt         [  CTX_ENTRIES];
  roots_t                            roots_r         [  CTX_ENTRIES];
  roots_t                            alloc_roots;
  logic          [  CTX_ENTRIES-1:0] ctx_same;
  logic          [  CTX_ENTRIES-1:0] ctx_free;
  logic          [        CTX_W-1:0] alloc_ctx;
  logic                              alloc_ctx_new;

  // Allocation
  logic          [        IDX_W-1:0] alloc_idx;
  logic          [MISSQ_ENTRIES-1:0] alloc_onehot;
  logic          [      SLICE_W-1:0] alloc_slice;
  logic          [              2:0] alloc_hash;

  // Probe selection
  logic          [MISSQ_ENTRIES-1:0] waiting;
  logic          [MISSQ_ENTRIES-1:0] cand            [   NUM_SLICES];
  logic          [MISSQ_ENTRIES-1:0] oldest          [   NUM_SLICES];
  logic          [MISSQ_ENTRIES-1:0] accepted;
  ist_probe_t                        offer           [MISSQ_ENTRIES];
  ist_probe_t                        offer_or        [   NUM_SLICES];

  // VMID slots
  logic          [MISSQ_ENTRIES-1:0] mapped;
  logic          [MISSQ_ENTRIES-1:0] alive_r;
  logic          [MISSQ_ENTRIES-1:0] alive_nxt;
  logic          [MISSQ_ENTRIES-1:0] unmapped;
  logic          [MISSQ_ENTRIES-1:0] unmapped_oldest;
  logic          [        IDX_W-1:0] resolve_idx;
  ist_slot_find_t                    resolve_find;
  logic                              resolve;
  logic                              slot_req_valid_r;
  logic          [       VMID_W-1:0] slot_req_vmid_r;

  // Fence marks
  cover_t                            fence_cover     [MISSQ_ENTRIES];
  logic          [MISSQ_ENTRIES-1:0] covered;
  logic          [MISSQ_ENTRIES-1:0] covered_drop;
  logic          [MISSQ_ENTRIES-1:0] covered_no_fill;
  logic          [MISSQ_ENTRIES-1:0] done_onehot;

  // Broadcast count
  logic          [       SEEN_W-1:0] seen_count_r;
  logic          [       SEEN_W-1:0] seen_count_nxt;
  logic                              seen_step;

  // Free entry and context slot
  always_comb begin
    alloc_idx = '0;
    for (int i = MISSQ_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) alloc_idx = IDX_W'(i);
    end
    alloc_onehot = '0;
    alloc_onehot[alloc_idx] = i_alloc_valid;
  end

  assign alloc_roots.satp  = i_ctx_satp;
  assign alloc_roots.vsatp = i_ctx_vsatp;
  assign alloc_roots.hgatp = i_ctx_hgatp;

  always_comb begin
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      ctx_same[c] = (ref_r[c] != '0) && (roots_r[c] == alloc_roots);
      ctx_free[c] = ref_r[c] == '0;
    end
    alloc_ctx = '0;
    for (int c = CTX_ENTRIES - 1; c >= 0; c--) begin
      if (ctx_free[c]) alloc_ctx = CTX_W'(c);
    end
    for (int c = CTX_ENTRIES - 1; c >= 0; c--) begin
      if (ctx_same[c]) alloc_ctx = CTX_W'(c);
    end
    alloc_ctx_new = ctx_same == '0;
  end

  assign o_ctx_room = (ctx_same != '0) || (ctx_free != '0);
  assign o_ctx_take_idx = alloc_ctx;

  assign alloc_hash = ist_slice_hash(i_alloc_key.vpn);
  assign alloc_slice = SLICE_W'(alloc_hash);

  // A guest entry waits for a live slot of its VMID. The oldest entry without one is
  // looked up each cycle, and asks for a slot when its VMID has none.
  //
  // Whether an entry's slot is live is taken from the view of the cycle before, in a flop
  // per entry, because the view comes from the slot table through every port and the
  // probe goes on to the router in the same cycle. A slot live in one cycle is at worst
  // retired in the next, never free or mapped to another VMID, because it is freed only
  // after a sweep of every slice. A probe that carries a slot retired a cycle earlier
  // therefore misses in its slice, which checks the slot against the view of its own cycle,
  // and holds the slot until its result is consumed like any other probe.
  // The flop also holds that a first-stage entry needs no slot, so the probe selection
  // starts from flops alone.
  always_comb begin
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      alive_nxt[i] = (key_r[i].stage == STG_S) || ist_slot_alive(i_slot_view, key_r[i].slot, key_r[i].vmid);
      if (alloc_onehot[i]) alive_nxt[i] = (i_alloc_key.stage == STG_S) || ist_slot_alive(i_slot_view, i_alloc_key.slot, i_alloc_key.vmid);
      else if (resolve && resolve_find.found && (resolve_idx == IDX_W'(i))) alive_nxt[i] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= '0;
    else alive_r <= alive_nxt;
  end

  always_comb begin
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      mapped[i] = !SLOTS || alive_r[i];
    end
    unmapped = valid_r & ~issued_r & ~mapped;
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      unmapped_oldest[i] = unmapped[i];
      for (int j = 0; j < MISSQ_ENTRIES; j++) begin
        if (unmapped[j] && older_r[j][i]) unmapped_oldest[i] = 1'b0;
      end
    end
    resolve_idx = '0;
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      if (unmapped_oldest[i]) resolve_idx = resolve_idx | IDX_W'(i);
    end
  end

  assign resolve_find = ist_slot_find(i_slot_view, key_r[resolve_idx].vmid);
  assign resolve = unmapped != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_req_valid_r <= 1'b0;
      slot_req_vmid_r  <= '0;
    end else begin
      slot_req_valid_r <= resolve && !resolve_find.found;
      slot_req_vmid_r  <= key_r[resolve_idx].vmid;
    end
  end

  assign o_slot_req_valid = slot_req_valid_r;
  assign o_slot_req_vmid  = slot_req_vmid_r;

  // Slots carried by issued guest probes, until the result is consumed
  always_comb begin
    o_slot_held = '0;
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      if (SLOTS && issued_r[i] && (key_r[i].stage != STG_S)) o_slot_held[key_r[i].slot] = 1'b1;
    end
  end

  // Oldest waiting entry for each slice
  assign waiting = valid_r & ~issued_r & mapped;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < MISSQ_ENTRIES; i++) begin
        cand[s][i] = waiting[i] && (32'(slice_r[i]) == s);
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < MISSQ_ENTRIES; i++) begin
        oldest[s][i] = cand[s][i];
        for (int j = 0; j < MISSQ_ENTRIES; j++) begin
          if (cand[s][j] && older_r[j][i]) oldest[s][i] = 1'b0;
        end
      end
    end
  end

  // The oldest entry of a slice is one-hot (a_one_oldest: the age matrix orders every
  // two valid entries), so each probe is an AND-OR of the entries' fields. A chain of
  // priority muxes here sat on the path from a miss-queue valid bit into the router's
  // giant lookup, which crosses the port boundary.
  always_comb begin
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      offer[i] = '0;
      offer[i].mq = MQ_W'(i);
      offer[i].key = key_r[i];
      offer[i].force_walk = force_r[i];
      offer[i].attr = attr_r[i];
    end
  end

  always_comb begin
    accepted = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      o_probe_req[s] = cand[s] != '0;
      offer_or[s] = '0;
      for (int i = 0; i < MISSQ_ENTRIES; i++) begin
        offer_or[s] = offer_or[s] | (offer[i] & {$bits(ist_probe_t){oldest[s][i]}});
      end
      o_probe[s] = offer_or[s];
      o_probe[s].port = i_port_id;
      if (i_probe_accept[s]) accepted = accepted | oldest[s];
    end
  end

  // Fence marks, only issued entries can have a stale result in flight
  always_comb begin
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      fence_cover[i] = fence_could_cover(key_r[i], i_fence_op);
      covered[i] = i_fence_start && valid_r[i] && issued_r[i] && fence_cover[i].hit;
    end
    // Local fences stop the fill, broadcasts drop an older result
    covered_drop = i_fence_op.broadcast ? covered : '0;
    covered_no_fill = i_fence_op.broadcast ? '0 : covered;
  end

  // A broadcast is numbered by our count once it is counted
  assign seen_step = i_fence_start && i_fence_op.broadcast;
  assign seen_count_nxt = seen_count_r + SEEN_W'(seen_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_count_r <= '0;
    else seen_count_r <= seen_count_nxt;
  end

  // Does a mark drop a result with this count
  function automatic logic mark_drops(input logic valid, input logic aged, input logic [SEEN_W-1:0] count,
                                      input ist_seen_t seen);
    return valid && (seen.too_old || (!aged && ist_seen_older(seen.count, count)));
  endfunction

  always_comb begin
    for (int i = 0; i < MISSQ_ENTRIES; i++) marked[i] = mark_valid_r[i] != '0;
  end

  // Kept apart from the fence marks, which the head result's drop reads, because the
  // done index comes from that result and one block would form a false loop
  always_comb begin
    done_onehot = '0;
    done_onehot[i_done_mq] = i_done_valid;
  end

  // Entry state updates
  always_comb begin
    valid_nxt = (valid_r | alloc_onehot) & ~(done_onehot &{MISSQ_ENTRIES{i_done_free}});
    issued_nxt = (issued_r | accepted) & ~done_onehot & ~alloc_onehot;
    no_fill_nxt = (no_fill_r | covered_no_fill) & ~done_onehot & ~alloc_onehot;
    force_nxt = force_r;
    // Broadcast marks. The mark of each size is the newest broadcast that covers the
    // entry at that size or a smaller one, and it stops being compared once it is
    // SEEN_MARK_LIMIT broadcasts old.
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      mark_valid_nxt[i] = mark_valid_r[i];
      mark_aged_nxt[i]  = mark_aged_r[i];
      mark_count_nxt[i] = mark_count_r[i];
      for (int z = 0; z < SIZES; z++) begin
        if (mark_valid_r[i][z] && seen_step &&
            (SEEN_W'(seen_count_nxt - mark_count_r[i][z]) == SEEN_W'(SEEN_MARK_LIMIT))) begin
          mark_aged_nxt[i][z] = 1'b1;
        end
        if (covered_drop[i] && (z >= int'(fence_cover[i].size))) begin
          mark_valid_nxt[i][z] = 1'b1;
          mark_aged_nxt[i][z]  = 1'b0;
          mark_count_nxt[i][z] = seen_count_nxt;
        end
      end
      if (done_onehot[i] || alloc_onehot[i]) mark_valid_nxt[i] = '0;
    end
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      if (alloc_onehot[i]) force_nxt[i] = i_alloc_force_walk;
      else if (done_onehot[i] && i_done_force_walk) force_nxt[i] = 1'b1;
    end
    for (int i = 0; i < MISSQ_ENTRIES; i++) begin
      older_nxt[i] = older_r[i];
      if (alloc_onehot[i]) older_nxt[i] = '0;
      else if (i_alloc_valid) older_nxt[i][alloc_idx] = 1'b1;
    end
  end

  // Context uses
  always_comb begin
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      ref_nxt[c] = ref_r[c];
      if (i_ctx_take && (alloc_ctx == CTX_W'(c))) ref_nxt[c] = ref_nxt[c] + 1'b1;
      if (i_ctx_release && (i_ctx_release_idx == CTX_W'(c))) ref_nxt[c] = ref_nxt[c] - 1'b1;
      if (i_done_valid && i_done_free && (ctx_r[i_done_mq] == CTX_W'(c))) ref_nxt[c] = ref_nxt[c] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      issued_r <= '0;
      for (int i = 0; i < MISSQ_ENTRIES; i++) begin
        mark_valid_r[i] <= '0;
        mark_aged_r[i]  <= '0;
      end
      no_fill_r <= '0;
      force_r <= '0;
      used_r <= '0;
      for (int i = 0; i < MISSQ_ENTRIES; i++) older_r[i] <= '0;
      for (int c = 0; c < CTX_ENTRIES; c++) ref_r[c] <= '0;
    end else begin
      valid_r <= valid_nxt;
      issued_r <= issued_nxt;
      mark_valid_r <= mark_valid_nxt;
      mark_aged_r <= mark_aged_nxt;
      no_fill_r <= no_fill_nxt;
      force_r <= force_nxt;
      used_r <= used_r + CNT_W'(i_alloc_valid) - CNT_W'(i_done_valid && i_done_free);
      older_r <= older_nxt;
      ref_r <= ref_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      va_r[alloc_idx] <= i_alloc_va;
      tag_r[alloc_idx] <= i_alloc_tag;
      attr_r[alloc_idx] <= i_alloc_attr;
      key_r[alloc_idx] <= i_alloc_key;
      slice_r[alloc_idx] <= alloc_slice;
      ctx_r[alloc_idx] <= i_alloc_ctx;
    end
    if (resolve && resolve_find.found) key_r[resolve_idx].slot <= resolve_find.slot;
  end

  always_ff @(posedge i_clk) begin
    if (i_ctx_take && alloc_ctx_new) roots_r[alloc_ctx] <= alloc_roots;
  end

  always_ff @(posedge i_clk) begin
    mark_count_r <= mark_count_nxt;
  end

  assign o_used = used_r;

  // Entry of the buffered result
  always_comb begin
    o_look_va = '0;
    o_look_tag = '0;
    o_look_attr = '0;
    o_look_issued = 1'b0;
    o_look_drop = 1'b0;
    o_look_no_fill = 1'b0;
    if (32'(i_look_mq) < MISSQ_ENTRIES) begin
      o_look_va = va_r[i_look_mq];
      o_look_tag = tag_r[i_look_mq];
      o_look_attr = attr_r[i_look_mq];
      o_look_issued = valid_r[i_look_mq] && issued_r[i_look_mq];
      if (32'(i_look_size) < SIZES) begin
        o_look_drop = mark_drops(mark_valid_r[i_look_mq][i_look_size], mark_aged_r[i_look_mq][i_look_size],
                                 mark_count_r[i_look_mq][i_look_size], i_look_seen);
      end
      if (covered_drop[i_look_mq] && (i_look_size >= fence_cover[i_look_mq].size)) begin
        o_look_drop = o_look_drop || mark_drops(1'b1, 1'b0, seen_count_nxt, i_look_seen);
      end
      o_look_no_fill = no_fill_r[i_look_mq] || covered_no_fill[i_look_mq];
    end
  end

  // Context for the walker pool
  always_comb begin
    o_ctx = '0;
    if (32'(i_ctx_mq) < MISSQ_ENTRIES) begin
      o_ctx.va = va_r[i_ctx_mq];
      o_ctx.satp = roots_r[ctx_r[i_ctx_mq]].satp;
      o_ctx.vsatp = roots_r[ctx_r[i_ctx_mq]].vsatp;
      o_ctx.hgatp = roots_r[ctx_r[i_ctx_mq]].hgatp;
    end
  end

  // Assertions
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[alloc_idx]);
  a_ctx_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_take |-> o_ctx_room);
  a_alloc_ctx_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> ref_r[i_alloc_ctx] != '0);
  a_release_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_release |-> ref_r[i_ctx_release_idx] != '0);
  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) == $countones(valid_r));
  a_never_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= MISSQ_ENTRIES);
  a_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> valid_r[i_done_mq] && issued_r[i_done_mq]);
  a_accept_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_probe_accept & ~o_probe_req) == '0);
  a_marks_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((marked | no_fill_r) & ~issued_r) == '0);

  // A result that is not too old arrives at most one broadcast ahead of our count and
  // less than SEEN_MARK_LIMIT behind it, where the modular compare is exact
  logic [SEEN_W-1:0] look_age;

  assign look_age = seen_count_r - i_look_seen.count;

  a_seen_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look_valid && !i_look_seen.too_old |-> (look_age == '1) || (32'(look_age) < SEEN_MARK_LIMIT));
  logic [MISSQ_ENTRIES-1:0] first_stage;
  always_comb for (int i = 0; i < MISSQ_ENTRIES; i++) first_stage[i] = key_r[i].stage == STG_S;
  a_first_stage_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & first_stage & ~alive_r) == '0);
  a_probe_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accepted & ~mapped) == '0);
  a_one_unmapped_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unmapped_oldest) && ((unmapped != '0) == (unmapped_oldest != '0)));
  a_resolve_not_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resolve && i_alloc_valid |-> resolve_idx != alloc_idx);
  a_issued_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issued_r & ~valid_r) == '0);

`ifndef SYNTHESIS
  // Uses of a context: its miss-queue entries plus at most the two requests in lookup
  logic [REF_W-1:0] entry_uses[CTX_ENTRIES];

  always_comb begin
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      entry_uses[c] = '0;
      for (int i = 0; i < MISSQ_ENTRIES; i++) begin
        if (valid_r[i] && (ctx_r[i] == CTX_W'(c))) entry_uses[c] = entry_uses[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CTX_ENTRIES; c++) begin : g_ctx_check
    a_uses_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ref_r[c] >= entry_uses[c]) && (32'(ref_r[c]) <= 32'(entry_uses[c]) + 2));
    for (genvar d = c + 1; d < CTX_ENTRIES; d++) begin : g_pair
      a_ctx_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (ref_r[c] != '0) && (ref_r[d] != '0) |-> roots_r[c] != roots_r[d]);
    end
  end
`endif

  for (genvar i = 0; i < MISSQ_ENTRIES; i++) begin : g_mark_check
    for (genvar z = 0; z < SIZES; z++) begin : g_size
      a_mark_window :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          mark_valid_r[i][z] && !mark_aged_r[i][z] |->
          32'(SEEN_W'(seen_count_r - mark_count_r[i][z])) < SEEN_MARK_LIMIT);
    end
    // A mark at one size is a mark at every larger size, because cover grows with the size
    a_marks_grow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ((mark_valid_r[i] << 1) & ~mark_valid_r[i]) == '0);
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_check
    a_one_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest[s]));
    a_probe_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_req[s] |-> waiting[o_probe[s].mq]);
  end

endmodule
