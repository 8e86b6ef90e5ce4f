// Fully associative L1 TLB of a core port.
// A lookup compares the stored bits of every entry in its first cycle. In the second it
// takes the one matching word and checks its SEC-DED codeword with a single syndrome check,
// and a codeword error or more than one match drops every matching entry, is reported and
// makes the lookup miss. A fill takes two cycles: the first searches for every entry that
// overlaps the new page and picks the slot, and the second clears those entries and writes
// the slot, so clean entries never match one address twice. An entry dropped for an
// error stays suspect until a lookup checks it clean, and a second error in a suspect entry
// is reported stuck so that ist_ras retires it. Retired entries never match and are never filled.
module ist_core_port_l1
  import ist_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter ist_array_e ARRAY = ARR_ITLB,
    parameter int IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [INST_W-1:0] i_inst,
    input logic i_global_mode,

    // Lookup, key in cycle 1 and result in cycle 2
    input  logic       i_lookup_valid,
    input  ist_key_t   i_lookup_key,
    output logic       o_hit,
    output ist_entry_t o_hit_entry,

    // Fill, written two cycles after it is presented
    input logic       i_fill_valid,
    input ist_entry_t i_fill,

    // Fence that targets this port
    input logic          i_fence_start,
    input ist_fence_op_t i_fence_op,

    // Errors, retire list and injection
    input  ist_retire_list_t i_retire,
    output ist_err_t         o_err,
    input  ist_inj_t         i_inj,
    output logic             o_inj_taken
);

  localparam int CHECK_W = ist_ecc_check_w(ENTRY_W);
  localparam int CODE_W = ENTRY_W + CHECK_W;
  localparam int HAM_W = CHECK_W - 1;
  localparam int SEARCH_W = 1 << IDX_W;

  // Could both entries answer one key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pages_overlap(input ist_entry_t a, input ist_entry_t b);
    logic [VPN_W-1:0] mask;
    logic vpn_ok;
    logic mode_ok;
    logic vmid_ok;
    logic asid_ok;
    mask = ist_size_mask(a.size) & ist_size_mask(b.size);
    vpn_ok = ((a.vpn ^ b.vpn) & mask) == '0;
    mode_ok = ((a.stage == STG_G) || (a.s_mode == b.s_mode)) &&
        ((a.stage == STG_S) || (a.stage == STG_VS) || (a.g_mode == b.g_mode));
    vmid_ok = (a.stage == STG_S) || (a.vmid == b.vmid);
    asid_ok = a.glob || b.glob || (a.stage == STG_G) || (a.asid == b.asid);
    return vpn_ok && (a.stage == b.stage) && mode_ok && vmid_ok && asid_ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit and whether there is one. The search is a tree of pairs, because a
  // loop over the entries maps to a chain as long as the array and set the fill path.
  function automatic logic [IDX_W:0] lowest_set(input logic [ENTRIES-1:0] bits);
    logic [SEARCH_W-1:0] any;
    logic [SEARCH_W-1:0][IDX_W-1:0] index;
    any   = SEARCH_W'(bits);
    index = '0;
    for (int level = 0; level < IDX_W; level++) begin
      for (int k = 0; k < (SEARCH_W >> (level + 1)); k++) begin
        index[k] = any[2*k] ? index[2*k] : (index[2*k+1] | (IDX_W'(any[2*k+1]) << level));
        any[k]   = any[2*k] | any[2*k+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // Storage
  logic       [ENTRIES-1:0] valid_r;
  logic       [ENTRIES-1:0] valid_nxt;
  ist_entry_t               data_r         [ENTRIES];
  logic       [CHECK_W-1:0] check_r        [ENTRIES];
  logic       [ENTRIES-1:0] suspect_r;
  logic       [ENTRIES-1:0] suspect_nxt;
  logic       [ENTRIES-1:0] retired;

  // Lookup pipeline
  logic       [ENTRIES-1:0] match;
  logic       [ENTRIES-1:0] match_r;
  logic       [ENTRIES-1:0] changed;
  logic                     lookup_r;
  logic                     several;
  ist_entry_t               chosen;
  logic       [CHECK_W-1:0] chosen_check;
  logic       [  IDX_W-1:0] chosen_idx;
  logic       [  HAM_W-1:0] chosen_ham;
  logic       [CHECK_W-1:0] syndrome;
  logic                     failed;
  logic       [ENTRIES-1:0] drop;

  // Fill search stage
  logic                     fill_valid_r;
  ist_entry_t               fill_r;
  logic       [ENTRIES-1:0] overlap;
  logic                     near_write;
  logic       [ENTRIES-1:0] write_onehot;
  logic       [ENTRIES-1:0] clear;
  logic       [ENTRIES-1:0] blocked;
  logic       [ENTRIES-1:0] unusable;
  logic       [ENTRIES-1:0] avail;
  logic       [  IDX_W-1:0] pick_slot;
  logic       [    IDX_W:0] lowest_avail;
  logic       [    IDX_W:0] lowest_usable;
  logic       [  IDX_W-1:0] victim;
  logic       [  IDX_W-1:0] spare;
  logic                     fill_room;
  logic       [CHECK_W-1:0] fill_check;

  // Fill write stage
  logic                     write_valid_r;
  ist_entry_t               write_r;
  logic       [CHECK_W-1:0] write_check_r;
  logic       [  IDX_W-1:0] write_slot_r;
  logic       [ENTRIES-1:0] write_clear_r;
  logic                     fill_go;
  logic       [ CODE_W-1:0] inj_mask;
  logic                     inj_hit;
  logic                     inj_done_r;
  logic       [ENTRIES-1:0] fence_hit;

  // Error report stage
  logic                     err_valid_r;
  logic       [ENTRIES-1:0] err_match_r;
  logic       [ENTRIES-1:0] err_suspect_r;
  logic       [CHECK_W-1:0] err_syndrome_r;
  logic       [  IDX_W-1:0] err_idx;
  ist_err_t                 err_nxt;
  ist_err_t                 err_r;

  // Retired entries
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      retired[i] = ist_retired(i_retire, i_inst, SET_W'(i), 3'd0);
    end
  end

  // Cycle 1: compare stored bits
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match[i] = valid_r[i] && !retired[i] && ist_key_match(data_r[i], i_lookup_key, i_global_mode, 1'b0);
    end
  end

  // Cycle 2: take the matching word
  assign several = (match_r & (match_r - 1'b1)) != '0;

  always_comb begin
    chosen = '0;
    chosen_check = '0;
    chosen_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (match_r[i]) begin
        chosen = chosen | data_r[i];
        chosen_check = chosen_check | check_r[i];
        chosen_idx = chosen_idx | IDX_W'(i);
      end
    end
  end

  // One codeword check per lookup
  ist_ecc_syn #(
      .DATA_W(ENTRY_W),
      .HAM_W (HAM_W)
  ) u_check (
      .i_data(chosen),
      .o_ham (chosen_ham)
  );

  assign syndrome = {^{chosen, chosen_check}, chosen_ham ^ chosen_check[HAM_W-1:0]};

  // A corrupted tag can make a second entry match, so a multiple match is an error too
  assign failed = lookup_r && (match_r != '0) && (several || (syndrome != '0));
  assign drop = failed ? match_r : '0;
  assign o_hit = lookup_r && (match_r != '0) && !failed;
  assign o_hit_entry = chosen;

  // Fill search: find overlapping pages, then take a free slot or the victim
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      overlap[i]   = valid_r[i] && pages_overlap(data_r[i], fill_r);
      fence_hit[i] = i_fence_start && valid_r[i] && ist_fence_covers(data_r[i], i_fence_op);
    end
  end

  // The fill ahead of this one is written at the end of this cycle, so the search cannot see
  // it. An overlapping one is cleared like any stored page, and any other keeps its slot.
  assign near_write = write_valid_r && pages_overlap(write_r, fill_r);

  always_comb begin
    write_onehot = '0;
    write_onehot[write_slot_r] = write_valid_r;
  end

  assign clear = overlap | (near_write ? write_onehot : '0);
  assign blocked = near_write ? '0 : write_onehot;
  assign unusable = retired | blocked;
  assign avail = (clear | ~valid_r) & ~unusable;
  assign fill_room = lowest_usable[IDX_W];

  // A retired victim gives way to its sibling in the tree, because touching the sibling
  // turns the tree away from both, while touching some far entry could leave the victim
  // stuck on the retired one. With the sibling retired too, the lowest live entry goes.
  // A slot still being written is passed over the same way.
  assign lowest_usable = lowest_set(~unusable);
  assign lowest_avail = lowest_set(avail);

  always_comb begin
    spare = lowest_usable[IDX_W-1:0];
    if (32'(victim ^ IDX_W'(1)) < ENTRIES && !unusable[victim^IDX_W'(1)]) spare = victim ^ IDX_W'(1);
  end

  // The victim never names the slot being written, so only a retired victim needs the spare
  always_comb begin
    if (lowest_avail[IDX_W]) pick_slot = lowest_avail[IDX_W-1:0];
    else if (retired[victim]) pick_slot = spare;
    else pick_slot = victim;
  end

  ist_ecc_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_fill_enc (
      .i_data (fill_r),
      .o_check(fill_check)
  );

  // A fill that meets a fence in either cycle may hold a translation that the fence covers,
  // so drop it. With every entry unusable the fill is taken and not written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) write_valid_r <= 1'b0;
    else write_valid_r <= fill_valid_r && !i_fence_start && fill_room;
  end

  always_ff @(posedge i_clk) begin
    if (fill_valid_r) begin
      write_r <= fill_r;
      write_check_r <= fill_check;
      write_slot_r <= pick_slot;
      write_clear_r <= clear;
    end
  end

  // Fill write
  assign fill_go = write_valid_r && !i_fence_start && !retired[write_slot_r];

  // Injection into the next written word
  assign inj_hit = i_inj.armed && (i_inj.inst == i_inst) && !inj_done_r;
  assign o_inj_taken = fill_go && inj_hit;

  always_comb begin
    for (int b = 0; b < CODE_W; b++) begin
      inj_mask[b] = inj_hit && ((32'(i_inj.bit0) == b) || (i_inj.two && (32'(i_inj.bit1) == b)));
    end
  end

  // Valid bits
  always_comb begin
    valid_nxt = valid_r & ~drop & ~fence_hit & ~retired;
    if (fill_go) begin
      valid_nxt = valid_nxt & ~write_clear_r;
      valid_nxt[write_slot_r] = 1'b1;
    end
  end

  // Entries that change at the end of this cycle must not hit in cycle 2
  always_comb begin
    changed = valid_r & ~valid_nxt;
    if (fill_go) changed[write_slot_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      suspect_r <= '0;
      lookup_r <= 1'b0;
      match_r <= '0;
      fill_valid_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      lookup_r <= i_lookup_valid;
      match_r <= i_lookup_valid ? (match & ~changed) : '0;
      fill_valid_r <= i_fill_valid;
      suspect_r <= suspect_nxt;
      if (!i_inj.armed) inj_done_r <= 1'b0;
      else if (o_inj_taken) inj_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) fill_r <= i_fill;
    if (fill_go) begin
      data_r[write_slot_r]  <= write_r ^ inj_mask[ENTRY_W-1:0];
      check_r[write_slot_r] <= write_check_r ^ inj_mask[CODE_W-1:ENTRY_W];
    end
  end

  // Suspect marks
  // A fill keeps the mark, because injection corrupts the next word written and a flop
  // entry that fails again after its refill is the only trace a stuck bit leaves.
  always_comb begin
    suspect_nxt = suspect_r | drop;
    if (o_hit) suspect_nxt[chosen_idx] = 1'b0;
  end

  // Replacement, a new entry is touched ahead of a hit
  ist_plru #(
      .N(ENTRIES),
      .IDX_W(IDX_W)
  ) u_plru (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_touch(fill_go || o_hit),
      .i_touch_idx(fill_go ? write_slot_r : chosen_idx),
      .i_ahead_valid(write_valid_r),
      .i_ahead_idx(write_slot_r),
      .o_victim(victim)
  );

  // Error report, the lowest matching entry is named a cycle after detection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      err_valid_r <= failed;
      err_r <= err_nxt;
    end
  end

  // A multiple match has no single codeword, so it is reported with a zero syndrome
  always_ff @(posedge i_clk) begin
    if (failed) begin
      err_match_r <= match_r;
      err_suspect_r <= match_r & suspect_r;
      err_syndrome_r <= several ? '0 : syndrome;
    end
  end

  always_comb begin
    err_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (err_match_r[i]) err_idx = IDX_W'(i);
    end
  end

  always_comb begin
    err_nxt = '0;
    err_nxt.valid = err_valid_r;
    err_nxt.array = ARRAY;
    err_nxt.inst = i_inst;
    err_nxt.index = SET_W'(err_idx);
    err_nxt.way = '0;
    err_nxt.corrected = 1'b0;
    err_nxt.syndrome = SYN_W'(err_syndrome_r);
    err_nxt.stuck = err_valid_r && err_suspect_r[err_idx];
  end

  assign o_err = err_r;

  // Assertions
  a_hit_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> $onehot(match_r));
  a_failed_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed && !fill_go |-> (valid_nxt & match_r) == '0);
  a_match_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (match_r & ~valid_r) == '0);
  a_fill_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_go |-> 32'(write_slot_r) < ENTRIES);
  a_inj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj_taken |=> !o_inj_taken);
  a_victim_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_valid_r |-> victim != write_slot_r);
  a_retired_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_go |-> !retired[write_slot_r]);
  a_err_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err.valid |-> (o_err.array == ARRAY) && (32'(o_err.index) < ENTRIES));

endmodule
