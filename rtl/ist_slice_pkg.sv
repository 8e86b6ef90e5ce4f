// Slice word format and helpers
package ist_slice_pkg;
  import ist_pkg::*;

  localparam int WAYS = 8;
  localparam int GROUP_WAYS = 4;
  localparam int WAY_W = 3;

  // One way of one set. size is SZ_4K or SZ_2M, and a
  // NAPOT piece is kept at SZ_4K with napot set. A scrub writes scrubbed set and a fill
  // writes it clear, so a corrected error in a scrubbed word marks a stuck bit.
  typedef struct packed {
    logic              valid;
    logic              scrubbed;
    logic              pbmt_first;
    logic              pbmt_g;
    logic [VPN_W-1:0]  vpn;
    logic [PPN_W-1:0]  ppn;
    ist_size_e         size;
    ist_size_e         leaf_size;
    logic              napot;
    ist_stage_e        stage;
    logic              s_mode;
    logic              g_mode;
    logic [ASID_W-1:0] asid;
    logic              glob;
    logic [SLOT_W-1:0] slot;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
    ist_perm_t         perm;
    ist_gperm_t        gperm;
    logic [1:0]        pbmt;
  } ist_slice_word_t;

  localparam int WORD_W = $bits(ist_slice_word_t);
  localparam int WORD_CHECK_W = ist_ecc_check_w(WORD_W);
  localparam int CODE_W = WORD_W + WORD_CHECK_W;

  // Kind of read travelling down S2 and S3
  typedef enum logic [1:0] {
    RD_PROBE = 2'd0,
    RD_FILL  = 2'd1,
    RD_FENCE = 2'd2,
    RD_SWEEP = 2'd3
  } ist_slice_read_e;

  // Fence schedule inside a slice
  typedef enum logic [1:0] {
    FM_ADDR  = 2'd0,
    FM_BLIND = 2'd1,
    FM_SWEEP = 2'd2
  } ist_slice_fence_e;

  // Owner of the S1 RAM cycle
  typedef enum logic [3:0] {
    S1_IDLE     = 4'd0,
    S1_INIT     = 4'd1,
    S1_BLIND    = 4'd2,
    S1_FENCE_WR = 4'd3,
    S1_FENCE_RD = 4'd4,
    S1_FILL_WR  = 4'd5,
    S1_FILL_RD  = 4'd6,
    S1_REPAIR   = 4'd7,
    S1_PROBE    = 4'd8,
    S1_SWEEP_WR = 4'd9,
    S1_SWEEP_RD = 4'd10
  } ist_slice_s1_e;

  // The helpers take whole words and entries and read only the fields they need
  // verilator lint_off UNUSEDSIGNAL

  // Word that a fill writes
  function automatic ist_slice_word_t ist_slice_word_of(input ist_entry_t e);
    ist_slice_word_t w;
    w.valid = 1'b1;
    w.scrubbed = 1'b0;
    w.pbmt_first = e.pbmt_first;
    w.pbmt_g = e.pbmt_g;
    w.vpn = e.vpn;
    w.ppn = e.ppn;
    w.size = (e.size == SZ_2M) ? SZ_2M : SZ_4K;
    w.leaf_size = e.leaf_size;
    w.napot = e.napot;
    w.stage = e.stage;
    w.s_mode = e.s_mode;
    w.g_mode = e.g_mode;
    w.asid = e.asid;
    w.glob = e.glob;
    w.slot = e.slot;
    w.vmid = e.vmid;
    w.core = e.core;
    w.perm = e.perm;
    w.gperm = e.gperm;
    w.pbmt = e.pbmt;
    return w;
  endfunction

  // Entry as it is compared: NAPOT pieces at their stored 4 KiB size
  function automatic ist_entry_t ist_slice_entry_of(input ist_slice_word_t w);
    ist_entry_t e;
    e.pbmt_first = w.pbmt_first;
    e.pbmt_g = w.pbmt_g;
    e.vpn = w.vpn;
    e.ppn = w.ppn;
    e.size = w.size;
    e.leaf_size = w.leaf_size;
    e.napot = w.napot;
    e.stage = w.stage;
    e.s_mode = w.s_mode;
    e.g_mode = w.g_mode;
    e.asid = w.asid;
    e.glob = w.glob;
    e.vmid = w.vmid;
    e.slot = w.slot;
    e.core = w.core;
    e.perm = w.perm;
    e.gperm = w.gperm;
    e.pbmt = w.pbmt;
    return e;
  endfunction

  // Entry as it is answered: a NAPOT piece goes back as the whole 64 KiB page
  function automatic ist_entry_t ist_slice_answer_of(input ist_slice_word_t w);
    ist_entry_t e;
    e = ist_slice_entry_of(w);
    if (w.napot) e.size = SZ_64K;
    return e;
  endfunction

  // Two words that some key could hit at once. A fill overwrites such a word, so one
  // group never holds two answers for one key.
  function automatic logic ist_slice_overlap(input ist_slice_word_t a, input ist_slice_word_t b,
                                             input logic global_mode);
    logic [VPN_W-1:0] mask;
    logic             asid_ok;
    logic             vmid_ok;
    logic             mode_ok;
    mask = ist_size_mask(a.size) & ist_size_mask(b.size);
    asid_ok = a.glob || b.glob || (a.stage == STG_G) || (a.asid == b.asid);
    vmid_ok = (a.stage == STG_S) || (a.vmid == b.vmid);
    mode_ok = ((a.stage == STG_G) || (a.s_mode == b.s_mode)) &&
        ((a.stage == STG_S) || (a.stage == STG_VS) || (a.g_mode == b.g_mode));
    return (((a.vpn ^ b.vpn) & mask) == '0) && (a.stage == b.stage) && asid_ok && vmid_ok &&
        mode_ok && (global_mode || (a.core == b.core));
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Set index per group: the 2 MiB set in the group of the region hash, the 4 KiB set
  // in the other
  function automatic logic [1:0][SET_W-1:0] ist_slice_sets(input logic [VPN_W-1:0] vpn);
    return ist_group_hash(vpn) ?
        {ist_set_2m(vpn), ist_set_4k(vpn)} : {ist_set_4k(vpn), ist_set_2m(vpn)};
  endfunction

  // 4-way tree pseudo-LRU: bit 0 picks the pair, bits 1 and 2 the way inside it
  function automatic logic [1:0] ist_slice_plru_victim(input logic [2:0] tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  function automatic logic [2:0] ist_slice_plru_touch(input logic [2:0] tree,
                                                      input logic [1:0] way);
    logic [2:0] next;
    next = tree;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else next[1] = !way[0];
    return next;
  endfunction

endpackage
