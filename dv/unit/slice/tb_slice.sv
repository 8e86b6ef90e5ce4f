// Slice unit testbench with its own reference model
module tb_slice
  import ist_pkg::*;
#(
    parameter int NUM_SETS = 16,
    parameter bit SLOTS = 1'b0
);

  localparam int SLICE_ID = 5;
  localparam int IDX_W = $clog2(NUM_SETS);
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam int WATCHDOG = 200000;
  localparam int PROBE_LIMIT = 4000;

  // VMID slots of the tests with SLOTS set. Slot 3 maps VMID 155 and is retired by the
  // tests, slot 7 maps VMID 2aa and stays live.
  localparam int OLD_SLOT = 3;
  localparam int KEPT_SLOT = 7;
  localparam logic [VMID_W-1:0] OLD_VMID = VMID_W'('h155);
  localparam logic [VMID_W-1:0] KEPT_VMID = VMID_W'('h2aa);

  // Codeword layout of a slice word, from the word fields: valid, scrubbed, pbmt_first, pbmt_g,
  // vpn, ppn, size, leaf_size, napot, stage, s_mode, g_mode, asid, glob, slot, vmid, core, perm,
  // gperm, pbmt
  localparam int SLICE_WORD_W = 1 + 1 + 1 + 1 + VPN_W + PPN_W + 3 + 3 + 1 + 2 + 1 + 1 + ASID_W + 1 + SLOT_W +
      VMID_W + CORE_W + 5 + 4 + 2;
  localparam int SLICE_CODE_W = SLICE_WORD_W + ist_ecc_check_w(SLICE_WORD_W);

  // DUT connections
  logic             clk = 1'b0;
  logic             rst_n;
  logic             global_mode;
  logic             ctrl_global_mode;
  logic             init_done;
  logic             probe_valid;
  logic             probe_ready;
  ist_slice_probe_t probe;
  logic             res_valid;
  ist_result_t      res;
  logic             res_ready;
  logic             miss_valid;
  ist_probe_t       miss;
  logic             miss_ready;
  logic             giant_fix_valid;
  ist_giant_fix_t   giant_fix;
  logic             fill_valid;
  ist_entry_t       fill;
  logic             fill_ready;
  logic             fill_busy;
  logic             fence_start;
  ist_fence_op_t    fence_op;
  logic             fence_done;
  ist_err_t         err;
  ist_inj_t         inj;
  logic             inj_taken;
  ist_retire_list_t retire;
  ist_slot_view_t   slot_view;
  logic [NUM_VMID_SLOTS-1:0] sweep_pending;
  logic             sweep_done;

  ist_slice #(
      .NUM_SETS(NUM_SETS),
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_slice_id(INST_W'(SLICE_ID)),
      .i_global_mode(global_mode),
      .i_ctrl_global_mode(ctrl_global_mode),
      .o_init_done(init_done),
      .i_probe_valid(probe_valid),
      .o_probe_ready(probe_ready),
      .i_probe(probe),
      .o_res_valid(res_valid),
      .o_res(res),
      .i_res_ready(res_ready),
      .o_miss_valid(miss_valid),
      .o_miss(miss),
      .i_miss_ready(miss_ready),
      .o_giant_fix_valid(giant_fix_valid),
      .o_giant_fix(giant_fix),
      .i_fill_valid(fill_valid),
      .i_fill(fill),
      .o_fill_ready(fill_ready),
      .o_fill_busy(fill_busy),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .i_slot_view(slot_view),
      .i_sweep_pending(sweep_pending),
      .o_sweep_done(sweep_done),
      .o_sweep_mask(),
      .i_retire(retire),
      .o_err(err),
      .i_inj(inj),
      .o_inj_taken(inj_taken)
  );

  always #5 clk = !clk;

  typedef struct {
    ist_entry_t e;          // the fill as the walker gave it
    bit         group;
    int         set;
    longint     t_accept;
    longint     t_written;  // first cycle with the word surely in the array
    longint     t_dead;     // first cycle in which a new probe must not get it
    bit         uncertain;  // may be gone: eviction, over-invalidation
    bit         broken;     // written with an uncorrectable error
    bit         flipped;    // written with a correctable error
    int         reports;
    longint     t_report;
  } rec_t;
  typedef struct {
    ist_slice_probe_t p;
    longint           t_accept;
    bit               giant_usable;
    ist_entry_t       giant_entry;
    logic [SEEN_W-1:0] seen_exp;
  } pending_t;
  typedef struct {
    bit                 drop;
    logic [GIANT_W-1:0] idx;
  } fix_t;
  typedef struct {
    int p_probe;
    int p_fill;
    int p_fence;
    int p_inj;
    int p_giant;
    int p_force;
    int p_res_ready;
    int p_miss_ready;
    int regions;
    int asids;
    bit other_stages;
    bit pbmt_flags;
  } knobs_t;

  string         test_name;
  bit            fence_running;
  bit            probe_at_init;
  ist_fence_op_t running_op;
  longint        fence_t_start;
  int            fence_dones;
  bit            inj_pending;
  bit            inj_double;
  bit            busy_seen;
  longint        fence_cycles_last;
  bit            retire_due;
  ist_fence_op_t retire_op;

  // Reference model and stimulus state
  class slice_model;
    bit gm;
    bit ctrl_gm;
    // ---------------------------------------------------------------------------
    // Random numbers (xorshift, so every seed gives the same run on every simulator)
    longint unsigned rng_state;

    function int unsigned rnd();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return int'(rng_state[31:0]);
    endfunction

    function int unsigned rnd_below(input int unsigned n);
      return rnd() % n;
    endfunction

    function bit chance(input int percent);
      return rnd_below(100) < percent;
    endfunction

    function logic [63:0] rnd64();
      return {rnd(), rnd()};
    endfunction

    // ---------------------------------------------------------------------------
    // Reference model of the slice rules




    rec_t recs[$];
    pending_t pend[int];
    fix_t fix_expect[$];
    int fill_rec;  // index of the fill not yet written, -1 when none
    longint cyc;
    longint last_fence_or_reset;
    int errors;

    // Counters
    int n_probes, n_hits, n_misses, n_fills, n_fences, n_reports, n_fixes, n_inj;
    int n_bcasts;  // broadcast done pulses since reset, the slice's own count

    function void fail(input string msg);
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cyc, msg);
    endfunction

    // Placement from the slice rules: 2 MiB entries in the group of the region hash,
    // 4 KiB and NAPOT pieces in the other group
    function bit place_group(input ist_entry_t e);
      return (e.size == SZ_2M) ? ist_group_hash(e.vpn) : !ist_group_hash(e.vpn);
    endfunction

    function int place_set(input ist_entry_t e);
      logic [SET_W-1:0] s;
      s = (e.size == SZ_2M) ? ist_set_2m(e.vpn) : ist_set_4k(e.vpn);
      return int'(s) % NUM_SETS;
    endfunction

    // Entry as the slice compares it: a NAPOT piece at 4 KiB
    function ist_entry_t stored_form(input ist_entry_t e);
      ist_entry_t s;
      s = e;
      if (e.napot) s.size = SZ_4K;
      return s;
    endfunction

    function ist_key_t key_of(input ist_entry_t e);
      ist_key_t k;
      k.vpn = e.vpn;
      k.stage = e.stage;
      k.s_mode = e.s_mode;
      k.g_mode = e.g_mode;
      k.asid = e.asid;
      k.vmid = e.vmid;
      k.slot = e.slot;
      k.core = e.core;
      return k;
    endfunction

    function logic [VPN_W-1:0] page_mask(input ist_size_e s);
      case (s)
        SZ_64K:  return ~VPN_W'(15);
        SZ_2M:   return ~VPN_W'(511);
        default: return '1;
      endcase
    endfunction

    // Svpbmt: menvcfg.PBMTE governs the S stage and every G-stage leaf, henvcfg.PBMTE the
    // VS stage. A requester never uses a translation through a leaf whose enable it lacks.
    function bit pbmt_allowed(input ist_entry_t e, input ist_status_t st);
      bit first_enable;
      first_enable = (e.stage == STG_S) ? st.m_pbmte : st.h_pbmte;
      if (e.pbmt_first && !first_enable) return 0;
      if (e.pbmt_g && !st.m_pbmte) return 0;
      return 1;
    endfunction

    // Whether one key could match both entries (compared as stored)
    function bit share_key(input ist_entry_t a, input ist_entry_t b);
      ist_entry_t x;
      ist_entry_t y;
      x = stored_form(a);
      y = stored_form(b);
      if (((x.vpn ^ y.vpn) & page_mask(x.size) & page_mask(y.size)) != '0) return 0;
      if (x.stage != y.stage) return 0;
      if (x.stage != STG_G && x.s_mode != y.s_mode) return 0;
      if ((x.stage == STG_G || x.stage == STG_VSG) && x.g_mode != y.g_mode) return 0;
      if (x.stage != STG_S && x.vmid != y.vmid) return 0;
      if (!gm && !ctrl_gm && x.core != y.core) return 0;
      if (!(x.glob || y.glob || x.stage == STG_G || x.asid == y.asid)) return 0;
      return 1;
    endfunction

    function bit rec_alive(input int i);
      return recs[i].t_dead == NEVER;
    endfunction

    // A new fill: it replaces the words that match its key, and may evict any word of
    // its set when the set already holds four others
    function void model_fill_accept(input ist_entry_t e);
      rec_t r;
      int   others;
      int   i;
      r.e = e;
      r.group = place_group(e);
      r.set = place_set(e);
      r.t_accept = cyc;
      r.t_written = NEVER;
      r.t_dead = NEVER;
      r.uncertain = 0;
      r.broken = 0;
      r.flipped = 0;
      r.reports = 0;
      r.t_report = 0;
      others = 0;
      for (i = 0; i < recs.size(); i++) begin
        if (rec_alive(
                i
            ) && recs[i].group == r.group && recs[i].set == r.set && !share_key(
                recs[i].e, e
            )) begin
          others++;
        end
      end
      for (i = 0; i < recs.size(); i++) begin
        if (rec_alive(i) && recs[i].group == r.group && recs[i].set == r.set) begin
          if (share_key(recs[i].e, e)) begin
            if (!ist_key_match(stored_form(recs[i].e), key_of(e), gm, 1'b1)) recs[i].uncertain = 1;
          end else if (others >= 4) begin
            recs[i].uncertain = 1;
          end
        end
      end
      recs.push_back(r);
      fill_rec = recs.size() - 1;
      n_fills++;
    endfunction

    function void model_fill_written();
      ist_entry_t e;
      e = recs[fill_rec].e;
      recs[fill_rec].t_written = cyc;
      for (int i = 0; i < recs.size(); i++) begin
        if (i != fill_rec && rec_alive(
                i
            ) && recs[i].group == recs[fill_rec].group && recs[i].set == recs[fill_rec].set &&
                ist_key_match(
                stored_form(recs[i].e), key_of(e), gm || ctrl_gm, 1'b1
            )) begin
          recs[i].t_dead = cyc;
        end
      end
      fill_rec = -1;
    endfunction

    // Fence done: covered words are gone. An address fence reads only the 4 KiB and
    // 2 MiB sets of its page, so it can miss a NAPOT piece of another 4 KiB page. Probes
    // and fills go on during the fence, so a covered word may vanish at any point after
    // the start, and a fill taken after the start may or may not be swept.
    function bit fence_reaches(input int i, input ist_fence_op_t op);
      bit g;
      int set4;
      int set2;
      g = ist_group_hash(op.vpn);
      set2 = int'(ist_set_2m(op.vpn)) % NUM_SETS;
      set4 = int'(ist_set_4k(op.vpn)) % NUM_SETS;
      return !op.has_addr || (recs[i].group == g && recs[i].set == set2) ||
          (recs[i].group != g && recs[i].set == set4);
    endfunction

    // A fence with neither address nor ASID clears every word, whatever its kind
    function bit fence_clears(input int i, input ist_fence_op_t op);
      return ist_fence_covers(stored_form(recs[i].e), op) || (!op.has_addr && !op.has_asid);
    endfunction

    function void model_fence_start(input ist_fence_op_t op);
      for (int i = 0; i < recs.size(); i++) begin
        if (rec_alive(i) && (fence_clears(i, op))) recs[i].uncertain = 1;
      end
    endfunction

    function void model_fence_done(input ist_fence_op_t op, input longint t_start);
      bit covered;
      for (int i = 0; i < recs.size(); i++) begin
        if (!rec_alive(i) || recs[i].t_accept >= cyc) continue;
        covered = ist_fence_covers(stored_form(recs[i].e), op);
        if (covered && fence_reaches(i, op) && recs[i].t_accept <= t_start) recs[i].t_dead = cyc;
        else if (covered || (!op.has_addr && !op.has_asid)) recs[i].uncertain = 1;
      end
    endfunction

    function void model_reset();
      for (int i = 0; i < recs.size(); i++) if (rec_alive(i)) recs[i].t_dead = cyc;
      pend.delete();
      fix_expect.delete();
      fill_rec = -1;
      n_bcasts = 0;
    endfunction

    function int probe_id(input ist_probe_t p);
      return {p.port, p.mq};
    endfunction

    // Hit check: the answer must be an entry that was live for this key at some point
    // between the probe's acceptance and its answer
    function void check_hit(input ist_result_t r);
      int id;
      pending_t pd;
      bit ok;
      id = {r.port, r.mq};
      if (!pend.exists(id)) begin
        fail($sformatf("hit for port %0d mq %0d with no probe outstanding", r.port, r.mq));
        return;
      end
      pd = pend[id];
      pend.delete(id);
      n_hits++;
      if (r.kind != RES_ENTRY) fail("hit is not RES_ENTRY");
      if (r.seen.too_old || (r.seen.count != pd.seen_exp))
        fail($sformatf("hit carries broadcast count %0d, expected %0d", r.seen.count, pd.seen_exp));
      if (pd.p.probe.force_walk) fail("force_walk probe hit");
      ok = pd.giant_usable && (r.entry == pd.giant_entry);
      for (int i = 0; i < recs.size() && !ok; i++) begin
        if (recs[i].broken) continue;
        if (recs[i].t_accept >= cyc || recs[i].t_dead <= pd.t_accept) continue;
        if (!ist_key_match(stored_form(recs[i].e), pd.p.probe.key, gm, 1'b1)) continue;
        if (!pbmt_allowed(recs[i].e, pd.p.probe.attr.status)) continue;
        if (r.entry == recs[i].e) ok = 1;
      end
      if (!ok) begin
        fail($sformatf(
             "hit for vpn %h asid %h returned an entry the model does not hold (vpn %h size %0d)",
             pd.p.probe.key.vpn,
             pd.p.probe.key.asid,
             r.entry.vpn,
             r.entry.size
             ));
        if (errors <= 3) begin
          $display("  probe accepted %0d key %p", pd.t_accept, pd.p.probe.key);
          $display("  answer %p", r.entry);
          foreach (recs[i]) begin
            if (recs[i].e.vpn[VPN_W-1:9] == r.entry.vpn[VPN_W-1:9]) begin
              $display(
                  "  rec %0d acc %0d wr %0d dead %0d unc %0d brk %0d flp %0d same %0d match %0d: %p",
                  i, recs[i].t_accept, recs[i].t_written, recs[i].t_dead, recs[i].uncertain,
                  recs[i].broken, recs[i].flipped, recs[i].e == r.entry, ist_key_match(
                  stored_form(recs[i].e), pd.p.probe.key, gm, 1'b1), recs[i].e);
            end
          end
        end
      end
    endfunction

    // Miss check: no entry that was surely present at the probe's read may match
    function void check_miss(input ist_probe_t m);
      int id;
      pending_t pd;
      id = probe_id(m);
      if (!pend.exists(id)) begin
        fail($sformatf("miss for port %0d mq %0d with no probe outstanding", m.port, m.mq));
        return;
      end
      pd = pend[id];
      pend.delete(id);
      n_misses++;
      if (m != pd.p.probe) fail("miss does not carry the probe unchanged");
      if (pd.p.probe.force_walk) return;
      if (pd.giant_usable) fail($sformatf("miss for vpn %h with a usable giant entry", m.key.vpn));
      for (int i = 0; i < recs.size(); i++) begin
        if (recs[i].broken || recs[i].uncertain) continue;
        if (recs[i].t_written > pd.t_accept || recs[i].t_dead <= pd.t_accept) continue;
        if (!pbmt_allowed(recs[i].e, m.attr.status)) continue;
        if (ist_key_match(stored_form(recs[i].e), m.key, gm, 1'b1)) begin
          fail($sformatf(
               "miss for vpn %h asid %h although entry %0d (vpn %h) is present",
               m.key.vpn,
               m.key.asid,
               i,
               recs[i].e.vpn
               ));
          $display("  rec %0d accepted %0d written %0d group %0d set %0d, probe accepted %0d: %p", i, recs[i].t_accept,
                   recs[i].t_written, recs[i].group, recs[i].set, pd.t_accept, recs[i].e);
          return;
        end
      end
    endfunction

    // Error reports must name a word that was written with an injected error, once
    // until something could have cancelled its scrub
    function void check_report(input ist_err_t e);
      bit found;
      n_reports++;
      if (e.array != ARR_SLICE || int'(e.inst) != SLICE_ID)
        fail("error report with wrong array or instance");
      if (int'(e.index) >= NUM_SETS) fail("error report index out of range");
      if (e.syndrome == '0) fail("error report with zero syndrome");
      found = 0;
      for (int i = 0; i < recs.size() && !found; i++) begin
        if (!(recs[i].broken || recs[i].flipped)) continue;
        if (recs[i].group != e.way[2] || recs[i].set != int'(e.index)) continue;
        if (recs[i].t_written == NEVER && i != fill_rec) continue;
        if (e.corrected != recs[i].flipped) continue;
        if (recs[i].reports > 0 && recs[i].t_report > last_fence_or_reset) continue;
        found = 1;
        recs[i].reports++;
        recs[i].t_report = cyc;
      end
      if (!found) begin
        fail($sformatf(
             "unexpected error report set %0d way %0d corrected %0d", e.index, e.way, e.corrected));
      end
    endfunction

    // ---------------------------------------------------------------------------
    // SEC-DED encoder written from the code definition, for giant words
    function logic [15:0] ecc_check(input logic [255:0] data, input int data_w);
      int check_w;
      int ham_w;
      int pos;
      int d;
      logic [15:0] ham;
      logic overall;
      check_w = ist_ecc_check_w(data_w);
      ham_w = check_w - 1;
      ham = '0;
      pos = 0;
      d = 0;
      while (d < data_w) begin
        pos++;
        if ((pos & (pos - 1)) == 0) continue;
        for (int j = 0; j < ham_w; j++) if (pos[j]) ham[j] ^= data[d];
        d++;
      end
      overall = ^data;
      for (int j = 0; j < ham_w; j++) overall ^= ham[j];
      ham[ham_w] = overall;
      return ham;
    endfunction

    // ---------------------------------------------------------------------------
    // Stimulus


    knobs_t           k;
    ist_entry_t       pool             [$];

    // Drive-side state
    logic             drv_probe_valid;
    ist_slice_probe_t drv_probe;
    bit               drv_giant_usable;
    bit               drv_giant_kept;  // corrected word still matches the key, whatever its PBMT
    ist_entry_t       drv_giant_entry;
    int               drv_giant_flips;
    logic             drv_fill_valid;
    ist_entry_t       drv_fill;
    int               next_mq;

    function ist_entry_t random_entry();
      ist_entry_t e;
      logic [VPN_W-1:0] base;
      int pick;
      e = '0;
      base = VPN_W'(rnd_below(k.regions)) * VPN_W'(513) + VPN_W'(38'h2_0000_0000);
      pick = rnd_below(10);
      e.size = (pick < 6) ? SZ_4K : (pick < 8) ? SZ_64K : SZ_2M;
      e.napot = e.size == SZ_64K;
      e.vpn = {base[VPN_W-1:9], 9'(rnd_below(32))};
      e.ppn = {rnd(), 12'(rnd())} & {{(PPN_W - VPN_W) {1'b1}}, page_mask(e.size)};
      e.leaf_size = e.size;
      e.stage = STG_S;
      if (k.other_stages && chance(20)) e.stage = ist_stage_e'(rnd_below(4));
      e.s_mode = rnd_below(2);
      e.g_mode = rnd_below(2);
      e.asid   = ASID_W'(rnd_below(k.asids));
      e.glob   = chance(10);
      e.slot   = (e.stage == STG_S) ? '0 : SLOT_W'(rnd_below(2));
      e.vmid   = (e.stage == STG_S) ? '0 : VMID_W'(rnd_below(2) * 'h155);
      e.core   = CORE_W'(rnd_below(2));
      e.perm   = ist_perm_t'(rnd());
      e.perm.r = 1'b1;
      e.gperm  = ist_gperm_t'(rnd());
      e.pbmt   = 2'(rnd());
      if (k.pbmt_flags) begin
        e.pbmt_first = (e.stage != STG_G) && chance(40);
        e.pbmt_g = ((e.stage == STG_G) || (e.stage == STG_VSG)) && chance(40);
      end
      return e;
    endfunction

    function ist_key_t key_for(input ist_entry_t e);
      ist_key_t key;
      key = key_of(e);
      if (e.size == SZ_2M) key.vpn[8:0] = 9'(rnd());
      if (e.napot && chance(25)) key.vpn[3:0] = 4'(rnd());
      if (e.glob || chance(10)) key.asid = ASID_W'(rnd_below(k.asids + 1));
      if (gm && chance(50)) key.core = CORE_W'(rnd());
      return key;
    endfunction

    function void new_probe();
      ist_slice_probe_t p;
      ist_entry_t g;
      logic [GIANT_DATA_W-1:0] gdata;
      logic [GIANT_CHECK_W-1:0] gcheck;
      logic [GIANT_DATA_W+GIANT_CHECK_W-1:0] flip;
      int b0;
      int b1;
      p = '0;
      p.probe.port = PORT_W'(next_mq >> MQ_W);
      p.probe.mq = MQ_W'(next_mq);
      next_mq = (next_mq + 1) % 128;
      if (pool.size() > 0 && chance(85)) p.probe.key = key_for(pool[rnd_below(pool.size())]);
      else p.probe.key = key_for(random_entry());
      p.probe.force_walk = chance(k.p_force);
      p.probe.attr = ist_req_attr_t'(rnd());
      drv_giant_usable = 0;
      drv_giant_flips = 0;
      if (chance(k.p_giant)) begin
        // A 1 GiB entry, matching the key or not, with zero, one or two flipped bits
        g = '0;
        g.vpn = p.probe.key.vpn;
        if (chance(30)) g.vpn = g.vpn ^ VPN_W'(1 << 20);
        g.vpn[17:0] = 18'(rnd());
        g.size = SZ_1G;
        g.leaf_size = SZ_1G;
        g.ppn = {rnd(), 12'(rnd())} & {{(PPN_W - 18) {1'b1}}, 18'h0};
        g.stage = p.probe.key.stage;
        g.s_mode = p.probe.key.s_mode;
        g.g_mode = p.probe.key.g_mode;
        g.asid = p.probe.key.asid;
        g.slot = p.probe.key.slot;
        g.vmid = p.probe.key.vmid;
        g.core = p.probe.key.core;
        g.perm = ist_perm_t'(rnd());
        if (k.pbmt_flags) begin
          g.pbmt_first = (g.stage != STG_G) && chance(40);
          g.pbmt_g = ((g.stage == STG_G) || (g.stage == STG_VSG)) && chance(40);
        end
        gdata = {1'b1, g};
        gcheck = GIANT_CHECK_W'(ecc_check(256'(gdata), GIANT_DATA_W));
        drv_giant_flips = rnd_below(3);
        flip = '0;
        b0 = rnd_below(GIANT_DATA_W + GIANT_CHECK_W);
        b1 = (b0 + 1 + rnd_below(GIANT_DATA_W + GIANT_CHECK_W - 1)) %
            (GIANT_DATA_W + GIANT_CHECK_W);
        if (drv_giant_flips >= 1) flip[b0] = 1'b1;
        if (drv_giant_flips == 2) flip[b1] = 1'b1;
        {gcheck, gdata} = {gcheck, gdata} ^ flip;
        p.giant_hit = 1'b1;
        p.giant_idx = GIANT_W'(rnd());
        p.giant_data = gdata;
        p.giant_check = gcheck;
        drv_giant_entry = g;
        drv_giant_kept = (drv_giant_flips < 2) && ist_key_match(g, p.probe.key, gm, 1'b1);
        drv_giant_usable = drv_giant_kept && pbmt_allowed(g, p.probe.attr.status);
      end
      // A giant count from two behind to one ahead of ours, as the router can give
      p.seen.count = SEEN_W'(n_bcasts + rnd_below(4) - 2);
      drv_probe = p;
      drv_probe_valid = 1'b1;
    endfunction

    function ist_fence_op_t random_fence();
      ist_fence_op_t op;
      int pick;
      op = '0;
      op.kind = FK_VMA;
      pick = rnd_below(10);
      if (pick < 6) begin
        op.has_addr = 1'b1;
        if (pool.size() > 0 && chance(70)) op.vpn = pool[rnd_below(pool.size())].vpn;
        else op.vpn = random_entry().vpn;
        if (chance(30)) op.vpn[8:0] = 9'(rnd());
        op.has_asid = chance(40);
      end else if (pick < 9) begin
        op.has_asid = 1'b1;
      end
      op.asid = ASID_W'(rnd_below(k.asids));
      op.core = 3'(rnd());
      op.broadcast = chance(50);
      return op;
    endfunction

    function ist_entry_t plain_entry(input logic [VPN_W-1:0] vpn, input ist_size_e size);
      ist_entry_t e;
      e = '0;
      e.vpn = vpn;
      e.size = size;
      e.leaf_size = size;
      e.napot = size == SZ_64K;
      e.ppn = {12'h0, 32'(vpn) + 32'h1000} & {{(PPN_W - VPN_W) {1'b1}}, page_mask(size)};
      e.asid = 16'h11;
      e.perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b0, d: 1'b1};
      return e;
    endfunction

  endclass

  slice_model m = new();

  // ---------------------------------------------------------------------------
  // One cycle: the tasks drive at the falling edge, and the monitor below samples two
  // time units later what the next rising edge will take. Tasks look at the model
  // three units after the falling edge, once the monitor has run.

  task automatic start_fence(input ist_fence_op_t op);
    fence_op = op;
    fence_start = 1'b1;
    running_op = op;
    fence_running = 1;
    fence_dones = 0;
    m.n_fences++;
  endtask

  task automatic sample ();
    // Handshakes of this cycle
    if (rst_n && fence_start) begin
      fence_t_start = m.cyc;
      m.model_fence_start(fence_op);
      if (SLOTS && (fence_op.kind inside {FK_VVMA, FK_GVMA})) begin
        retire_due = 1;
        retire_op  = fence_op;
      end
    end
    if (rst_n && probe_valid && probe_ready) begin
      pending_t pd;
      int id;
      pd.p = probe;
      pd.t_accept = m.cyc;
      pd.giant_usable = m.drv_giant_usable && !probe.probe.force_walk;
      pd.giant_entry = m.drv_giant_entry;
      // The slice samples its count in S1, which already counts a done pulse of this cycle
      pd.seen_exp = SEEN_W'(m.n_bcasts + int'(fence_done && running_op.broadcast));
      if (ist_seen_older(probe.seen.count, pd.seen_exp)) pd.seen_exp = probe.seen.count;
      id = m.probe_id(probe.probe);
      if (m.pend.exists(id)) m.fail("probe id reused while outstanding");
      m.pend[id] = pd;
      m.n_probes++;
      if (probe.giant_hit && !probe.probe.force_walk && m.drv_giant_flips > 0) begin
        fix_t f;
        f.drop = !m.drv_giant_kept;
        f.idx  = probe.giant_idx;
        m.fix_expect.push_back(f);
      end
      m.drv_probe_valid = 1'b0;
    end
    if (rst_n && res_valid && res_ready) m.check_hit(res);
    if (rst_n && miss_valid && miss_ready) m.check_miss(miss);
    if (rst_n && fill_valid && fill_ready) begin
      // A fill needs its S1 read, S2, S3 and its write before the next can be taken, and
      // o_fill_busy stays high when the next is taken in the cycle after the write.
      if (m.fill_rec >= 0) begin
        if (m.cyc - m.recs[m.fill_rec].t_accept < 4)
          m.fail("fill accepted while another is unwritten");
        m.model_fill_written();
      end
      m.model_fill_accept(fill);
      if (fence_running && m.fence_clears(m.recs.size() - 1, running_op)) m.recs[m.recs.size()-1].uncertain = 1;
      m.pool.push_back(fill);
      if (m.pool.size() > 64) void'(m.pool.pop_front());
      m.drv_fill_valid = 1'b0;
      if (!fill_busy) m.fail("o_fill_busy low in the cycle a fill is accepted");
    end else if (rst_n && m.fill_rec >= 0 && !fill_busy) begin
      m.model_fill_written();
    end
    if (rst_n && inj_taken) begin
      if (!inj_pending) m.fail("o_inj_taken without an armed injection");
      inj_pending = 0;
      m.n_inj++;
    end
    if (rst_n && giant_fix_valid) begin
      m.n_fixes++;
      if (m.fix_expect.size() == 0) begin
        m.fail("unexpected giant fix");
      end else begin
        fix_t f;
        f = m.fix_expect.pop_front();
        if (f.drop != giant_fix.drop || f.idx != giant_fix.idx) begin
          m.fail($sformatf(
                 "giant fix drop %0d idx %0d, expected drop %0d idx %0d",
                 giant_fix.drop,
                 giant_fix.idx,
                 f.drop,
                 f.idx
                 ));
        end
      end
    end
    if (rst_n && err.valid) begin
      if (stuck_on && int'(err.index) == stuck_set && int'(err.way) == stuck_way) stuck_reports.push_back(err);
      else m.check_report(err);
      if (err.stuck && !(stuck_on && int'(err.index) == stuck_set && int'(err.way) == stuck_way))
        m.fail("stuck report for a word without a stuck bit");
    end
    if (rst_n && fence_done) begin
      if (!fence_running || fence_dones > 0) m.fail("o_fence_done without a running fence");
      else if (m.cyc == fence_t_start) m.fail("o_fence_done in the cycle of the start");
      fence_dones++;
      fence_cycles_last = m.cyc - fence_t_start;
      m.model_fence_done(running_op, fence_t_start);
      if (running_op.broadcast) m.n_bcasts++;
      m.last_fence_or_reset = m.cyc;
      fence_running = 0;
    end
    if (rst_n && (probe_ready || fill_ready) && !init_done) m.fail("ready before initialization");
  endtask

  // Stuck cell: one bit of one way and set is put back to its stuck value after every
  // clock edge, so every read sees it whatever was written
  bit       stuck_on = 0;
  int       stuck_way;
  int       stuck_set;
  int       stuck_bit;
  bit       stuck_value;
  ist_err_t stuck_reports[$];

  task automatic put_cell(input int way, input int set, input int b, input bit value);
    case (way)
      0: u_dut.g_way[0].u_ram.mem[set][b] = value;
      1: u_dut.g_way[1].u_ram.mem[set][b] = value;
      2: u_dut.g_way[2].u_ram.mem[set][b] = value;
      3: u_dut.g_way[3].u_ram.mem[set][b] = value;
      4: u_dut.g_way[4].u_ram.mem[set][b] = value;
      5: u_dut.g_way[5].u_ram.mem[set][b] = value;
      6: u_dut.g_way[6].u_ram.mem[set][b] = value;
      default: u_dut.g_way[7].u_ram.mem[set][b] = value;
    endcase
  endtask

  function automatic logic [SLICE_CODE_W-1:0] get_word(input int way, input int set);
    case (way)
      0: return u_dut.g_way[0].u_ram.mem[set];
      1: return u_dut.g_way[1].u_ram.mem[set];
      2: return u_dut.g_way[2].u_ram.mem[set];
      3: return u_dut.g_way[3].u_ram.mem[set];
      4: return u_dut.g_way[4].u_ram.mem[set];
      5: return u_dut.g_way[5].u_ram.mem[set];
      6: return u_dut.g_way[6].u_ram.mem[set];
      default: return u_dut.g_way[7].u_ram.mem[set];
    endcase
  endfunction

  always @(posedge clk) begin
    #1;
    if (stuck_on) put_cell(stuck_way, stuck_set, stuck_bit, stuck_value);
  end

  // The word of the fill being written carries the injection
  task automatic note_injection();
    if (inj_taken && m.fill_rec >= 0) begin
      if (inj_double) m.recs[m.fill_rec].broken = 1;
      else m.recs[m.fill_rec].flipped = 1;
    end
  endtask

  task automatic check_probe_ages();
    foreach (m.pend[id]) begin
      if (m.cyc - m.pend[id].t_accept > PROBE_LIMIT) begin
        m.fail($sformatf("probe %0d unanswered after %0d cycles", id, PROBE_LIMIT));
        m.pend.delete(id);
      end
    end
  endtask

  // Monitor. The slot table retires the slots of a guest fence as the slice takes it, so
  // the slice sees them dead from the next cycle on.
  always begin
    @(negedge clk);
    m.cyc++;
    if (retire_due) begin
      retire_due = 0;
      retire_fenced_slots(retire_op);
    end
    #2;
    note_injection();
    sample ();
    check_probe_ages();
  end

  task automatic drive_defaults();
    fence_start = 1'b0;
    probe_valid = m.drv_probe_valid;
    probe = m.drv_probe;
    fill_valid = m.drv_fill_valid;
    fill = m.drv_fill;
    res_ready = m.chance(m.k.p_res_ready);
    miss_ready = m.chance(m.k.p_miss_ready);
    inj.armed = inj_pending;
  endtask

  // One plain cycle
  task automatic step();
    @(negedge clk);
    drive_defaults();
    #3;
  endtask

  // Random traffic for a number of cycles
  task automatic traffic(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (!m.drv_probe_valid && m.chance(m.k.p_probe) && m.pend.size() < 100) m.new_probe();
      if (!m.drv_fill_valid && m.fill_rec < 0 && m.chance(m.k.p_fill)) begin
        m.drv_fill = m.random_entry();
        m.drv_fill_valid = 1'b1;
        if (!inj_pending && m.chance(m.k.p_inj)) arm_injection(m.chance(40));
      end
      drive_defaults();
      if (!fence_running && m.chance(m.k.p_fence)) start_fence(m.random_fence());
      #3;
    end
  endtask

  task automatic arm_injection(input bit two);
    int b0;
    int b1;
    inj_pending = 1;
    inj_double = two;
    b0 = m.rnd_below(SLICE_CODE_W);
    b1 = (b0 + 1 + m.rnd_below(SLICE_CODE_W - 1)) % SLICE_CODE_W;
    inj.inst = 4'(SLICE_ID);
    inj.two = two;
    inj.bit0 = INJ_BIT_W'(b0);
    inj.bit1 = INJ_BIT_W'(b1);
  endtask

  // Stop new work and let everything finish
  task automatic drain();
    int c;
    c = 0;
    while ((m.drv_probe_valid || m.drv_fill_valid || m.pend.size() > 0 || m.fill_rec >= 0 || fence_running) &&
           c < 5000) begin
      @(negedge clk);
      c++;
      drive_defaults();
      res_ready  = 1'b1;
      miss_ready = 1'b1;
      #3;
    end
    if (c >= 5000) m.fail("drain did not finish");
    if (m.fix_expect.size() != 0)
      m.fail($sformatf("%0d giant fixes never came", m.fix_expect.size()));
  endtask

  // Reset for some cycles, then wait for initialization and return its cycle count
  task automatic do_reset(output int init_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    m.drv_probe_valid = 1'b0;
    m.drv_fill_valid = 1'b0;
    inj_pending = 0;
    fence_running = 0;
    retire_due = 0;
    drive_defaults();
    m.model_reset();
    m.last_fence_or_reset = m.cyc;
    repeat (3) @(negedge clk);
    // The cycle in which reset is released already initializes the first set
    rst_n = 1'b1;
    init_cycles = 1;
    forever begin
      @(negedge clk);
      if (init_done) begin
        // First cycle after initialization: a probe must be taken right away
        if (probe_at_init) m.new_probe();
        drive_defaults();
        #1;
        if (probe_at_init && !(probe_valid && probe_ready))
          m.fail("probe refused in the first cycle after initialization");
        #2;
        break;
      end
      init_cycles++;
      drive_defaults();
      #3;
      if (init_cycles > 4 * NUM_SETS + 10) begin
        m.fail("initialization does not finish");
        break;
      end
    end
  endtask

  task automatic do_fill(input ist_entry_t e);
    m.drv_fill = e;
    m.drv_fill_valid = 1'b1;
    while (m.drv_fill_valid) step();
    while (m.fill_rec >= 0) step();
  endtask

  // Send a probe for a key and wait for its outcome; returns 1 on a hit
  task automatic do_probe(input ist_key_t key, output bit hit, output ist_entry_t answer,
                          input ist_status_t status = '0);
    int before_hits;
    int before_misses;
    m.drv_probe = '0;
    m.drv_probe.probe.port = PORT_W'(m.next_mq >> MQ_W);
    m.drv_probe.probe.mq = MQ_W'(m.next_mq);
    m.next_mq = (m.next_mq + 1) % 128;
    m.drv_probe.probe.key = key;
    m.drv_probe.probe.attr.status = status;
    m.drv_probe_valid = 1'b1;
    m.drv_giant_usable = 0;
    m.drv_giant_flips = 0;
    before_hits = m.n_hits;
    before_misses = m.n_misses;
    answer = '0;
    while (m.n_hits == before_hits && m.n_misses == before_misses) begin
      @(negedge clk);
      drive_defaults();
      res_ready  = 1'b1;
      miss_ready = 1'b1;
      #1;
      if (res_valid) answer = res.entry;
      #2;
      if (m.cyc > WATCHDOG) break;
    end
    hit = m.n_hits != before_hits;
  endtask

  task automatic do_fence(input ist_fence_op_t op, output int cycles);
    @(negedge clk);
    drive_defaults();
    start_fence(op);
    #3;
    while (fence_running) begin
      step();
      if (m.cyc - fence_t_start > 8 * NUM_SETS + 100) begin
        m.fail("fence never completes");
        break;
      end
    end
    cycles = int'(fence_cycles_last);
  endtask

  task automatic expect_hit(input ist_entry_t e, input string what);
    bit hit;
    ist_entry_t answer;
    do_probe(m.key_of(e), hit, answer);
    if (!hit) m.fail($sformatf("%s: expected a hit", what));
    else if (answer != e) m.fail($sformatf("%s: hit returned another entry", what));
  endtask

  task automatic expect_miss(input ist_key_t key, input string what);
    bit hit;
    ist_entry_t answer;
    do_probe(key, hit, answer);
    if (hit) m.fail($sformatf("%s: expected a miss", what));
  endtask


  // ---------------------------------------------------------------------------
  // Tests

  task automatic set_knobs_default();
    m.k.p_probe = 90;
    m.k.p_fill = 15;
    m.k.p_fence = 0;
    m.k.p_inj = 0;
    m.k.p_giant = 0;
    m.k.p_force = 3;
    m.k.p_res_ready = 80;
    m.k.p_miss_ready = 80;
    m.k.regions = 6;
    m.k.asids = 3;
    m.k.other_stages = 0;
    m.k.pbmt_flags = 0;
  endtask

  task automatic test_init_probe();
    int init_cycles;
    bit hit;
    ist_entry_t answer;
    ist_entry_t e;
    probe_at_init = 1;
    do_reset(init_cycles);
    probe_at_init = 0;
    $display("INFO init took %0d cycles for %0d sets", init_cycles, NUM_SETS);
    if (init_cycles < NUM_SETS || init_cycles > NUM_SETS + 2) m.fail("initialization cycle count");
    drain();
    if (m.n_misses + m.n_hits != 1 || m.n_hits != 0)
      m.fail("first probe after initialization not answered as a miss");
    e = m.plain_entry(38'h12_3456_7801, SZ_4K);
    do_probe(m.key_of(e), hit, answer);
    if (hit) m.fail("hit in an empty slice");
    do_fill(e);
    expect_hit(e, "after fill");
  endtask

  // A fill already in the pipeline when an address fence arrives must not survive it
  task automatic test_fill_fence();
    int init_cycles;
    int cycles;
    ist_entry_t e;
    ist_fence_op_t op;
    do_reset(init_cycles);
    for (int lag = 0; lag < 6; lag++) begin
      e = m.plain_entry(38'h05_0000_0200 + 38'(lag * 8), SZ_4K);
      op = '0;
      op.kind = FK_VMA;
      op.has_addr = 1'b1;
      op.vpn = e.vpn;
      m.drv_fill = e;
      m.drv_fill_valid = 1'b1;
      while (m.drv_fill_valid) step();
      repeat (lag) step();
      do_fence(op, cycles);
      $display("INFO fill-fence lag %0d: fence took %0d cycles", lag, cycles);
      if (m.fill_rec >= 0) m.fail("fill still unwritten after the fence");
      expect_miss(m.key_of(e), "fill against fence");
    end
    // Fill accepted in the same cycle as the fence start
    e = m.plain_entry(38'h05_0000_0400, SZ_4K);
    op = '0;
    op.has_addr = 1'b1;
    op.vpn = e.vpn;
    m.drv_fill = e;
    m.drv_fill_valid = 1'b1;
    @(negedge clk);
    drive_defaults();
    start_fence(op);
    #1;
    if (!(fill_valid && fill_ready)) m.fail("fill not accepted next to the fence start");
    #2;
    while (fence_running) step();
    expect_miss(m.key_of(e), "fill in the fence start cycle");
  endtask

  // A scrub queued by a fill's read is cancelled by that fill's write to the same way
  task automatic test_scrub_cancel();
    int init_cycles;
    ist_entry_t x;
    ist_entry_t y;
    do_reset(init_cycles);
    x = m.plain_entry(38'h07_0000_0123, SZ_4K);
    y = x;
    y.ppn = 44'h0_0abc_d000 >> 12;
    y.pbmt = 2'd1;
    arm_injection(0);
    inj.bit0 = 9'd20;
    do_fill(x);
    if (!m.recs[m.recs.size()-1].flipped) m.fail("injection not taken by the fill");
    do_fill(y);
    repeat (4) step();
    expect_hit(y, "replacing fill after a pending scrub");
    repeat (4) step();
    expect_hit(y, "replacing fill, later");
    if (m.n_reports != 1) m.fail($sformatf("expected one error report, got %0d", m.n_reports));
  endtask

  // A double-bit error drops the word, the probe misses and the error counts once
  task automatic test_drop();
    int init_cycles;
    ist_entry_t x;
    do_reset(init_cycles);
    x = m.plain_entry(38'h09_1111_0042, SZ_4K);
    arm_injection(1);
    do_fill(x);
    expect_miss(m.key_of(x), "uncorrectable word");
    expect_miss(m.key_of(x), "dropped word");
    repeat (5) step();
    expect_miss(m.key_of(x), "dropped word, later");
    if (m.n_reports != 1) m.fail($sformatf("expected one error report, got %0d", m.n_reports));
    if (err.valid) m.fail("report after the drop");
    do_fill(x);
    expect_hit(x, "refill after drop");
    if (m.n_reports != 1) m.fail("report after refill");
  endtask

  // A corrected word is used at once, scrubbed, and reported once
  task automatic test_scrub_once();
    int init_cycles;
    ist_entry_t x;
    ist_key_t key;
    do_reset(init_cycles);
    x = m.plain_entry(38'h0b_2222_0100, SZ_2M);
    arm_injection(0);
    inj.bit0 = INJ_BIT_W'(SLICE_CODE_W - 1);
    do_fill(x);
    // Back-to-back probes read the word before the scrub lands
    key = m.key_of(x);
    for (int i = 0; i < 12; i++) begin
      m.drv_probe = '0;
      m.drv_probe.probe.port = PORT_W'(m.next_mq >> MQ_W);
      m.drv_probe.probe.mq = MQ_W'(m.next_mq);
      m.next_mq = (m.next_mq + 1) % 128;
      m.drv_probe.probe.key = key;
      m.drv_probe_valid = 1'b1;
      while (m.drv_probe_valid) step();
    end
    drain();
    if (m.n_hits != 12) m.fail($sformatf("corrected word: %0d of 12 probes hit", m.n_hits));
    if (m.n_reports != 1) m.fail($sformatf("corrected word: %0d reports, expected 1", m.n_reports));
    expect_hit(x, "after scrub");
    if (m.n_reports != 1) m.fail("report after the scrub");
  endtask

  // Giant entry confirmed, corrected, dropped, and stale after correction
  task automatic test_giant();
    int init_cycles;
    ist_entry_t g;
    ist_entry_t vpn_top;
    ist_key_t key;
    logic [GIANT_DATA_W-1:0] gdata;
    logic [GIANT_CHECK_W-1:0] gcheck;
    int case_flips[4] = '{0, 1, 2, 1};
    do_reset(init_cycles);
    for (int c = 0; c < 4; c++) begin
      g = m.plain_entry(38'h00_4000_0000 + 38'(c << 18), SZ_4K);
      g.size = SZ_1G;
      g.leaf_size = SZ_1G;
      g.ppn = 44'h123 << 18;
      key = m.key_of(g);
      key.vpn[17:0] = 18'h2_3456;
      gdata = {1'b1, g};
      if (c == 3) begin
        // Stored bits match the key only because of the flip
        vpn_top = '0;
        vpn_top.vpn[VPN_W-1] = 1'b1;
        gdata = gdata ^ {1'b0, vpn_top};
        gcheck = GIANT_CHECK_W'(m.ecc_check(256'(gdata), GIANT_DATA_W));
        gdata = gdata ^ {1'b0, vpn_top};
        g = ist_entry_t'(gdata[ENTRY_W-1:0]);
      end else begin
        gcheck = GIANT_CHECK_W'(m.ecc_check(256'(gdata), GIANT_DATA_W));
        if (case_flips[c] >= 1) gdata[5] = !gdata[5];
        if (case_flips[c] == 2) gcheck[2] = !gcheck[2];
      end
      m.drv_probe = '0;
      m.drv_probe.probe.port = 3'd1;
      m.drv_probe.probe.mq = MQ_W'(c);
      m.drv_probe.probe.key = key;
      m.drv_probe.giant_hit = 1'b1;
      m.drv_probe.giant_idx = GIANT_W'(c + 3);
      m.drv_probe.giant_data = gdata;
      m.drv_probe.giant_check = gcheck;
      m.drv_probe_valid = 1'b1;
      m.drv_giant_flips = case_flips[c];
      m.drv_giant_entry = g;
      m.drv_giant_usable = (c < 2);
      m.drv_giant_kept = (c < 2);
      while (m.drv_probe_valid) step();
      drain();
    end
    if (m.n_hits != 2 || m.n_misses != 2)
      m.fail($sformatf("giant: %0d hits %0d misses, expected 2 and 2", m.n_hits, m.n_misses));
    if (m.n_fixes != 3) m.fail($sformatf("giant: %0d fixes, expected 3", m.n_fixes));
    if (m.n_reports != 0) m.fail("giant m.errors must not be reported as slice m.errors");
  endtask

  // A NAPOT fill answers as the 64 KiB page for its own 4 KiB piece only
  task automatic test_napot();
    int init_cycles;
    ist_entry_t x;
    ist_key_t key;
    bit hit;
    ist_entry_t answer;
    do_reset(init_cycles);
    x = m.plain_entry(38'h0c_0000_0035, SZ_64K);
    do_fill(x);
    do_probe(m.key_of(x), hit, answer);
    if (!hit) m.fail("napot piece did not hit");
    else if (answer.size != SZ_64K || !answer.napot || answer != x)
      m.fail("napot answer is not the 64 KiB entry");
    key = m.key_of(x);
    key.vpn[3:0] = 4'h6;
    expect_miss(key, "other piece of the napot page");
    // Walk of the other piece adds it next to the first
    x.vpn[3:0] = 4'h6;
    do_fill(x);
    expect_hit(x, "second napot piece");
    x.vpn[3:0] = 4'h5;
    expect_hit(x, "first napot piece still there");
  endtask

  // 4 KiB and 2 MiB entries of one address meet in the slice
  task automatic test_4k_2m();
    int init_cycles;
    ist_entry_t page4k;
    ist_entry_t page2m;
    ist_key_t key;
    bit hit;
    ist_entry_t answer;
    do_reset(init_cycles);
    page4k = m.plain_entry(38'h0d_0000_0a07, SZ_4K);
    page2m = m.plain_entry(38'h0d_0000_0a07, SZ_2M);
    page2m.asid = page4k.asid;
    do_fill(page4k);
    do_fill(page2m);
    do_probe(m.key_of(page4k), hit, answer);
    if (!hit || (answer != page4k && answer != page2m))
      m.fail("4k/2m address did not hit one of its entries");
    key = m.key_of(page4k);
    key.vpn[8:0] = 9'h1f0;
    do_probe(key, hit, answer);
    if (!hit || answer != page2m) m.fail("other 4k page of the 2m page did not hit the 2m entry");
    if (m.place_group(page4k) == m.place_group(page2m)) m.fail("4k and 2m entries share a group");
  endtask

  // Fence timing and coverage: ASID sweep, blind, address
  task automatic test_fence_timing();
    int init_cycles;
    int cycles;
    ist_entry_t a;
    ist_entry_t b;
    ist_entry_t c;
    ist_fence_op_t op;
    do_reset(init_cycles);
    a = m.plain_entry(38'h0e_0000_1001, SZ_4K);
    b = m.plain_entry(38'h0e_0000_2002, SZ_4K);
    b.asid = 16'h22;
    c = m.plain_entry(38'h0e_0000_3003, SZ_2M);
    c.asid = 16'h22;
    c.glob = 1'b1;
    do_fill(a);
    do_fill(b);
    do_fill(c);
    op = '0;
    op.has_asid = 1'b1;
    op.asid = 16'h22;
    do_fence(op, cycles);
    $display("INFO ASID sweep fence took %0d cycles for %0d sets", cycles, NUM_SETS);
    if (cycles > 2 * NUM_SETS + 8) m.fail("ASID sweep too slow");
    expect_hit(a, "other ASID survives the sweep");
    expect_miss(m.key_of(b), "swept ASID");
    expect_hit(c, "global entry survives the ASID sweep");
    // Worst case: every set holds a covered word
    for (int s = 0; s < 2 * NUM_SETS; s++) begin
      b = m.plain_entry(38'h0f_0000_0000 + 38'(s * 515), SZ_4K);
      b.asid = 16'h33;
      do_fill(b);
    end
    op.asid = 16'h33;
    do_fence(op, cycles);
    $display("INFO ASID sweep fence with a covered word in many sets took %0d cycles", cycles);
    if (cycles > 2 * NUM_SETS + 8) m.fail("loaded ASID sweep too slow");
    for (int s = 0; s < 2 * NUM_SETS; s += 7) begin
      b = m.plain_entry(38'h0f_0000_0000 + 38'(s * 515), SZ_4K);
      b.asid = 16'h33;
      expect_miss(m.key_of(b), "loaded ASID sweep");
    end
    do_fill(a);
    do_fill(c);
    op = '0;
    op.has_addr = 1'b1;
    op.vpn = a.vpn;
    do_fence(op, cycles);
    $display("INFO address fence took %0d cycles", cycles);
    if (cycles > 10) m.fail("address fence too slow");
    expect_miss(m.key_of(a), "address fence");
    expect_hit(c, "address fence of another page");
    op = '0;
    do_fence(op, cycles);
    $display("INFO blind fence took %0d cycles for %0d sets", cycles, NUM_SETS);
    if (cycles > NUM_SETS + 6) m.fail("blind fence too slow");
    expect_miss(m.key_of(c), "blind fence");
  endtask

  // Two fills whose keys overlap replace each other, so no key ever sees two hits
  task automatic test_overlap();
    int init_cycles;
    bit hit;
    ist_entry_t answer;
    ist_entry_t a;
    ist_entry_t b;
    ist_entry_t c;
    do_reset(init_cycles);
    a = m.plain_entry(38'h10_0000_0777, SZ_4K);
    a.asid = 16'h5;
    b = a;
    b.asid = 16'h7;
    b.ppn = b.ppn + 1;
    c = a;
    c.glob = 1'b1;
    c.ppn = c.ppn + 2;
    do_fill(a);
    do_fill(b);
    expect_hit(a, "asid 5");
    expect_hit(b, "asid 7");
    do_fill(c);
    expect_hit(c, "global entry for asid 5");
    do_probe(m.key_of(b), hit, answer);
    if (!hit || answer != c) m.fail("global entry for asid 7");
  endtask

  // More fills into one set than it has ways
  task automatic test_evict();
    int init_cycles;
    ist_entry_t e;
    ist_entry_t first[$];
    int hits;
    bit hit;
    ist_entry_t answer;
    do_reset(init_cycles);
    // Pick 4 KiB pages that land in one group and set
    e = m.plain_entry(38'h11_0000_0000, SZ_4K);
    first.push_back(e);
    for (int j = 1; first.size() < 7 && j < 100000; j++) begin
      ist_entry_t cand;
      cand = m.plain_entry(38'h11_0000_0000 + 38'(j), SZ_4K);
      cand.asid = 16'(first.size());
      if (m.place_group(cand) == m.place_group(e) && m.place_set(cand) == m.place_set(e))
        first.push_back(cand);
    end
    if (first.size() < 7) m.fail("no seven pages found for one set");
    foreach (first[i]) do_fill(first[i]);

    // Tree pseudo-LRU over four ways, every fill counting as a use: whichever order the
    // first four fills take the free ways, the next three evict exactly those three, so
    // the four newest fills are the ones left
    hits = 0;
    foreach (first[i]) begin
      do_probe(m.key_of(first[i]), hit, answer);
      if (hit) hits++;
      if (hit != (i >= 3))
        m.fail($sformatf("fill %0d of 7 %s after the set overflowed", i, hit ? "survived" : "is gone"));
    end
    $display("INFO %0d of 7 entries of one set region still hit", hits);
  endtask


  // Counterexample of the fence-entry rule: an old fill is in S3 when a blind fence
  // starts, and must not be written after the fence's done
  task automatic test_slice_fence_behind_fill();
    int init_cycles;
    int cycles;
    ist_entry_t e;
    ist_fence_op_t op;
    do_reset(init_cycles);
    for (int lag = 0; lag < 5; lag++) begin
      e = m.plain_entry(38'h14_0000_0100 + 38'(lag * 3), SZ_4K);
      m.drv_fill = e;
      m.drv_fill_valid = 1'b1;
      while (m.drv_fill_valid) step();
      repeat (lag) step();
      op = '0;
      do_fence(op, cycles);
      $display("INFO blind fence %0d cycles after a fill: %0d cycles", lag, cycles);
      expect_miss(m.key_of(e), "fill behind a blind fence");
    end
  endtask

  // Counterexample of the one-fill rule: fills of A and B offered back to back, then B again
  task automatic test_slice_fills_back_to_back();
    int init_cycles;
    ist_entry_t a;
    ist_entry_t b;
    ist_entry_t list[3];
    int accepted;
    do_reset(init_cycles);
    a = m.plain_entry(38'h15_0000_0200, SZ_4K);
    b = a;
    b.asid = 16'h99;
    b.ppn = b.ppn + 5;
    list = '{a, b, b};
    accepted = 0;
    m.drv_fill = list[0];
    m.drv_fill_valid = 1'b1;
    while (accepted < 3) begin
      @(negedge clk);
      drive_defaults();
      #1;
      #2;
      if (!m.drv_fill_valid) begin
        accepted++;
        if (accepted < 3) begin
          m.drv_fill = list[accepted];
          m.drv_fill_valid = 1'b1;
        end
      end
    end
    while (m.fill_rec >= 0) step();
    expect_hit(a, "first of back-to-back fills");
    expect_hit(b, "second of back-to-back fills");
  endtask

  // Counterexample of the write-cancel window: a probe reads a corrected word, and a
  // fill rewrites that way while the probe is in S2 and S3
  task automatic test_slice_scrub_behind_fill();
    int init_cycles;
    ist_entry_t a;
    ist_entry_t a_new;
    ist_key_t key;
    do_reset(init_cycles);
    a = m.plain_entry(38'h16_0000_0300, SZ_4K);
    a_new = a;
    a_new.ppn = a.ppn + 9;
    arm_injection(0);
    inj.bit0 = 9'd70;
    do_fill(a);
    key = m.key_of(a);
    m.drv_fill = a_new;
    m.drv_fill_valid = 1'b1;
    while (m.drv_fill_valid) step();
    // The fill was taken in the cycle just sampled: it reads next cycle and writes
    // three cycles after that. Probe in the two cycles before its write.
    step();
    for (int i = 0; i < 2; i++) begin
      m.drv_probe = '0;
      m.drv_probe.probe.port = PORT_W'(m.next_mq >> MQ_W);
      m.drv_probe.probe.mq = MQ_W'(m.next_mq);
      m.next_mq = (m.next_mq + 1) % 128;
      m.drv_probe.probe.key = key;
      m.drv_probe_valid = 1'b1;
      m.drv_giant_usable = 0;
      m.drv_giant_flips = 0;
      step();
      if (m.drv_probe_valid) m.fail("probe not taken while the fill is in S2 and S3");
    end
    drain();
    repeat (6) step();
    expect_hit(a_new, "new translation after the window");
    repeat (6) step();
    expect_hit(a_new, "new translation, later");
    if (m.n_reports != 1) m.fail($sformatf("expected one error report, got %0d", m.n_reports));
  endtask

  // Counterexample of the outcome credit: probes every cycle into blocked outputs
  task automatic test_slice_outcome_queue_full();
    int init_cycles;
    int accepted;
    ist_entry_t e;
    do_reset(init_cycles);
    e = m.plain_entry(38'h17_0000_0400, SZ_4K);
    do_fill(e);
    m.k.p_res_ready = 0;
    m.k.p_miss_ready = 0;
    m.k.p_probe = 100;
    m.k.p_fill = 0;
    m.k.p_force = 20;
    traffic(60);
    accepted = m.n_probes;
    $display("INFO %0d probes accepted with both outputs blocked", accepted);
    if (accepted == 0 || accepted > 8)
      m.fail("probe acceptance does not follow the outcome queue room");
    m.k.p_res_ready  = 30;
    m.k.p_miss_ready = 30;
    traffic(400);
    m.k.p_res_ready = 0;
    traffic(50);
    m.k.p_res_ready  = 100;
    m.k.p_miss_ready = 100;
    traffic(200);
    drain();
    if (m.n_hits == 0 || m.n_misses == 0) m.fail("queue test saw no hits or no misses");
  endtask

  task automatic test_random(input int cycles, input bit with_reset);
    int init_cycles;
    do_reset(init_cycles);
    m.k.p_fence = 1;
    m.k.p_inj = 10;
    m.k.p_giant = 10;
    m.k.other_stages = 1;
    traffic(cycles / 2);
    if (with_reset) begin
      probe_at_init = 1;
      do_reset(init_cycles);
      probe_at_init = 0;
    end
    traffic(cycles / 2);
    drain();
    $display(
        "INFO random: %0d probes, %0d hits, %0d misses, %0d fills, %0d fences, %0d injections, %0d reports, %0d giant fixes",
        m.n_probes, m.n_hits, m.n_misses, m.n_fills, m.n_fences, m.n_inj, m.n_reports, m.n_fixes);
    if (m.n_hits == 0 || m.n_misses == 0 || m.n_fills == 0)
      m.fail("random run exercised too little");
  endtask

  // Global mode: after an all-entries fence, entries of one core answer another
  task automatic test_global_mode();
    int init_cycles;
    int cycles;
    ist_entry_t e;
    ist_key_t key;
    ist_fence_op_t op;
    bit hit;
    ist_entry_t answer;
    do_reset(init_cycles);
    e = m.plain_entry(38'h12_0000_0042, SZ_4K);
    e.core = 3'd1;
    do_fill(e);
    key = m.key_of(e);
    key.core = 3'd2;
    expect_miss(key, "hart-local mode, other core");
    op = '0;
    do_fence(op, cycles);
    global_mode = 1'b1;
    ctrl_global_mode = 1'b1;
    m.gm = 1'b1;
    m.ctrl_gm = 1'b1;
    do_fill(e);
    do_probe(key, hit, answer);
    if (!hit || answer != e) m.fail("global mode, other core");
    global_mode = 1'b0;
    ctrl_global_mode = 1'b0;
    m.gm = 1'b0;
    m.ctrl_gm = 1'b0;
    do_fence(op, cycles);
  endtask

  // A translation whose leaves carry PBMT answers only a requester whose own enables allow
  // them, whichever core walked it. The other requesters miss and walk for their own fault.
  task automatic test_pbmte();
    int init_cycles;
    int cycles;
    ist_entry_t e;
    ist_entry_t g;
    ist_key_t key;
    ist_fence_op_t op;
    ist_status_t st;
    bit hit;
    ist_entry_t answer;
    do_reset(init_cycles);

    // S stage in hart-local mode, the walking core itself
    e = m.plain_entry(38'h12_0000_0042, SZ_4K);
    e.pbmt = 2'd1;
    e.pbmt_first = 1'b1;
    do_fill(e);
    key = m.key_of(e);
    st = '0;
    do_probe(key, hit, answer, st);
    if (hit) m.fail("S stage, menvcfg.PBMTE clear: hit");
    st.m_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (!hit || answer != e) m.fail("S stage, menvcfg.PBMTE set: no hit");

    // Global mode, another core
    op = '0;
    do_fence(op, cycles);
    global_mode = 1'b1;
    ctrl_global_mode = 1'b1;
    m.gm = 1'b1;
    m.ctrl_gm = 1'b1;
    do_fill(e);
    key = m.key_of(e);
    key.core = 3'd1;
    st = '0;
    st.h_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (hit) m.fail("global mode, other core, menvcfg.PBMTE clear: hit");
    st.m_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (!hit || answer != e) m.fail("global mode, other core, menvcfg.PBMTE set: no hit");

    // VS stage: henvcfg.PBMTE alone decides
    e = m.plain_entry(38'h12_0000_0243, SZ_4K);
    e.stage = STG_VS;
    e.vmid = 14'h155;
    e.pbmt = 2'd2;
    e.pbmt_first = 1'b1;
    do_fill(e);
    key = m.key_of(e);
    key.core = 3'd2;
    st = '0;
    st.m_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (hit) m.fail("VS stage, henvcfg.PBMTE clear: hit");
    st.h_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (!hit || answer != e) m.fail("VS stage, henvcfg.PBMTE set: no hit");

    // Two stages with PBMT only on a G-stage leaf: menvcfg.PBMTE alone decides
    e = m.plain_entry(38'h12_0000_0444, SZ_4K);
    e.stage = STG_VSG;
    e.vmid = 14'h155;
    e.gperm = '{r: 1'b1, w: 1'b1, x: 1'b0, d: 1'b1};
    e.pbmt = 2'd1;
    e.pbmt_g = 1'b1;
    do_fill(e);
    key = m.key_of(e);
    key.core = 3'd3;
    st = '0;
    st.h_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (hit) m.fail("G-stage leaf, menvcfg.PBMTE clear: hit");
    st = '0;
    st.m_pbmte = 1'b1;
    do_probe(key, hit, answer, st);
    if (!hit || answer != e) m.fail("G-stage leaf, menvcfg.PBMTE set: no hit");

    // Giant entry: a miss for the clear enable, and the clean word is kept
    g = m.plain_entry(38'h00_4000_0000, SZ_4K);
    g.size = SZ_1G;
    g.leaf_size = SZ_1G;
    g.ppn = 44'h123 << 18;
    g.pbmt = 2'd1;
    g.pbmt_first = 1'b1;
    for (int c = 0; c < 2; c++) begin
      m.drv_probe = '0;
      m.drv_probe.probe.port = 3'd4;
      m.drv_probe.probe.mq = MQ_W'(c);
      m.drv_probe.probe.key = m.key_of(g);
      m.drv_probe.probe.key.core = 3'd5;
      m.drv_probe.probe.key.vpn[17:0] = 18'h1_2345;
      m.drv_probe.probe.attr.status.m_pbmte = c[0];
      m.drv_probe.giant_hit = 1'b1;
      m.drv_probe.giant_idx = GIANT_W'(2);
      m.drv_probe.giant_data = {1'b1, g};
      m.drv_probe.giant_check = GIANT_CHECK_W'(m.ecc_check(256'({1'b1, g}), GIANT_DATA_W));
      m.drv_probe_valid = 1'b1;
      m.drv_giant_flips = 0;
      m.drv_giant_entry = g;
      m.drv_giant_usable = c[0];
      m.drv_giant_kept = 1'b1;
      while (m.drv_probe_valid) step();
      drain();
    end
    if (m.n_fixes != 0) m.fail($sformatf("giant word repaired %0d times, expected never", m.n_fixes));

    global_mode = 1'b0;
    ctrl_global_mode = 1'b0;
    m.gm = 1'b0;
    m.ctrl_gm = 1'b0;
    do_fence(op, cycles);
    $display("INFO pbmte: %0d hits, %0d misses", m.n_hits, m.n_misses);
    if (m.n_hits != 5 || m.n_misses != 5) m.fail($sformatf("pbmte: %0d hits %0d misses, expected 5 and 5",
                                                           m.n_hits, m.n_misses));
  endtask

  // Between the CTRL write that sets global mode and the end of its flush, probes still
  // compare the core, but a fill must replace the word of any core for its page. Two
  // cores fill one page in that window, and once global mode takes effect a probe of a
  // third core finds exactly the second word.
  task automatic test_global_switch_fill();
    int init_cycles;
    int cycles;
    ist_entry_t first;
    ist_entry_t second;
    ist_key_t key;
    ist_fence_op_t op;
    bit hit;
    ist_entry_t answer;
    do_reset(init_cycles);
    ctrl_global_mode = 1'b1;
    m.ctrl_gm = 1'b1;
    first = m.plain_entry(38'h12_0000_0042, SZ_4K);
    first.core = 3'd1;
    do_fill(first);
    expect_hit(first, "switch pending, own core");
    second = first;
    second.core = 3'd2;
    second.ppn = first.ppn ^ PPN_W'(5);
    do_fill(second);
    expect_hit(second, "switch pending, second core");
    key = m.key_of(first);
    expect_miss(key, "switch pending, replaced word");

    global_mode = 1'b1;
    m.gm = 1'b1;
    key.core = 3'd3;
    do_probe(key, hit, answer);
    if (!hit || answer != second) m.fail("global mode, one word left for the page");

    global_mode = 1'b0;
    ctrl_global_mode = 1'b0;
    m.gm = 1'b0;
    m.ctrl_gm = 1'b0;
    op = '0;
    do_fence(op, cycles);
  endtask

  // A hart-local local fence removes the entries of the cores it carries and no others.
  // Two cores hold the same page, and each fence names one of them, then both.
  task automatic test_core_fence();
    int init_cycles;
    int cycles;
    ist_entry_t first[2];
    ist_entry_t second[2];
    ist_fence_op_t op;
    do_reset(init_cycles);
    for (int c = 0; c < 2; c++) begin
      first[c] = m.plain_entry(38'h21_0000_0310, SZ_4K);
      first[c].core = 3'(c + 1);
      second[c] = m.plain_entry(38'h21_0000_0520, SZ_4K);
      second[c].core = 3'(c + 1);
      do_fill(first[c]);
      do_fill(second[c]);
    end

    // Address fence of core 1
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = 1'b1;
    op.vpn = first[0].vpn;
    op.by_core = 1'b1;
    op.cores = 8'b0000_0010;
    do_fence(op, cycles);
    expect_miss(m.key_of(first[0]), "address fence, own entry");
    expect_hit(first[1], "address fence, entry of another core");
    expect_hit(second[0], "address fence, another page");

    // ASID sweep of core 2
    op = '0;
    op.kind = FK_VMA;
    op.has_asid = 1'b1;
    op.asid = first[1].asid;
    op.by_core = 1'b1;
    op.cores = 8'b0000_0100;
    do_fence(op, cycles);
    expect_miss(m.key_of(first[1]), "ASID fence, own entry");
    expect_miss(m.key_of(second[1]), "ASID fence, own entry on another page");
    expect_hit(second[0], "ASID fence, entry of another core");

    // Two members, as a merged operation carries them
    do_fill(first[0]);
    do_fill(first[1]);
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = 1'b1;
    op.vpn = first[0].vpn;
    op.by_core = 1'b1;
    op.cores = 8'b0000_0110;
    do_fence(op, cycles);
    expect_miss(m.key_of(first[0]), "merged fence, first member");
    expect_miss(m.key_of(first[1]), "merged fence, second member");
    expect_hit(second[0], "merged fence, another page");

    // Without the core compare every core's entry goes
    do_fill(first[1]);
    op.by_core = 1'b0;
    op.cores = 8'b0000_0010;
    do_fence(op, cycles);
    expect_miss(m.key_of(first[1]), "fence without core compare");
  endtask

  // Slice word of an entry in the documented layout, with its check bits
  function automatic logic [SLICE_CODE_W-1:0] code_of(input ist_entry_t e, input bit valid);
    logic [SLICE_WORD_W-1:0] w;
    w = {valid, 1'b0, e.pbmt_first, e.pbmt_g, e.vpn, e.ppn, e.size, e.leaf_size, e.napot, e.stage, e.s_mode, e.g_mode, e.asid,
         e.glob, e.slot, e.vmid, e.core, e.perm, e.gperm, e.pbmt};
    return {SLICE_CODE_W'(m.ecc_check(256'(w), SLICE_WORD_W)) << SLICE_WORD_W} | SLICE_CODE_W'(w);
  endfunction

  task automatic put_word(input int way, input int set, input logic [SLICE_CODE_W-1:0] code);
    for (int b = 0; b < SLICE_CODE_W; b++) put_cell(way, set, b, code[b]);
  endtask

  // Another 4 KiB entry that lands in the same group and set as e
  function automatic ist_entry_t same_set(input ist_entry_t e, input int skip);
    ist_entry_t c;
    int found;
    found = 0;
    for (int k = 1; k < (1 << 18); k++) begin
      c = e;
      c.vpn = e.vpn + VPN_W'(k);
      c.ppn = e.ppn + 44'(k);
      if (c.vpn == e.vpn || m.place_set(c) != m.place_set(e) || m.place_group(c) != m.place_group(e)) continue;
      if (found == skip) return c;
      found++;
    end
    m.fail("no entry found in the same set");
    return e;
  endfunction

  task automatic expect_stuck_reports(input int count, input bit last_stuck, input string what);
    repeat (4) step();
    if (stuck_reports.size() != count) begin
      m.fail($sformatf("%s: %0d reports of the stuck word, expected %0d", what, stuck_reports.size(), count));
    end else if (count > 0) begin
      ist_err_t e;
      e = stuck_reports[count-1];
      if (!e.corrected || e.stuck != last_stuck || e.array != ARR_SLICE || int'(e.inst) != SLICE_ID)
        m.fail($sformatf("%s: report corrected %0d stuck %0d, expected corrected and stuck %0d", what,
                         e.corrected, e.stuck, last_stuck));
    end
  endtask

  // A stuck bit in one way: the word is used and scrubbed, its error comes back, so it is
  // reported stuck and dropped. Once ist_ras lists the way, fills skip it and lookups and
  // error reports ignore it. With the list full the word keeps being dropped and refilled.
  task automatic test_stuck_retire();
    int init_cycles;
    ist_entry_t x;
    ist_entry_t y;
    ist_entry_t z;
    ist_entry_t others[3];
    logic [SLICE_CODE_W-1:0] y_code;
    logic [SLICE_CODE_W-1:0] seen;
    bit hit;
    ist_entry_t answer;
    int hits;
    do_reset(init_cycles);
    x = m.plain_entry(38'h1a_0000_0023, SZ_4K);
    stuck_set = m.place_set(x);
    stuck_way = 4 * int'(m.place_group(x));
    stuck_bit = 7;  // perm.u, clear in plain entries
    stuck_value = 1'b1;
    stuck_reports.delete();
    stuck_on = 1;

    // An empty slice fills the lowest way of the group
    do_fill(x);
    m.recs[m.recs.size()-1].uncertain = 1;
    expect_hit(x, "stuck word, first read");
    expect_stuck_reports(1, 1'b0, "first read");
    expect_hit(x, "stuck word, read after its scrub");
    expect_stuck_reports(2, 1'b1, "read after the scrub");

    // Playing ist_ras, which lists the word two cycles after the report
    retire[0].valid = 1'b1;
    retire[0].inst = 4'(SLICE_ID);
    retire[0].index = SET_W'(stuck_set);
    retire[0].way = 3'(stuck_way);
    expect_miss(m.key_of(x), "stuck word dropped");
    expect_stuck_reports(2, 1'b1, "retired way reads");

    // The refill goes to another way and reads clean
    do_fill(x);
    expect_hit(x, "refill skips the retired way");
    expect_stuck_reports(2, 1'b1, "refill");

    // A valid word placed in the retired way by hand, with the stuck bit wrong in it,
    // never answers and is never reported
    y = same_set(x, 0);
    y_code = code_of(y, 1'b1);
    put_word(stuck_way, stuck_set, y_code);
    y_code[stuck_bit] = stuck_value;
    expect_miss(m.key_of(y), "word in the retired way");
    expect_stuck_reports(2, 1'b1, "word in the retired way");

    // Fills into the set never choose the retired way
    foreach (others[i]) begin
      others[i] = same_set(x, i + 1);
      do_fill(others[i]);
    end
    foreach (m.recs[i]) m.recs[i].uncertain = 1;
    seen = get_word(stuck_way, stuck_set);
    if (seen != y_code) m.fail("a fill wrote the retired way");
    hits = 0;
    do_probe(m.key_of(x), hit, answer);
    hits += hit;
    foreach (others[i]) begin
      do_probe(m.key_of(others[i]), hit, answer);
      hits += hit;
    end
    $display("INFO %0d of 4 entries held by the three usable ways", hits);
    if (hits > 3) m.fail("more entries held than usable ways");
    if (hits < 2) m.fail("the usable ways hold too few entries");
    expect_miss(m.key_of(y), "word in the retired way, later");
    expect_stuck_reports(2, 1'b1, "fills into the set");

    // A full list: the way stays in use and the stuck word is dropped each time. An
    // invalid word with a corrected error is not reported.
    retire = '0;
    put_word(stuck_way, stuck_set, code_of(y, 1'b0));
    expect_miss(m.key_of(y), "invalid word in the freed way");
    expect_stuck_reports(2, 1'b1, "invalid word in the freed way");
    z = same_set(x, 4);
    for (int round = 0; round < 2; round++) begin
      do_fill(z);
      m.recs[m.recs.size()-1].uncertain = 1;
      expect_hit(z, $sformatf("round %0d, first read", round));
      expect_stuck_reports(3 + 2 * round, 1'b0, "full list, first read");
      expect_hit(z, $sformatf("round %0d, read after the scrub", round));
      expect_stuck_reports(4 + 2 * round, 1'b1, "full list, read after the scrub");
      expect_miss(m.key_of(z), $sformatf("round %0d, dropped", round));
    end
    stuck_on = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sweeps under traffic. The trace below watches S1 from outside: for each group and
  // set, the last cycle in which a fence read it and wrote it, and the cycle of each
  // fill write, and the same for the slot sweep. S1 op codes: 2 blind write, 3 fence
  // write, 4 fence read, 5 fill write, 8 probe, 9 slot sweep write, 10 slot sweep read.
  longint sweep_rd [2][int];
  longint sweep_wr [2][int];
  longint slot_rd  [2][int];
  longint slot_wr  [2][int];
  longint fill_wr_at[int];
  int     trace_probe_reads;

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      case (int'(u_dut.s1_op))
        2, 3: begin
          for (int g = 0; g < 2; g++) begin
            if (u_dut.wr_mask[4*g+:4] != '0 || int'(u_dut.s1_op) == 2) sweep_wr[g][int'(u_dut.wr_addr[g])] = m.cyc;
          end
        end
        4: for (int g = 0; g < 2; g++) sweep_rd[g][int'(u_dut.rd_addr[g])] = m.cyc;
        5: if (m.fill_rec >= 0) fill_wr_at[m.fill_rec] = m.cyc;
        9: begin
          for (int g = 0; g < 2; g++) begin
            if (u_dut.wr_mask[4*g+:4] != '0) slot_wr[g][int'(u_dut.wr_addr[g])] = m.cyc;
          end
        end
        10: for (int g = 0; g < 2; g++) slot_rd[g][int'(u_dut.rd_addr[g])] = m.cyc;
        8: trace_probe_reads++;
        default: ;
      endcase
    end
  end

  function automatic void trace_clear();
    for (int g = 0; g < 2; g++) begin
      sweep_rd[g].delete();
      sweep_wr[g].delete();
      slot_rd[g].delete();
      slot_wr[g].delete();
    end
    fill_wr_at.delete();
    trace_probe_reads = 0;
  endfunction

  // Entries of one ASID spread over the sets: bucket[g][s] lists pages that land in set
  // s of group g
  ist_entry_t bucket[2][int][$];

  task automatic fill_buckets(input int per_set, input logic [15:0] asid);
    ist_entry_t e;
    for (int g = 0; g < 2; g++) for (int s = 0; s < NUM_SETS; s++) bucket[g][s].delete();
    for (int k = 0; k < 400 * NUM_SETS; k++) begin
      e = m.plain_entry(38'h21_0000_0000 + 38'(k * 37), SZ_4K);
      e.asid = asid;
      if (bucket[m.place_group(e)][m.place_set(e)].size() < per_set)
        bucket[m.place_group(e)][m.place_set(e)].push_back(e);
    end
    for (int g = 0; g < 2; g++) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        if (bucket[g][s].size() < per_set) m.fail($sformatf("too few pages for group %0d set %0d", g, s));
      end
    end
  endtask

  function automatic ist_fence_op_t fence_of_kind(input int kind, input ist_entry_t target);
    ist_fence_op_t op;
    op = '0;
    op.kind = FK_VMA;
    case (kind)
      0: begin
        op.has_addr = 1'b1;
        op.vpn = target.vpn;
      end
      1: begin
        op.has_asid = 1'b1;
        op.asid = target.asid;
      end
      2: ;
      3: begin
        op.kind = FK_VVMA;
        op.has_addr = 1'b1;
        op.has_vmid = 1'b1;
        op.vmid = target.vmid;
        op.vpn = target.vpn;
      end
      default: begin
        op.kind = FK_GVMA;
        op.has_addr = 1'b1;
        op.has_vmid = 1'b1;
        op.vmid = target.vmid;
        op.vpn = target.vpn;
      end
    endcase
    return op;
  endfunction

  // Probes offered every cycle during each fence kind. Covered words go, the rest keep
  // hitting through the fence, probes get their share of S1 and the fence its bound.
  // The guest kinds run on a slice with VMID slots. Their fence retires the slot of its
  // VMID and finishes in the next cycle, so every word of that VMID goes, and the words
  // of the other VMID and the host words stay.
  task automatic test_sweep_probes(input int first_kind, input int last_kind);
    int init_cycles;
    ist_entry_t covered[$];
    ist_entry_t kept[$];
    ist_entry_t e;
    ist_fence_op_t op;
    string kind_name[5] = '{"address", "ASID sweep", "blind", "guest address", "G-stage address"};
    int bound[5];
    int share[5];
    int accepted;
    int cycles;
    bit guest;
    // The sweep owns seven S1 cycles in eight, so each of its RAM operations waits for
    // at most one open cycle in seven
    bound[0] = 9;
    bound[1] = (16 * NUM_SETS + 6) / 7 + 4;
    bound[2] = (8 * NUM_SETS + 6) / 7 + 4;
    bound[3] = 1;
    bound[4] = 1;
    share = '{8, 8, 8, 8, 8};
    if ((last_kind >= 3) != SLOTS) m.fail("guest kinds need VMID slots, first-stage kinds none");
    for (int kind = first_kind; kind <= last_kind; kind++) begin
      guest = kind >= 3;
      if (guest) slots_live();
      do_reset(init_cycles);
      covered.delete();
      kept.delete();
      m.pool.delete();
      for (int i = 0; i < 12; i++) begin
        e = m.plain_entry(38'h22_0000_0000 + 38'(i * 4099), SZ_4K);
        e.asid = (i % 3 == 0) ? 16'h66 : 16'h77;
        if (guest && (i % 4 != 3)) begin
          e.stage = (kind == 3) ? STG_VS : STG_G;
          if (kind == 3) e.leaf_size = SZ_2M;
          e.slot = SLOT_W'((i % 4 == 0) ? OLD_SLOT : KEPT_SLOT);
          e.vmid = (i % 4 == 0) ? OLD_VMID : KEPT_VMID;
        end
        do_fill(e);
        if (kind == 2 || (kind == 1 && e.asid == 16'h66) || (kind == 0 && i == 0) ||
            (guest && e.stage != STG_S && e.vmid == OLD_VMID))
          covered.push_back(e);
        else kept.push_back(e);
        m.pool.push_back(e);
      end
      op = fence_of_kind(kind, covered[0]);
      if (kind == 1) op.asid = 16'h66;
      m.k.p_probe = 100;
      m.k.p_fill = 0;
      m.k.p_force = 0;
      m.k.p_res_ready = 100;
      m.k.p_miss_ready = 100;
      @(negedge clk);
      if (!m.drv_probe_valid) m.new_probe();
      drive_defaults();
      start_fence(op);
      #3;
      accepted = m.n_probes;
      cycles = 0;
      while (fence_running && cycles < 8 * NUM_SETS + 100) begin
        traffic(1);
        cycles++;
      end
      accepted = m.n_probes - accepted;
      set_knobs_default();
      drain();
      $display("INFO %s fence under full probe load: %0d cycles, %0d probes taken", kind_name[kind],
               fence_cycles_last, accepted);
      if (fence_running) m.fail($sformatf("%s fence never completes", kind_name[kind]));
      if (fence_cycles_last > bound[kind])
        m.fail($sformatf("%s fence took %0d cycles under probe load, bound %0d", kind_name[kind],
                         fence_cycles_last, bound[kind]));
      if (accepted < int'(fence_cycles_last) / share[kind] - 2)
        m.fail($sformatf("%s fence: %0d probes taken in %0d cycles", kind_name[kind], accepted,
                         fence_cycles_last));
      foreach (covered[i]) expect_miss(m.key_of(covered[i]), $sformatf("%s fence, covered", kind_name[kind]));
      foreach (kept[i]) expect_hit(kept[i], $sformatf("%s fence, not covered", kind_name[kind]));
      if (guest) begin
        finish_slot_sweep();
        check_no_old_words($sformatf("%s fence", kind_name[kind]));
        foreach (kept[i]) expect_hit(kept[i], $sformatf("%s fence, not covered, after the sweep", kind_name[kind]));
      end
    end
  endtask

  // Fills race an ASID sweep. Every set holds a covered word, so the sweep writes every
  // set, and fills of covered pages are aimed at the sets just ahead of it. A fill
  // written before the sweep read its set is swept, a fill written after it stays, and
  // some fills must land between the sweep's read and write of their set.
  task automatic test_sweep_fill_race();
    int init_cycles;
    int cycles;
    int s;
    int g;
    int in_window;
    int kept;
    int swept;
    int rounds;
    int used[2][int];
    int race_rec[$];
    ist_fence_op_t op;
    bit hit;
    ist_entry_t answer;
    ist_entry_t e;
    do_reset(init_cycles);
    fill_buckets(3, 16'h44);
    in_window = 0;
    kept = 0;
    swept = 0;
    rounds = 0;
    while ((in_window < 2 || swept < 2) && rounds < 16) begin
      rounds++;
      for (int gg = 0; gg < 2; gg++) begin
        for (int ss = 0; ss < NUM_SETS; ss++) begin
          do_fill(bucket[gg][ss][0]);
          used[gg][ss] = 0;
        end
      end
      trace_clear();
      race_rec.delete();
      op = '0;
      op.has_asid = 1'b1;
      op.asid = 16'h44;
      m.k.p_probe = 60;
      m.k.p_fill = 0;
      m.k.p_force = 0;
      @(negedge clk);
      drive_defaults();
      start_fence(op);
      #3;
      cycles = 0;
      while (fence_running && cycles < 8 * NUM_SETS + 100) begin
        if (!m.drv_fill_valid && m.fill_rec < 0 && u_dut.u_fence.fence_active_r) begin
          s = int'(u_dut.u_fence.fence_idx_r) + int'(m.rnd_below(9));
          g = int'(m.rnd_below(2));
          if (s < NUM_SETS && used[g][s] < 2) begin
            used[g][s]++;
            m.drv_fill = bucket[g][s][used[g][s]];
            m.drv_fill_valid = 1'b1;
            race_rec.push_back(m.recs.size());
          end
        end
        traffic(1);
        cycles++;
      end
      set_knobs_default();
      drain();
      foreach (race_rec[i]) begin
        int r;
        longint read_at;
        longint write_at;
        r = race_rec[i];
        e = m.recs[r].e;
        g = int'(m.recs[r].group);
        s = m.recs[r].set;
        if (!fill_wr_at.exists(r) || !sweep_rd[g].exists(s) || !sweep_wr[g].exists(s)) begin
          m.fail($sformatf("race fill %0d: no trace of its write or of the sweep of its set", i));
          continue;
        end
        read_at = sweep_rd[g][s];
        write_at = sweep_wr[g][s];
        do_probe(m.key_of(e), hit, answer);
        if (fill_wr_at[r] > read_at) begin
          kept++;
          if (fill_wr_at[r] < write_at) in_window++;
          if (!hit || answer != e)
            m.fail($sformatf("fill written at %0d after the sweep read set %0d at %0d is gone", fill_wr_at[r], s,
                             read_at));
        end else begin
          swept++;
          if (hit)
            m.fail($sformatf("fill written at %0d before the sweep read set %0d at %0d survives", fill_wr_at[r], s,
                             read_at));
        end
      end
    end
    $display("INFO %0d rounds: %0d racing fills written before the sweep's read, %0d after it, %0d of those before its write",
             rounds, swept, kept, in_window);
    if (in_window < 2) m.fail("too few fills landed between the sweep's read and write of their set");
    if (swept < 2) m.fail("too few racing fills were swept");
  endtask

  // A scrub or drop races the sweep's read and write of the same set. A probe reads an
  // injected word at a chosen distance ahead of the sweep. The word is reported once,
  // a covered word is gone afterwards and an uncovered corrected word stays.
  task automatic test_sweep_repair_race();
    int init_cycles;
    int distance;
    bit two;
    bit fenced;
    int s;
    int g;
    int raced;
    int reports;
    longint probe_at;
    ist_entry_t x;
    ist_entry_t filler;
    ist_fence_op_t op;
    raced = 0;
    for (int trial = 0; trial < 24; trial++) begin
      distance = trial % 6 - 1;
      two = (trial / 6) % 2;
      fenced = trial < 12;
      do_reset(init_cycles);
      trace_clear();
      x = m.plain_entry(38'h23_0000_0000 + 38'(trial * 8191), SZ_4K);
      x.asid = fenced ? 16'h44 : 16'h55;
      s = m.place_set(x);
      g = int'(m.place_group(x));
      // A covered word in every set before it, so that the sweep writes as it goes
      for (int k = 0; k < 64 * NUM_SETS; k++) begin
        filler = m.plain_entry(38'h24_0000_0000 + 38'(k * 37), SZ_4K);
        filler.asid = 16'h44;
        if (m.place_set(filler) < s && m.place_group(filler) == m.place_group(x)) do_fill(filler);
        if (m.n_fills > s) break;
      end
      arm_injection(two);
      do_fill(x);
      if (!(m.recs[m.recs.size()-1].flipped || m.recs[m.recs.size()-1].broken))
        m.fail("injection not taken by the fill");
      reports = m.n_reports;
      op = '0;
      op.has_asid = 1'b1;
      op.asid = 16'h44;
      @(negedge clk);
      drive_defaults();
      start_fence(op);
      #3;
      probe_at = -1;
      while (fence_running) begin
        if (probe_at < 0 && u_dut.u_fence.fence_active_r && int'(u_dut.u_fence.fence_idx_r) >= s - distance) begin
          m.drv_probe = '0;
          m.drv_probe.probe.port = PORT_W'(m.next_mq >> MQ_W);
          m.drv_probe.probe.mq = MQ_W'(m.next_mq);
          m.next_mq = (m.next_mq + 1) % 128;
          m.drv_probe.probe.key = m.key_of(x);
          m.drv_probe_valid = 1'b1;
          m.drv_giant_usable = 0;
          m.drv_giant_flips = 0;
          probe_at = m.cyc;
        end
        step();
        if (m.cyc - fence_t_start > 8 * NUM_SETS + 100) begin
          m.fail("fence never completes");
          break;
        end
      end
      drain();
      repeat (4) step();
      // The probe read lies between the sweep's read and write of the set, or its
      // scrub or drop was still queued when the sweep read the set
      if (sweep_rd[g].exists(s) && sweep_wr[g].exists(s) && probe_at >= 0 &&
          probe_at + 3 >= sweep_rd[g][s] && probe_at <= sweep_wr[g][s])
        raced++;
      if (fenced || two) expect_miss(m.key_of(x), $sformatf("trial %0d after the sweep", trial));
      else expect_hit(x, $sformatf("trial %0d, uncovered corrected word", trial));
      repeat (4) step();
      if (m.n_reports - reports != 1)
        m.fail($sformatf("trial %0d: %0d error reports, expected 1", trial, m.n_reports - reports));
    end
    $display("INFO %0d of 24 trials put the probe's read or repair inside the sweep's window", raced);
    if (raced == 0) m.fail("no trial raced the sweep");
  endtask

  // An address fence meets back-to-back probes of a word with a corrected error. A probe
  // that reads the word after the fence read it, while the fence write is still queued,
  // leaves the error to that write, so each trial reports the error exactly once. The
  // probes start at a later cycle in each trial.
  task automatic test_fence_queued_error();
    int init_cycles;
    int s;
    int g;
    int raced;
    int reports;
    int since;
    longint probe_reads[$];
    ist_entry_t x;
    ist_fence_op_t op;
    raced = 0;
    for (int trial = 0; trial < 10; trial++) begin
      do_reset(init_cycles);
      trace_clear();
      x = m.plain_entry(38'h25_0000_0000 + 38'(trial * 4099), SZ_4K);
      s = m.place_set(x);
      g = int'(m.place_group(x));
      arm_injection(0);
      do_fill(x);
      if (!m.recs[m.recs.size()-1].flipped) m.fail("single-bit injection not taken by the fill");
      reports = m.n_reports;

      op = '0;
      op.kind = FK_VMA;
      op.has_addr = 1'b1;
      op.vpn = x.vpn;
      @(negedge clk);
      drive_defaults();
      start_fence(op);
      #3;

      since = 0;
      probe_reads.delete();
      while (fence_running) begin
        if (since >= trial && since < trial + 6 && !m.drv_probe_valid) begin
          m.drv_probe = '0;
          m.drv_probe.probe.port = PORT_W'(m.next_mq >> MQ_W);
          m.drv_probe.probe.mq = MQ_W'(m.next_mq);
          m.next_mq = (m.next_mq + 1) % 128;
          m.drv_probe.probe.key = m.key_of(x);
          m.drv_probe_valid = 1'b1;
          m.drv_giant_usable = 0;
          m.drv_giant_flips = 0;
        end
        step();
        if (int'(u_dut.s1_op) == 8) probe_reads.push_back(m.cyc);
        since++;
        if (m.cyc - fence_t_start > 8 * NUM_SETS + 100) begin
          m.fail("fence never completes");
          break;
        end
      end
      drain();
      repeat (4) step();

      // A probe raced when its S3, two cycles after its read, came before the fence write
      if (sweep_rd[g].exists(s) && sweep_wr[g].exists(s)) begin
        foreach (probe_reads[i]) begin
          if (probe_reads[i] > sweep_rd[g][s] && probe_reads[i] + 2 < sweep_wr[g][s]) begin
            raced++;
            break;
          end
        end
      end
      expect_miss(m.key_of(x), $sformatf("trial %0d after the fence", trial));
      repeat (4) step();
      if (m.n_reports - reports != 1)
        m.fail($sformatf("trial %0d: %0d error reports, expected 1", trial, m.n_reports - reports));
    end
    $display("INFO %0d of 10 trials read the word while its fence write was queued", raced);
    if (raced == 0) m.fail("no probe read the word while its fence write was queued");
  endtask

  // A guest address fence leaves no 4 KiB piece of a VS 2 MiB leaf, while probes run.
  // The pieces sit in the sets of other addresses, and the fence retires the slot of
  // their VMID. A piece of another VMID in the same region and a host page at the same
  // address stay.
  task automatic test_split_superpage_fence();
    int init_cycles;
    int cycles;
    ist_entry_t piece;
    ist_entry_t pieces[$];
    ist_entry_t other;
    ist_entry_t host;
    ist_fence_op_t op;
    if (!SLOTS) m.fail("test needs a slice with VMID slots");
    slots_live();
    do_reset(init_cycles);
    for (int i = 0; i < 24; i++) begin
      piece = guest_entry(m.plain_entry(38'h25_0000_0000 + 38'(i * 21), SZ_4K), OLD_SLOT, OLD_VMID);
      piece.leaf_size = SZ_2M;
      piece.ppn = piece.ppn + 44'(i);
      do_fill(piece);
      pieces.push_back(piece);
      m.pool.push_back(piece);
    end
    other = guest_entry(pieces[3], KEPT_SLOT, KEPT_VMID);
    other.ppn = other.ppn + 44'h100;
    do_fill(other);
    host = pieces[5];
    host.stage = STG_S;
    host.slot = '0;
    host.vmid = '0;
    host.leaf_size = SZ_4K;
    do_fill(host);
    m.pool.push_back(other);
    m.pool.push_back(host);
    op = '0;
    op.kind = FK_VVMA;
    op.has_addr = 1'b1;
    op.has_vmid = 1'b1;
    op.vmid = OLD_VMID;
    op.vpn = pieces[0].vpn + VPN_W'(300);
    m.k.p_probe = 90;
    m.k.p_fill = 0;
    m.k.p_force = 0;
    @(negedge clk);
    drive_defaults();
    start_fence(op);
    #3;
    cycles = 0;
    while (fence_running && cycles < 8 * NUM_SETS + 100) begin
      traffic(1);
      cycles++;
    end
    set_knobs_default();
    drain();
    if (fence_cycles_last != 1) m.fail($sformatf("guest fence took %0d cycles", fence_cycles_last));
    foreach (pieces[i]) expect_miss(m.key_of(pieces[i]), $sformatf("piece %0d of the fenced 2 MiB leaf", i));
    expect_hit(other, "piece of another VMID in the same region");
    expect_hit(host, "host page at the same address");
    finish_slot_sweep();
    check_no_old_words("split superpage fence");
    expect_hit(other, "piece of another VMID after the sweep");
    expect_hit(host, "host page after the sweep");
  endtask

  // A guest fence of one VMID retires its slot. The words of that VMID go in the next
  // cycle, and the words of another VMID and the host word at the same address stay.
  task automatic test_vmid_fence();
    int init_cycles;
    int cycles;
    ist_entry_t fenced;
    ist_entry_t kept;
    ist_entry_t host;
    ist_fence_op_t op;
    string kind_name[3] = '{"VVMA address", "VVMA ASID", "GVMA address"};
    if (!SLOTS) m.fail("test needs a slice with VMID slots");
    for (int kind = 0; kind < 3; kind++) begin
      slots_live();
      do_reset(init_cycles);
      host = m.plain_entry(38'h31_0000_0000 + 38'(kind * 8195), SZ_4K);
      fenced = guest_entry(host, OLD_SLOT, OLD_VMID);
      if (kind == 2) fenced.stage = STG_G;
      fenced.ppn = fenced.ppn + 44'h100;
      kept = guest_entry(fenced, KEPT_SLOT, KEPT_VMID);
      kept.stage = fenced.stage;
      kept.ppn = kept.ppn + 44'h100;
      do_fill(fenced);
      do_fill(kept);
      do_fill(host);
      expect_hit(fenced, $sformatf("%s: fenced VMID before the fence", kind_name[kind]));
      expect_hit(kept, $sformatf("%s: other VMID before the fence", kind_name[kind]));
      expect_hit(host, $sformatf("%s: host word before the fence", kind_name[kind]));

      op = '0;
      op.kind = (kind == 2) ? FK_GVMA : FK_VVMA;
      op.has_vmid = 1'b1;
      op.vmid = fenced.vmid;
      op.has_addr = kind != 1;
      op.vpn = fenced.vpn;
      op.has_asid = kind == 1;
      op.asid = fenced.asid;
      do_fence(op, cycles);
      if (cycles != 1) m.fail($sformatf("%s: guest fence took %0d cycles", kind_name[kind], cycles));

      expect_miss(m.key_of(fenced), $sformatf("%s: fenced VMID", kind_name[kind]));
      expect_hit(kept, $sformatf("%s: other VMID at the same address", kind_name[kind]));
      expect_hit(host, $sformatf("%s: host word at the same address", kind_name[kind]));
      finish_slot_sweep();
      check_no_old_words(kind_name[kind]);
      expect_hit(kept, $sformatf("%s: other VMID after the sweep", kind_name[kind]));
    end
  endtask

  // The native build's slice has no VMID slots and holds no guest words, so a guest fence
  // of every form finishes in the next cycle, writes nothing and leaves every host word.
  // Each fence names the address and ASID of a host word that a first-stage fence would
  // remove, and the hits after a broadcast carry the count that it stepped.
  task automatic test_guest_fence_no_slots();
    int init_cycles;
    int cycles;
    ist_entry_t host[$];
    ist_entry_t e;
    ist_fence_op_t op;
    logic [SLICE_CODE_W-1:0] snapshot[8][NUM_SETS];
    if (SLOTS) m.fail("test needs a slice without VMID slots");
    do_reset(init_cycles);
    for (int i = 0; i < 24; i++) begin
      e = m.plain_entry(38'h28_0000_0000 + 38'(i * 4099), (i % 4 == 3) ? SZ_2M : SZ_4K);
      e.asid = (i % 2 == 0) ? 16'h66 : 16'h77;
      e.glob = i % 5 == 0;
      do_fill(e);
      host.push_back(e);
    end
    foreach (host[i]) expect_hit(host[i], $sformatf("host word %0d before the fences", i));
    for (int form = 0; form < 16; form++) begin
      op = '0;
      op.kind = form[0] ? FK_GVMA : FK_VVMA;
      op.has_addr = form[1];
      op.vpn = host[form].vpn;
      op.has_asid = form[2] && (op.kind == FK_VVMA);
      op.asid = host[form].asid;
      op.has_vmid = form[3];
      op.broadcast = form[0] ^ form[3];
      for (int way = 0; way < 8; way++) for (int set = 0; set < NUM_SETS; set++) snapshot[way][set] = get_word(way, set);
      do_fence(op, cycles);
      if (cycles != 1) m.fail($sformatf("guest fence form %0d took %0d cycles without slots", form, cycles));
      for (int way = 0; way < 8; way++) begin
        for (int set = 0; set < NUM_SETS; set++) begin
          if (get_word(way, set) != snapshot[way][set])
            m.fail($sformatf("guest fence form %0d changed way %0d set %0d", form, way, set));
        end
      end
      foreach (host[i]) expect_hit(host[i], $sformatf("host word %0d after guest fence form %0d", i, form));
    end
  endtask

  // ---------------------------------------------------------------------------
  // VMID slots, on a build with SLOTS set. A retired slot is swept and then given to its
  // VMID again, which brings back any word of it that the sweep left behind.

  function automatic ist_entry_t guest_entry(input ist_entry_t e, input int slot, input logic [VMID_W-1:0] vmid);
    e.stage = STG_VS;
    e.slot = SLOT_W'(slot);
    e.vmid = vmid;
    return e;
  endfunction

  function automatic void slots_live();
    slot_view = '0;
    slot_view.live[OLD_SLOT] = 1'b1;
    slot_view.vmid[OLD_SLOT] = OLD_VMID;
    slot_view.live[KEPT_SLOT] = 1'b1;
    slot_view.vmid[KEPT_SLOT] = KEPT_VMID;
    sweep_pending = '0;
  endfunction

  // Called right after a falling edge: the slot is dead from this cycle on, for the
  // model as for the slice
  function automatic void retire_old_slot();
    slot_view.live[OLD_SLOT] = 1'b0;
    sweep_pending[OLD_SLOT] = 1'b1;
    foreach (m.recs[i]) begin
      if (m.recs[i].e.stage != STG_S && int'(m.recs[i].e.slot) == OLD_SLOT && m.rec_alive(i))
        m.recs[i].t_dead = m.cyc;
    end
  endfunction

  // A guest fence retires the slot of its VMID, or every live slot when it names none.
  // The slice compares the slot in S3, so a probe taken before the retirement may miss.
  function automatic void retire_fenced_slots(input ist_fence_op_t op);
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      if (slot_view.live[i] && (!op.has_vmid || slot_view.vmid[i] == op.vmid)) begin
        slot_view.live[i] = 1'b0;
        sweep_pending[i] = 1'b1;
        foreach (m.recs[r]) begin
          if (m.recs[r].e.stage != STG_S && int'(m.recs[r].e.slot) == i && m.rec_alive(r)) begin
            m.recs[r].t_dead = m.cyc;
            m.recs[r].uncertain = 1;
          end
        end
      end
    end
  endfunction

  // Steps until the slice reports the pass over the retired slot done
  task automatic finish_slot_sweep();
    int cycles;
    cycles = 0;
    while (!(sweep_done && rst_n)) begin
      step();
      cycles++;
      if (cycles > 20 * NUM_SETS + 200) begin
        m.fail("slot sweep never completes");
        break;
      end
    end
    sweep_pending = '0;
  endtask

  // No valid guest word of the retired slot may be left in the array
  task automatic check_no_old_words(input string what);
    ist_slice_pkg::ist_slice_word_t w;
    for (int way = 0; way < 8; way++) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        w = ist_slice_pkg::ist_slice_word_t'(get_word(way, set)[SLICE_WORD_W-1:0]);
        if (w.valid && w.stage != STG_S && int'(w.slot) == OLD_SLOT)
          m.fail($sformatf("%s: way %0d set %0d holds a word of the swept slot", what, way, set));
      end
    end
  endtask

  // Give the slot back to its VMID and look for the retired words
  task automatic reuse_old_slot(input ist_entry_t gone[$], input ist_entry_t kept, input string what);
    @(negedge clk);
    drive_defaults();
    slot_view.live[OLD_SLOT] = 1'b1;
    #3;
    check_no_old_words(what);
    foreach (gone[i]) expect_miss(m.key_of(gone[i]), $sformatf("%s, word %0d of the reused slot", what, i));
    expect_hit(kept, $sformatf("%s, word of the live slot", what));
  endtask

  // A scrub or drop of a word of the retired slot races the slot sweep's read and write
  // of its set. The probe misses, because the slot is dead, but its read still reports
  // the error and queues the repair. Written back after the sweep has passed the set,
  // the corrected word would hit again once the slot is reused.
  task automatic test_slot_repair_race();
    int init_cycles;
    int distance;
    int s;
    int g;
    int raced;
    int cycles;
    longint probe_at;
    ist_entry_t x;
    ist_entry_t kept;
    ist_entry_t gone[$];
    raced = 0;
    for (int trial = 0; trial < 24; trial++) begin
      distance = trial % 8 - 2;
      slots_live();
      do_reset(init_cycles);
      trace_clear();
      x = guest_entry(m.plain_entry(38'h26_0000_0000 + 38'(trial * 8191), SZ_4K), OLD_SLOT, OLD_VMID);
      s = m.place_set(x);
      g = int'(m.place_group(x));
      kept = guest_entry(same_set(x, 0), KEPT_SLOT, KEPT_VMID);
      do_fill(kept);
      arm_injection(trial >= 16);
      do_fill(x);
      if (!(m.recs[m.recs.size()-1].flipped || m.recs[m.recs.size()-1].broken))
        m.fail("injection not taken by the fill");

      @(negedge clk);
      drive_defaults();
      retire_old_slot();
      #3;
      probe_at = -1;
      cycles = 0;
      while (!sweep_done) begin
        if (probe_at < 0 && !m.drv_probe_valid && u_dut.u_sweep.sweep_active_r &&
            int'(u_dut.u_sweep.sweep_idx_r) >= s - distance) begin
          m.drv_probe = '0;
          m.drv_probe.probe.port = PORT_W'(m.next_mq >> MQ_W);
          m.drv_probe.probe.mq = MQ_W'(m.next_mq);
          m.next_mq = (m.next_mq + 1) % 128;
          m.drv_probe.probe.key = m.key_of(x);
          m.drv_probe_valid = 1'b1;
          m.drv_giant_usable = 0;
          m.drv_giant_flips = 0;
          probe_at = 0;
        end
        step();
        if (probe_at == 0 && !m.drv_probe_valid) probe_at = m.cyc;
        cycles++;
        if (cycles > 20 * NUM_SETS + 200) begin
          m.fail("slot sweep never completes");
          break;
        end
      end
      sweep_pending = '0;
      drain();
      repeat (4) step();

      // The probe read the set between the sweep's read and write, or its repair was
      // still queued when the sweep read the set
      if (probe_at > 0 && slot_rd[g].exists(s) && slot_wr[g].exists(s) && probe_at + 3 >= slot_rd[g][s] &&
          probe_at <= slot_wr[g][s])
        raced++;
      gone.delete();
      gone.push_back(x);
      reuse_old_slot(gone, kept, $sformatf("repair trial %0d", trial));
    end
    $display("INFO %0d of 24 trials put the probe's read or repair inside the slot sweep's window", raced);
    if (raced == 0) m.fail("no trial raced the slot sweep");
  endtask

  // A fill of the slot races its retirement and the sweep that follows. The fill
  // replaces a word of its own page that carries a corrected error, so the fill's read
  // queues a scrub that its write must cancel. A fill written after the retirement must
  // leave no live word, even where the sweep has already read its set.
  task automatic test_slot_fill_race();
    int init_cycles;
    int delay;
    int early;
    int late;
    int cycles;
    longint retired_at;
    ist_entry_t x;
    ist_entry_t f;
    ist_entry_t kept;
    ist_entry_t gone[$];
    int rec;
    early = 0;
    late = 0;
    for (int trial = 0; trial < 16; trial++) begin
      delay = trial % 8;
      slots_live();
      do_reset(init_cycles);
      trace_clear();
      // A page in set 0, which the sweep reads first
      x = m.plain_entry(38'h27_0000_0000 + 38'(trial * 4099), SZ_4K);
      for (int k = 0; k < 4096 && m.place_set(x) != 0; k++) x.vpn = x.vpn + 1'b1;
      x = guest_entry(x, OLD_SLOT, OLD_VMID);
      kept = guest_entry(same_set(x, 0), KEPT_SLOT, KEPT_VMID);
      do_fill(kept);
      arm_injection(0);
      do_fill(x);
      f = x;
      f.ppn = x.ppn + 44'h200;

      m.drv_fill = f;
      m.drv_fill_valid = 1'b1;
      while (m.drv_fill_valid) step();
      rec = m.recs.size() - 1;
      repeat (delay) step();
      @(negedge clk);
      drive_defaults();
      retire_old_slot();
      retired_at = m.cyc;
      #3;
      cycles = 0;
      while (!sweep_done) begin
        step();
        cycles++;
        if (cycles > 20 * NUM_SETS + 200) begin
          m.fail("slot sweep never completes");
          break;
        end
      end
      sweep_pending = '0;
      drain();
      repeat (4) step();

      if (!fill_wr_at.exists(rec)) m.fail($sformatf("fill trial %0d: no trace of the fill's write", trial));
      else if (fill_wr_at[rec] >= retired_at) late++;
      else early++;
      gone.delete();
      gone.push_back(x);
      gone.push_back(f);
      reuse_old_slot(gone, kept, $sformatf("fill trial %0d", trial));
    end
    $display("INFO %0d fills written before the retirement, %0d after it", early, late);
    if (early < 2 || late < 2) m.fail("too few fills on each side of the retirement");
  endtask

  // Reset with probes, a fill and a fence in flight
  task automatic test_reset_mid();
    int init_cycles;
    do_reset(init_cycles);
    m.k.p_fence = 2;
    traffic(300);
    if (!m.drv_fill_valid && m.fill_rec < 0) begin
      m.drv_fill = m.random_entry();
      m.drv_fill_valid = 1'b1;
    end
    step();
    if (!fence_running) start_fence(m.random_fence());
    step();
    probe_at_init = 1;
    do_reset(init_cycles);
    probe_at_init = 0;
    if (init_cycles < NUM_SETS) m.fail("initialization after mid-traffic reset too short");
    m.k.p_fence = 1;
    traffic(600);
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    m.rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed) * 64'h1000_0001;
    m.errors = 0;
    m.cyc = 0;
    m.fill_rec = -1;
    m.next_mq = 0;
    m.drv_probe_valid = 0;
    m.drv_fill_valid = 0;
    m.drv_probe = '0;
    m.drv_fill = '0;
    inj = '0;
    retire = '0;
    slot_view = '0;
    sweep_pending = '0;
    inj_pending = 0;
    fence_running = 0;
    retire_due = 0;
    probe_at_init = 0;
    fence_op = '0;
    fence_start = 0;
    global_mode = 1'b0;
    ctrl_global_mode = 1'b0;
    m.gm = 1'b0;
    m.ctrl_gm = 1'b0;
    rst_n = 1'b0;
    set_knobs_default();
    drive_defaults();
    case (test_name)
      "init_probe": test_init_probe();
      "fill_fence": test_fill_fence();
      "scrub_cancel": test_scrub_cancel();
      "drop": test_drop();
      "scrub_once": test_scrub_once();
      "giant": test_giant();
      "napot": test_napot();
      "4k_2m": test_4k_2m();
      "fence_timing": test_fence_timing();
      "overlap": test_overlap();
      "evict": test_evict();
      "global_mode": test_global_mode();
      "global_switch_fill": test_global_switch_fill();
      "pbmte": test_pbmte();
      "core_fence": test_core_fence();
      "reset_mid": test_reset_mid();
      "stuck_retire": test_stuck_retire();
      "slice_fence_behind_fill": test_slice_fence_behind_fill();
      "slice_fills_back_to_back": test_slice_fills_back_to_back();
      "slice_scrub_behind_fill": test_slice_scrub_behind_fill();
      "slice_outcome_queue_full": test_slice_outcome_queue_full();
      "sweep_probes": test_sweep_probes(0, 2);
      "guest_fence_probes": test_sweep_probes(3, 4);
      "guest_fence_no_slots": test_guest_fence_no_slots();
      "sweep_fill_race": test_sweep_fill_race();
      "sweep_repair_race": test_sweep_repair_race();
      "fence_queued_error": test_fence_queued_error();
      "split_superpage_fence": test_split_superpage_fence();
      "vmid_fence": test_vmid_fence();
      "slot_repair_race": test_slot_repair_race();
      "slot_fill_race": test_slot_fill_race();
      "random": test_random(20000, 0);
      "random_pbmt": begin
        m.k.pbmt_flags = 1;
        test_random(20000, 0);
      end
      "random_reset": test_random(20000, 1);
      default: m.fail({"unknown test ", test_name});
    endcase
    drain();
    if (m.pend.size() != 0) m.fail($sformatf("%0d probes never answered", m.pend.size()));
    if (m.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d m.errors)", test_name, m.errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR watchdog expired");
    $display("FAIL %s (watchdog)", test_name);
    $finish;
  end

endmodule
