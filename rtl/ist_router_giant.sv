// Giant-page array of 1 GiB and 512 GiB leaves in flops, each word SEC-DED protected.
// Lookups compare the stored bits of every entry with up to one key per slice in the
// allocation cycle and hand the first match on uncorrected, so the slice confirms it.
// Every entry has its own decoder, which lets fences drop any word with a check-bit
// error in one cycle and lets scrubs rewrite a word from its own corrected copy. A word
// that still shows an error after its scrub has a stuck bit, so it is dropped and
// reported stuck, and entries on the retire list are never matched or filled.
module ist_router_giant
  import ist_pkg::*;
#(
    parameter int NUM_SLICES = 8,
    parameter int GIANT_ENTRIES = 16,
    parameter int IDX_W = $clog2(GIANT_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_global_mode,
    input logic i_ctrl_global_mode,

    // Lookups, one per slice
    input  ist_key_t                     i_lookup_key  [NUM_SLICES],
    output logic     [   NUM_SLICES-1:0] o_lookup_hit,
    output logic     [      GIANT_W-1:0] o_lookup_idx  [NUM_SLICES],
    output logic     [ GIANT_DATA_W-1:0] o_lookup_data [NUM_SLICES],
    output logic     [GIANT_CHECK_W-1:0] o_lookup_check[NUM_SLICES],

    // Hits that slices took in the previous cycle
    input logic [NUM_SLICES-1:0] i_touch_valid,
    input logic [   GIANT_W-1:0] i_touch_idx  [NUM_SLICES],

    // Fill from the router's fill register
    input  logic       i_fill_valid,
    input  ist_entry_t i_fill,
    output logic       o_fill_taken,

    // Repairs from the slices
    input logic           i_fix_valid[NUM_SLICES],
    input ist_giant_fix_t i_fix      [NUM_SLICES],

    // Fence phase 2
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,
    output logic [SEEN_W-1:0] o_seen_count,

    // Errors, retire list and injection
    input  ist_retire_list_t i_retire,
    output ist_err_t o_err,
    input  ist_inj_t i_inj,
    output logic     o_inj_taken
);

  localparam int CODE_W = GIANT_DATA_W + GIANT_CHECK_W;

  // Stored words
  logic       [ GIANT_DATA_W-1:0] data_r           [GIANT_ENTRIES];
  logic       [GIANT_CHECK_W-1:0] check_r          [GIANT_ENTRIES];
  logic       [ GIANT_DATA_W-1:0] data_nxt         [GIANT_ENTRIES];
  logic       [GIANT_CHECK_W-1:0] check_nxt        [GIANT_ENTRIES];
  logic       [GIANT_ENTRIES-1:0] stored_valid;
  ist_entry_t                     stored_entry     [GIANT_ENTRIES];

  // Per-entry decode
  logic       [ GIANT_DATA_W-1:0] fixed_data       [GIANT_ENTRIES];
  logic       [GIANT_CHECK_W-1:0] syndrome         [GIANT_ENTRIES];
  logic       [GIANT_ENTRIES-1:0] word_error;
  logic       [GIANT_ENTRIES-1:0] word_bad;
  logic       [GIANT_ENTRIES-1:0] unused_corrected;
  logic       [GIANT_ENTRIES-1:0] retired;
  logic       [GIANT_ENTRIES-1:0] scrubbed_r;
  logic       [GIANT_ENTRIES-1:0] scrubbed_nxt;
  logic       [GIANT_ENTRIES-1:0] stuck;

  // Fence, fill, repair and report state
  logic                           fence_busy_r;
  logic       [GIANT_ENTRIES-1:0] fence_drop;
  logic                           fill_blocked;
  logic       [GIANT_ENTRIES-1:0] fill_overlap;
  logic       [GIANT_ENTRIES-1:0] fill_free;
  logic       [        IDX_W-1:0] fill_idx;
  logic                           fill_room;
  logic                           fill_write;
  logic       [        IDX_W-1:0] plru_victim;
  logic       [ GIANT_DATA_W-1:0] fill_data;
  logic       [GIANT_CHECK_W-1:0] fill_check;
  logic       [       CODE_W-1:0] inj_mask;
  logic                           inj_here;
  logic       [GIANT_ENTRIES-1:0] fix_drop;
  logic       [GIANT_ENTRIES-1:0] fix_scrub;
  logic       [        SYN_W-1:0] fix_syndrome     [GIANT_ENTRIES];
  logic       [GIANT_ENTRIES-1:0] scrub_pend_r;
  logic       [GIANT_ENTRIES-1:0] scrub_pend_nxt;
  logic       [GIANT_ENTRIES-1:0] scrub_pick;
  logic       [ GIANT_DATA_W-1:0] scrub_data;
  logic       [GIANT_CHECK_W-1:0] scrub_check;
  logic       [GIANT_ENTRIES-1:0] report_new;
  logic       [GIANT_ENTRIES-1:0] report_pend_r;
  logic       [GIANT_ENTRIES-1:0] report_pend_nxt;
  logic       [GIANT_ENTRIES-1:0] report_corr_r;
  logic       [GIANT_ENTRIES-1:0] report_corr_nxt;
  logic       [GIANT_ENTRIES-1:0] report_stuck_r;
  logic       [GIANT_ENTRIES-1:0] report_stuck_nxt;
  logic       [        SYN_W-1:0] report_syn_r     [GIANT_ENTRIES];
  logic       [        SYN_W-1:0] report_syn_nxt   [GIANT_ENTRIES];
  logic       [GIANT_ENTRIES-1:0] report_pick;
  ist_err_t                       err_r;
  ist_err_t                       err_nxt;
  logic                           touch;
  logic       [        IDX_W-1:0] touch_idx;

  // Two entries that some key could match at once, compared at the larger page size.
  // The translation fields of both entries are not compared, so lint would flag them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic keys_overlap(input ist_entry_t a, input ist_entry_t b,
                                        input logic global_mode);
    logic [VPN_W-1:0] mask;
    logic             same_mode;
    logic             asid_ok;
    logic             vmid_ok;
    mask = ist_size_mask(a.size) & ist_size_mask(b.size);
    same_mode = ((a.stage == STG_G) || (a.s_mode == b.s_mode)) &&
        ((a.stage == STG_S) || (a.stage == STG_VS) || (a.g_mode == b.g_mode));
    asid_ok = (a.stage == STG_G) || a.glob || b.glob || (a.asid == b.asid);
    vmid_ok = (a.stage == STG_S) || (a.vmid == b.vmid);
    return (((a.vpn ^ b.vpn) & mask) == '0) && (a.stage == b.stage) && same_mode && asid_ok && vmid_ok &&
        (global_mode || (a.core == b.core));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < GIANT_ENTRIES; e++) begin : g_entry
    assign stored_valid[e] = data_r[e][GIANT_DATA_W-1];
    assign stored_entry[e] = ist_entry_t'(data_r[e][ENTRY_W-1:0]);

    ist_ecc_dec #(
        .DATA_W (GIANT_DATA_W),
        .CHECK_W(GIANT_CHECK_W)
    ) u_dec (
        .i_data(data_r[e]),
        .i_check(check_r[e]),
        .o_data(fixed_data[e]),
        .o_syndrome(syndrome[e]),
        .o_corrected(unused_corrected[e]),
        .o_uncorrectable(word_bad[e])
    );

    assign word_error[e] = syndrome[e] != '0;
    assign retired[e] = ist_retired(i_retire, 4'd0, SET_W'(e), 3'd0);
    assign stuck[e] = scrubbed_r[e] && word_error[e] && !word_bad[e] && !retired[e];
  end

  // Lookups on stored bits
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      o_lookup_hit[s]   = 1'b0;
      o_lookup_idx[s]   = '0;
      o_lookup_data[s]  = '0;
      o_lookup_check[s] = '0;
      for (int e = GIANT_ENTRIES - 1; e >= 0; e--) begin
        if (stored_valid[e] && !retired[e] && ist_key_match(
                stored_entry[e], i_lookup_key[s], i_global_mode, 1'b0
            )) begin
          o_lookup_hit[s]   = 1'b1;
          o_lookup_idx[s]   = GIANT_W'(e);
          o_lookup_data[s]  = data_r[e];
          o_lookup_check[s] = check_r[e];
        end
      end
    end
  end

  // Fence: covered words and words with any check-bit error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fence_busy_r <= 1'b0;
    else fence_busy_r <= i_fence_start;
  end

  always_comb begin
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      fence_drop[e] = fence_busy_r && ((stored_valid[e] && ist_fence_covers(
                                        stored_entry[e], i_fence_op)) || word_error[e]);
    end
  end

  assign o_fence_done = fence_busy_r;

  // Broadcast count, stepping with the drops so that a lookup in the next cycle is newer
  logic [SEEN_W-1:0] seen_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_count_r <= '0;
    else if (fence_busy_r && i_fence_op.broadcast) seen_count_r <= seen_count_r + 1'b1;
  end

  assign o_seen_count = seen_count_r;

  // Fill placement: overlapping words go, then a free word or the victim, never a retired
  // entry. With every entry retired the fill is taken and not written.
  assign fill_blocked = i_fence_start || fence_busy_r;
  assign o_fill_taken = i_fill_valid && !fill_blocked;
  assign fill_room = retired != '1;
  assign fill_write = o_fill_taken && fill_room;

  always_comb begin
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      fill_overlap[e] = stored_valid[e] && keys_overlap(stored_entry[e], i_fill, i_ctrl_global_mode);
      fill_free[e] = (!stored_valid[e] || fill_overlap[e]) && !retired[e];
    end
    fill_idx = plru_victim;
    if (retired[plru_victim]) begin
      for (int e = GIANT_ENTRIES - 1; e >= 0; e--) begin
        if (!retired[e]) fill_idx = IDX_W'(e);
      end
    end
    for (int e = GIANT_ENTRIES - 1; e >= 0; e--) begin
      if (fill_free[e]) fill_idx = IDX_W'(e);
    end
  end

  ist_ecc_enc #(
      .DATA_W (GIANT_DATA_W),
      .CHECK_W(GIANT_CHECK_W)
  ) u_fill_enc (
      .i_data ({1'b1, i_fill}),
      .o_check(fill_check)
  );

  // Injection flips codeword bits of the next fill, data bits first
  assign inj_here = i_inj.armed && (i_inj.inst == '0);

  always_comb begin
    inj_mask = '0;
    for (int b = 0; b < CODE_W; b++) begin
      if ((INJ_BIT_W'(b) == i_inj.bit0) || (i_inj.two && (INJ_BIT_W'(b) == i_inj.bit1)))
        inj_mask[b] = inj_here;
    end
  end

  assign fill_data   = {1'b1, i_fill} ^ inj_mask[GIANT_DATA_W-1:0];
  assign o_inj_taken = fill_write && inj_here;

  // Repairs from the slices. Drops always land, because a dropped word is never needed.
  always_comb begin
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      fix_drop[e] = 1'b0;
      fix_scrub[e] = 1'b0;
      fix_syndrome[e] = '0;
      for (int s = NUM_SLICES - 1; s >= 0; s--) begin
        if (i_fix_valid[s] && (32'(i_fix[s].idx) == e) && !i_fix[s].drop) begin
          fix_scrub[e] = 1'b1;
          fix_syndrome[e] = i_fix[s].syndrome;
        end
      end
      for (int s = NUM_SLICES - 1; s >= 0; s--) begin
        if (i_fix_valid[s] && (32'(i_fix[s].idx) == e) && i_fix[s].drop) begin
          fix_drop[e] = 1'b1;
          fix_syndrome[e] = i_fix[s].syndrome;
        end
      end
    end
  end

  // Scrubs wait in a bit per entry and leave one per cycle, lowest entry first
  always_comb begin
    scrub_pick = '0;
    for (int e = GIANT_ENTRIES - 1; e >= 0; e--) begin
      if (scrub_pend_r[e]) scrub_pick = GIANT_ENTRIES'(1) << e;
    end
    scrub_data = '0;
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      if (scrub_pick[e]) scrub_data = fixed_data[e];
    end
  end

  ist_ecc_enc #(
      .DATA_W (GIANT_DATA_W),
      .CHECK_W(GIANT_CHECK_W)
  ) u_scrub_enc (
      .i_data (scrub_data),
      .o_check(scrub_check)
  );

  // Next word of every entry: fill, then invalidation, then scrub
  always_comb begin
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      data_nxt[e] = data_r[e];
      check_nxt[e] = check_r[e];
      scrubbed_nxt[e] = scrubbed_r[e];
      scrub_pend_nxt[e] = scrub_pend_r[e] && !scrub_pick[e];
      if (fix_scrub[e] && word_error[e] && !fix_drop[e]) scrub_pend_nxt[e] = 1'b1;

      if (fill_write && (32'(fill_idx) == e)) begin
        data_nxt[e] = fill_data;
        check_nxt[e] = fill_check ^ inj_mask[CODE_W-1:GIANT_DATA_W];
        scrub_pend_nxt[e] = 1'b0;
        scrubbed_nxt[e] = 1'b0;
      end else if (fence_drop[e] || fix_drop[e] || (o_fill_taken && fill_overlap[e]) ||
                   (scrub_pick[e] && word_bad[e]) || stuck[e]) begin
        data_nxt[e] = '0;
        check_nxt[e] = '0;
        scrub_pend_nxt[e] = 1'b0;
        scrubbed_nxt[e] = 1'b0;
      end else if (scrub_pick[e] && word_error[e]) begin
        data_nxt[e]  = scrub_data;
        check_nxt[e] = scrub_check;
        scrubbed_nxt[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < GIANT_ENTRIES; e++) begin
        data_r[e]  <= '0;
        check_r[e] <= '0;
      end
      scrub_pend_r <= '0;
      scrubbed_r <= '0;
    end else begin
      data_r <= data_nxt;
      check_r <= check_nxt;
      scrub_pend_r <= scrub_pend_nxt;
      scrubbed_r <= scrubbed_nxt;
    end
  end

  // Error reports. A fix counts only while the word still shows an error, and a corrected
  // word counts once until its scrub lands. Reports for one entry that meet before the
  // first has left are merged, with a drop winning over a plain correction. A retired
  // entry reports nothing.
  always_comb begin
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      report_new[e] = word_error[e] && (fix_drop[e] || (fix_scrub[e] && !scrub_pend_r[e]));
      if (stuck[e]) report_new[e] = 1'b1;
      if (retired[e]) report_new[e] = 1'b0;
    end

    report_pick = '0;
    for (int e = GIANT_ENTRIES - 1; e >= 0; e--) begin
      if (report_pend_r[e]) report_pick = GIANT_ENTRIES'(1) << e;
    end

    err_nxt = '0;
    err_nxt.array = ARR_GIANT;
    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      if (report_pick[e]) begin
        err_nxt.valid = 1'b1;
        err_nxt.index = SET_W'(e);
        err_nxt.corrected = report_corr_r[e];
        err_nxt.syndrome = report_syn_r[e];
        err_nxt.stuck = report_stuck_r[e];
      end
    end

    for (int e = 0; e < GIANT_ENTRIES; e++) begin
      report_pend_nxt[e] = report_pend_r[e] && !report_pick[e];
      report_corr_nxt[e] = report_corr_r[e];
      report_syn_nxt[e]  = report_syn_r[e];
      report_stuck_nxt[e] = report_stuck_r[e];
      if (report_new[e]) begin
        if (stuck[e]) begin
          if (!report_pend_nxt[e] || report_corr_r[e]) begin
            report_corr_nxt[e]  = 1'b1;
            report_stuck_nxt[e] = 1'b1;
            report_syn_nxt[e]   = SYN_W'(syndrome[e]);
          end
        end else if (!report_pend_nxt[e]) begin
          report_corr_nxt[e]  = !fix_drop[e];
          report_syn_nxt[e]   = fix_syndrome[e];
          report_stuck_nxt[e] = 1'b0;
        end else if (fix_drop[e] && report_corr_r[e] && !report_stuck_r[e]) begin
          report_corr_nxt[e] = 1'b0;
          report_syn_nxt[e]  = fix_syndrome[e];
        end
        report_pend_nxt[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_pend_r <= '0;
      err_r <= '0;
    end else begin
      report_pend_r <= report_pend_nxt;
      err_r <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    report_corr_r  <= report_corr_nxt;
    report_syn_r   <= report_syn_nxt;
    report_stuck_r <= report_stuck_nxt;
  end

  assign o_err = err_r;

  // Replacement: fills touch first, else the lowest slice that took a hit. A hit touches
  // a cycle after its lookup, which keeps the probe allocation out of the pseudo-LRU.
  // The late touch only changes the victim, even when the entry has been refilled since.
  always_comb begin
    touch = o_fill_taken;
    touch_idx = fill_idx;
    if (!o_fill_taken) begin
      for (int s = NUM_SLICES - 1; s >= 0; s--) begin
        if (i_touch_valid[s]) begin
          touch = 1'b1;
          touch_idx = i_touch_idx[s][IDX_W-1:0];
        end
      end
    end
  end

  ist_plru #(
      .N(GIANT_ENTRIES),
      .IDX_W(IDX_W)
  ) u_plru (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_touch(touch),
      .i_touch_idx(touch_idx),
      .i_ahead_valid(1'b0),
      .i_ahead_idx('0),
      .o_victim(plru_victim)
  );

  // Array checks
  for (genvar a = 0; a < GIANT_ENTRIES; a++) begin : g_pair_a
    for (genvar b = a + 1; b < GIANT_ENTRIES; b++) begin : g_pair_b
      a_no_double_match :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(stored_valid[a] && stored_valid[b] && !word_error[a] && !word_error[b] &&
            keys_overlap(
          stored_entry[a], stored_entry[b], i_global_mode
      )));
    end
  end

  a_fence_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_busy_r |-> !i_fence_start);
  a_no_fill_in_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_busy_r |-> !o_fill_taken);
  a_fill_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_write && !inj_here |=> stored_valid[$past(
      fill_idx
  )]);
  a_fill_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_write |-> !retired[fill_idx]);
  a_stuck_report_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r.valid && err_r.stuck |-> err_r.corrected);
  a_fence_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_busy_r |=> (stored_valid & $past(
      fence_drop
  )) == '0);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fix_checks
    a_fix_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fix_valid[s] |-> 32'(i_fix[s].idx) < GIANT_ENTRIES);
    a_no_retired_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lookup_hit[s] |-> !retired[o_lookup_idx[s][IDX_W-1:0]]);
    a_touch_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_touch_valid[s] |-> 32'(i_touch_idx[s]) < GIANT_ENTRIES);
  end

  if (GIANT_ENTRIES > (1 << GIANT_W) || GIANT_ENTRIES < 2) begin : g_bad_size
    $error("GIANT_ENTRIES must lie between 2 and 2**GIANT_W");
  end

endmodule
