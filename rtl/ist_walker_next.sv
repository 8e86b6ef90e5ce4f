// Next state of one walk context.
// A first-stage walk reads one PTE per level. In a nested walk every VS table address and
// the final GPA are guest physical, so each goes through a G-stage step first: a lookup
// of the GPA-to-HPA and G-stage non-leaf caches, then G-stage reads from the deepest
// cached table. A G-only walk is that G-stage step alone, for the guest VA itself.
// In the full build a leaf that needs A or D takes a write PMP check and an AtomicCompare
// before the walk goes on, and a compare that finds the PTE changed restarts the walk.
module ist_walker_next
  import ist_pkg::*;
  import ist_walker_pkg::*;
(
    input ist_walk_t i_walk,

    // Step grants
    input logic i_wc_grant,
    input logic i_gc_grant,
    input logic i_pmp_grant,
    input logic i_mem_grant,
    input logic i_amo_grant,
    input logic i_fill_done,
    input logic i_fill_shown,
    input logic i_fill_held,

    // Step results for this walk, already matched on their walk number
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            i_wc_valid,
    input ist_wc_result_t  i_wc,
    input logic            i_gc_valid,
    input ist_wc_result_t  i_gc,
    input logic            i_gpa_valid,
    input ist_gpa_result_t i_gpa,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            i_pmp_valid,
    input logic            i_pmp_ok,
    input logic            i_rsp_valid,
    input logic            i_amo_valid,
    input logic            i_rsp_err,
    input logic [63:0]     i_rsp_data,

    // Decoded PTE of the response
    input logic                  i_pte_fault,
    input logic                  i_pte_leaf,
    input logic                  i_pte_accessed,
    input logic      [PPN_W-1:0] i_pte_next_ppn,
    input logic      [PPN_W-1:0] i_pte_leaf_ppn,
    input ist_size_e             i_pte_size,
    input logic                  i_pte_napot,
    input ist_perm_t             i_pte_perm,
    input logic      [      1:0] i_pte_pbmt,
    input logic                  i_pte_glob,

    // Walk events
    input logic i_end,
    input logic i_kill,
    input logic i_mem_busy,
    input logic      i_fence_mark,
    input logic      i_fence_broadcast,
    input ist_size_e i_fence_size,
    input logic      i_fence_asid,
    input logic      i_fence_g_mark,
    input logic      i_fence_g_suspect,
    input ist_size_e i_fence_g_size,

    // Pool count of broadcasts, including one whose start is in this cycle
    input logic [SEEN_W-1:0] i_seen_count,
    input logic              i_seen_step,

    // New walk
    input logic            i_start_valid,
    input ist_walk_start_t i_start,

    output ist_walk_t o_walk,
    output logic      o_restart,
    output logic      o_release
);

  function automatic logic [LEVEL_W-1:0] root_level(input logic mode);
    return mode ? LEVEL_W'(3) : LEVEL_W'(2);
  endfunction

  // Back to the root, keeping the key and roots. Nothing of the walk is outstanding
  // here, so everything that it reads from now on is as new as the pool's count.
  function automatic ist_walk_t from_root(input ist_walk_t w, input logic [SEEN_W-1:0] count);
    ist_walk_t n;
    n = w;
    n.seen.count = count;
    n.seen.too_old = 1'b0;
    n.decided = 1'b0;
    n.marked = 1'b0;
    n.suspect = 1'b0;
    n.no_fill = 1'b0;
    n.glob = 1'b0;
    n.pbmt_first = 1'b0;
    n.pbmt_g = 1'b0;
    n.implicit = 1'b0;
    n.level = root_level(w.key.s_mode);
    n.table_ppn = w.root_ppn;
    n.gphase = 1'b0;
    n.g_hit = 1'b0;
    n.amo = 1'b0;
    n.tbl_write = 1'b0;
    n.vs_seen = 1'b0;
    n.g_used = '0;
    n.g_known = 1'b0;
    n.g_suspect = 1'b0;
    if (w.key.stage == STG_G) begin
      n.state  = WS_GPA_REQ;
      n.gfinal = 1'b1;
      n.gpa    = {{(PA_W - VPN_W - 12) {1'b0}}, w.key.vpn, 12'h000};
    end else begin
      n.state  = WS_WC_REQ;
      n.gfinal = 1'b0;
    end
    return n;
  endfunction

  // Next first-stage table read: through the G-stage when the walk is nested
  function automatic ist_walk_t table_step(input ist_walk_t w);
    ist_walk_t n;
    n = w;
    n.gphase = 1'b0;
    n.read_addr = ist_pte_addr(w.table_ppn, w.key.vpn[35:0], w.level);
    if (w.key.stage == STG_VSG) begin
      n.state  = WS_GPA_REQ;
      n.gfinal = 1'b0;
      n.g_known = 1'b0;
      n.gpa    = n.read_addr;
    end else begin
      n.state = WS_PMP_REQ;
    end
    return n;
  endfunction

  // Page size that a decided walk answers for
  function automatic ist_size_e decided_size(input ist_walk_outcome_e outcome, input ist_size_e leaf_size,
                                             input logic [LEVEL_W-1:0] level);
    case (outcome)
      OUT_LEAF: return leaf_size;
      OUT_PAGE: return ist_level_size(level);
      default:  return SZ_512G;
    endcase
  endfunction

  function automatic ist_walk_t decide(input ist_walk_t w, input ist_walk_outcome_e outcome);
    ist_walk_t n;
    n = w;
    n.decided = 1'b1;
    n.outcome = outcome;
    n.state = (outcome == OUT_LEAF) ? WS_FILL : WS_ANSWER;
    return n;
  endfunction

  // Send the PTE just read to an AtomicCompare, after a write check of its address
  function automatic ist_walk_t update(input ist_walk_t w, input logic set_a, input logic set_d);
    ist_walk_t n;
    n = w;
    n.amo = 1'b1;
    n.amo_a = set_a;
    n.amo_d = set_d;
    n.state = WS_PMP_REQ;
    return n;
  endfunction

  // A first-stage leaf is complete: a nested walk goes on to the final GPA
  function automatic ist_walk_t first_leaf(input ist_walk_t w);
    ist_walk_t n;
    n = w;
    n.tbl_write = 1'b0;
    if (w.key.stage == STG_VSG) begin
      n.state  = WS_GPA_REQ;
      n.gfinal = 1'b1;
      n.g_known = 1'b0;
      n.gpa    = {w.leaf_ppn | {{(PPN_W - VPN_W) {1'b0}}, w.key.vpn & ~ist_size_mask(w.leaf_size)}, 12'h000};
    end else begin
      n = decide(n, OUT_LEAF);
    end
    return n;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Does the walk's own store need D on the final G-stage leaf. It must have passed the VS
  // leaf, whose D the walk has set by now if hardware updating applies there.
  function automatic logic final_store(input ist_walk_t w);
    if (w.key.stage == STG_G) return (w.own.access == ACC_STORE) || (w.own.access == ACC_AMO);
    return ist_write_ok(w.perm, w.own) && w.perm.d;
  endfunction

  // Does a G-stage leaf need an update for this walk. Only a leaf read from memory may
  // have A clear, because the GPA-to-HPA cache keeps leaves with A set.
  function automatic logic g_need_d(input ist_walk_t w, input ist_gperm_t gperm);
    if (w.tbl_write) return !gperm.d;
    return w.gfinal && final_store(w) && gperm.w && !gperm.d && ist_adue_g(w.own);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A G-stage leaf was found for gpa, in the GPA-to-HPA cache or in memory. A table read
  // continues at the host address, and the final GPA completes the entry. The entry size
  // is the smaller of the two leaves and the VS-stage PBMT overrides the G-stage one.
  function automatic ist_walk_t g_leaf(input ist_walk_t w);
    ist_walk_t n;
    logic [VPN_W-1:0] g_mask;
    logic [VPN_W-1:0] e_mask;
    logic [PPN_W-1:0] host_ppn;
    ist_size_e eff;
    n = w;
    g_mask = ist_size_mask(w.g_size);
    host_ppn = (w.g_leaf_ppn & {{(PPN_W - VPN_W) {1'b1}}, g_mask}) |
        {{(PPN_W - VPN_W) {1'b0}}, w.gpa[49:12] & ~g_mask};
    n.gphase = 1'b0;
    n.g_known = ist_cfg_pkg::FULL_BUILD;
    n.pbmt_g = w.pbmt_g || (w.g_pbmt != 2'd0);

    // A VS table page translated again for the leaf update keeps the larger of its two sizes
    if (ist_cfg_pkg::FULL_BUILD && !w.gfinal) begin
      n.g_used[w.level].valid = 1'b1;
      n.g_used[w.level].page = w.gpa[49:12];
      if (!w.g_used[w.level].valid || (w.g_size > w.g_used[w.level].size)) n.g_used[w.level].size = w.g_size;
    end

    if (!w.gfinal) begin
      // Implicit VS table read. MXR applies to explicit loads only, so the page needs R.
      if (!w.gperm.r) begin
        n.implicit = 1'b1;
        n = decide(n, OUT_GUEST);
      end else begin
        n.read_addr = {host_ppn, w.gpa[11:0]};
        n.state = WS_PMP_REQ;
      end
    end else if (w.key.stage == STG_G) begin
      n.leaf_ppn = w.g_leaf_ppn;
      n.leaf_size = w.g_size;
      n.size = w.g_size;
      n.napot = w.g_napot;
      n.pbmt = w.g_pbmt;
      n.perm = '0;
      n = decide(n, OUT_LEAF);
    end else begin
      eff = (w.g_size < w.leaf_size) ? w.g_size : w.leaf_size;
      e_mask = ist_size_mask(eff);
      n.leaf_ppn = host_ppn & {{(PPN_W - VPN_W) {1'b1}}, e_mask};
      n.size = eff;
      n.napot = eff == SZ_64K;
      n.pbmt = (w.pbmt != 2'd0) ? w.pbmt : w.g_pbmt;
      n = decide(n, OUT_LEAF);
    end
    return n;
  endfunction

  always_comb begin
    ist_walk_t walk;
    logic restart;
    logic release_walk;
    ist_gperm_t gperm;
    logic set_a;
    logic set_d;
    walk = i_walk;
    restart = 1'b0;
    release_walk = 1'b0;
    gperm = '0;
    set_a = 1'b0;
    set_d = 1'b0;

    // A G-stage suspect is settled by the lookup or read that it waits for, which may
    // come back in this very cycle, so it is taken before the results
    if (i_fence_g_suspect) begin
      if (!walk.g_suspect || (i_fence_g_size < walk.g_suspect_size)) walk.g_suspect_size = i_fence_g_size;
      walk.g_suspect = 1'b1;
    end

    // Issued steps
    if (i_wc_grant) begin
      walk.state   = WS_WC_WAIT;
      walk.wc_pend = 1'b1;
    end
    if (i_gc_grant) begin
      walk.state = WS_GPA_WAIT;
      walk.gc_pend = 1'b1;
      walk.gpa_pend = 1'b1;
      walk.g_hit = 1'b0;
      walk.g_level = root_level(i_walk.key.g_mode);
      walk.g_table_ppn = i_walk.g_root_ppn;
    end
    if (i_pmp_grant) begin
      walk.state = WS_PMP_WAIT;
      walk.pmp_pend = 1'b1;
    end
    if (i_mem_grant) begin
      walk.state = WS_MEM_WAIT;
      walk.mem_pend = 1'b1;
    end
    if (i_amo_grant) begin
      walk.state = WS_AMO_WAIT;
      walk.amo_pend = 1'b1;
    end
    if (i_fill_done && (i_walk.state == WS_FILL)) walk.state = WS_ANSWER;

    // A no-fill walk skips its fill unless the router already shows it
    if (i_walk.no_fill && !i_walk.marked && (i_walk.state == WS_FILL) && !i_fill_shown) walk.state = WS_ANSWER;

    // A GPA outside the G-stage mode faults before any lookup
    if ((i_walk.state == WS_GPA_REQ) && !i_walk.marked && !ist_gpa_ok(i_walk.gpa, i_walk.key.g_mode)) begin
      walk.implicit = !i_walk.gfinal;
      walk = decide(walk, OUT_GUEST);
    end

    // First-stage walk-cache result
    if (i_wc_valid) begin
      walk.wc_pend = 1'b0;
      if (i_walk.state == WS_WC_WAIT) begin
        if (i_walk.marked) release_walk = 1'b1;
        else begin
          if (i_wc.hit) begin
            walk.level = i_wc.level;
            walk.table_ppn = i_wc.ppn;
          end
          walk = table_step(walk);
        end
      end
    end

    // G-stage cache results, which may come back in different cycles
    if (i_gc_valid) begin
      walk.gc_pend = 1'b0;
      if (i_gc.hit) begin
        walk.g_level = i_gc.level;
        walk.g_table_ppn = i_gc.ppn;
      end
    end
    if (i_gpa_valid) begin
      walk.gpa_pend = 1'b0;
      if (i_gpa.hit) begin
        walk.g_hit = 1'b1;
        walk.g_leaf_ppn = i_gpa.ppn;
        walk.g_size = i_gpa.size;
        walk.g_napot = i_gpa.napot;
        walk.gperm = i_gpa.gperm;
        walk.g_pbmt = i_gpa.pbmt;
      end
    end
    // A cached leaf with PBMT is read again from memory when menvcfg.PBMTE of this walk is
    // clear, because it may have been cached by a walk of another core with PBMTE set
    if ((i_walk.state == WS_GPA_WAIT) && !i_walk.gc_pend && !i_walk.gpa_pend) begin
      if (i_walk.marked) release_walk = 1'b1;
      else if (i_walk.g_hit && !(i_walk.tbl_write && !i_walk.gperm.w) && !g_need_d(i_walk, i_walk.gperm) &&
               ((i_walk.g_pbmt == 2'd0) || i_walk.g_pbmte)) begin
        if (walk.g_suspect && (i_walk.g_size >= walk.g_suspect_size)) walk.marked = 1'b1;
        walk.g_suspect = 1'b0;
        walk = g_leaf(walk);
      end else begin
        walk.g_suspect = 1'b0;
        walk.gphase = 1'b1;
        walk.read_addr = ist_g_pte_addr(i_walk.g_table_ppn, i_walk.gpa, i_walk.g_level,
                                        i_walk.g_level == root_level(i_walk.key.g_mode));
        walk.state = WS_PMP_REQ;
      end
    end

    // PMP result
    if (i_pmp_valid) begin
      walk.pmp_pend = 1'b0;
      if (i_walk.state == WS_PMP_WAIT) begin
        if (i_walk.marked) release_walk = 1'b1;
        else if (i_pmp_ok) walk.state = i_walk.amo ? WS_AMO_REQ : WS_MEM_REQ;
        else walk = decide(walk, OUT_ACCESS);
      end
    end

    // PTE
    if (i_rsp_valid) begin
      walk.mem_pend = 1'b0;
      if (i_walk.state == WS_MEM_WAIT) begin
        // A G-stage suspect is covered by a leaf of its size or more, and by a fault or an
        // error at this level
        if (walk.g_suspect && (i_rsp_err || i_pte_fault ||
                               (i_pte_leaf && (!i_pte_perm.u || (i_pte_size >= walk.g_suspect_size))))) begin
          walk.marked = 1'b1;
        end
        walk.g_suspect = 1'b0;

        if (i_walk.marked) release_walk = 1'b1;
        else if (i_rsp_err) walk = decide(walk, OUT_ACCESS);
        else if (i_walk.gphase) begin
          // G-stage PTE, every access counted as a user access
          if (i_pte_fault || (i_pte_leaf && !i_pte_perm.u)) begin
            walk.implicit = !i_walk.gfinal;
            walk = decide(walk, OUT_GUEST);
          end else if (i_pte_leaf) begin
            gperm = '{r: i_pte_perm.r, w: i_pte_perm.w, x: i_pte_perm.x, d: i_pte_perm.d};
            set_a = !i_pte_accessed;
            set_d = g_need_d(i_walk, gperm);
            walk.g_leaf_ppn = i_pte_leaf_ppn;
            walk.g_size = i_pte_size;
            walk.g_napot = i_pte_napot;
            walk.gperm = gperm;
            walk.g_pbmt = i_pte_pbmt;
            walk.g_known = 1'b1;
            walk.pte = i_rsp_data;
            // The implicit read and write of a VS table page are checked before any update
            if (!i_walk.gfinal && (!gperm.r ||
                                   (i_walk.tbl_write && (!gperm.w || (!gperm.d && !ist_adue_g(i_walk.own)))))) begin
              walk.implicit = 1'b1;
              walk = decide(walk, OUT_GUEST);
            end else if (set_a || set_d) begin
              walk = update(walk, set_a, set_d);
            end else begin
              walk = g_leaf(walk);
            end
          end else begin
            walk.g_level = i_walk.g_level - 1'b1;
            walk.g_table_ppn = i_pte_next_ppn;
            walk.read_addr = ist_g_pte_addr(i_pte_next_ppn, i_walk.gpa, i_walk.g_level - 1'b1, 1'b0);
            walk.state = WS_PMP_REQ;
          end
        end else if (i_pte_fault) begin
          walk = decide(walk, OUT_PAGE);
        end else if (i_pte_leaf) begin
          set_a = !i_pte_accessed;
          set_d = ist_adue_first(i_walk.own) && ist_write_ok(i_pte_perm, i_walk.own) && !i_pte_perm.d;
          walk.leaf_ppn = i_pte_leaf_ppn;
          walk.leaf_size = i_pte_size;
          walk.size = i_pte_size;
          walk.napot = i_pte_napot;
          walk.perm = i_pte_perm;
          walk.pbmt = i_pte_pbmt;
          walk.pbmt_first = i_pte_pbmt != 2'd0;
          walk.glob = i_walk.glob || i_pte_glob;
          walk.vs_seen = 1'b1;
          walk.pte = i_rsp_data;
          walk.leaf_a = i_pte_accessed;
          // A nested walk first makes the VS table page writable and dirty in the G stage,
          // then reads the leaf again and updates it
          if ((set_a || set_d) && (i_walk.key.stage == STG_VSG) && !i_walk.tbl_write) begin
            walk.tbl_write = 1'b1;
            walk = table_step(walk);
          end else if (set_a || set_d) begin
            walk = update(walk, set_a, set_d);
          end else begin
            walk = first_leaf(walk);
          end
        end else begin
          walk.tbl_write = 1'b0;
          walk.vs_seen = 1'b0;
          walk.level = i_walk.level - 1'b1;
          walk.table_ppn = i_pte_next_ppn;
          walk.glob = i_walk.glob || i_pte_glob;
          walk = table_step(walk);
        end
      end
    end

    // AtomicCompare. The old value must equal the PTE we read, or another agent changed
    // it and the walk starts again. This restart keeps the watchdog count running.
    if (i_amo_valid) begin
      walk.amo_pend = 1'b0;
      if (i_walk.state == WS_AMO_WAIT) begin
        if (i_walk.marked) release_walk = 1'b1;
        else if (i_rsp_err) walk = decide(walk, OUT_ACCESS);
        else if (i_rsp_data != i_walk.pte) walk = from_root(walk, i_seen_count);
        else begin
          walk.amo = 1'b0;
          walk.pte = i_walk.pte | {56'd0, i_walk.amo_d, i_walk.amo_a, 6'd0};
          if (i_walk.gphase) begin
            walk.gperm.d = i_walk.gperm.d || i_walk.amo_d;
            walk = g_leaf(walk);
          end else begin
            walk.perm.d = i_walk.perm.d || i_walk.amo_d;
            walk = first_leaf(walk);
          end
        end
      end
    end

    // A marked walk gives up its context once nothing of it is outstanding, and its
    // requesters wait for a walker again
    if (i_walk.marked && ((i_walk.state == WS_WC_REQ) || (i_walk.state == WS_GPA_REQ) ||
                          (i_walk.state == WS_PMP_REQ) || (i_walk.state == WS_MEM_REQ) ||
                          (i_walk.state == WS_AMO_REQ) ||
                          (i_walk.state == WS_ANSWER) || ((i_walk.state == WS_FILL) && !i_fill_shown))) begin
      release_walk = 1'b1;
    end
    if (release_walk) walk.state = WS_IDLE;

    // Answered
    if (i_end) walk.state = WS_IDLE;

    // Suspect walk, settled once its page size and G bit are known. It is marked when the
    // page is covered, and cleared when the walk has gone below the covered size or has
    // found a global table that its ASID broadcasts pass over.
    if (walk.suspect) begin
      if (walk.decided) begin
        walk.suspect = 1'b0;
        if ((decided_size(walk.outcome, walk.leaf_size, walk.level) >= walk.suspect_size) &&
            (walk.suspect_global || !walk.glob)) begin
          walk.marked = 1'b1;
        end
      end else if ((ist_level_size(walk.level) < walk.suspect_size) || (walk.glob && !walk.suspect_global)) begin
        walk.suspect = 1'b0;
      end
    end

    // Fence marks. A broadcast that covers the walk only if its page turns out large, or
    // only if its leaf is not global, leaves it running as a suspect, because restarting
    // it for a page that the broadcast does not cover would let a stream of commands for
    // other pages or ASIDs hold the walk back forever.
    if (i_fence_mark) begin
      if (!i_fence_broadcast) begin
        walk.no_fill = 1'b1;
      end else if (walk.decided || ((i_fence_size == SZ_4K) && !i_fence_asid)) begin
        walk.marked = 1'b1;
      end else begin
        if (!walk.suspect) walk.suspect_global = 1'b0;
        if (!walk.suspect || (i_fence_size < walk.suspect_size)) walk.suspect_size = i_fence_size;
        if (!i_fence_asid) walk.suspect_global = 1'b1;
        walk.suspect = 1'b1;
      end
    end
    if (i_fence_g_mark) walk.marked = 1'b1;

    // A broadcast that does not cover the walk leaves nothing of it older than the
    // broadcast, and neither does one that made it a suspect once the suspect clears
    if (!walk.marked && !walk.suspect && !walk.g_suspect && (i_seen_step || i_walk.suspect || i_walk.g_suspect)) begin
      walk.seen.count = i_seen_count;
    end

    // Watchdog expiry
    if (i_kill) walk.state = WS_DRAIN;
    // Stay in DRAIN while a fill shown before the expiry still waits for the router. A new
    // walk started here meanwhile would find the fill slot taken and skip its own fill.
    if ((i_walk.state == WS_DRAIN) && !walk.wc_pend && !walk.gc_pend && !walk.gpa_pend && !walk.pmp_pend &&
        !walk.mem_pend && !walk.amo_pend && !i_mem_busy && !i_fill_held) begin
      walk.state = WS_IDLE;
    end
    if ((walk.state == WS_IDLE) || (walk.state == WS_DRAIN)) begin
      walk.marked    = 1'b0;
      walk.suspect   = 1'b0;
      walk.g_suspect = 1'b0;
      walk.no_fill   = 1'b0;
      walk.decided   = 1'b0;
    end

    // New walk
    if (i_start_valid) begin
      walk.key = i_start.key;
      walk.root_ppn = i_start.root_ppn;
      walk.g_root_ppn = i_start.g_root_ppn;
      walk.pbmte = i_start.pbmte;
      walk.g_pbmte = i_start.g_pbmte;
      walk.own = i_start.own;
      walk = from_root(walk, i_seen_count);
      restart = 1'b1;
    end

    o_walk = walk;
    o_restart = restart;
    o_release = release_walk && !i_kill;
  end

endmodule
