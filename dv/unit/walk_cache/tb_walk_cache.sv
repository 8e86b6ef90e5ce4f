// ist_walk_cache unit testbench
module tb_walk_cache;
  import ist_pkg::*;

  localparam int ENTRIES = 32;
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int FENCE_BOUND = 64;
  localparam longint unsigned SEED = 64'hc0ff_ee00_0bad_f00d;

  // Codeword of one entry, numbered from bit 0 of the data word: ppn 43:0, level 45:44,
  // core 48:46, vmid 62:49, asid 78:63, s_mode 79, stage 81:80, page number bits 49:21 at
  // 110:82, valid 111, then eight check bits 119:112 (Hamming 118:112, overall parity 119).
  localparam int BIT_PPN = 0;
  localparam int BIT_LEVEL = 44;
  localparam int BIT_CORE = 46;
  localparam int BIT_VMID = 49;
  localparam int BIT_ASID = 63;
  localparam int BIT_VPN = 82;
  localparam int DATA_BITS = 112;
  localparam int HAM_BITS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic global_mode;
  logic lookup_valid;
  ist_wc_lookup_t lookup;
  logic result_valid;
  ist_wc_result_t result;
  logic fill_valid;
  ist_wc_fill_t fill;
  logic fence_start;
  ist_fence_op_t fence_op;
  logic fence_done;
  ist_err_t err;
  ist_inj_t inj;
  logic inj_taken;

  always #5 clk = ~clk;

  ist_walk_cache #(
      .S1_ENTRIES(ENTRIES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_global_mode(global_mode),
      .i_lookup_valid(lookup_valid),
      .i_lookup(lookup),
      .o_result_valid(result_valid),
      .o_result(result),
      .i_fill_valid(fill_valid),
      .i_fill(fill),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .i_retire('0),
      .o_err(err),
      .i_inj(inj),
      .o_inj_taken(inj_taken)
  );

  // Random numbers (xorshift64*)
  longint unsigned rng_state = SEED;

  // Model of the cached table addresses
  typedef struct {
    logic [28:0]        tag;       // page number bits 49:21, cleared below the level
    ist_stage_e         stage;
    logic               s_mode;
    logic [ASID_W-1:0]  asid;
    logic [VMID_W-1:0]  vmid;
    logic [CORE_W-1:0]  core;
    logic [LEVEL_W-1:0] level;
    logic [PPN_W-1:0]   ppn;
    bit                 definite;  // certainly present, else it may have been replaced or dropped
  } m_entry_t;

  m_entry_t model[$];
  int ghosts;  // words with injected errors that may hold a slot of their own
  bit mark_injected;  // random injection: injected entries become uncertain

  // Expected answer of a lookup: acceptable (level, ppn) pairs, no deeper than the
  // deepest entry that is certainly present, and a miss only when none is
  typedef struct {
    bit valid;
    logic [WALK_W-1:0] walk;
    int bound;
    logic [LEVEL_W+PPN_W-1:0] ok_list[$];
    string what;
  } expect_t;

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  int checks = 0;
  string test_name = "";
  string selected = "";  // +test, empty for every test
  longint cycle = 0;
  int hits_seen;
  int misses_seen;

  // Observed side channels
  ist_err_t err_log[$];
  int inj_pulses;
  bit auto_disarm;
  int done_pulses;
  bit fence_busy;
  // The cache registers a fill and writes it in the next cycle; a fence in either cycle drops it
  bit stage_valid;
  ist_wc_fill_t stage_fill;
  longint fence_started;
  bit last_hit;
  logic [LEVEL_W-1:0] last_level;
  logic [PPN_W-1:0] last_ppn;

  expect_t pipe[2];

  // Tasks and functions are static methods of a class, so that Verilator compiles each one
  // as its own C++ function instead of inlining all of them into the process that calls them
  class bench;
    static function automatic longint unsigned rand64();
      rng_state ^= rng_state >> 12;
      rng_state ^= rng_state << 25;
      rng_state ^= rng_state >> 27;
      return rng_state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    static function automatic int unsigned rand_below(int unsigned n);
      return int'(rand64() % longint'(n));
    endfunction

    // SEC-DED syndromes: data bit d sits at the d-th codeword position that is not a power
    // of two, and the syndrome is {overall parity, Hamming syndrome}
    static function automatic int data_pos(int d);
      int pos;
      int seen;
      pos  = 0;
      seen = -1;
      while (seen < d) begin
        pos++;
        if ((pos & (pos - 1)) != 0) seen++;
      end
      return pos;
    endfunction

    static function automatic int bit_pos(int b);
      if (b < DATA_BITS) return data_pos(b);
      if (b - DATA_BITS < HAM_BITS) return 1 << (b - DATA_BITS);
      return 0;
    endfunction

    static function automatic logic [SYN_W-1:0] single_syndrome(int b);
      return SYN_W'((1 << HAM_BITS) | bit_pos(b));
    endfunction

    static function automatic logic [SYN_W-1:0] double_syndrome(int b0, int b1);
      return SYN_W'(bit_pos(b0) ^ bit_pos(b1));
    endfunction

    static function automatic logic [28:0] level_tag(logic [VPN_W-1:0] vpn, int level);
      logic [28:0] t;
      t = vpn[37:9];
      return t & (29'h1FFF_FFFF << (9 * level));
    endfunction

    static function automatic int model_find(logic [28:0] tag, ist_stage_e stage, logic s_mode, logic [ASID_W-1:0] asid,
                                      logic [VMID_W-1:0] vmid, logic [CORE_W-1:0] core, int level);
      foreach (model[i]) begin
        if (model[i].tag == tag && model[i].stage == stage && model[i].s_mode == s_mode && model[i].asid == asid &&
            model[i].vmid == vmid && model[i].core == core && int'(model[i].level) == level)
          return i;
      end
      return -1;
    endfunction

    static function automatic bit model_matches(m_entry_t e, ist_wc_lookup_t k, bit global_flag);
      return (e.tag == level_tag(k.vpn, int'(e.level))) && e.stage == k.stage && e.s_mode == k.s_mode &&
          e.asid == k.asid && e.vmid == k.vmid && (global_flag || e.core == k.core);
    endfunction

    // A fill replaces a matching entry, else takes a free one, else evicts some other entry
    static function automatic int model_fill(ist_wc_fill_t f, bit injected);
      int idx;
      idx = model_find(level_tag(f.vpn, int'(f.level)), f.stage, f.s_mode, f.asid, f.vmid, f.core, int'(f.level));
      if (idx < 0) begin
        m_entry_t e;
        e.tag = level_tag(f.vpn, int'(f.level));
        e.stage = f.stage;
        e.s_mode = f.s_mode;
        e.asid = f.asid;
        e.vmid = f.vmid;
        e.core = f.core;
        e.level = f.level;
        model.push_back(e);
        idx = model.size() - 1;
      end
      model[idx].ppn = f.ppn;
      model[idx].definite = 1'b1;
      if (model.size() + ghosts > ENTRIES) begin
        foreach (model[i]) if (i != idx) model[i].definite = 1'b0;
      end
      if (injected) begin
        ghosts++;
        if (mark_injected) model[idx].definite = 1'b0;
      end
      return idx;
    endfunction

    static function automatic bit model_covers(m_entry_t e, ist_fence_op_t op);
      bit asid_ok;
      bit vmid_ok;
      asid_ok = !op.has_asid || e.asid == op.asid;
      vmid_ok = !op.has_vmid || e.vmid == op.vmid;
      if (op.has_addr) return 1'b0;
      case (op.kind)
        FK_VMA:  return e.stage == STG_S && asid_ok;
        FK_VVMA: return (e.stage == STG_VS || e.stage == STG_VSG) && asid_ok && vmid_ok;
        default: return 1'b0;
      endcase
    endfunction

    static function automatic void model_fence(ist_fence_op_t op);
      for (int i = model.size() - 1; i >= 0; i--) begin
        if (model_covers(model[i], op)) model.delete(i);
      end
    endfunction

    static function automatic expect_t model_lookup(ist_wc_lookup_t k, bit global_flag, string what);
      expect_t x;
      x.valid = 1'b1;
      x.walk  = k.walk;
      x.bound = 4;
      x.what  = what;
      foreach (model[i]) begin
        if (model_matches(model[i], k, global_flag)) begin
          x.ok_list.push_back({model[i].level, model[i].ppn});
          if (model[i].definite && int'(model[i].level) < x.bound) x.bound = int'(model[i].level);
        end
      end
      return x;
    endfunction

    static task automatic check(bit cond, string what);
      checks++;
      if (!cond) begin
        errors++;
        if (errors <= 10) $display("  FAIL %s: %s (cycle %0d)", test_name, what, cycle);
      end
    endtask

    static task automatic begin_test(string name);
      test_name = name;
      errors = 0;
      checks = 0;

      // Each test draws from its own seed, so that it sees the same numbers alone as in
      // the whole run
      rng_state = SEED;
      foreach (name[i]) rng_state = rng_state * 64'd131 + longint'(name[i]);
      if (rng_state == 0) rng_state = SEED;
    endtask

    static function automatic bit wanted(string name);
      return selected == "" || selected == name;
    endfunction

    static task automatic end_test();
      if (errors == 0 && checks > 0) begin
        passed++;
        $display("PASS %s (%0d checks)", test_name, checks);
      end else begin
        failed++;
        $display("FAIL %s (%0d of %0d checks failed)", test_name, errors, checks);
      end
    endtask

    // One clock: apply this cycle to the model, clock, check outputs, clear the inputs
    static task automatic tick();
      bit fill_dropped;
      bit fill_injected;
      if (lookup_valid)
        pipe[0] = model_lookup(
            lookup, global_mode, $sformatf("vpn %h asid %h core %0d", lookup.vpn, lookup.asid, lookup.core)
        );
      else pipe[0].valid = 1'b0;
      fill_dropped  = fence_busy || fence_start;
      fill_injected = stage_valid && !fill_dropped && inj.armed && inj.inst == 0;
      if (stage_valid && !fill_dropped) void'(model_fill(stage_fill, fill_injected));
      stage_valid = fill_valid && !fill_dropped;
      stage_fill  = fill;
      if (fence_start) begin
        model_fence(fence_op);
        fence_busy = 1'b1;
        fence_started = cycle;
        ghosts = 0;
      end

      @(posedge clk);
      #1;
      if (!rst_n) return;

      // Lookup results, exactly two cycles after the lookup
      check(result_valid == pipe[1].valid, $sformatf("result_valid %0b, expected %0b", result_valid, pipe[1].valid));
      if (result_valid && pipe[1].valid) begin
        check(result.walk == pipe[1].walk, "walk not echoed");
        if (result.hit) begin
          bit found;
          found = 1'b0;
          foreach (pipe[1].ok_list[i]) if (pipe[1].ok_list[i] == {result.level, result.ppn}) found = 1'b1;
          check(found, $sformatf(
                "%s: hit level %0d ppn %h matches no cached table", pipe[1].what, result.level, result.ppn));
          check(int'(result.level) <= pipe[1].bound, $sformatf(
                "%s: level %0d while level %0d is cached", pipe[1].what, result.level, pipe[1].bound));
          hits_seen++;
        end else begin
          check(pipe[1].bound == 4, $sformatf("%s: miss while level %0d is cached", pipe[1].what, pipe[1].bound));
          misses_seen++;
        end
        last_hit   = result.hit;
        last_level = result.level;
        last_ppn   = result.ppn;
      end
      pipe[1] = pipe[0];
      pipe[0].valid = 1'b0;

      if (err.valid) begin
        err_log.push_back(err);
        check(err.array == ARR_WC_S1 && err.inst == 0 && err.way == 0, "error report names the wrong array");
        check(int'(err.index) < ENTRIES && err.syndrome != 0, "error report index or syndrome");
        check(!err.stuck, "injected error reported as a stuck bit");
      end
      if (inj_taken) begin
        inj_pulses++;
        if (auto_disarm) inj.armed = 1'b0;
        // Taken by a scrub, so some cached word now carries the error
        if (!fill_injected) begin
          ghosts++;
          if (mark_injected) foreach (model[i]) model[i].definite = 1'b0;
        end
      end
      if (fence_done) begin
        done_pulses++;
        check(fence_busy, "fence done without a fence");
        check(cycle > fence_started + 1, "fence done in the start cycle");
        fence_busy = 1'b0;
      end
      if (fence_busy) check(cycle - fence_started < FENCE_BOUND, "fence not done within the bound");

      lookup_valid = 1'b0;
      fill_valid   = 1'b0;
      fence_start  = 1'b0;
    endtask

    static task automatic idle(int n);
      repeat (n) tick();
    endtask

    // Drivers for the coming cycle
    static function automatic ist_wc_lookup_t make_key(logic [VPN_W-1:0] vpn, logic [ASID_W-1:0] asid, logic [CORE_W-1:0] core,
                                                logic s_mode = 1'b0, ist_stage_e stage = STG_S,
                                                logic [VMID_W-1:0] vmid = '0);
      ist_wc_lookup_t k;
      k.walk = WALK_W'(rand_below(16));
      k.vpn = vpn;
      k.stage = stage;
      k.s_mode = s_mode;
      k.asid = asid;
      k.vmid = vmid;
      k.core = core;
      return k;
    endfunction

    static task automatic put_lookup(ist_wc_lookup_t k);
      lookup_valid = 1'b1;
      lookup = k;
    endtask

    static task automatic put_fill(ist_wc_lookup_t k, int level, logic [PPN_W-1:0] ppn, bit glob = 1'b0);
      fill_valid = 1'b1;
      fill.vpn = k.vpn;
      fill.stage = k.stage;
      fill.s_mode = k.s_mode;
      fill.asid = k.asid;
      fill.glob = glob;
      fill.vmid = k.vmid;
      fill.core = k.core;
      fill.level = LEVEL_W'(level);
      fill.ppn = ppn;
    endtask

    static task automatic put_fence(ist_fence_kind_e kind, bit has_addr, logic [VPN_W-1:0] vpn, bit has_asid,
                             logic [ASID_W-1:0] asid, bit has_vmid = 1'b0, logic [VMID_W-1:0] vmid = '0);
      fence_start = 1'b1;
      fence_op.kind = kind;
      fence_op.has_addr = has_addr;
      fence_op.vpn = vpn;
      fence_op.has_asid = has_asid;
      fence_op.asid = asid;
      fence_op.has_vmid = has_vmid;
      fence_op.vmid = vmid;
      fence_op.core = CORE_W'(rand_below(8));
      fence_op.broadcast = rand_below(2) == 1;
    endtask

    static task automatic wait_fence();
      int n;
      n = 0;
      while (fence_busy && n < FENCE_BOUND) begin
        tick();
        n++;
      end
      check(!fence_busy, "fence never finished");
    endtask

    static task automatic fence_and_wait(ist_fence_kind_e kind, bit has_addr, logic [VPN_W-1:0] vpn, bit has_asid,
                                  logic [ASID_W-1:0] asid, bit has_vmid = 1'b0, logic [VMID_W-1:0] vmid = '0);
      int done_count;
      done_count = done_pulses;
      put_fence(kind, has_addr, vpn, has_asid, asid, has_vmid, vmid);
      tick();
      wait_fence();
      idle(2);
      check(done_pulses == done_count + 1, "exactly one done per fence");
    endtask

    // Look up and wait for the answer; the model checks it
    static task automatic probe(ist_wc_lookup_t k);
      put_lookup(k);
      tick();
      tick();
      tick();
    endtask

    static task automatic arm(int bit0, bit two = 1'b0, int bit1 = 0, int inst = 0);
      inj.armed = 1'b1;
      inj.inst  = 4'(inst);
      inj.two   = two;
      inj.bit0  = INJ_BIT_W'(bit0);
      inj.bit1  = INJ_BIT_W'(bit1);
    endtask

    static task automatic do_reset();
      rst_n = 1'b0;
      lookup_valid = 1'b0;
      fill_valid = 1'b0;
      stage_valid = 1'b0;
      fence_start = 1'b0;
      inj.armed = 1'b0;
      repeat (3) @(posedge clk);
      #1;
      rst_n = 1'b1;
      model.delete();
      ghosts = 0;
      pipe[0].valid = 1'b0;
      pipe[1].valid = 1'b0;
      fence_busy = 1'b0;
      err_log.delete();
      mark_injected = 1'b0;
      auto_disarm = 1'b1;
      inj_pulses = 0;
    endtask

    static function automatic logic [VPN_W-1:0] vpn_of(int top, int mid, int low, int page = 0);
      return {11'(top), 9'(mid), 9'(low), 9'(page)};
    endfunction

    // Tests
    static task automatic test_deepest();
      ist_wc_lookup_t k;
      begin_test("deepest_level");
      do_reset();
      k = make_key(vpn_of(3, 5, 7, 9), 16'h0042, 3'd1, 1'b1);
      probe(k);
      check(!last_hit, "empty cache misses");
      put_fill(k, 2, 44'h111);
      tick();
      tick();
      probe(k);
      check(last_hit && last_level == 2 && last_ppn == 44'h111, "level 2 table found");
      put_fill(k, 1, 44'h222);
      tick();
      tick();
      put_fill(k, 0, 44'h333);
      tick();
      tick();
      probe(k);
      check(last_hit && last_level == 0 && last_ppn == 44'h333, "level 0 table preferred");
      probe(make_key(vpn_of(3, 5, 7, 100), 16'h0042, 3'd1, 1'b1));
      check(last_hit && last_level == 0, "same level-0 table for another page");
      probe(make_key(vpn_of(3, 5, 8, 1), 16'h0042, 3'd1, 1'b1));
      check(last_hit && last_level == 1 && last_ppn == 44'h222, "level 1 for another level-0 index");
      probe(make_key(vpn_of(3, 6, 7, 9), 16'h0042, 3'd1, 1'b1));
      check(last_hit && last_level == 2 && last_ppn == 44'h111, "level 2 for another level-1 index");
      probe(make_key(vpn_of(4, 5, 7, 9), 16'h0042, 3'd1, 1'b1));
      check(!last_hit, "other top index misses");

      // Tags: mode, ASID, core, stage
      probe(make_key(vpn_of(3, 5, 7, 9), 16'h0042, 3'd1, 1'b0));
      check(!last_hit, "Sv39 does not see Sv48 tables");
      probe(make_key(vpn_of(3, 5, 7, 9), 16'h0043, 3'd1, 1'b1));
      check(!last_hit, "other ASID misses");
      probe(make_key(vpn_of(3, 5, 7, 9), 16'h0042, 3'd2, 1'b1));
      check(!last_hit, "other core misses in hart-local mode");
      global_mode = 1'b1;
      probe(make_key(vpn_of(3, 5, 7, 9), 16'h0042, 3'd2, 1'b1));
      check(last_hit && last_level == 0, "other core hits in global mode");
      global_mode = 1'b0;
      probe(make_key(vpn_of(3, 5, 7, 9), 16'h0042, 3'd1, 1'b1, STG_VS));
      check(!last_hit, "VS-stage key misses S entries");

      // G is not shared across ASIDs
      k = make_key(vpn_of(9, 9, 9, 9), 16'h0100, 3'd0);
      put_fill(k, 1, 44'h444, 1'b1);
      tick();
      tick();
      probe(make_key(vpn_of(9, 9, 9, 9), 16'h0101, 3'd0));
      check(!last_hit, "global PTE not shared across ASIDs");
      probe(k);
      check(last_hit && last_ppn == 44'h444, "global PTE cached for its own ASID");

      // A refill replaces the matching entry
      put_fill(k, 1, 44'h555);
      tick();
      tick();
      probe(k);
      check(last_hit && last_ppn == 44'h555, "refill replaces");
      idle(3);
      end_test();
    endtask

    // Every entry is used done_count any is evicted, and a fill evicts exactly one
    static task automatic test_capacity();
      ist_wc_lookup_t keys[$];
      ist_wc_lookup_t extra;
      int hits;
      begin_test("capacity_and_replacement");
      do_reset();
      for (int i = 0; i < ENTRIES; i++) begin
        keys.push_back(make_key(vpn_of(i, 0, 0), 16'h7, 3'd0));
        put_fill(keys[i], 2, 44'(i + 1));
        tick();
        tick();
      end
      hits = 0;
      foreach (keys[i]) begin
        probe(keys[i]);
        hits += int'(last_hit);
      end
      check(hits == ENTRIES, $sformatf("%0d of %0d entries hit with the cache just full", hits, ENTRIES));
      extra = make_key(vpn_of(100, 0, 0), 16'h7, 3'd0);
      put_fill(extra, 2, 44'hEEE);
      tick();
      tick();
      probe(extra);
      check(last_hit && last_ppn == 44'hEEE, "newest fill present");
      hits = 0;
      foreach (keys[i]) begin
        probe(keys[i]);
        hits += int'(last_hit);
      end
      check(hits == ENTRIES - 1, $sformatf("%0d old entries left after one eviction", hits));

      // Refill of a present entry evicts nothing
      put_fill(extra, 2, 44'hFFF);
      tick();
      tick();
      probe(extra);
      check(last_hit && last_ppn == 44'hFFF, "refill of the newest entry");
      hits = 0;
      foreach (keys[i]) begin
        probe(keys[i]);
        hits += int'(last_hit);
      end
      check(hits == ENTRIES - 1, "refill evicted another entry");
      idle(3);
      end_test();
    endtask

    static task automatic test_fences();
      ist_wc_lookup_t a;
      ist_wc_lookup_t b;
      ist_wc_lookup_t c;
      ist_wc_lookup_t v;
      ist_wc_lookup_t v2;
      begin_test("fence_forms");
      do_reset();
      a  = make_key(vpn_of(1, 1, 1), 16'h00A0, 3'd0);
      b  = make_key(vpn_of(2, 2, 2), 16'h00B0, 3'd0);
      c  = make_key(vpn_of(3, 3, 3), 16'h00C0, 3'd4, 1'b1);
      v  = make_key(vpn_of(4, 4, 4), 16'h00A0, 3'd0, 1'b0, STG_VS, 14'd5);
      v2 = make_key(vpn_of(5, 5, 5), 16'h00A0, 3'd0, 1'b0, STG_VSG, 14'd6);

      put_fill(a, 0, 44'hA);
      tick();
      tick();
      put_fill(b, 1, 44'hB);
      tick();
      tick();
      put_fill(c, 2, 44'hC);
      tick();
      tick();
      put_fill(v, 1, 44'hD);
      tick();
      tick();
      put_fill(v2, 0, 44'hE);
      tick();
      tick();

      // Address fences keep table entries, G-stage fences never touch them
      fence_and_wait(FK_VMA, 1'b1, a.vpn, 1'b0, '0);
      fence_and_wait(FK_VMA, 1'b1, a.vpn, 1'b1, a.asid);
      fence_and_wait(FK_GVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd5);
      fence_and_wait(FK_GVMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
      probe(a);
      check(last_hit, "address fence kept the table entry");
      probe(v);
      check(last_hit, "G-stage fence kept the VS entry");

      // ASID fence
      fence_and_wait(FK_VMA, 1'b0, '0, 1'b1, 16'h00B0);
      probe(b);
      check(!last_hit, "ASID fence removed its ASID");
      probe(a);
      check(last_hit, "ASID fence kept other ASIDs");

      // VS-stage fence of one VMID
      fence_and_wait(FK_VVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd5);
      probe(v);
      check(!last_hit, "VVMA removed its VMID");
      probe(v2);
      check(last_hit, "VVMA kept the other VMID");
      probe(a);
      check(last_hit, "VVMA kept first-stage entries");

      // Fence of everything of the S stage
      fence_and_wait(FK_VMA, 1'b0, '0, 1'b0, '0);
      probe(a);
      check(!last_hit, "full fence removed a");
      probe(c);
      check(!last_hit, "full fence removed c");
      probe(v2);
      check(last_hit, "full S fence kept the VS-stage entry");

      // Lookups in the start cycle see the old state, later ones the new
      put_fill(a, 0, 44'hA);
      tick();
      tick();
      put_lookup(a);
      put_fence(FK_VMA, 1'b0, '0, 1'b1, a.asid);
      tick();
      put_lookup(a);
      tick();
      wait_fence();
      idle(3);

      // Fills while the fence runs are dropped
      put_fill(a, 0, 44'hA);
      tick();
      tick();
      put_fence(FK_VMA, 1'b0, '0, 1'b1, 16'h7777);
      tick();
      check(fence_busy, "fence still running in the cycle after its start");
      put_fill(b, 1, 44'hB);
      tick();
      tick();
      wait_fence();
      idle(2);
      probe(b);
      check(!last_hit, "fill during the fence dropped");
      probe(a);
      check(last_hit, "entry of another ASID kept");
      idle(3);
      end_test();
    endtask

    // A single-bit error is corrected, used, scrubbed and reported once
    static task automatic test_single_error();
      ist_wc_lookup_t a;
      int report_count;
      begin_test("single_error_scrub");
      do_reset();
      a = make_key(vpn_of(7, 7, 7), 16'h0011, 3'd2);
      arm(BIT_PPN + 5);
      put_fill(a, 0, 44'h1234);
      tick();
      tick();
      idle(3);
      check(inj_pulses == 1, $sformatf("inj_taken pulses %0d", inj_pulses));
      put_lookup(a);
      tick();
      put_lookup(a);
      tick();
      tick();
      check(last_hit && last_ppn == 44'h1234, "first lookup uses the corrected word");
      tick();
      check(last_hit && last_ppn == 44'h1234, "second lookup hits");
      idle(3);
      report_count = err_log.size();
      check(report_count == 1, $sformatf("%0d report_count for one corrected error", report_count));
      if (report_count >= 1) begin
        check(err_log[0].corrected == 1'b1, "single error reported as corrected");
        check(err_log[0].syndrome == single_syndrome(BIT_PPN + 5), $sformatf(
              "syndrome %h, expected %h", err_log[0].syndrome, single_syndrome(BIT_PPN + 5)));
      end
      for (int i = 0; i < 4; i++) probe(a);
      check(err_log.size() == report_count, "scrubbed word reported again");
      check(last_hit && last_ppn == 44'h1234, "scrubbed entry hits");

      // Check-bit error
      err_log.delete();
      inj_pulses = 0;
      arm(DATA_BITS + 2);
      put_fill(make_key(vpn_of(8, 8, 8), 16'h0011, 3'd2), 1, 44'h777);
      tick();
      tick();
      idle(2);
      probe(make_key(vpn_of(8, 8, 9), 16'h0011, 3'd2));
      check(last_hit && last_ppn == 44'h777 && last_level == 1, "check-bit error corrected");
      check(err_log.size() == 1 && err_log[0].syndrome == single_syndrome(DATA_BITS + 2), "check-bit syndrome");
      probe(make_key(vpn_of(8, 8, 9), 16'h0011, 3'd2));
      check(err_log.size() == 1, "check-bit error reported once");

      // Overall parity bit
      err_log.delete();
      arm(DATA_BITS + HAM_BITS);
      put_fill(make_key(vpn_of(9, 8, 8), 16'h0011, 3'd2), 2, 44'h999);
      tick();
      tick();
      idle(2);
      probe(make_key(vpn_of(9, 8, 8), 16'h0011, 3'd2));
      check(last_hit && last_ppn == 44'h999, "parity-bit error corrected");
      check(err_log.size() == 1 && err_log[0].syndrome == single_syndrome(DATA_BITS + HAM_BITS), "parity syndrome");

      // Injection is taken once even while armed stays high
      err_log.delete();
      inj_pulses  = 0;
      auto_disarm = 1'b0;
      arm(BIT_PPN + 7);
      put_fill(make_key(vpn_of(11, 1, 1), 16'h0011, 3'd2), 0, 44'h11);
      tick();
      tick();
      put_fill(make_key(vpn_of(11, 1, 2), 16'h0011, 3'd2), 0, 44'h12);
      tick();
      tick();
      put_fill(make_key(vpn_of(11, 1, 3), 16'h0011, 3'd2), 0, 44'h13);
      tick();
      tick();
      idle(3);
      check(inj_pulses == 1, $sformatf("%0d inj_taken pulses while armed stayed high", inj_pulses));
      inj.armed   = 1'b0;
      auto_disarm = 1'b1;
      tick();
      probe(make_key(vpn_of(11, 1, 2), 16'h0011, 3'd2));
      probe(make_key(vpn_of(11, 1, 3), 16'h0011, 3'd2));
      check(err_log.size() == 0, "later fills carried the injection too");
      probe(make_key(vpn_of(11, 1, 1), 16'h0011, 3'd2));
      check(err_log.size() == 1 && err_log[0].syndrome == single_syndrome(BIT_PPN + 7), "first fill carried it");

      // Only instance 0 takes an injection
      err_log.delete();
      inj_pulses = 0;
      arm(BIT_PPN + 1, 1'b0, 0, 3);
      put_fill(make_key(vpn_of(10, 1, 1), 16'h0011, 3'd2), 0, 44'h10);
      tick();
      tick();
      idle(3);
      check(inj_pulses == 0, "injection for another instance taken");
      inj.armed = 1'b0;
      tick();
      probe(make_key(vpn_of(10, 1, 1), 16'h0011, 3'd2));
      check(err_log.size() == 0, "error without injection");
      idle(3);
      end_test();
    endtask

    // A double-bit error drops the entry and answers a miss
    static task automatic test_double_error();
      ist_wc_lookup_t a;
      begin_test("double_error_drop");
      do_reset();
      a = make_key(vpn_of(6, 6, 6), 16'h0022, 3'd5);
      arm(BIT_PPN + 3, 1'b1, BIT_PPN + 17);
      put_fill(a, 0, 44'h5555);
      tick();
      tick();
      idle(3);
      // The model would accept the entry, so the drop is checked by hand
      model.delete();
      probe(a);
      check(!last_hit, "uncorrectable entry answers a miss");
      check(err_log.size() == 1, $sformatf("%0d report_count for one uncorrectable error", err_log.size()));
      if (err_log.size() >= 1) begin
        check(err_log[0].corrected == 1'b0, "double error reported as uncorrectable");
        check(err_log[0].syndrome == double_syndrome(BIT_PPN + 3, BIT_PPN + 17), "double syndrome");
      end
      probe(a);
      check(!last_hit && err_log.size() == 1, "dropped entry gone without a second report");
      put_fill(a, 0, 44'h5555);
      tick();
      tick();
      probe(a);
      check(last_hit && last_ppn == 44'h5555, "refill after drop");

      // Key bit flipped: the stored tag matches another page until the corrected word is seen
      err_log.delete();
      model.delete();
      arm(BIT_VPN + 20);
      put_fill(make_key(vpn_of(12, 0, 0), 16'h0022, 3'd5), 2, 44'hABC);
      tick();
      tick();
      idle(2);
      model.delete();
      probe(make_key(vpn_of(12, 0, 0), 16'h0022, 3'd5));
      check(!last_hit && err_log.size() == 0, "stored tag no longer matches its page");
      probe(make_key(vpn_of(12 ^ 4, 0, 0), 16'h0022, 3'd5));
      check(!last_hit, "corrected tag mismatch answers a miss");
      check(err_log.size() == 1 && err_log[0].corrected && err_log[0].syndrome == single_syndrome(BIT_VPN + 20),
            "mismatch reported as corrected");
      probe(make_key(vpn_of(12 ^ 4, 0, 0), 16'h0022, 3'd5));
      check(err_log.size() == 1, "mismatching entry dropped");
      probe(make_key(vpn_of(12, 0, 0), 16'h0022, 3'd5));
      check(!last_hit, "dropped entry not revived under its own page");

      // Level 2 stored as level 0: the stored bits match as a level-0 table, and the
      // corrected word answers at level 2
      err_log.delete();
      arm(BIT_LEVEL + 1);
      put_fill(make_key(vpn_of(13, 0, 0), 16'h0022, 3'd5), 2, 44'hDEF);
      tick();
      tick();
      idle(2);
      probe(make_key(vpn_of(13, 0, 0), 16'h0022, 3'd5));
      check(last_hit && last_level == 2 && last_ppn == 44'hDEF, "flipped level answers from the corrected word");
      check(err_log.size() == 1 && err_log[0].corrected, "flipped level reported once");
      probe(make_key(vpn_of(13, 0, 0), 16'h0022, 3'd5));
      check(last_hit && last_level == 2 && err_log.size() == 1, "flipped level scrubbed");
      idle(3);
      end_test();
    endtask

    // A flipped ASID bit hides the entry from an ASID fence's compare, so the fence must
    // find it by its check bits
    static task automatic test_asid_flip_fence();
      ist_wc_lookup_t a;
      ist_wc_lookup_t flipped_key;
      int report_count;
      begin_test("asid_flip_fence");
      do_reset();
      a = make_key(vpn_of(20, 1, 2), 16'h0F00, 3'd3);
      flipped_key = make_key(vpn_of(20, 1, 2), 16'h0F01, 3'd3);
      put_fill(make_key(vpn_of(21, 0, 0), 16'h0333, 3'd3), 1, 44'h21);
      tick();
      tick();
      arm(BIT_ASID + 0);
      put_fill(a, 0, 44'hF00D);
      tick();
      tick();
      idle(2);
      fence_and_wait(FK_VMA, 1'b0, '0, 1'b1, 16'h0F00);
      report_count = err_log.size();
      check(report_count == 1, $sformatf("%0d report_count from the fence sweep", report_count));
      if (report_count >= 1) begin
        check(err_log[0].corrected && err_log[0].syndrome == single_syndrome(BIT_ASID), "sweep report syndrome");
      end
      probe(flipped_key);
      check(!last_hit && err_log.size() == report_count, "entry still present under its flipped ASID");
      probe(a);
      check(!last_hit, "fenced ASID still cached");
      probe(make_key(vpn_of(21, 0, 0), 16'h0333, 3'd3));
      check(last_hit, "unrelated clean entry kept");

      // Any fence form sweeps: an address fence and a G-stage fence drop errored words too
      err_log.delete();
      arm(BIT_CORE + 1);
      put_fill(make_key(vpn_of(22, 0, 0), 16'h0444, 3'd3), 1, 44'h22);
      tick();
      tick();
      idle(2);
      fence_and_wait(FK_VMA, 1'b1, vpn_of(22, 0, 0), 1'b0, '0);
      check(err_log.size() == 1, "address fence swept the errored word");
      model.delete();
      global_mode = 1'b1;
      probe(make_key(vpn_of(22, 0, 0), 16'h0444, 3'd1));
      global_mode = 1'b0;
      check(!last_hit && err_log.size() == 1, "swept word gone");

      // Two errored words in one sweep group are both reported, one per cycle
      err_log.delete();
      fence_and_wait(FK_VMA, 1'b0, '0, 1'b0, '0);
      model.delete();
      arm(BIT_PPN + 9);
      put_fill(make_key(vpn_of(23, 0, 0), 16'h0555, 3'd3), 1, 44'h23);
      tick();
      tick();
      idle(2);
      arm(BIT_VMID + 3, 1'b1, BIT_PPN + 4);
      put_fill(make_key(vpn_of(24, 0, 0), 16'h0555, 3'd3), 1, 44'h24);
      tick();
      tick();
      idle(2);
      model.delete();
      fence_and_wait(FK_GVMA, 1'b0, '0, 1'b0, '0);
      check(err_log.size() == 2, $sformatf("%0d report_count for two errored words", err_log.size()));
      if (err_log.size() == 2) begin
        check(err_log[0].index != err_log[1].index, "two different words reported");
        check(err_log[0].corrected != err_log[1].corrected, "one corrected and one uncorrectable");
      end
      probe(make_key(vpn_of(23, 0, 0), 16'h0555, 3'd3));
      check(!last_hit, "swept single-error word gone");
      check(err_log.size() == 2, "no further report_count");
      idle(3);
      end_test();
    endtask

    // A lookup repair and a sweep detection meet in one cycle; both words are reported
    static task automatic test_report_conflict();
      ist_wc_lookup_t a;
      ist_wc_lookup_t b;
      int idx;
      bit seen_a;
      bit seen_b;
      begin_test("repair_meets_sweep");
      do_reset();
      a = make_key(vpn_of(40, 0, 0), 16'h0066, 3'd0);
      b = make_key(vpn_of(41, 0, 0), 16'h0066, 3'd0);
      arm(BIT_PPN + 1);
      put_fill(a, 2, 44'hAAA);
      tick();
      tick();
      idle(2);
      arm(BIT_PPN + 2);
      put_fill(b, 2, 44'hBBB);
      tick();
      tick();
      idle(2);
      put_lookup(b);
      put_fence(FK_GVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd1);
      tick();
      wait_fence();
      idle(2);
      seen_a = 1'b0;
      seen_b = 1'b0;
      foreach (err_log[i]) begin
        if (err_log[i].syndrome == single_syndrome(BIT_PPN + 1)) seen_a = 1'b1;
        if (err_log[i].syndrome == single_syndrome(BIT_PPN + 2)) seen_b = 1'b1;
      end
      check(err_log.size() == 2 && seen_a && seen_b, $sformatf("%0d reports, a %0b b %0b", err_log.size(), seen_a, seen_b
            ));
      check(last_hit && last_ppn == 44'hBBB, "lookup used the corrected word");

      // The fence swept a, and b was scrubbed before the sweep reached it
      idx = model_find(level_tag(a.vpn, 2), a.stage, a.s_mode, a.asid, a.vmid, a.core, 2);
      if (idx >= 0) model.delete(idx);
      probe(a);
      check(!last_hit, "errored word survived the fence");
      probe(b);
      check(last_hit && err_log.size() == 2, "scrubbed word kept and clean");
      idle(3);
      end_test();
    endtask

    // Random traffic against the model. Pools keep the tables at or under the capacity in
    // the exact run, and far above it in the eviction run.
    static task automatic test_random(string name, int cycles, bit wide, bit inject);
      int tops;
      int mids;
      int lows;
      int asids;
      int cores;
      int singles;
      int doubles;
      int single_reports;
      int double_reports;
      begin_test(name);
      do_reset();
      mark_injected = inject;
      hits_seen = 0;
      misses_seen = 0;
      tops = wide ? 6 : 2;
      mids = wide ? 3 : 2;
      lows = wide ? 3 : 2;
      asids = 2;
      cores = wide ? 3 : 1;
      singles = 0;
      doubles = 0;
      for (int t = 0; t < cycles; t++) begin
        ist_wc_lookup_t k;
        int roll;
        k = make_key(
            vpn_of(
                rand_below(tops), rand_below(mids), rand_below(lows), rand_below(512)
            ),
            16'(16'h1000 + rand_below(
                asids
            )),
            CORE_W'(rand_below(
                cores
            )),
            wide && rand_below(
                2) == 1
        );
        if (wide && rand_below(6) == 0) begin
          k.stage = rand_below(2) == 1 ? STG_VS : STG_VSG;
          k.vmid  = 14'(rand_below(2) + 1);
        end
        if (rand_below(100) < 70) begin
          put_lookup(k);
          if (wide) global_mode = rand_below(8) == 0;
        end
        if (rand_below(100) < 25) begin
          k = make_key(
              vpn_of(
                  rand_below(tops), rand_below(mids), rand_below(lows), rand_below(512)
              ),
              16'(16'h1000 + rand_below(
                  asids
              )),
              CORE_W'(rand_below(
                  cores
              )),
              wide && rand_below(
                  2) == 1
          );
          if (wide && rand_below(6) == 0) begin
            k.stage = rand_below(2) == 1 ? STG_VS : STG_VSG;
            k.vmid  = 14'(rand_below(2) + 1);
          end
          put_fill(k, rand_below(3), 44'(rand64()));
        end
        if (inject && !inj.armed && rand_below(100) < 4) begin
          roll = rand_below(120);
          if (rand_below(3) == 0) begin
            int second;
            second = (roll + 1 + rand_below(119)) % 120;
            arm(roll, 1'b1, second);
            doubles++;
          end else begin
            arm(roll);
            singles++;
          end
        end
        if (!fence_busy && !fence_start && rand_below(100) < 2) begin
          roll = rand_below(6);
          case (roll)
            0: put_fence(FK_VMA, 1'b0, '0, 1'b0, '0);
            1: put_fence(FK_VMA, 1'b0, '0, 1'b1, 16'(16'h1000 + rand_below(asids)));
            2: put_fence(FK_VMA, 1'b1, k.vpn, rand_below(2) == 1, 16'(16'h1000 + rand_below(asids)));
            3:
            put_fence(FK_VVMA, 1'b0, '0, rand_below(2) == 1, 16'(16'h1000 + rand_below(asids)), 1'b1, 14'(rand_below(2
                      ) + 1));
            4: put_fence(FK_GVMA, rand_below(2) == 1, k.vpn, 1'b0, '0, 1'b1, 14'(rand_below(2) + 1));
            default: put_fence(FK_VVMA, 1'b1, k.vpn, 1'b0, '0, 1'b0, '0);
          endcase
        end
        tick();
      end
      inj.armed = 1'b0;
      wait_fence();
      idle(4);
      check(hits_seen > cycles / 20 && misses_seen > cycles / 50, $sformatf("hits %0d misses %0d", hits_seen, misses_seen
            ));
      if (inject) begin
        single_reports = 0;
        double_reports = 0;
        foreach (err_log[i]) begin
          if (err_log[i].corrected) single_reports++;
          else double_reports++;
        end
        check(single_reports <= singles && double_reports <= doubles, $sformatf(
              "report_count %0d/%0d exceed injections %0d/%0d", single_reports, double_reports, singles, doubles));
        check(single_reports + double_reports > 0, "no injected error was ever found");
      end else begin
        check(err_log.size() == 0, "error reported without injection");
      end
      end_test();
    endtask

    // Reset in mid-traffic drops results in flight and empties the cache; a fill in the first
    // cycle after reset is served
    static task automatic test_reset_traffic();
      ist_wc_lookup_t a;
      begin_test("reset_in_traffic");
      do_reset();
      a = make_key(vpn_of(30, 1, 1), 16'h0099, 3'd6);
      put_fill(a, 0, 44'h99);
      tick();
      tick();
      put_lookup(a);
      tick();
      put_lookup(a);
      put_fence(FK_VMA, 1'b0, '0, 1'b1, 16'h1);
      rst_n = 1'b0;
      @(posedge clk);
      #1;
      check(!result_valid && !fence_done, "nothing leaves during reset");
      lookup_valid = 1'b0;
      fence_start  = 1'b0;
      @(posedge clk);
      #1;
      check(!result_valid && !fence_done && !err.valid, "quiet in reset");
      rst_n = 1'b1;
      model.delete();
      pipe[0].valid = 1'b0;
      pipe[1].valid = 1'b0;
      fence_busy = 1'b0;
      stage_valid = 1'b0;
      put_lookup(a);
      put_fill(a, 1, 44'h98);
      tick();
      tick();
      check(result_valid && !result.hit, "first lookup after reset misses");
      tick();
      probe(a);
      check(last_hit && last_level == 1 && last_ppn == 44'h98, "fill in the first cycle after reset kept");
      idle(3);
      end_test();
    endtask
  endclass
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    wait (cycle >= longint'(WATCHDOG_CYCLES));
    $display("FAIL watchdog: %s still running after %0d cycles", test_name, WATCHDOG_CYCLES);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    void'($value$plusargs("test=%s", selected));
    global_mode = 1'b0;
    lookup_valid = 1'b0;
    lookup = '0;
    fill_valid = 1'b0;
    fill = '0;
    fence_start = 1'b0;
    fence_op = '0;
    inj = '0;
    inj_pulses = 0;
    done_pulses = 0;
    ghosts = 0;
    pipe[0].valid = 1'b0;
    pipe[1].valid = 1'b0;

    if (bench::wanted("deepest_level")) bench::test_deepest();
    if (bench::wanted("capacity_and_replacement")) bench::test_capacity();
    if (bench::wanted("fence_forms")) bench::test_fences();
    if (bench::wanted("single_error_scrub")) bench::test_single_error();
    if (bench::wanted("double_error_drop")) bench::test_double_error();
    if (bench::wanted("asid_flip_fence")) bench::test_asid_flip_fence();
    if (bench::wanted("repair_meets_sweep")) bench::test_report_conflict();
    if (bench::wanted("random_exact")) bench::test_random("random_exact", 20000, 1'b0, 1'b0);
    if (bench::wanted("random_eviction")) bench::test_random("random_eviction", 20000, 1'b1, 1'b0);
    if (bench::wanted("random_injection")) bench::test_random("random_injection", 20000, 1'b1, 1'b1);
    if (bench::wanted("reset_in_traffic")) bench::test_reset_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
