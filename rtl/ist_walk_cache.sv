// Walk caches. This module holds the first-stage non-leaf cache, a fully associative flop
// array with SEC-DED per entry, and in the full build the G-stage non-leaf and GPA-to-HPA
// caches as submodules. A lookup compares the stored bits of every entry and picks the deepest
// table, and in its second cycle confirms that entry against the corrected word, scrubbing a
// corrected word and dropping one that is uncorrectable, no longer matches or fails again after
// its scrub, which is a stuck bit. Fences invalidate by stored bits at once and then sweep every
// word for check-bit errors, and entries on the retire list are never matched or filled.
module ist_walk_cache
  import ist_pkg::*;
#(
    parameter int S1_ENTRIES  = ist_cfg_pkg::WC_S1_ENTRIES,
    parameter int G_ENTRIES   = ist_cfg_pkg::WC_G_ENTRIES,
    parameter int GPA_ENTRIES = ist_cfg_pkg::WC_GPA_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_global_mode,

    input  logic           i_lookup_valid,
    input  ist_wc_lookup_t i_lookup,
    output logic           o_result_valid,
    output ist_wc_result_t o_result,

    input logic         i_fill_valid,
    input ist_wc_fill_t i_fill,

    input  logic            i_g_lookup_valid,
    input  ist_wcg_lookup_t i_g_lookup,
    output logic            o_g_result_valid,
    output ist_wc_result_t  o_g_result,
    input  logic            i_g_fill_valid,
    input  ist_wcg_fill_t   i_g_fill,

    input  logic            i_gpa_lookup_valid,
    input  ist_wcg_lookup_t i_gpa_lookup,
    output logic            o_gpa_result_valid,
    output ist_gpa_result_t o_gpa_result,
    input  logic            i_gpa_fill_valid,
    input  ist_gpa_fill_t   i_gpa_fill,

    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    input  ist_retire_list_t i_retire,
    output ist_err_t         o_err,
    input  ist_inj_t         i_inj,
    output logic             o_inj_taken,
    input  ist_retire_list_t i_g_retire,
    output ist_err_t         o_g_err,
    input  ist_inj_t         i_g_inj,
    output logic             o_g_inj_taken,
    input  ist_retire_list_t i_gpa_retire,
    output ist_err_t         o_gpa_err,
    input  ist_inj_t         i_gpa_inj,
    output logic             o_gpa_inj_taken
);

  localparam int INDEX_W = 9;
  localparam int LEVELS = 1 << LEVEL_W;
  localparam int TAG_VPN_W = VPN_W - INDEX_W;
  localparam int IDX_W = $clog2(S1_ENTRIES);
  localparam int LANES = S1_ENTRIES < 8 ? S1_ENTRIES : 8;
  localparam int GROUPS = (S1_ENTRIES + LANES - 1) / LANES;
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;

  // Stored word, data bits from ppn upwards, then the check bits
  typedef struct packed {
    logic [TAG_VPN_W-1:0] vpn;     // address bits 49:21, cleared below the table's level
    ist_stage_e           stage;
    logic                 s_mode;
    logic [ASID_W-1:0]    asid;
    logic [VMID_W-1:0]    vmid;
    logic [CORE_W-1:0]    core;
  } s1_tag_t;

  typedef struct packed {
    logic               valid;
    s1_tag_t            tag;
    logic [LEVEL_W-1:0] level;
    logic [PPN_W-1:0]   ppn;
  } s1_word_t;

  localparam int DATA_W = $bits(s1_word_t);
  localparam int CHECK_W = ist_ecc_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  // Page-number bits that select a table of the given level
  function automatic logic [TAG_VPN_W-1:0] level_mask(input logic [LEVEL_W-1:0] level);
    return {TAG_VPN_W{1'b1}} << (INDEX_W * int'(level));
  endfunction

  function automatic logic tag_match(input logic valid, input logic [LEVEL_W-1:0] level, input s1_tag_t stored,
                                     input s1_tag_t key, input logic global_mode);
    logic vpn_ok;
    vpn_ok = ((stored.vpn ^ key.vpn) & level_mask(level)) == '0;
    return valid && vpn_ok && (stored.stage == key.stage) && (stored.s_mode == key.s_mode) &&
        (stored.asid == key.asid) && (stored.vmid == key.vmid) && (global_mode || (stored.core == key.core));
  endfunction

  // Index of the lowest set bit
  function automatic logic [IDX_W-1:0] first_index(input logic [S1_ENTRIES-1:0] vec);
    return IDX_W'(ist_onehot_index(ist_lowest(PICK_MAX'(vec))));
  endfunction

  // Array
  s1_word_t data_r[S1_ENTRIES];
  logic [CHECK_W-1:0] check_r[S1_ENTRIES];
  logic [CODE_W-1:0] code_nxt[S1_ENTRIES];
  logic [S1_ENTRIES-1:0] written_r;
  logic [S1_ENTRIES-1:0] written_nxt;
  logic [S1_ENTRIES-1:0] scrubbed_r;
  logic [S1_ENTRIES-1:0] scrubbed_nxt;
  logic [S1_ENTRIES-1:0] retired;

  for (genvar i = 0; i < S1_ENTRIES; i++) begin : g_retired
    assign retired[i] = ist_retired(i_retire, 4'd0, SET_W'(i), 3'd0);
  end

  // Lookup stage 1: stored-bit compare, deepest level
  s1_tag_t lookup_tag;
  logic [S1_ENTRIES-1:0] lookup_match;
  logic [S1_ENTRIES-1:0] at_level[LEVELS];
  logic [S1_ENTRIES-1:0] lookup_pick;
  logic [S1_ENTRIES-1:0] lookup_onehot;
  s1_word_t lookup_data;
  logic [CHECK_W-1:0] lookup_check;

  always_comb begin
    lookup_tag.vpn = i_lookup.vpn[VPN_W-1:INDEX_W];
    lookup_tag.stage = i_lookup.stage;
    lookup_tag.s_mode = i_lookup.s_mode;
    lookup_tag.asid = i_lookup.asid;
    lookup_tag.vmid = i_lookup.vmid;
    lookup_tag.core = i_lookup.core;
  end

  always_comb begin
    for (int i = 0; i < S1_ENTRIES; i++) begin
      lookup_match[i] = !retired[i] &&
          tag_match(data_r[i].valid, data_r[i].level, data_r[i].tag, lookup_tag, i_global_mode);
      for (int l = 0; l < LEVELS; l++) at_level[l][i] = data_r[i].level == LEVEL_W'(l);
    end

    lookup_pick = '0;
    for (int l = LEVELS - 1; l >= 0; l--) begin
      if ((lookup_match & at_level[l]) != '0) lookup_pick = lookup_match & at_level[l];
    end
    lookup_onehot = S1_ENTRIES'(ist_lowest(PICK_MAX'(lookup_pick)));

    lookup_data   = '0;
    lookup_check  = '0;
    for (int i = 0; i < S1_ENTRIES; i++) begin
      if (lookup_onehot[i]) begin
        lookup_data |= data_r[i];
        lookup_check |= check_r[i];
      end
    end
  end

  logic s1_valid_r;
  logic s1_hit_r;
  logic [IDX_W-1:0] s1_idx_r;
  s1_word_t s1_data_r;
  logic [CHECK_W-1:0] s1_check_r;
  s1_tag_t s1_tag_r;
  logic [WALK_W-1:0] s1_walk_r;
  logic s1_global_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_lookup_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      s1_hit_r <= lookup_pick != '0;
      s1_idx_r <= first_index(lookup_onehot);
      s1_data_r <= lookup_data;
      s1_check_r <= lookup_check;
      s1_tag_r <= lookup_tag;
      s1_walk_r <= i_lookup.walk;
      s1_global_r <= i_global_mode;
    end
  end

  // Lookup stage 2: confirm against the corrected word
  s1_word_t fixed;
  logic [CHECK_W-1:0] lookup_syndrome;
  logic lookup_corrected;
  logic lookup_uncorrectable;
  logic confirm;
  logic result_hit;
  logic repair;
  logic stuck;
  logic scrub;
  logic [CHECK_W-1:0] scrub_check;

  ist_ecc_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_lookup_dec (
      .i_data(s1_data_r),
      .i_check(s1_check_r),
      .o_data(fixed),
      .o_syndrome(lookup_syndrome),
      .o_corrected(lookup_corrected),
      .o_uncorrectable(lookup_uncorrectable)
  );

  ist_ecc_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_scrub_enc (
      .i_data (fixed),
      .o_check(scrub_check)
  );

  assign confirm = tag_match(fixed.valid, fixed.level, fixed.tag, s1_tag_r, s1_global_r);
  assign result_hit = s1_valid_r && s1_hit_r && confirm && !lookup_uncorrectable;

  // A word rewritten since stage 1 read it is left alone, because the repair would undo the
  // newer write. The lookup still answers from the word it read.
  assign repair = s1_valid_r && s1_hit_r && !written_r[s1_idx_r] && !retired[s1_idx_r] &&
      (lookup_corrected || lookup_uncorrectable);

  // A corrected error that comes back after the word's scrub is a stuck bit. We drop the word
  // and report it stuck rather than scrub it again, and this lookup still uses the corrected copy.
  assign stuck = repair && lookup_corrected && scrubbed_r[s1_idx_r];
  assign scrub = repair && lookup_corrected && confirm && !stuck;

  logic result_valid_r;
  ist_wc_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) result_valid_r <= 1'b0;
    else result_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      result_r.walk  <= s1_walk_r;
      result_r.hit   <= result_hit;
      result_r.level <= result_hit ? fixed.level : '0;
      result_r.ppn   <= result_hit ? fixed.ppn : '0;
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result = result_r;

  // Fill target: matching entry, else a free one, else the pseudo-LRU victim, never a retired
  // entry. With every entry retired the fill is taken and not written.
  s1_word_t fill_data;
  logic [CHECK_W-1:0] fill_check;
  logic [S1_ENTRIES-1:0] fill_match;
  logic [S1_ENTRIES-1:0] fill_free;
  logic [IDX_W-1:0] victim;
  logic [IDX_W-1:0] fill_idx;
  logic fence_busy_r;
  logic fence_active;
  logic fill_take;
  logic fill_valid_r;
  s1_word_t fill_data_r;
  logic [CHECK_W-1:0] fill_check_r;
  logic fill_write;

  always_comb begin
    fill_data.valid = 1'b1;
    fill_data.tag.vpn = i_fill.vpn[VPN_W-1:INDEX_W] & level_mask(i_fill.level);
    fill_data.tag.stage = i_fill.stage;
    fill_data.tag.s_mode = i_fill.s_mode;
    fill_data.tag.asid = i_fill.asid;
    fill_data.tag.vmid = i_fill.vmid;
    fill_data.tag.core = i_fill.core;
    fill_data.level = i_fill.level;
    fill_data.ppn = i_fill.ppn;
  end

  ist_ecc_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_fill_enc (
      .i_data (fill_data),
      .o_check(fill_check)
  );

  always_comb begin
    for (int i = 0; i < S1_ENTRIES; i++) begin
      fill_free[i] = !data_r[i].valid && !retired[i];
      fill_match[i] = data_r[i].valid && !retired[i] && (data_r[i].tag == fill_data_r.tag) &&
          (data_r[i].level == fill_data_r.level);
    end
    if (fill_match != '0) fill_idx = first_index(fill_match);
    else if (fill_free != '0) fill_idx = first_index(fill_free);
    else if (retired[victim]) fill_idx = first_index(~retired);
    else fill_idx = victim;
  end

  // Fills that meet a fence are dropped
  assign fence_active = i_fence_start || fence_busy_r;
  assign fill_take = fill_valid_r && !fence_active;

  // A fill is encoded and registered on arrival and written in the next cycle, so that the
  // walker's PTE decode and the choice of the entry take a cycle each. A fill that meets a fence in
  // either cycle is dropped, so no fill lands while a fence runs, as before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_valid_r <= 1'b0;
    else fill_valid_r <= i_fill_valid && !fence_active;
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fill_data_r  <= fill_data;
      fill_check_r <= fill_check;
    end
  end
  assign fill_write = fill_take && (retired != '1);

  ist_plru #(
      .N(S1_ENTRIES)
  ) u_plru (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_touch(fill_write || result_hit),
      .i_touch_idx(fill_write ? fill_idx : s1_idx_r),
      .i_ahead_valid(1'b0),
      .i_ahead_idx('0),
      .o_victim(victim)
  );

  // Fence cover by stored bits. An address fence orders leaf PTEs only, so it leaves table
  // entries alone. The PTE G bit is not kept, because every entry is tagged by its ASID.
  logic [S1_ENTRIES-1:0] fence_cover;

  always_comb begin
    for (int i = 0; i < S1_ENTRIES; i++) begin
      logic asid_ok;
      logic vmid_ok;
      logic stage_ok;
      logic core_ok;
      asid_ok = !i_fence_op.has_asid || (data_r[i].tag.asid == i_fence_op.asid);
      vmid_ok = !i_fence_op.has_vmid || (data_r[i].tag.vmid == i_fence_op.vmid);
      core_ok = !i_fence_op.by_core || i_fence_op.cores[data_r[i].tag.core];
      case (i_fence_op.kind)
        FK_VMA:  stage_ok = data_r[i].tag.stage == STG_S;
        FK_VVMA: stage_ok = ((data_r[i].tag.stage == STG_VS) || (data_r[i].tag.stage == STG_VSG)) && vmid_ok;
        FK_GVMA: stage_ok = 1'b0;
        default: stage_ok = 1'b1;
      endcase
      fence_cover[i] = i_fence_start && data_r[i].valid && !i_fence_op.has_addr && stage_ok && asid_ok && core_ok;
    end
  end

  // Fence sweep over groups of entries, one decoder per lane
  logic [GROUP_W-1:0] sweep_group_r;
  logic fence_done_r;
  s1_word_t lane_data[LANES];
  logic [CHECK_W-1:0] lane_check[LANES];
  logic [LANES-1:0] lane_exists;
  logic [LANES-1:0] lane_scrubbed;
  s1_word_t [LANES-1:0] lane_fixed_unused;
  logic [CHECK_W-1:0] lane_syndrome[LANES];
  logic [LANES-1:0] lane_corrected;
  logic [LANES-1:0] lane_uncorrectable_unused;
  logic [LANES-1:0] lane_error;
  logic [LANES-1:0] lane_first;
  logic [LANES-1:0] lane_pending;
  logic [LANES-1:0] lane_done_r;
  logic sweep_error;
  logic sweep_report;
  logic sweep_last;
  logic [IDX_W-1:0] sweep_idx;
  logic [CHECK_W-1:0] sweep_syndrome;
  logic sweep_corrected;
  logic sweep_stuck;
  logic [S1_ENTRIES-1:0] sweep_clear;
  logic [S1_ENTRIES-1:0] sweep_scrub_entry;

  // Retired entries are left out of the sweep
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      int entry;
      entry = int'(sweep_group_r) * LANES + k;
      lane_exists[k] = 1'b0;
      lane_scrubbed[k] = 1'b0;
      lane_data[k] = '0;
      lane_check[k] = '0;
      for (int i = 0; i < S1_ENTRIES; i++) begin
        if (i == entry) begin
          lane_exists[k] = !retired[i];
          lane_scrubbed[k] = scrubbed_r[i];
          lane_data[k] = data_r[i];
          lane_check[k] = check_r[i];
        end
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    ist_ecc_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(CHECK_W)
    ) u_lane_dec (
        .i_data(lane_data[k]),
        .i_check(lane_check[k]),
        .o_data(lane_fixed_unused[k]),
        .o_syndrome(lane_syndrome[k]),
        .o_corrected(lane_corrected[k]),
        .o_uncorrectable(lane_uncorrectable_unused[k])
    );
    assign lane_error[k] = lane_exists[k] && (lane_syndrome[k] != '0);
  end

  // One report per cycle. A lookup repair takes the slot first, and the sweep stays on its
  // group until every error in it has been reported and invalidated. Each lane is handled
  // once per group, because a stuck bit shows its error again right after the clear.
  always_comb begin
    lane_pending = lane_error & ~lane_done_r;
    lane_first = lane_pending & (~lane_pending + 1'b1);
    sweep_error = fence_busy_r && (lane_pending != '0);
    sweep_report = sweep_error && !repair;
    sweep_last = int'(sweep_group_r) == GROUPS - 1;
    sweep_idx = '0;
    sweep_syndrome = '0;
    sweep_corrected = 1'b0;
    sweep_stuck = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      if (lane_first[k]) begin
        sweep_idx = IDX_W'(int'(sweep_group_r) * LANES + k);
        sweep_syndrome = lane_syndrome[k];
        sweep_corrected = lane_corrected[k];
        sweep_stuck = lane_corrected[k] && lane_scrubbed[k];
      end
    end
  end

  // Per-entry clear and scrub of the reported lane, decoded from the group and the lane
  // rather than from the encoded index, which kept the fence sweep on the data write path
  always_comb begin
    for (int i = 0; i < S1_ENTRIES; i++) begin
      sweep_clear[i] = fence_busy_r && !repair && (int'(sweep_group_r) == i / LANES) && lane_first[i%LANES];
      sweep_scrub_entry[i] = sweep_clear[i] && lane_corrected[i%LANES] && !lane_scrubbed[i%LANES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_busy_r  <= 1'b0;
      fence_done_r  <= 1'b0;
      sweep_group_r <= '0;
      lane_done_r   <= '0;
    end else begin
      fence_done_r <= 1'b0;
      if (sweep_report) lane_done_r <= lane_done_r | lane_first;
      if (i_fence_start) begin
        fence_busy_r  <= 1'b1;
        sweep_group_r <= '0;
        lane_done_r   <= '0;
      end else if (fence_busy_r && !sweep_error) begin
        lane_done_r <= '0;
        if (sweep_last) begin
          fence_busy_r <= 1'b0;
          fence_done_r <= 1'b1;
        end else begin
          sweep_group_r <= sweep_group_r + 1'b1;
        end
      end
    end
  end

  // G-stage caches, full build only
  logic g_fence_done;
  logic gpa_fence_done;

  if (ist_cfg_pkg::FULL_BUILD) begin : g_full
    ist_walk_cache_g #(
        .ENTRIES(G_ENTRIES)
    ) u_g (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_global_mode(i_global_mode),
        .i_lookup_valid(i_g_lookup_valid),
        .i_lookup(i_g_lookup),
        .o_result_valid(o_g_result_valid),
        .o_result(o_g_result),
        .i_fill_valid(i_g_fill_valid),
        .i_fill(i_g_fill),
        .i_fence_start(i_fence_start),
        .i_fence_op(i_fence_op),
        .o_fence_done(g_fence_done),
        .i_retire(i_g_retire),
        .o_err(o_g_err),
        .i_inj(i_g_inj),
        .o_inj_taken(o_g_inj_taken)
    );

    ist_walk_cache_gpa #(
        .ENTRIES(GPA_ENTRIES)
    ) u_gpa (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_global_mode(i_global_mode),
        .i_lookup_valid(i_gpa_lookup_valid),
        .i_lookup(i_gpa_lookup),
        .o_result_valid(o_gpa_result_valid),
        .o_result(o_gpa_result),
        .i_fill_valid(i_gpa_fill_valid),
        .i_fill(i_gpa_fill),
        .i_fence_start(i_fence_start),
        .i_fence_op(i_fence_op),
        .o_fence_done(gpa_fence_done),
        .i_retire(i_gpa_retire),
        .o_err(o_gpa_err),
        .i_inj(i_gpa_inj),
        .o_inj_taken(o_gpa_inj_taken)
    );
  end else begin : g_native
    assign o_g_result_valid = 1'b0;
    assign o_g_result = '0;
    assign o_gpa_result_valid = 1'b0;
    assign o_gpa_result = '0;
    assign g_fence_done = 1'b0;
    assign gpa_fence_done = 1'b0;
    assign o_g_err = '0;
    assign o_g_inj_taken = 1'b0;
    assign o_gpa_err = '0;
    assign o_gpa_inj_taken = 1'b0;

    logic unused_g_inputs;
    assign unused_g_inputs = ^{i_g_lookup_valid, i_g_lookup, i_g_fill_valid, i_g_fill, i_gpa_lookup_valid,
                               i_gpa_lookup, i_gpa_fill_valid, i_gpa_fill, i_g_inj, i_gpa_inj, i_g_retire,
                               i_gpa_retire};
  end

  // One fence done for all caches, once the slowest sweep has finished
  localparam int CACHES = 3;
  localparam logic [CACHES-1:0] CACHES_BUILT = ist_cfg_pkg::FULL_BUILD ? 3'b111 : 3'b001;

  logic [CACHES-1:0] fence_wait_r;
  logic [CACHES-1:0] cache_done;
  logic [CACHES-1:0] fence_left;

  assign cache_done = {gpa_fence_done, g_fence_done, fence_done_r};
  assign fence_left = fence_wait_r & ~cache_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fence_wait_r <= '0;
    else if (i_fence_start) fence_wait_r <= CACHES_BUILT;
    else fence_wait_r <= fence_left;
  end

  assign o_fence_done = (fence_wait_r != '0) && (fence_left == '0);

  // Injection into the next fill or scrub that lands
  logic inj_done_r;
  logic inj_taken_r;
  logic inj_ready;
  logic [CODE_W-1:0] inj_mask;
  logic inj_on_fill;
  logic inj_on_scrub;
  logic scrub_lands;

  assign inj_ready = i_inj.armed && (i_inj.inst == '0) && !inj_done_r;

  always_comb begin
    for (int b = 0; b < CODE_W; b++) begin
      inj_mask[b] = (int'(i_inj.bit0) == b) || (i_inj.two && (int'(i_inj.bit1) == b));
    end
  end

  // Write port per entry: fence invalidation, then fill, then lookup repair. A retired entry
  // is cleared in every cycle, because a fill may have landed there in the few cycles before
  // its list entry, and a freed entry must miss until it is filled again.
  logic [S1_ENTRIES-1:0] clear;
  logic [CODE_W-1:0] fill_code;
  logic [CODE_W-1:0] repair_code;

  always_comb begin
    for (int i = 0; i < S1_ENTRIES; i++) begin
      clear[i] = fence_cover[i] || retired[i] || sweep_clear[i];
    end
    scrub_lands = scrub && !clear[s1_idx_r] && !(fill_write && (fill_idx == s1_idx_r));
    inj_on_fill = inj_ready && fill_write;
    inj_on_scrub = inj_ready && !fill_write && scrub_lands;
    fill_code = {fill_check_r, fill_data_r} ^ (inj_on_fill ? inj_mask : '0);
    repair_code = scrub ? ({scrub_check, fixed} ^ (inj_on_scrub ? inj_mask : '0)) : '0;

    // A scrub that carries an injection does not count as a scrub, or the injected error
    // would be taken for a stuck bit. A sweep that clears a corrected word does count, so a
    // stuck bit in an empty word is retired at the next fence instead of counted at every one.
    for (int i = 0; i < S1_ENTRIES; i++) begin
      code_nxt[i] = {check_r[i], data_r[i]};
      written_nxt[i] = 1'b1;
      scrubbed_nxt[i] = 1'b0;
      if (clear[i]) begin
        code_nxt[i] = '0;
        scrubbed_nxt[i] = sweep_scrub_entry[i] && !retired[i];
      end else if (fill_write && (fill_idx == IDX_W'(i))) code_nxt[i] = fill_code;
      else if (repair && (s1_idx_r == IDX_W'(i))) begin
        code_nxt[i] = repair_code;
        scrubbed_nxt[i] = scrub && !inj_on_scrub;
      end else begin
        written_nxt[i]  = 1'b0;
        scrubbed_nxt[i] = scrubbed_r[i];
      end
    end
  end

  // An all-zero word is an invalid entry with correct check bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < S1_ENTRIES; i++) begin
        data_r[i]  <= '0;
        check_r[i] <= '0;
      end
      written_r  <= '0;
      scrubbed_r <= '0;
    end else begin
      for (int i = 0; i < S1_ENTRIES; i++) begin
        data_r[i]  <= code_nxt[i][DATA_W-1:0];
        check_r[i] <= code_nxt[i][CODE_W-1:DATA_W];
      end
      written_r  <= written_nxt;
      scrubbed_r <= scrubbed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_done_r  <= 1'b0;
      inj_taken_r <= 1'b0;
    end else begin
      inj_taken_r <= inj_on_fill || inj_on_scrub;
      if (!i_inj.armed) inj_done_r <= 1'b0;
      else if (inj_on_fill || inj_on_scrub) inj_done_r <= 1'b1;
    end
  end

  assign o_inj_taken = inj_taken_r;

  // Error report
  ist_err_t err_r;
  ist_err_t err_nxt;

  always_comb begin
    err_nxt = '0;
    err_nxt.array = ARR_WC_S1;
    if (repair) begin
      err_nxt.valid = 1'b1;
      err_nxt.index = SET_W'(s1_idx_r);
      err_nxt.corrected = lookup_corrected;
      err_nxt.syndrome = SYN_W'(lookup_syndrome);
      err_nxt.stuck = stuck;
    end else if (sweep_report) begin
      err_nxt.valid = 1'b1;
      err_nxt.index = SET_W'(sweep_idx);
      err_nxt.corrected = sweep_corrected;
      err_nxt.syndrome = SYN_W'(sweep_syndrome);
      err_nxt.stuck = sweep_stuck;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_r <= '0;
    else err_r <= err_nxt;
  end

  assign o_err = err_r;

  // Fence address, issuing core and broadcast flag do not matter to table entries
  logic unused_inputs;
  assign unused_inputs = ^{i_fill.glob, i_fill.vpn[INDEX_W-1:0], i_fence_op.vpn, i_fence_op.core,
                           i_fence_op.broadcast, lane_fixed_unused, lane_uncorrectable_unused};

  // Assertions
  if (S1_ENTRIES < 2 || S1_ENTRIES > (1 << SET_W) || S1_ENTRIES > PICK_MAX) begin : g_size_check
    $error("S1_ENTRIES must lie between 2 and the smaller of the error index range and PICK_MAX");
  end

  a_sweep_clear_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sweep_clear));
  a_sweep_clear_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_report |-> sweep_clear[sweep_idx]);
  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> ##2 o_result_valid);
  a_result_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> ##2 (o_result.walk == $past(
      i_lookup.walk, 2
  )));
  a_result_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> $past(i_lookup_valid, 2));
  a_clean_confirms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_hit_r && !lookup_corrected && !lookup_uncorrectable |-> confirm);
  a_fill_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> i_fill.level != LEVEL_W'(LEVELS - 1));
  a_fence_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_start |-> !fence_busy_r);
  a_fence_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_done_r |-> $past(fence_busy_r) && !fence_busy_r);
  a_fence_done_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_done |-> !fence_busy_r);
  a_sub_done_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cache_done & ~fence_wait_r) == '0);
  a_native_no_g :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ist_cfg_pkg::FULL_BUILD || !(i_g_lookup_valid || i_g_fill_valid || i_gpa_lookup_valid || i_gpa_fill_valid));
  a_inj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj_taken |-> !(inj_on_fill || inj_on_scrub));
  a_err_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> o_err.syndrome != '0);
  a_stuck_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && o_err.stuck |-> o_err.corrected);
  a_no_retired_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lookup_match & retired) == '0);
  a_fill_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_write |-> !retired[fill_idx]);
  a_retired_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(retired) & ~written_r) == '0);

endmodule
