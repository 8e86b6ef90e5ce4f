// Slice stages S2 and S3.
// S2 corrects the eight ways that S1 read and the giant word that came with a probe. S3
// compares the corrected words and produces the outcome of the read: the hit or miss of
// a probe, the way that a fill overwrites, or the words that a fence invalidates. It also
// names the first error found, for the caller to report and repair, and keeps the
// per-set pseudo-LRU. Ways named in the slice's retire list are left out of every hit,
// error report and fill choice.
module ist_slice_lookup
  import ist_pkg::*;
  import ist_slice_pkg::*;
#(
    parameter int NUM_SETS = 256,
    parameter int IDX_W = $clog2(NUM_SETS),
    parameter bit SLOTS = 1'b0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [INST_W-1:0] i_slice_id,
    input logic             i_global_mode,
    input logic             i_ctrl_global_mode,
    input ist_retire_list_t i_retire,

    // Read issued in S1
    input logic                                   i_rd_valid,
    input ist_slice_read_e                        i_rd_kind,
    input logic             [     1:0][IDX_W-1:0] i_rd_addr,
    input logic             [WAYS-1:0]            i_rd_en,
    input ist_slice_probe_t                       i_rd_probe,

    // Way data, one cycle after the read
    input logic [WAYS-1:0][CODE_W-1:0] i_rdata,

    // Write in the current cycle
    input logic                       i_wr_valid,
    input logic [     1:0][IDX_W-1:0] i_wr_addr,
    input logic [WAYS-1:0]            i_wr_mask,
    input logic                       i_wr_fill,

    // Fill and fence that the reads belong to
    input ist_slice_word_t i_fill_word,
    input logic            i_fill_group,
    input ist_fence_op_t   i_fence_op,

    // Live VMID slots and the slots that the running sweep removes
    input ist_slot_view_t                      i_slot_view,
    input logic           [NUM_VMID_SLOTS-1:0] i_sweep_slots,

    // Probe outcome
    output logic        o_res_push,
    output ist_result_t o_res,
    output logic        o_miss_push,
    output ist_probe_t  o_miss,

    // Giant word repair
    output logic           o_giant_fix_valid,
    output ist_giant_fix_t o_giant_fix,

    // First error of the read
    output logic                               o_err_valid,
    output logic                               o_err_repair,
    output logic            [       WAY_W-1:0] o_err_way,
    output logic            [       IDX_W-1:0] o_err_set,
    output logic                               o_err_corrected,
    output logic                               o_err_stuck,
    output logic            [WORD_CHECK_W-1:0] o_err_syndrome,
    output ist_slice_word_t                    o_err_word,

    // Fill placement
    output logic             o_fill_done,
    output logic             o_fill_placed,
    output logic [WAY_W-1:0] o_fill_way,
    output logic [ WAYS-1:0] o_fill_kill,

    // Fence invalidation
    output logic                       o_fence_wr_valid,
    output logic [     1:0][IDX_W-1:0] o_fence_wr_addr,
    output logic [WAYS-1:0]            o_fence_wr_mask,
    output logic                       o_fence_rd_busy,

    // Slot sweep invalidation
    output logic            o_sweep_wr_valid,
    output logic [WAYS-1:0] o_sweep_wr_mask,
    output logic            o_sweep_rd_busy
);

  // S2 state
  logic                                                   s2_valid_r;
  ist_slice_read_e                                        s2_kind_r;
  logic             [              1:0][       IDX_W-1:0] s2_addr_r;
  logic             [         WAYS-1:0]                   s2_en_r;
  ist_slice_probe_t                                       s2_probe_r;

  // S3 state
  logic                                                   s3_valid_r;
  ist_slice_read_e                                        s3_kind_r;
  logic             [              1:0][       IDX_W-1:0] s3_addr_r;
  logic             [         WAYS-1:0]                   s3_en_r;
  ist_probe_t                                             s3_probe_r;
  logic                                                   s3_giant_hit_r;
  logic             [      GIANT_W-1:0]                   s3_giant_idx_r;
  ist_seen_t                                              s3_seen_r;
  ist_slice_word_t  [         WAYS-1:0]                   s3_word_r;
  logic             [         WAYS-1:0]                   s3_corr_r;
  logic             [         WAYS-1:0]                   s3_unc_r;
  logic             [         WAYS-1:0][WORD_CHECK_W-1:0] s3_syn_r;
  logic             [         WAYS-1:0]                   s3_hazard_r;
  logic             [         WAYS-1:0]                   s3_fill_hazard_r;
  logic             [         WAYS-1:0]                   s3_retired_r;
  logic             [ GIANT_DATA_W-1:0]                   s3_giant_data_r;
  logic                                                   s3_giant_corr_r;
  logic                                                   s3_giant_unc_r;
  logic             [GIANT_CHECK_W-1:0]                   s3_giant_syn_r;

  // Pseudo-LRU per group and set
  logic             [              2:0]                   plru_r          [2][NUM_SETS];

  // S2 decode
  logic             [         WAYS-1:0][      WORD_W-1:0] dec_data;
  logic             [         WAYS-1:0][WORD_CHECK_W-1:0] dec_syn;
  logic             [         WAYS-1:0]                   dec_corr;
  logic             [         WAYS-1:0]                   dec_unc;
  logic             [ GIANT_DATA_W-1:0]                   giant_dec_data;
  logic             [GIANT_CHECK_W-1:0]                   giant_dec_syn;
  logic                                                   giant_dec_corr;
  logic                                                   giant_dec_unc;
  logic             [         WAYS-1:0]                   s2_write_hit;
  logic             [         WAYS-1:0]                   s2_retired;

  // S3 compare
  logic             [         WAYS-1:0]                   s3_write_hit;
  logic             [         WAYS-1:0]                   hazard;
  logic             [         WAYS-1:0]                   fill_hazard;
  logic             [         WAYS-1:0]                   clean_hit;
  logic                                                   way_hit;
  logic             [        WAY_W-1:0]                   hit_way;
  ist_entry_t                                             giant_entry;
  logic                                                   giant_valid;
  logic                                                   giant_match;
  logic                                                   giant_ok;
  logic             [         WAYS-1:0]                   covered;
  logic             [         WAYS-1:0]                   swept;
  logic                                                   probe_live;
  logic             [         WAYS-1:0]                   err_cand;
  logic             [   GROUP_WAYS-1:0]                   fill_match;
  logic             [   GROUP_WAYS-1:0]                   fill_free;
  logic             [   GROUP_WAYS-1:0]                   fill_usable;
  logic             [   GROUP_WAYS-1:0]                   fill_spare;
  logic             [              1:0]                   fill_victim;
  logic             [              1:0]                   fill_pick;
  logic                                                   s3_probe;
  logic                                                   s3_fill;
  logic                                                   s3_fence;
  logic                                                   s3_sweep;
  logic                                                   touch;
  logic                                                   touch_group;
  logic             [              1:0]                   touch_way;
  logic             [        IDX_W-1:0]                   touch_set;

  function automatic logic [WAYS-1:0] write_hits(input logic [1:0][IDX_W-1:0] addr);
    logic [WAYS-1:0] hits;
    for (int w = 0; w < WAYS; w++) begin
      hits[w] = i_wr_valid && i_wr_mask[w] && (i_wr_addr[w/GROUP_WAYS] == addr[w/GROUP_WAYS]);
    end
    return hits;
  endfunction

  // S1 to S2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= i_rd_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      s2_kind_r  <= i_rd_kind;
      s2_addr_r  <= i_rd_addr;
      s2_en_r    <= i_rd_en;
      s2_probe_r <= i_rd_probe;
    end
  end

  // S2 correction
  for (genvar w = 0; w < WAYS; w++) begin : g_dec
    ist_ecc_dec #(
        .DATA_W (WORD_W),
        .CHECK_W(WORD_CHECK_W)
    ) u_dec (
        .i_data(i_rdata[w][WORD_W-1:0]),
        .i_check(i_rdata[w][CODE_W-1:WORD_W]),
        .o_data(dec_data[w]),
        .o_syndrome(dec_syn[w]),
        .o_corrected(dec_corr[w]),
        .o_uncorrectable(dec_unc[w])
    );
  end

  ist_ecc_dec #(
      .DATA_W (GIANT_DATA_W),
      .CHECK_W(GIANT_CHECK_W)
  ) u_giant_dec (
      .i_data(s2_probe_r.giant_data),
      .i_check(s2_probe_r.giant_check),
      .o_data(giant_dec_data),
      .o_syndrome(giant_dec_syn),
      .o_corrected(giant_dec_corr),
      .o_uncorrectable(giant_dec_unc)
  );

  assign s2_write_hit = write_hits(s2_addr_r);

  for (genvar w = 0; w < WAYS; w++) begin : g_retired
    assign s2_retired[w] = ist_retired(i_retire, i_slice_id, SET_W'(s2_addr_r[w/GROUP_WAYS]), 3'(w));
  end

  // S2 to S3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_kind_r       <= s2_kind_r;
      s3_addr_r       <= s2_addr_r;
      s3_en_r         <= s2_en_r;
      s3_probe_r      <= s2_probe_r.probe;
      s3_giant_hit_r  <= s2_probe_r.giant_hit;
      s3_giant_idx_r  <= s2_probe_r.giant_idx;
      s3_seen_r       <= s2_probe_r.seen;
      s3_word_r       <= dec_data;
      s3_corr_r       <= dec_corr & s2_en_r;
      s3_unc_r        <= dec_unc & s2_en_r;
      s3_syn_r        <= dec_syn;
      s3_hazard_r      <= s2_write_hit;
      s3_fill_hazard_r <= s2_write_hit & {WAYS{i_wr_fill}};
      s3_retired_r    <= s2_retired;
      s3_giant_data_r <= giant_dec_data;
      s3_giant_corr_r <= giant_dec_corr;
      s3_giant_unc_r  <= giant_dec_unc;
      s3_giant_syn_r  <= giant_dec_syn;
    end
  end

  assign s3_probe = s3_valid_r && (s3_kind_r == RD_PROBE);
  assign s3_fill = s3_valid_r && (s3_kind_r == RD_FILL);
  assign s3_fence = s3_valid_r && (s3_kind_r == RD_FENCE);
  assign s3_sweep = s3_valid_r && (s3_kind_r == RD_SWEEP);

  // A word written after its read is stale, so it is neither reported nor repaired
  assign s3_write_hit = write_hits(s3_addr_r);
  assign hazard = s3_hazard_r | s3_write_hit;
  assign fill_hazard = s3_fill_hazard_r | (s3_write_hit & {WAYS{i_wr_fill}});

  // Probe compare. A guest probe hits only while its slot is live and still maps its
  // VMID, so words of a retired slot are dead before their sweep reaches them.
  assign probe_live = !SLOTS || (s3_probe_r.key.stage == STG_S) ||
      ist_slot_alive(i_slot_view, s3_probe_r.key.slot, s3_probe_r.key.vmid);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      clean_hit[w] = probe_live && s3_en_r[w] && !s3_unc_r[w] && !s3_retired_r[w] && s3_word_r[w].valid &&
          ist_pbmt_usable(ist_slice_entry_of(s3_word_r[w]), s3_probe_r.attr.status) &&
          ist_key_match(ist_slice_entry_of(s3_word_r[w]), s3_probe_r.key, i_global_mode, 1'b1);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (clean_hit[w]) hit_way = WAY_W'(w);
    end
  end

  assign way_hit = clean_hit != '0;
  assign giant_valid = s3_giant_data_r[ENTRY_W];
  assign giant_entry = ist_entry_t'(s3_giant_data_r[ENTRY_W-1:0]);
  // Giant entries carry no slot, and fences compare their VMID
  assign giant_match = s3_giant_hit_r && !s3_probe_r.force_walk && !s3_giant_unc_r && giant_valid &&
      ist_key_match(
      giant_entry, s3_probe_r.key, i_global_mode, 1'b0
  );
  assign giant_ok = giant_match && ist_pbmt_usable(giant_entry, s3_probe_r.attr.status);

  // Probe outcome
  assign o_res_push = s3_probe && (way_hit || giant_ok);
  assign o_miss_push = s3_probe && !(way_hit || giant_ok);
  assign o_miss = s3_probe_r;

  always_comb begin
    o_res = '0;
    o_res.port = s3_probe_r.port;
    o_res.mq = s3_probe_r.mq;
    o_res.kind = RES_ENTRY;
    o_res.entry = way_hit ? ist_slice_answer_of(s3_word_r[hit_way]) : giant_entry;
    o_res.seen = s3_seen_r;
  end

  // A corrected giant word is used and rewritten, a bad or stale one is dropped
  assign o_giant_fix_valid = s3_probe && s3_giant_hit_r && !s3_probe_r.force_walk &&
      (s3_giant_unc_r || s3_giant_corr_r);
  assign o_giant_fix.drop = s3_giant_unc_r || !giant_match;
  assign o_giant_fix.idx = s3_giant_idx_r;
  assign o_giant_fix.syndrome = SYN_W'(s3_giant_syn_r);

  // Fill placement in its own group: a word it replaces, a free way, or the victim, never
  // a retired way. A matching word in a retired way is still written invalid, so that no
  // key ever finds two words once software clears the list.
  always_comb begin
    for (int i = 0; i < GROUP_WAYS; i++) begin
      fill_match[i] = !s3_unc_r[{i_fill_group, 2'(i)}] && s3_word_r[{i_fill_group, 2'(i)}].valid &&
          ist_slice_overlap(s3_word_r[{i_fill_group, 2'(i)}], i_fill_word, i_ctrl_global_mode);
      fill_free[i] = s3_unc_r[{i_fill_group, 2'(i)}] || !s3_word_r[{i_fill_group, 2'(i)}].valid;
      fill_usable[i] = !s3_retired_r[{i_fill_group, 2'(i)}];
    end
  end

  always_comb begin
    fill_victim = ist_slice_plru_victim(plru_r[i_fill_group][s3_addr_r[i_fill_group]]);
    fill_pick = fill_victim;
    if (!fill_usable[fill_victim]) begin
      for (int i = GROUP_WAYS - 1; i >= 0; i--) begin
        if (fill_usable[i]) fill_pick = 2'(i);
      end
    end
    for (int i = GROUP_WAYS - 1; i >= 0; i--) begin
      if (fill_free[i] && fill_usable[i]) fill_pick = 2'(i);
    end
    for (int i = GROUP_WAYS - 1; i >= 0; i--) begin
      if (fill_match[i] && fill_usable[i]) fill_pick = 2'(i);
    end
  end

  // Every other word that shares a key with the fill is written invalid with it. With
  // every way of the set retired the fill is not written at all.
  assign o_fill_done = s3_fill;
  assign o_fill_placed = fill_usable != '0;
  assign o_fill_way = {i_fill_group, fill_pick};
  assign fill_spare = fill_match & ~(GROUP_WAYS'(o_fill_placed) << fill_pick);
  assign o_fill_kill = i_fill_group ? {fill_spare, {GROUP_WAYS{1'b0}}} : {{GROUP_WAYS{1'b0}}, fill_spare};

  // Fence: covered words and every uncorrectable word, except where a fill has written
  // a newer word since the read
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      covered[w] = s3_en_r[w] && !fill_hazard[w] &&
          (s3_unc_r[w] || (s3_word_r[w].valid && ist_fence_covers(ist_slice_entry_of(s3_word_r[w]),
                                                                  i_fence_op)));
    end
  end

  assign o_fence_wr_valid = s3_fence && (covered != '0);
  assign o_fence_wr_addr  = s3_addr_r;
  assign o_fence_wr_mask  = covered;
  assign o_fence_rd_busy  = (s2_valid_r && (s2_kind_r == RD_FENCE)) || s3_fence;

  // Slot sweep: guest words of the swept slots and every uncorrectable word
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      swept[w] = s3_en_r[w] && !fill_hazard[w] && (s3_unc_r[w] ||
          (s3_word_r[w].valid && (s3_word_r[w].stage != STG_S) && i_sweep_slots[s3_word_r[w].slot]));
    end
  end

  assign o_sweep_wr_valid = s3_sweep && (swept != '0);
  assign o_sweep_wr_mask  = swept;
  assign o_sweep_rd_busy  = (s2_valid_r && (s2_kind_r == RD_SWEEP)) || s3_sweep;

  // First error. A fence reports only the words that it invalidates and that nothing
  // has rewritten since its read, because a probe reported those. A corrected invalid
  // word is left alone, because it holds nothing and its next fill rewrites it, and that
  // keeps a stuck bit in a dropped word from reporting on every read.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      if (s3_fence) err_cand[w] = covered[w] && (s3_corr_r[w] || s3_unc_r[w]) && !hazard[w];
      else if (s3_sweep) err_cand[w] = swept[w] && (s3_corr_r[w] || s3_unc_r[w]) && !hazard[w];
      else err_cand[w] = s3_valid_r && (s3_unc_r[w] || (s3_corr_r[w] && s3_word_r[w].valid)) && !hazard[w];
      if (s3_retired_r[w]) err_cand[w] = 1'b0;
    end
  end

  always_comb begin
    o_err_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (err_cand[w]) o_err_way = WAY_W'(w);
    end
  end

  assign o_err_valid = err_cand != '0;
  assign o_err_repair = !s3_fence && !s3_sweep;
  assign o_err_set = s3_addr_r[o_err_way[WAY_W-1]];
  assign o_err_corrected = !s3_unc_r[o_err_way];
  assign o_err_stuck = o_err_corrected && s3_word_r[o_err_way].scrubbed;
  assign o_err_syndrome = s3_syn_r[o_err_way];
  assign o_err_word = s3_word_r[o_err_way];

  // Pseudo-LRU update on a hit and on fill placement
  assign touch = (s3_probe && way_hit) || s3_fill;
  assign touch_group = s3_fill ? i_fill_group : hit_way[WAY_W-1];
  assign touch_way = s3_fill ? fill_pick : hit_way[1:0];
  assign touch_set = s3_addr_r[touch_group];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < 2; g++) begin
        for (int s = 0; s < NUM_SETS; s++) plru_r[g][s] <= '0;
      end
    end else if (touch) begin
      plru_r[touch_group][touch_set] <=
          ist_slice_plru_touch(plru_r[touch_group][touch_set], touch_way);
    end
  end

  // Checks
  a_one_hit_group0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_probe |-> $countones(
      clean_hit[GROUP_WAYS-1:0]
  ) <= 1);
  a_one_hit_group1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_probe |-> $countones(
      clean_hit[WAYS-1:GROUP_WAYS]
  ) <= 1);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_res_push && o_miss_push));
  a_force_walk_misses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_probe && s3_probe_r.force_walk |-> o_miss_push);
  a_no_retired_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clean_hit & s3_retired_r) == '0);
  a_fill_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_fill && o_fill_placed |-> !s3_retired_r[o_fill_way]);
  a_fill_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_fill |-> (i_fill_group ? s3_en_r[GROUP_WAYS-1:0] : s3_en_r[WAYS-1:GROUP_WAYS]) == '0);

endmodule
