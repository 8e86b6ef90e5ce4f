// Walk contexts and their shared step pipeline.
// Each context holds one walk and asks for its next step: a walk-cache lookup at the
// start, then a PMP check and a memory read per level, and in the full build a PMP check
// and an AtomicCompare for each A/D update. Each resource has its own round-robin
// arbiter, so every cycle one walk can look up, one can be checked, one can read, one can
// update and one PTE can be checked, and all sixteen walks progress together.
module ist_walker_step
  import ist_pkg::*;
  import ist_walker_pkg::*;
#(
    parameter int NUM_WALKERS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walk start and requester status
    input logic                              i_start_valid,
    input logic            [     WALK_W-1:0] i_start_walk,
    input ist_walk_start_t                   i_start,
    input logic            [NUM_WALKERS-1:0] i_merged_any,

    // Walk status
    output ist_walk_key_t                      o_walk_key       [NUM_WALKERS],
    output ist_req_attr_t                      o_walk_own       [NUM_WALKERS],
    output logic             [NUM_WALKERS-1:0] o_walk_live,
    output logic             [NUM_WALKERS-1:0] o_walk_open,
    output logic             [NUM_WALKERS-1:0] o_walk_decided,
    output logic             [NUM_WALKERS-1:0] o_walk_answerable,
    output logic             [NUM_WALKERS-1:0] o_walk_kill,
    output logic             [NUM_WALKERS-1:0] o_walk_end,
    output logic             [NUM_WALKERS-1:0] o_walk_free,
    output logic             [NUM_WALKERS-1:0] o_walk_release,
    output ist_walk_answer_t                   o_walk_answer    [NUM_WALKERS],

    // Leaf fill
    output logic       o_fill_valid,
    output ist_entry_t o_fill,
    input  logic       i_fill_ready,
    input  logic       i_fill_idle,

    // Walk cache
    output logic           o_wc_lookup_valid,
    output ist_wc_lookup_t o_wc_lookup,
    input  logic           i_wc_result_valid,
    input  ist_wc_result_t i_wc_result,
    output logic           o_wc_fill_valid,
    output ist_wc_fill_t   o_wc_fill,

    // G-stage non-leaf and GPA-to-HPA caches, one lookup for both
    output logic            o_wcg_lookup_valid,
    output ist_wcg_lookup_t o_wcg_lookup,
    input  logic            i_wcg_result_valid,
    input  ist_wc_result_t  i_wcg_result,
    input  logic            i_gpa_result_valid,
    input  ist_gpa_result_t i_gpa_result,
    output logic            o_wcg_fill_valid,
    output ist_wcg_fill_t   o_wcg_fill,
    output logic            o_gpa_fill_valid,
    output ist_gpa_fill_t   o_gpa_fill,

    // PMP
    output logic         o_pmp_req_valid,
    output ist_pmp_req_t o_pmp_req,
    input  logic         i_pmp_rsp_valid,
    input  ist_pmp_rsp_t i_pmp_rsp,

    // Memory reads
    output logic                           o_mem_rd_valid,
    output ist_mem_rd_t                    o_mem_rd,
    input  logic                           i_mem_rd_ready,
    output logic                           o_mem_amo_valid,
    output ist_mem_amo_t                   o_mem_amo,
    input  logic                           i_mem_amo_ready,
    input  logic                           i_mem_rsp_valid,
    input  ist_mem_rsp_t                   i_mem_rsp,
    input  logic         [NUM_WALKERS-1:0] i_mem_busy,

    // Fences
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,
    output logic [SEEN_W-1:0] o_seen_count,

    // Watchdog
    output logic [NUM_WALKERS-1:0] o_walk_active,
    output logic [NUM_WALKERS-1:0] o_walk_restart,
    input  logic [NUM_WALKERS-1:0] i_watchdog_expire
);

  ist_walk_t                         walk_r       [NUM_WALKERS];
  ist_walk_t                         walk_nxt     [NUM_WALKERS];
  logic            [NUM_WALKERS-1:0] restart_r;
  logic            [NUM_WALKERS-1:0] restart_nxt;
  logic            [NUM_WALKERS-1:0] live;
  logic            [NUM_WALKERS-1:0] covered;
  ist_size_e                         cover_size     [NUM_WALKERS];
  logic                              g_addr_fence;
  logic            [NUM_WALKERS-1:0] g_covered;
  logic            [NUM_WALKERS-1:0] g_suspect;
  ist_size_e                         g_suspect_size [NUM_WALKERS];
  logic            [NUM_WALKERS-1:0] release_walk;
  ist_entry_t                        walk_entry   [NUM_WALKERS];

  // Arbiters
  logic            [NUM_WALKERS-1:0] wc_req;
  logic            [NUM_WALKERS-1:0] wc_grant;
  logic            [     WALK_W-1:0] wc_idx;
  logic                              wc_any;
  logic            [NUM_WALKERS-1:0] gc_req;
  logic            [NUM_WALKERS-1:0] gc_grant;
  logic            [     WALK_W-1:0] gc_idx;
  logic                              gc_any;
  logic            [NUM_WALKERS-1:0] pmp_req;
  logic            [NUM_WALKERS-1:0] pmp_grant;
  logic            [     WALK_W-1:0] pmp_idx;
  logic                              pmp_any;
  logic            [NUM_WALKERS-1:0] mem_req;
  logic            [NUM_WALKERS-1:0] mem_grant;
  logic            [     WALK_W-1:0] mem_idx;
  logic                              mem_any;
  logic                              mem_take;
  logic            [NUM_WALKERS-1:0] fill_req;
  logic            [NUM_WALKERS-1:0] fill_grant;
  logic            [     WALK_W-1:0] fill_idx;
  logic                              fill_any;
  logic                              fill_take;
  logic            [NUM_WALKERS-1:0] amo_req;
  logic            [NUM_WALKERS-1:0] amo_grant;
  logic            [     WALK_W-1:0] amo_idx;
  logic                              amo_any;
  logic                              amo_take;

  // Output registers
  logic                              wc_valid_r;
  ist_wc_lookup_t                    wc_lookup_r;
  logic                              gc_valid_r;
  ist_wcg_lookup_t                   gc_lookup_r;
  logic                              pmp_valid_r;
  ist_pmp_req_t                      pmp_req_r;
  logic                              mem_valid_r;
  ist_mem_rd_t                       mem_rd_r;
  logic                              amo_valid_r;
  ist_mem_amo_t                      amo_r;
  logic                              fill_valid_r;
  logic                              fill_shown_r;
  logic            [     WALK_W-1:0] fill_walk_r;
  ist_entry_t                        fill_r;
  logic                              fill_done;
  logic            [NUM_WALKERS-1:0] fill_wait_r;
  logic                              fill_cancel;
  ist_entry_t                        fill_pick;

  // Memory response stage
  logic                              rsp_valid_r;
  ist_mem_rsp_t                      rsp_r;
  ist_walk_state_e                   rsp_state;
  logic                              rsp_marked;
  logic            [    LEVEL_W-1:0] rsp_level;
  logic                              rsp_pbmte;
  logic                              rsp_adue;
  logic                              pte_accessed;
  logic                              rsp_glob;
  logic                              rsp_gphase;
  logic                              rsp_fill_ok;
  logic                              rsp_use;
  logic                              pte_fault;
  logic                              pte_leaf;
  logic            [      PPN_W-1:0] pte_next_ppn;
  logic            [      PPN_W-1:0] pte_leaf_ppn;
  ist_size_e                         pte_size;
  logic                              pte_napot;
  ist_perm_t                         pte_perm;
  logic            [            1:0] pte_pbmt;
  logic                              pte_glob;

  // Broadcast count
  logic            [     SEEN_W-1:0] seen_count_r;
  logic            [     SEEN_W-1:0] seen_count_nxt;
  logic                              seen_step;

  // Fence handshake
  logic                              fence_busy_r;
  logic                              fence_wait_r;
  logic                              fence_done_r;
  logic                              fill_hold;

  // Leaf entries and fence cover. A walk could be covered when the fence page agrees with
  // its own at the size of the level that it reads, or at the leaf size once decided.
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      ist_entry_t probe;
      walk_entry[w] = '0;
      walk_entry[w].vpn = walk_r[w].key.vpn;
      walk_entry[w].ppn = walk_r[w].leaf_ppn;
      walk_entry[w].size = walk_r[w].size;
      walk_entry[w].leaf_size = (walk_r[w].decided && (walk_r[w].outcome == OUT_PAGE)) ?
          ist_level_size(walk_r[w].level) : walk_r[w].leaf_size;
      walk_entry[w].napot = walk_r[w].napot;
      walk_entry[w].stage = walk_r[w].key.stage;
      walk_entry[w].s_mode = walk_r[w].key.s_mode;
      walk_entry[w].g_mode = walk_r[w].key.g_mode;
      walk_entry[w].asid = walk_r[w].key.asid;
      walk_entry[w].glob = walk_r[w].glob;
      walk_entry[w].vmid = walk_r[w].key.vmid;
      walk_entry[w].core = walk_r[w].key.core;
      walk_entry[w].perm = walk_r[w].perm;
      if ((walk_r[w].key.stage == STG_G) || (walk_r[w].key.stage == STG_VSG)) walk_entry[w].gperm = walk_r[w].gperm;
      walk_entry[w].pbmt = walk_r[w].pbmt;
      walk_entry[w].pbmt_first = walk_r[w].pbmt_first;
      walk_entry[w].pbmt_g = walk_r[w].pbmt_g;
      probe = '0;
      probe.vpn = walk_r[w].key.vpn;
      probe.stage = walk_r[w].key.stage;
      probe.asid = walk_r[w].key.asid;
      probe.vmid = walk_r[w].key.vmid;
      probe.core = walk_r[w].key.core;
      probe.glob = walk_r[w].glob;
      probe.leaf_size = (walk_r[w].decided && (walk_r[w].outcome == OUT_LEAF)) ? walk_r[w].leaf_size :
          ist_level_size(walk_r[w].level);
      probe.size = probe.leaf_size;
      covered[w] = ist_fence_covers(probe, i_fence_op) &&
          !(g_addr_fence && (walk_r[w].key.stage == STG_VSG));

      // Smallest page size that the fence covers
      cover_size[w] = probe.leaf_size;
      for (int z = int'(SZ_512G); z >= int'(SZ_4K); z--) begin
        ist_entry_t sized;
        sized = probe;
        sized.leaf_size = ist_size_e'(z);
        sized.size = sized.leaf_size;
        if ((z <= int'(probe.leaf_size)) && ist_fence_covers(sized, i_fence_op)) begin
          cover_size[w] = ist_size_e'(z);
        end
      end
    end
  end

  // A FORM 2 broadcast with an address covers a nested walk only through the G-stage
  // translations that the walk has used, each compared at its own leaf size. A lookup or
  // read in flight may still bring back a covered leaf, so such a walk becomes a G-stage
  // suspect at the smallest size at which the command page and the GPA agree. A local
  // HFENCE.GVMA with an address keeps the wider cover of every nested walk of the VMID.
  assign g_addr_fence = ist_cfg_pkg::FULL_BUILD && i_fence_op.broadcast && (i_fence_op.kind == FK_GVMA) &&
      i_fence_op.has_addr;

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      logic vmid_ok;
      logic used;
      logic in_flight;
      ist_size_e bound;
      vmid_ok = !i_fence_op.has_vmid || (walk_r[w].key.vmid == i_fence_op.vmid);

      // Used translations
      used = 1'b0;
      for (int k = 0; k < G_USES; k++) begin
        if (walk_r[w].g_used[k].valid && (((walk_r[w].g_used[k].page ^ i_fence_op.vpn) &
                                            ist_size_mask(walk_r[w].g_used[k].size)) == '0)) begin
          used = 1'b1;
        end
      end
      if (walk_r[w].g_known && (((walk_r[w].gpa[49:12] ^ i_fence_op.vpn) & ist_size_mask(walk_r[w].g_size)) == '0)) begin
        used = 1'b1;
      end
      // A walk that stopped on a G-stage PTE answers for the whole range of that level
      if (walk_r[w].decided && walk_r[w].gphase && !walk_r[w].g_known &&
          (((walk_r[w].gpa[49:12] ^ i_fence_op.vpn) & ist_size_mask(ist_level_size(walk_r[w].g_level))) == '0)) begin
        used = 1'b1;
      end

      // Lookup or read in flight
      in_flight = !walk_r[w].decided && !walk_r[w].g_known &&
          ((walk_r[w].state == WS_GPA_WAIT) || (walk_r[w].gphase && (walk_r[w].state == WS_MEM_WAIT)));
      bound = (walk_r[w].state == WS_GPA_WAIT) ? ist_level_size(walk_r[w].key.g_mode ? LEVEL_W'(3) : LEVEL_W'(2)) :
          ist_level_size(walk_r[w].g_level);
      g_suspect_size[w] = SZ_4K;
      g_suspect[w] = 1'b0;
      for (int z = int'(SZ_512G); z >= int'(SZ_4K); z--) begin
        if ((z <= int'(bound)) && (((walk_r[w].gpa[49:12] ^ i_fence_op.vpn) & ist_size_mask(ist_size_e'(z))) == '0)) begin
          g_suspect[w] = in_flight;
          g_suspect_size[w] = ist_size_e'(z);
        end
      end

      g_covered[w] = g_addr_fence && (walk_r[w].key.stage == STG_VSG) && vmid_ok && used;
      g_suspect[w] = g_suspect[w] && g_addr_fence && (walk_r[w].key.stage == STG_VSG) && vmid_ok && !used;
    end
  end

  // Status toward the requester table
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      live[w] = (walk_r[w].state != WS_IDLE) && (walk_r[w].state != WS_DRAIN);
      o_walk_key[w] = walk_r[w].key;
      o_walk_own[w] = walk_r[w].own;
      o_walk_open[w] = !walk_r[w].no_fill && !walk_r[w].marked;
      o_walk_decided[w] = walk_r[w].decided;
      o_walk_answerable[w] = (walk_r[w].state == WS_ANSWER) && !walk_r[w].marked;
      o_walk_kill[w] = i_watchdog_expire[w] && live[w];
      o_walk_end[w] = o_walk_answerable[w] && !i_merged_any[w] && !fill_wait_r[w];
      o_walk_free[w] = (walk_r[w].state == WS_IDLE) && !i_mem_busy[w];
      o_walk_answer[w].outcome = walk_r[w].outcome;
      o_walk_answer[w].entry = walk_entry[w];
      o_walk_answer[w].gpa = walk_r[w].gpa;
      o_walk_answer[w].implicit = walk_r[w].implicit;
      o_walk_answer[w].implicit_write = walk_r[w].implicit && walk_r[w].tbl_write;
      o_walk_answer[w].vs_leaf = walk_r[w].vs_seen;
      o_walk_answer[w].ad_fault = ist_ad_fault_of(walk_r[w]);
      o_walk_answer[w].seen = walk_r[w].seen;
    end
  end

  assign o_walk_live = live;
  assign o_walk_release = release_walk;
  assign o_walk_active = live;
  assign o_walk_restart = restart_r;

  // Step requests
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      wc_req[w]   = (walk_r[w].state == WS_WC_REQ) && !walk_r[w].marked;
      gc_req[w]   = (walk_r[w].state == WS_GPA_REQ) && !walk_r[w].marked &&
          ist_gpa_ok(walk_r[w].gpa, walk_r[w].key.g_mode);
      pmp_req[w]  = (walk_r[w].state == WS_PMP_REQ) && !walk_r[w].marked;
      mem_req[w]  = (walk_r[w].state == WS_MEM_REQ) && !walk_r[w].marked;
      amo_req[w]  = ist_cfg_pkg::FULL_BUILD && (walk_r[w].state == WS_AMO_REQ) && !walk_r[w].marked;
      fill_req[w] = (walk_r[w].state == WS_FILL) && !walk_r[w].marked && !walk_r[w].no_fill &&
          !(fill_valid_r && (32'(fill_walk_r) == w));
    end
  end

  ist_rr_arb #(
      .N(NUM_WALKERS)
  ) u_wc_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(wc_req),
      .i_advance(1'b1),
      .o_grant(wc_grant),
      .o_grant_idx(wc_idx),
      .o_valid(wc_any)
  );

  ist_rr_arb #(
      .N(NUM_WALKERS)
  ) u_gc_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(gc_req),
      .i_advance(1'b1),
      .o_grant(gc_grant),
      .o_grant_idx(gc_idx),
      .o_valid(gc_any)
  );

  ist_rr_arb #(
      .N(NUM_WALKERS)
  ) u_pmp_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(pmp_req),
      .i_advance(1'b1),
      .o_grant(pmp_grant),
      .o_grant_idx(pmp_idx),
      .o_valid(pmp_any)
  );

  ist_rr_arb #(
      .N(NUM_WALKERS)
  ) u_mem_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(mem_req),
      .i_advance(mem_take),
      .o_grant(mem_grant),
      .o_grant_idx(mem_idx),
      .o_valid(mem_any)
  );

  ist_rr_arb #(
      .N(NUM_WALKERS)
  ) u_amo_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(amo_req),
      .i_advance(amo_take),
      .o_grant(amo_grant),
      .o_grant_idx(amo_idx),
      .o_valid(amo_any)
  );

  ist_rr_arb #(
      .N(NUM_WALKERS)
  ) u_fill_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(fill_req),
      .i_advance(fill_take),
      .o_grant(fill_grant),
      .o_grant_idx(fill_idx),
      .o_valid(fill_any)
  );

  assign mem_take = mem_any && (!mem_valid_r || i_mem_rd_ready);
  assign amo_take = amo_any && (!amo_valid_r || i_mem_amo_ready);

  // Walk-cache lookup, PMP check and memory read issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wc_valid_r  <= 1'b0;
      gc_valid_r  <= 1'b0;
      pmp_valid_r <= 1'b0;
      mem_valid_r <= 1'b0;
    end else begin
      wc_valid_r  <= wc_any;
      gc_valid_r  <= gc_any;
      pmp_valid_r <= pmp_any;
      if (mem_take) mem_valid_r <= 1'b1;
      else if (i_mem_rd_ready) mem_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) amo_valid_r <= 1'b0;
    else if (amo_take) amo_valid_r <= 1'b1;
    else if (i_mem_amo_ready) amo_valid_r <= 1'b0;
  end

  // The swap value sets bit 6 (A) and bit 7 (D) of the PTE as read
  always_ff @(posedge i_clk) begin
    if (amo_take) begin
      amo_r.walk <= amo_idx;
      amo_r.addr <= walk_r[amo_idx].read_addr;
      amo_r.compare <= walk_r[amo_idx].pte;
      amo_r.swap <= walk_r[amo_idx].pte | {56'd0, walk_r[amo_idx].amo_d, walk_r[amo_idx].amo_a, 6'd0};
    end
  end

  always_ff @(posedge i_clk) begin
    wc_lookup_r.walk <= wc_idx;
    wc_lookup_r.vpn <= walk_r[wc_idx].key.vpn;
    wc_lookup_r.stage <= walk_r[wc_idx].key.stage;
    wc_lookup_r.s_mode <= walk_r[wc_idx].key.s_mode;
    wc_lookup_r.asid <= walk_r[wc_idx].key.asid;
    wc_lookup_r.vmid <= walk_r[wc_idx].key.vmid;
    wc_lookup_r.core <= walk_r[wc_idx].key.core;
    gc_lookup_r.walk <= gc_idx;
    gc_lookup_r.gvpn <= walk_r[gc_idx].gpa[49:12];
    gc_lookup_r.g_mode <= walk_r[gc_idx].key.g_mode;
    gc_lookup_r.vmid <= walk_r[gc_idx].key.vmid;
    gc_lookup_r.core <= walk_r[gc_idx].key.core;
    pmp_req_r.walk <= pmp_idx;
    pmp_req_r.core <= walk_r[pmp_idx].key.core;
    pmp_req_r.addr <= walk_r[pmp_idx].read_addr;
    pmp_req_r.write <= walk_r[pmp_idx].amo;
    if (mem_take) begin
      mem_rd_r.walk <= mem_idx;
      mem_rd_r.addr <= walk_r[mem_idx].read_addr;
    end
  end

  assign o_wc_lookup_valid = wc_valid_r;
  assign o_wc_lookup = wc_lookup_r;
  assign o_wcg_lookup_valid = gc_valid_r;
  assign o_wcg_lookup = gc_lookup_r;
  assign o_pmp_req_valid = pmp_valid_r;
  assign o_pmp_req = pmp_req_r;
  assign o_mem_rd_valid = mem_valid_r;
  assign o_mem_rd = mem_rd_r;
  assign o_mem_amo_valid = ist_cfg_pkg::FULL_BUILD && amo_valid_r;
  assign o_mem_amo = amo_r;

  // Memory response and PTE check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_valid_r <= 1'b0;
    else rsp_valid_r <= i_mem_rsp_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rsp_valid) rsp_r <= i_mem_rsp;
  end

  assign rsp_state = walk_r[rsp_r.walk].state;
  assign rsp_marked = walk_r[rsp_r.walk].marked;
  assign rsp_gphase = walk_r[rsp_r.walk].gphase;
  assign rsp_level = rsp_gphase ? walk_r[rsp_r.walk].g_level : walk_r[rsp_r.walk].level;
  assign rsp_pbmte = rsp_gphase ? walk_r[rsp_r.walk].g_pbmte : walk_r[rsp_r.walk].pbmte;
  assign rsp_glob = walk_r[rsp_r.walk].glob;
  assign rsp_adue = rsp_gphase ? ist_adue_g(walk_r[rsp_r.walk].own) : ist_adue_first(walk_r[rsp_r.walk].own);
  assign rsp_use = rsp_valid_r && !rsp_r.amo && (rsp_state == WS_MEM_WAIT) && !rsp_marked;

  ist_walker_pte u_pte (
      .i_pte(rsp_r.data),
      .i_level(rsp_level),
      .i_pbmte(rsp_pbmte),
      .i_adue(rsp_adue),
      .o_fault(pte_fault),
      .o_accessed(pte_accessed),
      .o_leaf(pte_leaf),
      .o_next_ppn(pte_next_ppn),
      .o_leaf_ppn(pte_leaf_ppn),
      .o_size(pte_size),
      .o_napot(pte_napot),
      .o_perm(pte_perm),
      .o_pbmt(pte_pbmt),
      .o_glob(pte_glob)
  );

  // Non-leaf PTEs fill the walk caches and G-stage leaves the GPA-to-HPA cache. A fill in
  // the cycle of a fence start is dropped, because the cache may apply it after the
  // invalidation, and a no-fill walk fills nothing. Nor does a G-stage suspect: its read
  // may be older than a command that has already completed.
  assign rsp_fill_ok = rsp_use && !rsp_r.err && !pte_fault && !i_fence_start && !walk_r[rsp_r.walk].no_fill &&
      !walk_r[rsp_r.walk].g_suspect;

  // A VS table address is not cached once a G-stage leaf with PBMT has translated a table
  // page above it. A walk that starts from the cached address skips that leaf, and with it
  // the PBMTE check of its own request.
  always_comb begin
    o_wc_fill_valid = rsp_fill_ok && !rsp_gphase && !pte_leaf && !walk_r[rsp_r.walk].pbmt_g;
    o_wc_fill.vpn = walk_r[rsp_r.walk].key.vpn;
    o_wc_fill.stage = walk_r[rsp_r.walk].key.stage;
    o_wc_fill.s_mode = walk_r[rsp_r.walk].key.s_mode;
    o_wc_fill.asid = walk_r[rsp_r.walk].key.asid;
    o_wc_fill.glob = rsp_glob || pte_glob;
    o_wc_fill.vmid = walk_r[rsp_r.walk].key.vmid;
    o_wc_fill.core = walk_r[rsp_r.walk].key.core;
    o_wc_fill.level = rsp_level - 1'b1;
    o_wc_fill.ppn = pte_next_ppn;

    o_wcg_fill_valid = rsp_fill_ok && rsp_gphase && !pte_leaf;
    o_wcg_fill.gvpn = walk_r[rsp_r.walk].gpa[49:12];
    o_wcg_fill.g_mode = walk_r[rsp_r.walk].key.g_mode;
    o_wcg_fill.vmid = walk_r[rsp_r.walk].key.vmid;
    o_wcg_fill.core = walk_r[rsp_r.walk].key.core;
    o_wcg_fill.level = rsp_level - 1'b1;
    o_wcg_fill.ppn = pte_next_ppn;

    o_gpa_fill_valid = rsp_fill_ok && rsp_gphase && pte_leaf && pte_perm.u && pte_accessed;
    o_gpa_fill.gvpn = walk_r[rsp_r.walk].gpa[49:12];
    o_gpa_fill.g_mode = walk_r[rsp_r.walk].key.g_mode;
    o_gpa_fill.vmid = walk_r[rsp_r.walk].key.vmid;
    o_gpa_fill.core = walk_r[rsp_r.walk].key.core;
    o_gpa_fill.ppn = pte_leaf_ppn;
    o_gpa_fill.size = pte_size;
    o_gpa_fill.napot = pte_napot;
    o_gpa_fill.gperm = '{r: pte_perm.r, w: pte_perm.w, x: pte_perm.x, d: pte_perm.d};
    o_gpa_fill.pbmt = pte_pbmt;
  end

  // Leaf fill
  assign fill_hold = i_fence_start || fence_busy_r || fence_done_r;
  // A fill once shown stays valid until taken, even across a fence start, and the fence
  // done then waits for it to be written
  assign o_fill_valid = fill_valid_r && (fill_shown_r || (!fill_hold && !walk_r[fill_walk_r].marked &&
                                                         !walk_r[fill_walk_r].no_fill));
  assign o_fill = fill_r;
  assign fill_done = o_fill_valid && i_fill_ready;
  assign fill_cancel = fill_valid_r && !fill_shown_r &&
      (walk_r[fill_walk_r].marked || walk_r[fill_walk_r].no_fill || o_walk_kill[fill_walk_r]);
  assign fill_take = fill_any && (!fill_valid_r || fill_done || fill_cancel);

  always_comb begin
    fill_pick = '0;
    for (int w = 0; w < NUM_WALKERS; w++) begin
      if (fill_grant[w]) fill_pick = fill_pick | walk_entry[w];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_valid_r <= 1'b0;
    else if (fill_take) fill_valid_r <= 1'b1;
    else if (fill_done || fill_cancel) fill_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_shown_r <= 1'b0;
    else fill_shown_r <= o_fill_valid && !i_fill_ready;
  end

  always_ff @(posedge i_clk) begin
    if (fill_take) begin
      fill_walk_r <= fill_idx;
      fill_r <= fill_pick;
    end
  end

  // A walk ends only once the router has written its fill. Parked requesters are
  // replayed at the end, and a replay that overtakes the fill misses and walks again.
  // The router reports only that every fill is written, so we wait for that.
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      if (!i_rst_n) fill_wait_r[w] <= 1'b0;
      else if (fill_done && (32'(fill_walk_r) == w)) fill_wait_r[w] <= 1'b1;
      else if (i_fill_idle) fill_wait_r[w] <= 1'b0;
    end
  end

  // Walk contexts
  for (genvar w = 0; w < NUM_WALKERS; w++) begin : g_walk
    ist_walker_next u_next (
        .i_walk(walk_r[w]),
        .i_wc_grant(wc_grant[w]),
        .i_gc_grant(gc_grant[w]),
        .i_pmp_grant(pmp_grant[w]),
        .i_mem_grant(mem_take && mem_grant[w]),
        .i_amo_grant(amo_take && amo_grant[w]),
        .i_fill_done(fill_done && (32'(fill_walk_r) == w)),
        .i_fill_shown(fill_shown_r && (32'(fill_walk_r) == w)),
        .i_fill_held(fill_valid_r && (32'(fill_walk_r) == w)),
        .i_wc_valid(i_wc_result_valid && (32'(i_wc_result.walk) == w)),
        .i_wc(i_wc_result),
        .i_gc_valid(i_wcg_result_valid && (32'(i_wcg_result.walk) == w)),
        .i_gc(i_wcg_result),
        .i_gpa_valid(i_gpa_result_valid && (32'(i_gpa_result.walk) == w)),
        .i_gpa(i_gpa_result),
        .i_pmp_valid(i_pmp_rsp_valid && (32'(i_pmp_rsp.walk) == w)),
        .i_pmp_ok(i_pmp_rsp.ok),
        .i_rsp_valid(rsp_valid_r && !rsp_r.amo && (32'(rsp_r.walk) == w)),
        .i_amo_valid(rsp_valid_r && rsp_r.amo && (32'(rsp_r.walk) == w)),
        .i_rsp_err(rsp_r.err),
        .i_rsp_data(rsp_r.data),
        .i_pte_fault(pte_fault),
        .i_pte_leaf(pte_leaf),
        .i_pte_accessed(pte_accessed),
        .i_pte_next_ppn(pte_next_ppn),
        .i_pte_leaf_ppn(pte_leaf_ppn),
        .i_pte_size(pte_size),
        .i_pte_napot(pte_napot),
        .i_pte_perm(pte_perm),
        .i_pte_pbmt(pte_pbmt),
        .i_pte_glob(pte_glob),
        .i_end(o_walk_end[w]),
        .i_kill(o_walk_kill[w]),
        .i_mem_busy(i_mem_busy[w]),
        .i_fence_mark(i_fence_start && live[w] && covered[w]),
        .i_fence_broadcast(i_fence_op.broadcast),
        .i_fence_size(cover_size[w]),
        .i_fence_asid(i_fence_op.has_asid && (walk_r[w].key.stage != STG_G)),
        .i_fence_g_mark(i_fence_start && live[w] && g_covered[w]),
        .i_fence_g_suspect(i_fence_start && live[w] && g_suspect[w]),
        .i_fence_g_size(g_suspect_size[w]),
        .i_seen_count(seen_count_nxt),
        .i_seen_step(seen_step),
        .i_start_valid(i_start_valid && (32'(i_start_walk) == w)),
        .i_start(i_start),
        .o_walk(walk_nxt[w]),
        .o_restart(restart_nxt[w]),
        .o_release(release_walk[w])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      if (!i_rst_n) begin
        walk_r[w] <= '0;
      end else begin
        walk_r[w] <= walk_nxt[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) restart_r <= '0;
    else restart_r <= restart_nxt;
  end

  // A broadcast counts from its start pulse, the cycle in which its marks and the walk
  // caches' invalidation take effect
  assign seen_step = i_fence_start && i_fence_op.broadcast;
  assign seen_count_nxt = seen_count_r + SEEN_W'(seen_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_count_r <= '0;
    else seen_count_r <= seen_count_nxt;
  end

  assign o_seen_count = seen_count_r;

  // Fence done waits one cycle for the router to show a fill handed over before the start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_busy_r <= 1'b0;
      fence_wait_r <= 1'b0;
      fence_done_r <= 1'b0;
    end else begin
      fence_done_r <= 1'b0;
      if (i_fence_start) begin
        fence_busy_r <= 1'b1;
        fence_wait_r <= 1'b0;
      end else if (fence_busy_r) begin
        fence_wait_r <= 1'b1;
        if (fence_wait_r && i_fill_idle && !fill_shown_r) begin
          fence_busy_r <= 1'b0;
          fence_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_fence_done = fence_done_r;

  // Assertions
  logic [NUM_WALKERS-1:0] amo_out_r;
  logic [NUM_WALKERS-1:0] amo_rsp_here;

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) amo_rsp_here[w] = rsp_valid_r && rsp_r.amo && (32'(rsp_r.walk) == w);
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      if (!i_rst_n) amo_out_r[w] <= 1'b0;
      else if (o_mem_amo_valid && i_mem_amo_ready && (32'(o_mem_amo.walk) == w)) amo_out_r[w] <= 1'b1;
      else if (amo_rsp_here[w]) amo_out_r[w] <= 1'b0;
    end
  end

  a_no_fill_in_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fence_start || fence_busy_r) && !fill_shown_r |-> !o_fill_valid);
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(o_fill));
  a_fence_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_start |-> !fence_busy_r);
  a_mem_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> (walk_r[i_start_walk].state == WS_IDLE) && !i_mem_busy[i_start_walk]);
  a_amo_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_amo_valid && !i_mem_amo_ready |=> o_mem_amo_valid && $stable(
      o_mem_amo
  ));
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid && !fill_shown_r |-> (walk_r[fill_walk_r].state == WS_FILL));

  for (genvar w = 0; w < NUM_WALKERS; w++) begin : g_walk_chk
    a_seen_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live[w] && !walk_r[w].marked && !walk_r[w].suspect && !walk_r[w].g_suspect |->
        (walk_r[w].seen.count == seen_count_r) && !walk_r[w].seen.too_old);
    a_g_suspect_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_r[w].g_suspect |-> (walk_r[w].state == WS_GPA_WAIT) ||
        (walk_r[w].gphase && (walk_r[w].state == WS_MEM_WAIT)));
    a_release_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) release_walk[w] |-> walk_r[w].marked && live[w]);
    a_seen_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        restart_r[w] |-> (walk_r[w].seen.count == seen_count_r) && !walk_r[w].seen.too_old);
    a_drain_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (walk_r[w].state == WS_IDLE) |-> !walk_r[w].mem_pend && !walk_r[w].wc_pend &&
        !walk_r[w].pmp_pend && !walk_r[w].gc_pend && !walk_r[w].gpa_pend && !walk_r[w].amo_pend);
    a_idle_no_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (walk_r[w].state == WS_IDLE) |-> !(fill_valid_r && (32'(fill_walk_r) == w)));
    a_one_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(walk_r[w].mem_pend) + 32'(walk_r[w].wc_pend) + 32'(walk_r[w].pmp_pend) +
        32'(walk_r[w].gc_pend || walk_r[w].gpa_pend) + 32'(walk_r[w].amo_pend) <= 1);
    a_known_states :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_r[w].state inside {WS_IDLE, WS_WC_REQ, WS_WC_WAIT, WS_PMP_REQ, WS_PMP_WAIT,
                                WS_MEM_REQ, WS_MEM_WAIT, WS_FILL, WS_ANSWER, WS_DRAIN,
                                WS_GPA_REQ, WS_GPA_WAIT, WS_AMO_REQ, WS_AMO_WAIT});
    a_amo_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ist_cfg_pkg::FULL_BUILD || !(walk_r[w].state inside {WS_AMO_REQ, WS_AMO_WAIT}));
    a_amo_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_amo_valid && i_mem_amo_ready && (32'(o_mem_amo.walk) == w) |-> !amo_out_r[w]);
    a_amo_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (walk_r[w].state == WS_AMO_WAIT) && !amo_rsp_here[w] && !o_walk_kill[w] |=>
        (walk_r[w].state == WS_AMO_WAIT));
    a_amo_compare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        amo_rsp_here[w] && (walk_r[w].state == WS_AMO_WAIT) && !walk_r[w].marked && !rsp_r.err &&
        (rsp_r.data != walk_r[w].pte) && !o_walk_kill[w] |=>
        (walk_r[w].state inside {WS_WC_REQ, WS_GPA_REQ}) && !walk_r[w].decided);
    a_gpa_nested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (walk_r[w].state inside {WS_GPA_REQ, WS_GPA_WAIT}) || walk_r[w].gphase |->
        (walk_r[w].key.stage == STG_G) || (walk_r[w].key.stage == STG_VSG));
  end

endmodule
