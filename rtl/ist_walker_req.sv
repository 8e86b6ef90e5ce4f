// Requester table of the walker pool.
// Every port miss-queue entry owns one slot, so a slice miss is always taken. A new miss
// merges into a walk for the same page, parks behind one that has already decided its
// leaf, or waits in arrival order for a free walk context. We answer one slot per cycle,
// checking the walk's leaf against that slot's own access type and privilege. A slot that
// another request's failed A/D update leaves without an answer waits for a walker once
// more and then walks alone, so no further failure of its page can send it back.
module ist_walker_req
  import ist_pkg::*;
  import ist_walker_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int NUM_SLICES = 8,
    parameter int MISSQ_ENTRIES = 16,
    parameter int NUM_WALKERS = 16,
    parameter int SLOTS = NUM_PORTS * MISSQ_ENTRIES,
    parameter int SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_global_mode,

    // Slice misses
    input  logic       i_miss_valid[NUM_SLICES],
    input  ist_probe_t i_miss      [NUM_SLICES],
    output logic       o_miss_ready[NUM_SLICES],

    // Context read
    output logic     [MQ_W-1:0] o_ctx_mq,
    input  ist_ctx_t            i_ctx   [NUM_PORTS],

    // Walk start
    output logic                         o_start_valid,
    output logic            [WALK_W-1:0] o_start_walk,
    output ist_walk_start_t              o_start,

    // Walk status
    input  ist_walk_key_t                      i_walk_key       [NUM_WALKERS],
    input  ist_req_attr_t                      i_walk_own       [NUM_WALKERS],
    input  logic             [NUM_WALKERS-1:0] i_walk_live,
    input  logic             [NUM_WALKERS-1:0] i_walk_open,
    input  logic             [NUM_WALKERS-1:0] i_walk_decided,
    input  logic             [NUM_WALKERS-1:0] i_walk_answerable,
    input  logic             [NUM_WALKERS-1:0] i_walk_kill,
    input  logic             [NUM_WALKERS-1:0] i_walk_end,
    input  logic             [NUM_WALKERS-1:0] i_walk_free,
    input  logic             [NUM_WALKERS-1:0] i_walk_release,
    input  ist_walk_answer_t                   i_walk_answer    [NUM_WALKERS],
    output logic             [NUM_WALKERS-1:0] o_merged_any,

    input logic              i_fence_start,
    input logic [SEEN_W-1:0] i_seen_count,

    // Answers
    output logic        o_res_valid,
    output ist_result_t o_res,
    input  logic        i_res_ready
);

  localparam int ANSWER_DEPTH = 4;
  localparam int ANSWER_CNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam int COUNT_W = SLOT_IDX_W + 1;
  localparam int RES_W = $bits(ist_result_t);
  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int MQ_IDX_W = MISSQ_ENTRIES > 1 ? $clog2(MISSQ_ENTRIES) : 1;

  // Slot position helpers, compares against constants only
  function automatic logic [PORT_W-1:0] slot_port(input logic [SLOT_IDX_W-1:0] slot);
    logic [PORT_W-1:0] port;
    port = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (32'(slot) >= p * MISSQ_ENTRIES) port = PORT_W'(p);
    end
    return port;
  endfunction

  function automatic logic [MQ_W-1:0] slot_mq(input logic [SLOT_IDX_W-1:0] slot);
    logic [MQ_W-1:0] mq;
    mq = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(slot) >= p * MISSQ_ENTRIES) mq = MQ_W'(32'(slot) - p * MISSQ_ENTRIES);
    end
    return mq;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] ptr_add(input logic [SLOT_IDX_W-1:0] ptr, input logic [COUNT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(ptr) + (COUNT_W + 1)'(step);
    if (sum >= (COUNT_W + 1)'(SLOTS)) sum = sum - (COUNT_W + 1)'(SLOTS);
    return sum[SLOT_IDX_W-1:0];
  endfunction

  // Slot table
  ist_slot_state_e                    slot_state_r     [     SLOTS];
  ist_slot_state_e                    slot_state_nxt   [     SLOTS];
  logic            [      WALK_W-1:0] slot_walk_r      [     SLOTS];
  logic            [      WALK_W-1:0] slot_walk_nxt    [     SLOTS];
  ist_req_attr_t                      slot_attr_r      [     SLOTS];
  logic            [       SLOTS-1:0] slot_alone_r;
  logic            [       SLOTS-1:0] slot_alone_nxt;

  // Arrival stage
  logic                               ready_r;
  logic                               arrive_valid_r   [NUM_SLICES];
  ist_probe_t                         arrive_r         [NUM_SLICES];
  logic            [  SLOT_IDX_W-1:0] arrive_slot      [NUM_SLICES];
  logic            [     COUNT_W-1:0] arrive_pos       [NUM_SLICES];
  logic            [     COUNT_W-1:0] push_count;

  // Slots that lost their walk to a broadcast, sent back to the queue one per cycle
  logic            [       SLOTS-1:0] rejoin_cand;
  logic            [       SLOTS-1:0] rejoin_grant;
  logic            [       SLOTS-1:0] rejoin_grant_r;
  logic            [  SLOT_IDX_W-1:0] rejoin_idx;
  logic                               rejoin_any;
  logic                               rejoin_valid_r;
  logic            [  SLOT_IDX_W-1:0] rejoin_slot_r;
  logic            [     COUNT_W-1:0] rejoin_pos;

  // Arrival-order queue of waiting slots
  logic            [  SLOT_IDX_W-1:0] queue_r          [     SLOTS];
  logic            [  SLOT_IDX_W-1:0] head_r;
  logic            [  SLOT_IDX_W-1:0] tail_r;
  logic            [     COUNT_W-1:0] count_r;

  // Context read and walk start
  logic                               fetch_valid_r;
  logic            [  SLOT_IDX_W-1:0] fetch_slot_r;
  logic                               start_valid_r;
  logic            [  SLOT_IDX_W-1:0] start_slot_r;
  logic                               start_alone_r;
  logic            [       XLEN-1:12] start_va_r;
  logic            [        XLEN-1:0] start_satp_r;
  logic            [        XLEN-1:0] start_vsatp_r;
  logic            [        XLEN-1:0] start_hgatp_r;
  logic            [            11:0] slot_offset_r    [     SLOTS];
  logic                               fetch_take;
  logic                               start_take;
  logic                               start_done;
  ist_walk_key_t                      start_key;
  logic            [ NUM_WALKERS-1:0] start_match;
  logic                               start_merge;
  logic                               start_park;
  logic                               start_new;
  logic                               start_bad;
  logic                               start_bad_gpa;
  logic            [      WALK_W-1:0] start_merge_walk;
  logic            [      WALK_W-1:0] start_park_walk;
  logic            [      WALK_W-1:0] start_free_walk;
  logic                               start_free_any;
  ist_slot_state_e                    start_state;
  logic            [      WALK_W-1:0] start_walk;

  // Answer path
  logic            [       SLOTS-1:0] answer_cand;
  logic            [   NUM_PORTS-1:0] port_cand;
  logic            [   NUM_PORTS-1:0] port_grant;
  logic            [  PORT_IDX_W-1:0] pick_port;
  logic            [    MQ_IDX_W-1:0] port_pick_mq     [ NUM_PORTS];
  logic                               pick_any;
  logic            [  SLOT_IDX_W-1:0] pick_slot;
  logic                               pick_load;
  logic                               pick_valid_r;
  logic            [  SLOT_IDX_W-1:0] pick_slot_r;
  logic                               pick_ok;
  logic                               answer_room;
  logic                               answer_take;
  logic                               sel_valid_r;
  logic            [  SLOT_IDX_W-1:0] sel_slot_r;
  ist_slot_state_e                    sel_state_r;
  logic            [      WALK_W-1:0] sel_walk_r;
  ist_result_t                        sel_res;
  logic                               sel_back;
  logic                               back_valid_r;
  logic            [  SLOT_IDX_W-1:0] back_slot_r;
  logic            [ NUM_WALKERS-1:0] walk_d_fail;
  logic                               out_push_ready;
  logic            [ANSWER_CNT_W-1:0] out_count;
  logic            [       RES_W-1:0] out_data;

  // Arrival capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      for (int k = 0; k < NUM_SLICES; k++) arrive_valid_r[k] <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      for (int k = 0; k < NUM_SLICES; k++) arrive_valid_r[k] <= i_miss_valid[k] && ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (i_miss_valid[k] && ready_r) arrive_r[k] <= i_miss[k];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_SLICES; k++) o_miss_ready[k] = ready_r;
  end

  // Arrival positions in the waiting queue
  always_comb begin
    logic [COUNT_W-1:0] pos;
    pos = '0;
    for (int k = 0; k < NUM_SLICES; k++) begin
      arrive_slot[k] = SLOT_IDX_W'(32'(arrive_r[k].port) * MISSQ_ENTRIES + 32'(arrive_r[k].mq));
      arrive_pos[k]  = pos;
      if (arrive_valid_r[k]) pos = pos + 1'b1;
    end
    rejoin_pos = pos;
    if (rejoin_valid_r) pos = pos + 1'b1;
    push_count = pos;
  end

  // Rejoining slots queue behind every slot that was waiting when their walk gave up its
  // context. The pick is registered, so the slot still shows REJOIN in its push cycle, and
  // its registered grant bit keeps it out of the pick in that cycle.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rejoin_cand[s] = (slot_state_r[s] == SLOT_REJOIN) && !rejoin_grant_r[s];
    end
  end

  ist_rr_arb #(
      .N(SLOTS)
  ) u_rejoin_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(rejoin_cand),
      .i_advance(1'b1),
      .o_grant(rejoin_grant),
      .o_grant_idx(rejoin_idx),
      .o_valid(rejoin_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rejoin_valid_r <= 1'b0;
      rejoin_grant_r <= '0;
    end else begin
      rejoin_valid_r <= rejoin_any;
      rejoin_grant_r <= rejoin_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rejoin_any) rejoin_slot_r <= rejoin_idx;
  end

  // Context read for the queue head
  assign fetch_take = (count_r != '0) && (!fetch_valid_r || start_take);
  assign start_take = fetch_valid_r && (!start_valid_r || start_done);
  assign o_ctx_mq   = slot_mq(fetch_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      start_valid_r <= 1'b0;
    end else begin
      if (fetch_take) fetch_valid_r <= 1'b1;
      else if (start_take) fetch_valid_r <= 1'b0;
      if (start_take) start_valid_r <= 1'b1;
      else if (start_done) start_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_take) fetch_slot_r <= queue_r[head_r];
    if (start_take) begin
      start_slot_r <= fetch_slot_r;
      start_alone_r <= slot_alone_r[fetch_slot_r];
      start_va_r   <= i_ctx[slot_port(fetch_slot_r)].va[XLEN-1:12];
      start_satp_r <= i_ctx[slot_port(fetch_slot_r)].satp;
      start_vsatp_r <= i_ctx[slot_port(fetch_slot_r)].vsatp;
      start_hgatp_r <= i_ctx[slot_port(fetch_slot_r)].hgatp;
      slot_offset_r[fetch_slot_r] <= i_ctx[slot_port(fetch_slot_r)].va[11:0];
    end
  end

  // Merge, park or start a walk for the head slot. A store that may not join a walk of
  // its page starts one of its own beside it, and so does a slot that walks alone. A non-canonical address or an
  // unknown mode faults here without a walk, because its page number alone would let it
  // merge with a good walk of the same VPN. A G-only request whose address does not fit
  // the guest physical space takes a guest-page fault here for the same reason.
  always_comb begin
    logic [PORT_W-1:0] port;
    logic [3:0] mode;
    logic [3:0] g_mode;
    logic [XLEN-1:PPN_W] first;
    ist_stage_e stage;
    ist_key_t key;
    port = slot_port(start_slot_r);
    stage = ist_cfg_pkg::FULL_BUILD ? ist_stage_of(slot_attr_r[start_slot_r].virt, start_vsatp_r, start_hgatp_r) :
        STG_S;
    first = (stage == STG_S) ? start_satp_r[XLEN-1:PPN_W] : start_vsatp_r[XLEN-1:PPN_W];
    mode = first[63:60];
    g_mode = start_hgatp_r[63:60];
    start_bad = 1'b0;
    start_bad_gpa = 1'b0;
    if (stage == STG_G) begin
      start_bad_gpa = (g_mode == SATP_SV48) ? (start_va_r[63:50] != '0) : (start_va_r[63:41] != '0);
    end else begin
      start_bad = ((mode != SATP_SV39) && (mode != SATP_SV48)) ||
          ((mode == SATP_SV48) ? !((&start_va_r[63:47]) || (start_va_r[63:47] == '0)) :
           !((&start_va_r[63:38]) || (start_va_r[63:38] == '0)));
    end
    if ((stage == STG_G) || (stage == STG_VSG)) begin
      start_bad = start_bad || ((g_mode != SATP_SV39) && (g_mode != SATP_SV48));
    end
    start_key.vpn = start_va_r[49:12];
    start_key.stage = stage;
    start_key.s_mode = (stage != STG_G) && (mode == SATP_SV48);
    start_key.g_mode = ((stage == STG_G) || (stage == STG_VSG)) && (g_mode == SATP_SV48);
    start_key.asid = (stage == STG_G) ? '0 : first[59:44];
    start_key.vmid = (stage == STG_S) ? '0 : start_hgatp_r[57:44];
    start_key.core = CORE_W'(port);
    key = '0;
    key.vpn = start_key.vpn;
    key.stage = start_key.stage;
    key.s_mode = start_key.s_mode;
    key.g_mode = start_key.g_mode;
    key.asid = start_key.asid;
    key.vmid = start_key.vmid;
    key.core = start_key.core;
    start_merge = 1'b0;
    start_park = 1'b0;
    start_merge_walk = '0;
    start_park_walk = '0;
    start_free_any = 1'b0;
    start_free_walk = '0;
    for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
      start_match[w] = !start_alone_r && i_walk_live[w] && i_walk_open[w] &&
          ist_walk_key_match(i_walk_key[w], key, i_global_mode) &&
          ist_may_join(i_walk_own[w], slot_attr_r[start_slot_r]) &&
          ist_same_pbmte(i_walk_key[w].stage, i_walk_own[w], slot_attr_r[start_slot_r]);
      if (start_match[w] && !i_walk_decided[w]) begin
        start_merge = 1'b1;
        start_merge_walk = WALK_W'(w);
      end
      if (start_match[w] && i_walk_decided[w]) begin
        start_park = 1'b1;
        start_park_walk = WALK_W'(w);
      end
      if (i_walk_free[w]) begin
        start_free_any  = 1'b1;
        start_free_walk = WALK_W'(w);
      end
    end
    start_new  = !start_bad && !start_bad_gpa && !start_merge && !start_park && start_free_any;
    start_done = start_valid_r && (start_bad || start_bad_gpa || start_merge || start_park || start_free_any);
    start_walk = start_free_walk;
    if (start_bad) start_state = SLOT_BADVA;
    else if (start_bad_gpa) start_state = SLOT_BADGPA;
    else if (start_merge) begin
      start_state = SLOT_MERGED;
      start_walk  = start_merge_walk;
    end else if (start_park) begin
      start_state = SLOT_PARKED;
      start_walk  = start_park_walk;
    end else start_state = SLOT_MERGED;
  end

  assign o_start_valid = start_valid_r && start_new;
  assign o_start_walk = start_free_walk;
  assign o_start.key = start_key;
  // Start of a walk. The VS stage takes its PBMT enable from henvcfg and the G stage from
  // menvcfg. The two low bits of the hgatp PPN are ignored, the root being 16 KiB.
  assign o_start.root_ppn = (start_key.stage == STG_S) ? start_satp_r[PPN_W-1:0] : start_vsatp_r[PPN_W-1:0];
  assign o_start.g_root_ppn = {start_hgatp_r[PPN_W-1:2], 2'b00};
  assign o_start.pbmte = (start_key.stage == STG_S) ? slot_attr_r[start_slot_r].status.m_pbmte :
      slot_attr_r[start_slot_r].status.h_pbmte;
  assign o_start.g_pbmte = slot_attr_r[start_slot_r].status.m_pbmte;
  assign o_start.own = slot_attr_r[start_slot_r];

  // Waiting queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (fetch_take) head_r <= ptr_add(head_r, COUNT_W'(1));
      tail_r  <= ptr_add(tail_r, push_count);
      count_r <= count_r + push_count - COUNT_W'(fetch_take);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (arrive_valid_r[k]) begin
        queue_r[ptr_add(tail_r, arrive_pos[k])] <= arrive_slot[k];
      end
    end
    if (rejoin_valid_r) queue_r[ptr_add(tail_r, rejoin_pos)] <= rejoin_slot_r;
  end

  // Answer selection. We pick a slot a cycle ahead, per port and then across the ports,
  // because one round robin over every slot behind the walk status was too slow for
  // 2.5 ns. The pick is checked again when it is taken, since a fence, a kill or a walk
  // end can land in between, and a pick that no longer qualifies is dropped.
  function automatic logic answer_ready(input ist_slot_state_e state, input logic walk_ok);
    return ((state == SLOT_MERGED) && walk_ok) || (state == SLOT_RETRY) || (state == SLOT_ABORT) ||
        (state == SLOT_BADVA) || (state == SLOT_BADGPA);
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      answer_cand[s] = answer_ready(slot_state_r[s], i_walk_answerable[slot_walk_r[s]] && !i_fence_start) &&
          !(pick_valid_r && (32'(pick_slot_r) == s));
    end
  end

  // Round robin per port, then across ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_arb
    // Only the index of the port's winner is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MISSQ_ENTRIES-1:0] grant;
    /* verilator lint_on UNUSEDSIGNAL */

    ist_rr_arb #(
        .N(MISSQ_ENTRIES)
    ) u_arb (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req(answer_cand[p*MISSQ_ENTRIES+:MISSQ_ENTRIES]),
        .i_advance(pick_load && port_grant[p]),
        .o_grant(grant),
        .o_grant_idx(port_pick_mq[p]),
        .o_valid(port_cand[p])
    );
  end

  ist_rr_arb #(
      .N(NUM_PORTS)
  ) u_port_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(port_cand),
      .i_advance(pick_load),
      .o_grant(port_grant),
      .o_grant_idx(pick_port),
      .o_valid(pick_any)
  );

  assign pick_slot = SLOT_IDX_W'(32'(pick_port) * MISSQ_ENTRIES + 32'(port_pick_mq[pick_port]));

  // Held pick
  assign pick_ok = pick_valid_r && answer_ready(
      slot_state_r[pick_slot_r], i_walk_answerable[slot_walk_r[pick_slot_r]] && !i_fence_start
  );
  assign answer_room = (32'(out_count) + 32'(sel_valid_r)) < ANSWER_DEPTH;
  assign answer_take = pick_ok && answer_room;
  assign pick_load = !pick_ok || answer_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_valid_r <= 1'b0;
    else if (pick_load) pick_valid_r <= pick_any;
  end

  always_ff @(posedge i_clk) begin
    if (pick_load && pick_any) pick_slot_r <= pick_slot;
  end

  // Taken answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sel_valid_r <= 1'b0;
    else sel_valid_r <= answer_take;
  end

  always_ff @(posedge i_clk) begin
    if (answer_take) begin
      sel_slot_r  <= pick_slot_r;
      sel_state_r <= slot_state_r[pick_slot_r];
      sel_walk_r  <= slot_walk_r[pick_slot_r];
    end
  end

  // Answer of the selected slot. A guest-page fault on the final GPA reports it with this
  // requester's own page offset. A store that needs a D bit the walk did not set gets the
  // entry back, and its port sends it to a walk of its own. A slot that needs no bit of
  // the walk's failed A/D update is not answered when the walk has two stages: it goes
  // back to the waiting queue to walk alone (sel_back).
  always_comb begin
    ist_req_attr_t attr;
    ist_walk_answer_t walk;
    ist_pc_t check;
    ist_pc_t vs_check;
    ist_entry_t vs_entry;
    logic [PA_W-1:0] final_gpa;
    logic g_dirty;
    logic ad_need;
    logic ad_pass;
    logic ad_leaf;
    ist_walk_outcome_e outcome;
    attr = slot_attr_r[sel_slot_r];
    walk = i_walk_answer[sel_walk_r];
    check = ist_check_perm(walk.entry, attr, ist_cfg_pkg::FULL_BUILD);
    vs_entry = walk.entry;
    vs_entry.stage = STG_VS;
    vs_check = ist_check_perm(vs_entry, attr, ist_cfg_pkg::FULL_BUILD);
    g_dirty = ((attr.access == ACC_STORE) || (attr.access == ACC_AMO)) && walk.entry.gperm.w &&
        !walk.entry.gperm.d && ist_adue_g(attr);
    final_gpa = {walk.gpa[PA_W-1:12], slot_offset_r[sel_slot_r]};

    // A requester that needs no bit of a failed A/D update gets what its own walk would
    // give. A single-stage walk holds the whole leaf, and for any other walk it walks alone.
    ad_need = walk.ad_fault.a || (walk.ad_fault.g ? g_dirty : (vs_check.verdict == PC_WALK));
    ad_pass = ((walk.outcome == OUT_ACCESS) || (walk.outcome == OUT_GUEST)) &&
        (walk.ad_fault.first || walk.ad_fault.g) && !ad_need && !(walk.vs_leaf && (vs_check.verdict == PC_FAULT));
    ad_leaf = walk.ad_fault.first && ((walk.entry.stage == STG_S) || (walk.entry.stage == STG_VS));
    outcome = ad_pass ? OUT_LEAF : walk.outcome;

    sel_back = sel_valid_r && (sel_state_r == SLOT_MERGED) && ad_pass && !ad_leaf;

    sel_res = '0;
    sel_res.port = slot_port(sel_slot_r);
    sel_res.mq = slot_mq(sel_slot_r);
    sel_res.kind = RES_FAULT;

    // A walk answer carries the walk's count. The other answers read no translation.
    sel_res.seen.count = i_seen_count;
    if (sel_state_r == SLOT_MERGED) sel_res.seen = walk.seen;

    // A fault carries the page size that it answers for, so that a port drops it only for
    // a broadcast that covers that page. Faults that are not tied to a page take the largest.
    sel_res.entry.leaf_size = SZ_512G;
    if ((sel_state_r == SLOT_MERGED) && ((walk.outcome == OUT_LEAF) || (walk.outcome == OUT_PAGE))) begin
      sel_res.entry.leaf_size = walk.entry.leaf_size;
    end

    case (sel_state_r)
      SLOT_RETRY: sel_res.kind = RES_RETRY;
      SLOT_BADVA: sel_res.cause = ist_page_cause(attr.access);
      SLOT_BADGPA: sel_res.cause = ist_guest_cause(attr.access);
      SLOT_MERGED: begin
          case (outcome)
            OUT_LEAF: begin
              if ((check.verdict == PC_OK) || ((check.verdict == PC_WALK) &&
                                               ((check.cause == ist_page_cause(attr.access)) || g_dirty))) begin
                sel_res.kind  = RES_ENTRY;
                sel_res.entry = walk.entry;
              end else begin
                sel_res.cause = check.cause;
                if (check.verdict == PC_WALK) sel_res.gpa = final_gpa;
              end
            end
            OUT_PAGE: sel_res.cause = ist_page_cause(attr.access);
            // The first-stage leaf is checked before the G stage translates the final GPA
            OUT_GUEST: begin
              if (walk.vs_leaf && (vs_check.verdict == PC_FAULT)) begin
                sel_res.cause = vs_check.cause;
              end else begin
                sel_res.cause = ist_guest_cause(attr.access);
                sel_res.gpa = walk.implicit ? walk.gpa : final_gpa;
                sel_res.implicit_access = walk.implicit;
                sel_res.implicit_write = walk.implicit_write;
              end
            end
            default:
            sel_res.cause = (walk.vs_leaf && (vs_check.verdict == PC_FAULT)) ? vs_check.cause :
                ist_access_cause(attr.access);
          endcase
      end
      default: sel_res.cause = ist_access_cause(attr.access);
    endcase
  end

  ist_fifo #(
      .WIDTH(RES_W),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(sel_valid_r && !sel_back),
      .o_push_ready(out_push_ready),
      .i_push_data(sel_res),
      .o_pop_valid(o_res_valid),
      .i_pop_ready(i_res_ready),
      .o_pop_data(out_data),
      .o_count(out_count)
  );

  assign o_res = ist_result_t'(out_data);

  // A slot sent back to walk alone enters REJOIN a cycle after its selection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) back_valid_r <= 1'b0;
    else back_valid_r <= sel_back;
  end

  always_ff @(posedge i_clk) begin
    if (sel_back) back_slot_r <= sel_slot_r;
  end

  // Walks whose failed update set D alone, which loads and fetches do not need. Their
  // parked loads and fetches walk alone, and parked stores probe again.
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      walk_d_fail[w] = ((i_walk_answer[w].outcome == OUT_ACCESS) || (i_walk_answer[w].outcome == OUT_GUEST)) &&
          (i_walk_answer[w].ad_fault.first || i_walk_answer[w].ad_fault.g) && !i_walk_answer[w].ad_fault.a;
    end
  end

  // Slot updates. Walk events are applied after the writes of this cycle, so a slot that
  // merges or parks on a walk that ends in the same cycle is not left behind.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ist_slot_state_e state;
      logic [WALK_W-1:0] walk;
      logic alone;
      logic slot_store;
      state = slot_state_r[s];
      walk  = slot_walk_r[s];
      alone = slot_alone_r[s];
      slot_store = (slot_attr_r[s].access == ACC_STORE) || (slot_attr_r[s].access == ACC_AMO);
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (arrive_valid_r[k] && (32'(arrive_slot[k]) == s)) begin
          state = SLOT_WAIT;
          alone = 1'b0;
        end
      end
      if (back_valid_r && (32'(back_slot_r) == s)) begin
        state = SLOT_REJOIN;
        alone = 1'b1;
      end
      if (rejoin_valid_r && (32'(rejoin_slot_r) == s)) state = SLOT_WAIT;
      if (start_done && (32'(start_slot_r) == s)) begin
        state = start_state;
        walk  = start_walk;
      end
      if (answer_take && (32'(pick_slot_r) == s)) state = SLOT_FREE;
      if ((state == SLOT_MERGED) && i_walk_kill[walk]) state = SLOT_ABORT;
      if ((state == SLOT_MERGED) && i_walk_release[walk]) state = SLOT_REJOIN;
      if ((state == SLOT_PARKED) && i_walk_end[walk] && !i_walk_kill[walk] && !i_walk_release[walk] &&
          walk_d_fail[walk] && !slot_store) begin
        state = SLOT_REJOIN;
        alone = 1'b1;
      end
      if ((state == SLOT_PARKED) && (i_walk_kill[walk] || i_walk_end[walk] || i_walk_release[walk])) state = SLOT_RETRY;
      slot_state_nxt[s] = state;
      slot_walk_nxt[s]  = walk;
      slot_alone_nxt[s] = alone;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n) slot_state_r[s] <= SLOT_FREE;
      else slot_state_r[s] <= slot_state_nxt[s];
      slot_walk_r[s] <= slot_walk_nxt[s];
    end
    slot_alone_r <= slot_alone_nxt;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (arrive_valid_r[k]) slot_attr_r[arrive_slot[k]] <= arrive_r[k].attr;
    end
  end

  always_comb begin
    o_merged_any = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state_r[s] == SLOT_MERGED) o_merged_any[slot_walk_r[s]] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [SLOTS-1:0] outstanding_r;
  logic [COUNT_W+1:0] wait_count;
  logic [SLOT_IDX_W-1:0] res_slot;

  assign res_slot = SLOT_IDX_W'(32'(o_res.port) * MISSQ_ENTRIES + 32'(o_res.mq));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (arrive_valid_r[k]) outstanding_r[arrive_slot[k]] <= 1'b1;
      end
      if (o_res_valid && i_res_ready) outstanding_r[res_slot] <= 1'b0;
    end
  end

  always_comb begin
    wait_count = '0;
    for (int s = 0; s < SLOTS; s++) wait_count += (COUNT_W + 2)'(slot_state_r[s] == SLOT_WAIT);
  end

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_arrive_chk
    a_accept_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arrive_valid_r[k] |-> !outstanding_r[arrive_slot[k]] &&
        (slot_state_r[arrive_slot[k]] == SLOT_FREE));
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_chk
    a_slot_walk_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((slot_state_r[s] == SLOT_MERGED) || (slot_state_r[s] == SLOT_PARKED)) |->
        i_walk_live[slot_walk_r[s]]);
    a_slot_joined :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((slot_state_r[s] == SLOT_MERGED) || (slot_state_r[s] == SLOT_PARKED)) |->
        ist_may_join(i_walk_own[slot_walk_r[s]], slot_attr_r[s]));
    a_slot_same_pbmte :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((slot_state_r[s] == SLOT_MERGED) || (slot_state_r[s] == SLOT_PARKED)) |->
        ist_same_pbmte(i_walk_key[slot_walk_r[s]].stage, i_walk_own[slot_walk_r[s]], slot_attr_r[s]));
    a_slot_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_state_r[s] != SLOT_FREE) |-> outstanding_r[s]);
  end

  // A slot walks alone at most once for a failed update: its own walk sets only bits
  // that it needs, so that walk's failure is its own
  a_alone_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_back |-> !slot_alone_r[sel_slot_r]);
  a_back_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      back_valid_r |-> (slot_state_r[back_slot_r] == SLOT_FREE) && outstanding_r[back_slot_r]);

  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid && i_res_ready |-> outstanding_r[res_slot]);
  a_wait_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wait_count) == 32'(count_r) + 32'(fetch_valid_r) + 32'(start_valid_r));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= SLOTS);
  a_pick_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_load && pick_any |-> answer_cand[pick_slot]);
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_take |-> pick_valid_r && (slot_state_r[pick_slot_r] != SLOT_FREE) && (slot_state_r[pick_slot_r] != SLOT_WAIT) && (slot_state_r[pick_slot_r] != SLOT_PARKED));
  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r |-> out_push_ready);
  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start_valid |-> i_walk_free[o_start_walk]);
  a_rejoin_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rejoin_valid_r |-> (slot_state_r[rejoin_slot_r] == SLOT_REJOIN) && outstanding_r[rejoin_slot_r]);
  a_release_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_walk_release & i_walk_kill) == '0);
  a_rejoin_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rejoin_grant_r == (rejoin_valid_r ? SLOTS'(1) << rejoin_slot_r : '0));

  // Rejoin wait, cycles in REJOIN before this one
  logic [COUNT_W-1:0] rejoin_age_r[SLOTS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || (slot_state_r[s] != SLOT_REJOIN)) rejoin_age_r[s] <= '0;
      else if (rejoin_age_r[s] != '1) rejoin_age_r[s] <= rejoin_age_r[s] + 1'b1;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_rejoin_chk
    a_rejoin_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (slot_state_r[s] == SLOT_REJOIN) |-> (32'(rejoin_age_r[s]) <= SLOTS));
  end
`endif

endmodule
