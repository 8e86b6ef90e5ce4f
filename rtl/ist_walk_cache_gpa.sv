// GPA-to-HPA cache of the full build, a fully associative flop array with SEC-DED per entry.
// Each entry is one G-stage leaf with U and A set, tagged by its guest page, VMID, G-stage mode
// and core, and a lookup returns the first entry whose page holds the GPA. The stored bits pick
// the entry and the next cycle confirms it against the corrected word, with stuck bits and
// retired entries handled as in the first-stage cache. HFENCE.GVMA drops by VMID and GPA, and
// every fence sweeps the array for check-bit errors.
module ist_walk_cache_gpa
  import ist_pkg::*;
#(
    parameter int ENTRIES = ist_cfg_pkg::WC_GPA_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_global_mode,

    input  logic            i_lookup_valid,
    input  ist_wcg_lookup_t i_lookup,
    output logic            o_result_valid,
    output ist_gpa_result_t o_result,

    input logic          i_fill_valid,
    input ist_gpa_fill_t i_fill,

    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    input  ist_retire_list_t i_retire,
    output ist_err_t         o_err,
    input  ist_inj_t         i_inj,
    output logic             o_inj_taken
);

  localparam int IDX_W = $clog2(ENTRIES);
  localparam int LANES = ENTRIES < 8 ? ENTRIES : 8;
  localparam int GROUPS = (ENTRIES + LANES - 1) / LANES;
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;

  // Stored word, data bits from ppn upwards, then the check bits
  typedef struct packed {
    logic [VPN_W-1:0]  gvpn;    // GPA bits 49:12, cleared below the page size
    logic              g_mode;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
  } gpa_tag_t;

  typedef struct packed {
    logic             valid;
    gpa_tag_t         tag;
    ist_size_e        size;
    logic             napot;
    ist_gperm_t       gperm;
    logic [1:0]       pbmt;
    logic [PPN_W-1:0] ppn;
  } gpa_word_t;

  localparam int DATA_W = $bits(gpa_word_t);
  localparam int CHECK_W = ist_ecc_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  function automatic logic tag_match(input logic valid, input ist_size_e size, input gpa_tag_t stored,
                                     input gpa_tag_t key, input logic global_mode);
    logic gvpn_ok;
    gvpn_ok = ((stored.gvpn ^ key.gvpn) & ist_size_mask(size)) == '0;
    return valid && gvpn_ok && (stored.g_mode == key.g_mode) && (stored.vmid == key.vmid) &&
        (global_mode || (stored.core == key.core));
  endfunction

  // Index of the lowest set bit
  function automatic logic [IDX_W-1:0] first_index(input logic [ENTRIES-1:0] vec);
    return IDX_W'(ist_onehot_index(ist_lowest(PICK_MAX'(vec))));
  endfunction

  // Array
  gpa_word_t data_r[ENTRIES];
  logic [CHECK_W-1:0] check_r[ENTRIES];
  logic [CODE_W-1:0] code_nxt[ENTRIES];
  logic [ENTRIES-1:0] written_r;
  logic [ENTRIES-1:0] written_nxt;
  logic [ENTRIES-1:0] scrubbed_r;
  logic [ENTRIES-1:0] scrubbed_nxt;
  logic [ENTRIES-1:0] retired;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_retired
    assign retired[i] = ist_retired(i_retire, 4'd0, SET_W'(i), 3'd0);
  end

  // Lookup stage 1: stored-bit compare, first match
  gpa_tag_t lookup_tag;
  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] lookup_onehot;
  logic lookup_hit;
  gpa_word_t lookup_data;
  logic [CHECK_W-1:0] lookup_check;

  always_comb begin
    lookup_tag.gvpn   = i_lookup.gvpn;
    lookup_tag.g_mode = i_lookup.g_mode;
    lookup_tag.vmid   = i_lookup.vmid;
    lookup_tag.core   = i_lookup.core;
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_match[i] = tag_match(data_r[i].valid, data_r[i].size, data_r[i].tag, lookup_tag, i_global_mode);
    end
    lookup_onehot = ENTRIES'(ist_lowest(PICK_MAX'(lookup_match)));
    // A retired entry is left out after the pick rather than before it, so that the retire
    // list stays off the path through the pick into the data. When the picked entry is
    // retired the lookup misses, which costs a walk and is never a wrong answer.
    lookup_hit = (lookup_match != '0) && ((lookup_onehot & retired) == '0);

    lookup_data   = '0;
    lookup_check  = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (lookup_onehot[i]) begin
        lookup_data |= data_r[i];
        lookup_check |= check_r[i];
      end
    end
  end

  logic s1_valid_r;
  logic s1_hit_r;
  logic [IDX_W-1:0] s1_idx_r;
  gpa_word_t s1_data_r;
  logic [CHECK_W-1:0] s1_check_r;
  gpa_tag_t s1_tag_r;
  logic [WALK_W-1:0] s1_walk_r;
  logic s1_global_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_lookup_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      s1_hit_r <= lookup_hit;
      s1_idx_r <= first_index(lookup_onehot);
      s1_data_r <= lookup_data;
      s1_check_r <= lookup_check;
      s1_tag_r <= lookup_tag;
      s1_walk_r <= i_lookup.walk;
      s1_global_r <= i_global_mode;
    end
  end

  // Lookup stage 2: confirm against the corrected word
  gpa_word_t fixed;
  logic [CHECK_W-1:0] lookup_syndrome;
  logic lookup_corrected;
  logic lookup_uncorrectable;
  logic confirm;
  logic fence_active;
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

  // While a fence runs, a corrected word is dropped rather than used. A flipped size bit can
  // hide a leaf from an address fence and still match a lookup, and the sweep may not have
  // reached it yet.
  assign confirm = tag_match(fixed.valid, fixed.size, fixed.tag, s1_tag_r, s1_global_r);
  assign result_hit = s1_valid_r && s1_hit_r && confirm && !lookup_uncorrectable && !(lookup_corrected && fence_active);

  // A word rewritten since stage 1 read it is left alone, because the repair would undo the
  // newer write
  assign repair = s1_valid_r && s1_hit_r && !written_r[s1_idx_r] && !retired[s1_idx_r] &&
      (lookup_corrected || lookup_uncorrectable);

  // A corrected error that comes back after the word's scrub is a stuck bit. The word is
  // dropped and reported stuck, as in the first-stage cache.
  assign stuck = repair && lookup_corrected && scrubbed_r[s1_idx_r];
  assign scrub = repair && lookup_corrected && confirm && !fence_active && !stuck;

  logic result_valid_r;
  ist_gpa_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) result_valid_r <= 1'b0;
    else result_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      result_r.walk  <= s1_walk_r;
      result_r.hit   <= result_hit;
      result_r.ppn   <= result_hit ? fixed.ppn : '0;
      result_r.size  <= result_hit ? fixed.size : SZ_4K;
      result_r.napot <= result_hit && fixed.napot;
      result_r.gperm <= result_hit ? fixed.gperm : '0;
      result_r.pbmt  <= result_hit ? fixed.pbmt : '0;
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result = result_r;

  // Fill target: matching entry, else a free one, else the pseudo-LRU victim, never a retired
  // entry. With every entry retired the fill is taken and not written.
  gpa_word_t fill_data;
  logic [CHECK_W-1:0] fill_check;
  logic [ENTRIES-1:0] fill_match;
  logic [ENTRIES-1:0] fill_free;
  logic [IDX_W-1:0] victim;
  logic [IDX_W-1:0] fill_idx;
  logic fence_busy_r;
  logic fill_take;
  logic fill_valid_r;
  gpa_word_t fill_data_r;
  logic [CHECK_W-1:0] fill_check_r;
  logic fill_write;

  always_comb begin
    fill_data.valid = 1'b1;
    fill_data.tag.gvpn = i_fill.gvpn & ist_size_mask(i_fill.size);
    fill_data.tag.g_mode = i_fill.g_mode;
    fill_data.tag.vmid = i_fill.vmid;
    fill_data.tag.core = i_fill.core;
    fill_data.size = i_fill.size;
    fill_data.napot = i_fill.napot;
    fill_data.gperm = i_fill.gperm;
    fill_data.pbmt = i_fill.pbmt;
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
    for (int i = 0; i < ENTRIES; i++) begin
      fill_free[i] = !data_r[i].valid && !retired[i];
      fill_match[i] = data_r[i].valid && !retired[i] && (data_r[i].tag == fill_data_r.tag) &&
          (data_r[i].size == fill_data_r.size);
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
      .N(ENTRIES)
  ) u_plru (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_touch(fill_write || result_hit),
      .i_touch_idx(fill_write ? fill_idx : s1_idx_r),
      .i_ahead_valid(1'b0),
      .i_ahead_idx('0),
      .o_victim(victim)
  );

  // Fence cover by stored bits, by VMID and by the GPA inside the leaf
  logic [ENTRIES-1:0] fence_cover;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic vmid_ok;
      logic addr_ok;
      vmid_ok = !i_fence_op.has_vmid || (data_r[i].tag.vmid == i_fence_op.vmid);
      addr_ok = !i_fence_op.has_addr || (((data_r[i].tag.gvpn ^ i_fence_op.vpn) & ist_size_mask(data_r[i].size)) == '0);
      fence_cover[i] = i_fence_start && data_r[i].valid && vmid_ok && addr_ok &&
          ((i_fence_op.kind == FK_GVMA) || (i_fence_op.kind == FK_ALL)) &&
          (!i_fence_op.by_core || i_fence_op.cores[data_r[i].tag.core]);
    end
  end

  // Fence sweep over groups of entries, one decoder per lane
  logic [GROUP_W-1:0] sweep_group_r;
  logic fence_done_r;
  gpa_word_t lane_data[LANES];
  logic [CHECK_W-1:0] lane_check[LANES];
  logic [LANES-1:0] lane_exists;
  logic [LANES-1:0] lane_scrubbed;
  gpa_word_t [LANES-1:0] lane_fixed_unused;
  logic [CHECK_W-1:0] lane_syndrome[LANES];
  logic [LANES-1:0] lane_corrected;
  logic [LANES-1:0] lane_uncorrectable_unused;
  logic [LANES-1:0] lane_error;
  logic [LANES-1:0] lane_first;
  logic [LANES-1:0] lane_pending;
  logic [LANES-1:0] lane_done_r;
  logic sweep_error;
  logic sweep_scrub;
  logic sweep_report;
  logic sweep_last;
  logic [IDX_W-1:0] sweep_idx;
  logic [CHECK_W-1:0] sweep_syndrome;
  logic sweep_corrected;
  logic sweep_stuck;

  // Retired entries are left out of the sweep
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      int entry;
      entry = int'(sweep_group_r) * LANES + k;
      lane_exists[k] = 1'b0;
      lane_scrubbed[k] = 1'b0;
      lane_data[k] = '0;
      lane_check[k] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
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
    sweep_scrub = sweep_report && sweep_corrected && !sweep_stuck;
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

  assign o_fence_done = fence_done_r;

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

  // Write port per entry: fence invalidation, then fill, then lookup repair. Retired entries
  // are cleared in every cycle and a scrub that carries an injection leaves the word unmarked,
  // for the reasons given in the first-stage cache.
  logic [ENTRIES-1:0] clear;
  logic [ CODE_W-1:0] fill_code;
  logic [ CODE_W-1:0] repair_code;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      clear[i] = fence_cover[i] || retired[i] || (sweep_report && (sweep_idx == IDX_W'(i)));
    end
    scrub_lands = scrub && !clear[s1_idx_r] && !(fill_write && (fill_idx == s1_idx_r));
    inj_on_fill = inj_ready && fill_write;
    inj_on_scrub = inj_ready && !fill_write && scrub_lands;
    fill_code = {fill_check_r, fill_data_r} ^ (inj_on_fill ? inj_mask : '0);
    repair_code = scrub ? ({scrub_check, fixed} ^ (inj_on_scrub ? inj_mask : '0)) : '0;

    for (int i = 0; i < ENTRIES; i++) begin
      code_nxt[i] = {check_r[i], data_r[i]};
      written_nxt[i] = 1'b1;
      scrubbed_nxt[i] = 1'b0;
      if (clear[i]) begin
        code_nxt[i] = '0;
        scrubbed_nxt[i] = sweep_scrub && (sweep_idx == IDX_W'(i)) && !retired[i];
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
      for (int i = 0; i < ENTRIES; i++) begin
        data_r[i]  <= '0;
        check_r[i] <= '0;
      end
      written_r  <= '0;
      scrubbed_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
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
    err_nxt.array = ARR_WC_GPA;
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

  // G-stage leaves ignore the fence ASID and issuing core
  logic unused_inputs;
  assign unused_inputs = ^{i_fence_op.has_asid, i_fence_op.asid, i_fence_op.core, i_fence_op.broadcast,
                           lane_fixed_unused, lane_uncorrectable_unused};

  // Assertions
  if (ENTRIES < 2 || ENTRIES > (1 << SET_W) || ENTRIES > PICK_MAX) begin : g_size_check
    $error("ENTRIES must lie between 2 and the smaller of the error index range and PICK_MAX");
  end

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
  a_fill_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> (i_fill.ppn[VPN_W-1:0] & ~ist_size_mask(
      i_fill.size
  )) == '0);
  a_fence_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_start |-> !fence_busy_r);
  a_fence_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_done |-> $past(fence_busy_r) && !fence_busy_r);
  a_inj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj_taken |-> !(inj_on_fill || inj_on_scrub));
  a_err_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> o_err.syndrome != '0);
  a_stuck_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && o_err.stuck |-> o_err.corrected);
  a_no_retired_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid && lookup_hit |-> (lookup_onehot & retired) == '0);
  a_fill_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_write |-> !retired[fill_idx]);
  a_retired_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(retired) & ~written_r) == '0);
  a_no_error_used_in_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_hit && fence_active |-> !lookup_corrected);

endmodule
