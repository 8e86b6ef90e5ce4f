// Walk cache testbench for the G-stage non-leaf and GPA-to-HPA caches of the full build
module tb_walk_cache_g;
  import ist_pkg::*;

  localparam int G_ENTRIES = 32;
  localparam int GPA_ENTRIES = 64;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int FENCE_BOUND = 64;
  localparam longint unsigned SEED = 64'h5eed_0000_6a7e_ca5e;

  // Codeword of a G-stage table entry, from bit 0 of the data word: ppn 43:0, level 45:44,
  // core 48:46, vmid 62:49, g_mode 63, GPA bits 49:21 at 92:64, valid 93, then eight check
  // bits 101:94.
  localparam int G_PPN = 0;
  localparam int G_LEVEL = 44;
  localparam int G_CORE = 46;
  localparam int G_VMID = 49;
  localparam int G_MODE = 63;
  localparam int G_GVPN = 64;
  localparam int G_DATA_BITS = 94;

  // Codeword of a GPA-to-HPA entry: ppn 43:0, pbmt 45:44, D X W R at 49:46, napot 50,
  // size 53:51, core 56:54, vmid 70:57, g_mode 71, GPA bits 49:12 at 109:72, valid 110,
  // then eight check bits 118:111.
  localparam int P_PPN = 0;
  localparam int P_PERM = 46;
  localparam int P_SIZE = 51;
  localparam int P_CORE = 54;
  localparam int P_VMID = 57;
  localparam int P_GVPN = 72;
  localparam int P_DATA_BITS = 111;

  localparam int HAM_BITS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic global_mode;

  logic g_lookup_valid;
  ist_wcg_lookup_t g_lookup;
  logic g_result_valid;
  ist_wc_result_t g_result;
  logic g_fill_valid;
  ist_wcg_fill_t g_fill;
  logic p_lookup_valid;
  ist_wcg_lookup_t p_lookup;
  logic p_result_valid;
  ist_gpa_result_t p_result;
  logic p_fill_valid;
  ist_gpa_fill_t p_fill;

  logic fence_start;
  ist_fence_op_t fence_op;
  logic fence_done;
  ist_err_t s1_err;
  ist_err_t g_err;
  ist_err_t p_err;
  ist_inj_t g_inj;
  ist_inj_t p_inj;
  logic s1_inj_taken;
  logic g_inj_taken;
  logic p_inj_taken;
  logic s1_result_valid;
  ist_wc_result_t s1_result;

  always #5 clk = ~clk;

  ist_walk_cache #(
      .S1_ENTRIES (32),
      .G_ENTRIES  (G_ENTRIES),
      .GPA_ENTRIES(GPA_ENTRIES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_global_mode(global_mode),
      .i_lookup_valid(1'b0),
      .i_lookup('0),
      .o_result_valid(s1_result_valid),
      .o_result(s1_result),
      .i_fill_valid(1'b0),
      .i_fill('0),
      .i_g_lookup_valid(g_lookup_valid),
      .i_g_lookup(g_lookup),
      .o_g_result_valid(g_result_valid),
      .o_g_result(g_result),
      .i_g_fill_valid(g_fill_valid),
      .i_g_fill(g_fill),
      .i_gpa_lookup_valid(p_lookup_valid),
      .i_gpa_lookup(p_lookup),
      .o_gpa_result_valid(p_result_valid),
      .o_gpa_result(p_result),
      .i_gpa_fill_valid(p_fill_valid),
      .i_gpa_fill(p_fill),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .i_retire('0),
      .o_err(s1_err),
      .i_inj('0),
      .o_inj_taken(s1_inj_taken),
      .i_g_retire('0),
      .o_g_err(g_err),
      .i_g_inj(g_inj),
      .o_g_inj_taken(g_inj_taken),
      .i_gpa_retire('0),
      .o_gpa_err(p_err),
      .i_gpa_inj(p_inj),
      .o_gpa_inj_taken(p_inj_taken)
  );

  // Random numbers (xorshift64*)
  longint unsigned rng_state = SEED;

  // Model of both caches
  typedef struct {
    logic [VPN_W-1:0]   gvpn;  // cleared below the table or leaf
    logic               g_mode;
    logic [VMID_W-1:0]  vmid;
    logic [CORE_W-1:0]  core;
    int                 level;
    ist_size_e          size;
    logic               napot;
    ist_gperm_t         gperm;
    logic [1:0]         pbmt;
    logic [PPN_W-1:0]   ppn;
    bit                 definite;  // certainly present, else it may have been replaced or dropped
  } m_entry_t;

  m_entry_t g_model[$];
  m_entry_t p_model[$];
  int g_ghosts;  // words with injected errors that may hold an entry of their own
  int p_ghosts;
  bit mark_injected;

  // Expected answer of a lookup: the acceptable entries, and whether a miss is allowed
  typedef struct {
    bit valid;
    logic [WALK_W-1:0] walk;
    m_entry_t ok_list[$];
    int bound;  // G: deepest level certainly present (4 if none); GPA: 0 if one is certainly present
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
  int gpa_hits_seen;

  // Observed side channels
  ist_err_t g_err_log[$];
  ist_err_t p_err_log[$];
  int g_inj_pulses;
  int p_inj_pulses;
  int done_pulses;
  bit fence_busy;
  // The caches register a fill and write it in the next cycle; a fence in either cycle drops it
  bit g_stage_valid;
  ist_wcg_fill_t g_stage_fill;
  bit p_stage_valid;
  ist_gpa_fill_t p_stage_fill;
  longint fence_started;
  bit g_last_hit;
  int g_last_level;
  logic [PPN_W-1:0] g_last_ppn;
  bit p_last_hit;
  ist_gpa_result_t p_last;

  expect_t g_pipe[2];
  expect_t p_pipe[2];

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

    static function automatic int bit_pos(int b, int data_bits);
      if (b < data_bits) return data_pos(b);
      if (b - data_bits < HAM_BITS) return 1 << (b - data_bits);
      return 0;
    endfunction

    static function automatic logic [SYN_W-1:0] single_syndrome(int b, int data_bits);
      return SYN_W'((1 << HAM_BITS) | bit_pos(b, data_bits));
    endfunction

    static function automatic logic [SYN_W-1:0] double_syndrome(int b0, int b1, int data_bits);
      return SYN_W'(bit_pos(b0, data_bits) ^ bit_pos(b1, data_bits));
    endfunction

    // Page-number bits below a G-stage table or a leaf, written out from the privileged
    // specification: a table of level l is reached through GPA bits 49 down to 21 + 9l, and
    // a leaf of each size spans 0, 4, 9, 18 or 27 page-number bits
    static function automatic logic [VPN_W-1:0] table_mask(int level);
      return ~((VPN_W'(1) << (9 * (level + 1))) - 1);
    endfunction

    static function automatic int size_bits(ist_size_e size);
      case (size)
        SZ_64K: return 4;
        SZ_2M: return 9;
        SZ_1G: return 18;
        SZ_512G: return 27;
        default: return 0;
      endcase
    endfunction

    static function automatic logic [VPN_W-1:0] leaf_mask(ist_size_e size);
      return ~((VPN_W'(1) << size_bits(size)) - 1);
    endfunction

    static function automatic bit g_same(m_entry_t e, m_entry_t f);
      return e.gvpn == f.gvpn && e.g_mode == f.g_mode && e.vmid == f.vmid && e.core == f.core && e.level == f.level;
    endfunction

    static function automatic bit p_same(m_entry_t e, m_entry_t f);
      return e.gvpn == f.gvpn && e.g_mode == f.g_mode && e.vmid == f.vmid && e.core == f.core && e.size == f.size;
    endfunction

    static function automatic bit key_ok(m_entry_t e, ist_wcg_lookup_t k, bit global_flag);
      return e.g_mode == k.g_mode && e.vmid == k.vmid && (global_flag || e.core == k.core);
    endfunction

    static function automatic bit g_matches(m_entry_t e, ist_wcg_lookup_t k, bit global_flag);
      return key_ok(e, k, global_flag) && e.gvpn == (k.gvpn & table_mask(e.level));
    endfunction

    static function automatic bit p_matches(m_entry_t e, ist_wcg_lookup_t k, bit global_flag);
      return key_ok(e, k, global_flag) && e.gvpn == (k.gvpn & leaf_mask(e.size));
    endfunction

    static function automatic void model_insert(ref m_entry_t model[$], input m_entry_t e, input bit is_gpa, input int entries,
                                         ref int ghosts,
                                         input bit injected);
      int idx;
      idx = -1;
      foreach (model[i]) begin
        if (idx < 0 && (is_gpa ? p_same(model[i], e) : g_same(model[i], e))) idx = i;
      end
      if (idx < 0) begin
        model.push_back(e);
        idx = model.size() - 1;
      end
      model[idx] = e;
      model[idx].definite = 1'b1;
      if (model.size() + ghosts > entries) begin
        foreach (model[i]) if (i != idx) model[i].definite = 1'b0;
      end
      if (injected) begin
        ghosts++;
        if (mark_injected) model[idx].definite = 1'b0;
      end
    endfunction

    static function automatic void model_fence(ist_fence_op_t op);
      for (int i = g_model.size() - 1; i >= 0; i--) begin
        if (op.kind == FK_GVMA && (!op.has_vmid || g_model[i].vmid == op.vmid)) g_model.delete(i);
      end
      for (int i = p_model.size() - 1; i >= 0; i--) begin
        if (op.kind == FK_GVMA && (!op.has_vmid || p_model[i].vmid == op.vmid) &&
            (!op.has_addr || p_model[i].gvpn == (op.vpn & leaf_mask(p_model[i].size))))
          p_model.delete(i);
      end
    endfunction

    static function automatic expect_t g_expect(ist_wcg_lookup_t k);
      expect_t x;
      x.valid = 1'b1;
      x.walk  = k.walk;
      x.bound = 4;
      x.what  = $sformatf("G gvpn %h vmid %0d core %0d", k.gvpn, k.vmid, k.core);
      foreach (g_model[i]) begin
        if (g_matches(g_model[i], k, global_mode)) begin
          x.ok_list.push_back(g_model[i]);
          if (g_model[i].definite && g_model[i].level < x.bound) x.bound = g_model[i].level;
        end
      end
      return x;
    endfunction

    static function automatic expect_t p_expect(ist_wcg_lookup_t k);
      expect_t x;
      x.valid = 1'b1;
      x.walk  = k.walk;
      x.bound = 4;
      x.what  = $sformatf("GPA gvpn %h vmid %0d core %0d", k.gvpn, k.vmid, k.core);
      foreach (p_model[i]) begin
        if (p_matches(p_model[i], k, global_mode)) begin
          x.ok_list.push_back(p_model[i]);
          if (p_model[i].definite) x.bound = 0;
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
      bit g_injected;
      bit p_injected;
      if (g_lookup_valid) g_pipe[0] = g_expect(g_lookup);
      else g_pipe[0].valid = 1'b0;
      if (p_lookup_valid) p_pipe[0] = p_expect(p_lookup);
      else p_pipe[0].valid = 1'b0;

      fill_dropped = fence_busy || fence_start;
      g_injected = g_stage_valid && !fill_dropped && g_inj.armed && g_inj.inst == 0;
      p_injected = p_stage_valid && !fill_dropped && p_inj.armed && p_inj.inst == 0;
      if (g_stage_valid && !fill_dropped) begin
        m_entry_t e;
        e.gvpn = g_stage_fill.gvpn & table_mask(int'(g_stage_fill.level));
        e.g_mode = g_stage_fill.g_mode;
        e.vmid = g_stage_fill.vmid;
        e.core = g_stage_fill.core;
        e.level = int'(g_stage_fill.level);
        e.size = SZ_4K;
        e.napot = 1'b0;
        e.gperm = '0;
        e.pbmt = '0;
        e.ppn = g_stage_fill.ppn;
        model_insert(g_model, e, 1'b0, G_ENTRIES, g_ghosts, g_injected);
      end
      if (p_stage_valid && !fill_dropped) begin
        m_entry_t e;
        e.gvpn = p_stage_fill.gvpn & leaf_mask(p_stage_fill.size);
        e.g_mode = p_stage_fill.g_mode;
        e.vmid = p_stage_fill.vmid;
        e.core = p_stage_fill.core;
        e.level = 0;
        e.size = p_stage_fill.size;
        e.napot = p_stage_fill.napot;
        e.gperm = p_stage_fill.gperm;
        e.pbmt = p_stage_fill.pbmt;
        e.ppn = p_stage_fill.ppn;
        model_insert(p_model, e, 1'b1, GPA_ENTRIES, p_ghosts, p_injected);
      end
      g_stage_valid = g_fill_valid && !fill_dropped;
      g_stage_fill  = g_fill;
      p_stage_valid = p_fill_valid && !fill_dropped;
      p_stage_fill  = p_fill;
      if (fence_start) begin
        model_fence(fence_op);
        fence_busy = 1'b1;
        fence_started = cycle;
        g_ghosts = 0;
        p_ghosts = 0;
      end

      @(posedge clk);
      #1;
      if (!rst_n) return;

      // G-stage table results, two cycles after the lookup
      check(g_result_valid == g_pipe[1].valid, "G result_valid");
      if (g_result_valid && g_pipe[1].valid) begin
        check(g_result.walk == g_pipe[1].walk, "G walk not echoed");
        if (g_result.hit) begin
          bit found;
          found = 1'b0;
          foreach (g_pipe[1].ok_list[i]) begin
            if (g_pipe[1].ok_list[i].level == int'(g_result.level) && g_pipe[1].ok_list[i].ppn == g_result.ppn)
              found = 1'b1;
          end
          check(found, $sformatf("%s: hit level %0d ppn %h matches no cached table", g_pipe[1].what, g_result.level,
                                 g_result.ppn));
          check(int'(g_result.level) <= g_pipe[1].bound, $sformatf(
                "%s: level %0d while level %0d is cached", g_pipe[1].what, g_result.level, g_pipe[1].bound));
          hits_seen++;
        end else begin
          check(g_pipe[1].bound == 4, $sformatf("%s: miss while level %0d is cached", g_pipe[1].what, g_pipe[1].bound));
          misses_seen++;
        end
        g_last_hit = g_result.hit;
        g_last_level = int'(g_result.level);
        g_last_ppn = g_result.ppn;
      end
      g_pipe[1] = g_pipe[0];
      g_pipe[0].valid = 1'b0;

      // GPA-to-HPA results
      check(p_result_valid == p_pipe[1].valid, "GPA result_valid");
      if (p_result_valid && p_pipe[1].valid) begin
        check(p_result.walk == p_pipe[1].walk, "GPA walk not echoed");
        if (p_result.hit) begin
          bit found;
          found = 1'b0;
          foreach (p_pipe[1].ok_list[i]) begin
            if (p_pipe[1].ok_list[i].ppn == p_result.ppn && p_pipe[1].ok_list[i].size == p_result.size &&
                p_pipe[1].ok_list[i].napot == p_result.napot && p_pipe[1].ok_list[i].gperm == p_result.gperm &&
                p_pipe[1].ok_list[i].pbmt == p_result.pbmt)
              found = 1'b1;
          end
          check(found, $sformatf("%s: hit ppn %h size %0d matches no cached leaf", p_pipe[1].what, p_result.ppn,
                                 p_result.size));
          hits_seen++;
          gpa_hits_seen++;
        end else begin
          check(p_pipe[1].bound == 4, $sformatf("%s: miss while a leaf is cached", p_pipe[1].what));
          misses_seen++;
        end
        p_last_hit = p_result.hit;
        p_last = p_result;
      end
      p_pipe[1] = p_pipe[0];
      p_pipe[0].valid = 1'b0;

      // Error reports and injection
      check(!s1_err.valid && !s1_result_valid && !s1_inj_taken, "first-stage cache active without traffic");
      if (g_err.valid) begin
        g_err_log.push_back(g_err);
        check(g_err.array == ARR_WC_G && g_err.inst == 0 && g_err.way == 0, "G error report names the wrong array");
        check(int'(g_err.index) < G_ENTRIES && g_err.syndrome != 0, "G error report index or syndrome");
        check(!g_err.stuck, "injected G error reported as a stuck bit");
      end
      if (p_err.valid) begin
        p_err_log.push_back(p_err);
        check(p_err.array == ARR_WC_GPA && p_err.inst == 0 && p_err.way == 0, "GPA error report names the wrong array");
        check(int'(p_err.index) < GPA_ENTRIES && p_err.syndrome != 0, "GPA error report index or syndrome");
        check(!p_err.stuck, "injected GPA error reported as a stuck bit");
      end
      if (g_inj_taken) begin
        g_inj_pulses++;
        g_inj.armed = 1'b0;
        if (!g_injected) begin
          g_ghosts++;
          if (mark_injected) foreach (g_model[i]) g_model[i].definite = 1'b0;
        end
      end
      if (p_inj_taken) begin
        p_inj_pulses++;
        p_inj.armed = 1'b0;
        if (!p_injected) begin
          p_ghosts++;
          if (mark_injected) foreach (p_model[i]) p_model[i].definite = 1'b0;
        end
      end

      // Fence done
      if (fence_done) begin
        done_pulses++;
        check(fence_busy, "fence done without a fence");
        check(cycle > fence_started + 1, "fence done in the start cycle");
        fence_busy = 1'b0;
      end
      if (fence_busy) check(cycle - fence_started < FENCE_BOUND, "fence not done within the bound");

      g_lookup_valid = 1'b0;
      p_lookup_valid = 1'b0;
      g_fill_valid = 1'b0;
      p_fill_valid = 1'b0;
      fence_start = 1'b0;
    endtask

    static task automatic idle(int n);
      repeat (n) tick();
    endtask

    // Drivers for the coming cycle
    static function automatic ist_wcg_lookup_t make_key(logic [VPN_W-1:0] gvpn, logic [VMID_W-1:0] vmid,
                                                 logic [CORE_W-1:0] core, logic g_mode = 1'b1);
      ist_wcg_lookup_t k;
      k.walk = WALK_W'(rand_below(16));
      k.gvpn = gvpn;
      k.g_mode = g_mode;
      k.vmid = vmid;
      k.core = core;
      return k;
    endfunction

    static task automatic put_g_fill(ist_wcg_lookup_t k, int level, logic [PPN_W-1:0] ppn);
      g_fill_valid = 1'b1;
      g_fill.gvpn = k.gvpn;
      g_fill.g_mode = k.g_mode;
      g_fill.vmid = k.vmid;
      g_fill.core = k.core;
      g_fill.level = LEVEL_W'(level);
      g_fill.ppn = ppn;
    endtask

    // The leaf base is the PPN with the bits below the size cleared, as the walker gives it
    static task automatic put_p_fill(ist_wcg_lookup_t k, ist_size_e size, logic [PPN_W-1:0] ppn, ist_gperm_t gperm = 4'b1111,
                              logic [1:0] pbmt = 2'b00);
      p_fill_valid = 1'b1;
      p_fill.gvpn = k.gvpn;
      p_fill.g_mode = k.g_mode;
      p_fill.vmid = k.vmid;
      p_fill.core = k.core;
      p_fill.ppn = ppn & {{(PPN_W - VPN_W) {1'b1}}, leaf_mask(size)};
      p_fill.size = size;
      p_fill.napot = size == SZ_64K;
      p_fill.gperm = gperm;
      p_fill.pbmt = pbmt;
    endtask

    static task automatic put_fence(ist_fence_kind_e kind, bit has_addr, logic [VPN_W-1:0] vpn, bit has_vmid,
                             logic [VMID_W-1:0] vmid);
      fence_start = 1'b1;
      fence_op.kind = kind;
      fence_op.has_addr = has_addr;
      fence_op.vpn = vpn;
      fence_op.has_asid = rand_below(2) == 1;
      fence_op.asid = 16'(rand64());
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

    static task automatic fence_and_wait(ist_fence_kind_e kind, bit has_addr, logic [VPN_W-1:0] vpn, bit has_vmid,
                                  logic [VMID_W-1:0] vmid);
      int done_count;
      done_count = done_pulses;
      put_fence(kind, has_addr, vpn, has_vmid, vmid);
      tick();
      wait_fence();
      idle(2);
      check(done_pulses == done_count + 1, "exactly one done per fence");
    endtask

    static task automatic g_probe(ist_wcg_lookup_t k);
      g_lookup_valid = 1'b1;
      g_lookup = k;
      tick();
      tick();
      tick();
    endtask

    static task automatic p_probe(ist_wcg_lookup_t k);
      p_lookup_valid = 1'b1;
      p_lookup = k;
      tick();
      tick();
      tick();
    endtask

    static task automatic arm(ref ist_inj_t inj, input int bit0, input bit two = 1'b0, input int bit1 = 0);
      inj.armed = 1'b1;
      inj.inst  = '0;
      inj.two   = two;
      inj.bit0  = INJ_BIT_W'(bit0);
      inj.bit1  = INJ_BIT_W'(bit1);
    endtask

    static task automatic do_reset();
      rst_n = 1'b0;
      g_lookup_valid = 1'b0;
      p_lookup_valid = 1'b0;
      g_fill_valid = 1'b0;
      p_fill_valid = 1'b0;
      g_stage_valid = 1'b0;
      p_stage_valid = 1'b0;
      fence_start = 1'b0;
      g_inj.armed = 1'b0;
      p_inj.armed = 1'b0;
      global_mode = 1'b0;
      repeat (3) @(posedge clk);
      #1;
      rst_n = 1'b1;
      g_model.delete();
      p_model.delete();
      g_ghosts = 0;
      p_ghosts = 0;
      g_pipe[0].valid = 1'b0;
      g_pipe[1].valid = 1'b0;
      p_pipe[0].valid = 1'b0;
      p_pipe[1].valid = 1'b0;
      fence_busy = 1'b0;
      g_err_log.delete();
      p_err_log.delete();
      mark_injected = 1'b0;
      g_inj_pulses = 0;
      p_inj_pulses = 0;
    endtask

    // GPA page number from its G-stage indices: level 3 (two extra bits for x4), 2, 1, 0
    static function automatic logic [VPN_W-1:0] gpa_of(int top, int l2, int l1, int page = 0);
      return {11'(top), 9'(l2), 9'(l1), 9'(page)};
    endfunction

    // Tests
    static task automatic test_g_levels();
      ist_wcg_lookup_t k;
      begin_test("g_table_levels");
      do_reset();
      k = make_key(gpa_of(1027, 5, 7, 9), 14'd33, 3'd1);
      g_probe(k);
      check(!g_last_hit, "empty cache misses");
      put_g_fill(k, 2, 44'h111);
      tick();
      tick();
      g_probe(k);
      check(g_last_hit && g_last_level == 2 && g_last_ppn == 44'h111, "level-2 table found");
      put_g_fill(k, 1, 44'h222);
      tick();
      tick();
      put_g_fill(k, 0, 44'h333);
      tick();
      tick();
      g_probe(k);
      check(g_last_hit && g_last_level == 0 && g_last_ppn == 44'h333, "level-0 table preferred");
      g_probe(make_key(gpa_of(1027, 5, 7, 400), 14'd33, 3'd1));
      check(g_last_hit && g_last_level == 0, "same level-0 table for another page");
      g_probe(make_key(gpa_of(1027, 5, 8, 1), 14'd33, 3'd1));
      check(g_last_hit && g_last_level == 1 && g_last_ppn == 44'h222, "level 1 for another level-1 index");
      g_probe(make_key(gpa_of(1027, 6, 7, 9), 14'd33, 3'd1));
      check(g_last_hit && g_last_level == 2 && g_last_ppn == 44'h111, "level 2 for another level-2 index");
      g_probe(make_key(gpa_of(1026, 5, 7, 9), 14'd33, 3'd1));
      check(!g_last_hit, "other root index misses");

      // Tags
      g_probe(make_key(gpa_of(1027, 5, 7, 9), 14'd33, 3'd1, 1'b0));
      check(!g_last_hit, "Sv39x4 does not see Sv48x4 tables");
      g_probe(make_key(gpa_of(1027, 5, 7, 9), 14'd34, 3'd1));
      check(!g_last_hit, "other VMID misses");
      g_probe(make_key(gpa_of(1027, 5, 7, 9), 14'd33, 3'd2));
      check(!g_last_hit, "other core misses in hart-local mode");
      global_mode = 1'b1;
      g_probe(make_key(gpa_of(1027, 5, 7, 9), 14'd33, 3'd2));
      check(g_last_hit && g_last_level == 0, "other core hits in global mode");
      global_mode = 1'b0;

      // Sv39x4: the root is level 2, so tables of level 1 and 0 are cached
      k = make_key(gpa_of(3, 300, 17, 2), 14'd33, 3'd1, 1'b0);
      put_g_fill(k, 1, 44'h444);
      tick();
      tick();
      g_probe(k);
      check(g_last_hit && g_last_level == 1 && g_last_ppn == 44'h444, "Sv39x4 level-1 table");

      // Refill replaces the matching entry
      put_g_fill(k, 1, 44'h555);
      tick();
      tick();
      g_probe(k);
      check(g_last_hit && g_last_ppn == 44'h555, "refill replaces");
      idle(3);
      end_test();
    endtask

    static task automatic test_gpa_sizes();
      ist_wcg_lookup_t k;
      begin_test("gpa_leaf_sizes");
      do_reset();
      put_p_fill(make_key(gpa_of(1, 1, 1, 5), 14'd7, 3'd0), SZ_4K, 44'hA_0005, 4'b1011, 2'b01);
      tick();
      tick();
      put_p_fill(make_key(gpa_of(1, 1, 2, 35), 14'd7, 3'd0), SZ_64K, 44'hB_0030, 4'b1101, 2'b10);
      tick();
      tick();
      put_p_fill(make_key(gpa_of(1, 2, 9, 100), 14'd7, 3'd0), SZ_2M, 44'hC_0200, 4'b0111, 2'b00);
      tick();
      tick();
      put_p_fill(make_key(gpa_of(1, 3, 4, 5), 14'd7, 3'd0), SZ_1G, 44'h3C_0000, 4'b1111, 2'b00);
      tick();
      tick();
      put_p_fill(make_key(gpa_of(2, 3, 4, 5), 14'd7, 3'd0), SZ_512G, 44'hE0_0000_0000, 4'b1001, 2'b00);
      tick();
      tick();

      p_probe(make_key(gpa_of(1, 1, 1, 5), 14'd7, 3'd0));
      check(p_last_hit && p_last.size == SZ_4K && p_last.ppn == 44'hA_0005 && p_last.gperm == 4'b1011 &&
            p_last.pbmt == 2'b01 && !p_last.napot, "4 KiB leaf");
      p_probe(make_key(gpa_of(1, 1, 1, 6), 14'd7, 3'd0));
      check(!p_last_hit, "next 4 KiB page misses");
      p_probe(make_key(gpa_of(1, 1, 2, 47), 14'd7, 3'd0));
      check(p_last_hit && p_last.size == SZ_64K && p_last.napot && p_last.ppn == 44'hB_0030 && p_last.pbmt == 2'b10,
            "64 KiB NAPOT leaf from another page of its range");
      p_probe(make_key(gpa_of(1, 1, 2, 48), 14'd7, 3'd0));
      check(!p_last_hit, "page past the 64 KiB range misses");
      p_probe(make_key(gpa_of(1, 2, 9, 511), 14'd7, 3'd0));
      check(p_last_hit && p_last.size == SZ_2M && p_last.ppn == 44'hC_0200 && p_last.gperm == 4'b0111, "2 MiB leaf");
      p_probe(make_key(gpa_of(1, 3, 500, 77), 14'd7, 3'd0));
      check(p_last_hit && p_last.size == SZ_1G && p_last.ppn == 44'h3C_0000, "1 GiB leaf");
      p_probe(make_key(gpa_of(2, 400, 4, 5), 14'd7, 3'd0));
      check(p_last_hit && p_last.size == SZ_512G && p_last.gperm == 4'b1001, "512 GiB leaf");
      p_probe(make_key(gpa_of(3, 3, 4, 5), 14'd7, 3'd0));
      check(!p_last_hit, "next 512 GiB region misses");

      // Tags
      k = make_key(gpa_of(1, 1, 1, 5), 14'd7, 3'd0);
      k.g_mode = 1'b0;
      p_probe(k);
      check(!p_last_hit, "Sv39x4 key misses an Sv48x4 leaf");
      p_probe(make_key(gpa_of(1, 1, 1, 5), 14'd8, 3'd0));
      check(!p_last_hit, "other VMID misses");
      p_probe(make_key(gpa_of(1, 1, 1, 5), 14'd7, 3'd6));
      check(!p_last_hit, "other core misses in hart-local mode");
      global_mode = 1'b1;
      p_probe(make_key(gpa_of(1, 1, 1, 5), 14'd7, 3'd6));
      check(p_last_hit && p_last.ppn == 44'hA_0005, "other core hits in global mode");
      global_mode = 1'b0;
      idle(3);
      end_test();
    endtask

    // Every entry is used before any is evicted, and a fill evicts exactly one
    static task automatic test_capacity(bit is_gpa);
      ist_wcg_lookup_t keys[$];
      ist_wcg_lookup_t extra;
      int entries;
      int hits;
      begin_test(is_gpa ? "gpa_capacity_and_replacement" : "g_capacity_and_replacement");
      do_reset();
      entries = is_gpa ? GPA_ENTRIES : G_ENTRIES;
      for (int i = 0; i < entries; i++) begin
        keys.push_back(make_key(gpa_of(i, i, 0), 14'd9, 3'd0));
        if (is_gpa) put_p_fill(keys[i], SZ_4K, 44'(i + 1));
        else put_g_fill(keys[i], 0, 44'(i + 1));
        tick();
      end
      hits = 0;
      foreach (keys[i]) begin
        if (is_gpa) p_probe(keys[i]);
        else g_probe(keys[i]);
        hits += int'(is_gpa ? p_last_hit : g_last_hit);
      end
      check(hits == entries, $sformatf("%0d of %0d entries hit with the cache just full", hits, entries));
      extra = make_key(gpa_of(2000, 0, 0), 14'd9, 3'd0);
      for (int r = 0; r < 2; r++) begin
        // The second fill of the same key is a refill and evicts nothing
        if (is_gpa) put_p_fill(extra, SZ_4K, 44'(16'hEEE + r));
        else put_g_fill(extra, 0, 44'(16'hEEE + r));
        tick();
        tick();
        if (is_gpa) p_probe(extra);
        else g_probe(extra);
        check(is_gpa ? (p_last_hit && p_last.ppn == 44'(16'hEEE + r)) : (g_last_hit && g_last_ppn == 44'(16'hEEE + r)),
              "newest fill present");
        hits = 0;
        foreach (keys[i]) begin
          if (is_gpa) p_probe(keys[i]);
          else g_probe(keys[i]);
          hits += int'(is_gpa ? p_last_hit : g_last_hit);
        end
        check(hits == entries - 1, $sformatf("%0d old entries left after one eviction", hits));
      end
      idle(3);
      end_test();
    endtask

    static task automatic test_fences();
      ist_wcg_lookup_t a;
      ist_wcg_lookup_t b;
      ist_wcg_lookup_t c;
      begin_test("gvma_fences");
      do_reset();
      a = make_key(gpa_of(10, 1, 1, 1), 14'd100, 3'd0);
      b = make_key(gpa_of(10, 2, 2, 2), 14'd100, 3'd0);
      c = make_key(gpa_of(10, 1, 1, 1), 14'd200, 3'd0);

      // First-stage fences leave G-stage structures alone
      put_g_fill(a, 1, 44'h1A);
      tick();
      tick();
      put_g_fill(c, 1, 44'h1C);
      tick();
      tick();
      put_p_fill(a, SZ_4K, 44'h2A);
      tick();
      tick();
      put_p_fill(b, SZ_2M, 44'h2B);
      tick();
      tick();
      put_p_fill(c, SZ_4K, 44'h2C);
      tick();
      tick();
      fence_and_wait(FK_VMA, 1'b0, '0, 1'b0, '0);
      fence_and_wait(FK_VMA, 1'b1, a.gvpn, 1'b0, '0);
      fence_and_wait(FK_VVMA, 1'b0, '0, 1'b1, 14'd100);
      fence_and_wait(FK_VVMA, 1'b1, a.gvpn, 1'b1, 14'd100);
      g_probe(a);
      check(g_last_hit, "first-stage fences kept the G-stage table");
      p_probe(a);
      check(p_last_hit, "first-stage fences kept the GPA leaf");

      // GPA fence: the leaf that holds the GPA goes, other leaves of the VMID stay, and every
      // G-stage table of the VMID goes
      fence_and_wait(FK_GVMA, 1'b1, gpa_of(10, 2, 2, 300), 1'b1, 14'd100);
      p_probe(b);
      check(!p_last_hit, "2 MiB leaf holding the fenced GPA removed");
      p_probe(a);
      check(p_last_hit, "other leaf of the VMID kept");
      g_probe(a);
      check(!g_last_hit, "G-stage tables of the VMID removed");
      g_probe(c);
      check(g_last_hit, "G-stage tables of another VMID kept");
      p_probe(c);
      check(p_last_hit, "leaf of another VMID kept");

      // GPA fence without a VMID reaches every VMID
      fence_and_wait(FK_GVMA, 1'b1, a.gvpn, 1'b0, '0);
      p_probe(a);
      check(!p_last_hit, "GPA fence for all VMIDs removed VMID 100");
      p_probe(c);
      check(!p_last_hit, "GPA fence for all VMIDs removed VMID 200");

      // VMID fence
      put_p_fill(a, SZ_1G, 44'h3A);
      tick();
      tick();
      put_p_fill(c, SZ_1G, 44'h3C);
      tick();
      tick();
      put_g_fill(a, 2, 44'h4A);
      tick();
      tick();
      fence_and_wait(FK_GVMA, 1'b0, '0, 1'b1, 14'd200);
      p_probe(c);
      check(!p_last_hit, "VMID fence removed its leaf");
      g_probe(c);
      check(!g_last_hit, "VMID fence removed its table");
      p_probe(a);
      check(p_last_hit, "VMID fence kept another VMID's leaf");
      g_probe(a);
      check(g_last_hit && g_last_level == 2, "VMID fence kept another VMID's table");

      // Fence of everything
      fence_and_wait(FK_GVMA, 1'b0, '0, 1'b0, '0);
      p_probe(a);
      check(!p_last_hit, "global fence removed the leaf");
      g_probe(a);
      check(!g_last_hit, "global fence removed the table");

      // A fill in the fence start cycle is dropped, and one after the done is kept
      put_g_fill(b, 0, 44'h5B);
      put_p_fill(b, SZ_4K, 44'h6B);
      put_fence(FK_GVMA, 1'b0, '0, 1'b1, 14'd999);
      tick();
      wait_fence();
      g_probe(b);
      check(!g_last_hit, "G fill in the fence start cycle dropped");
      p_probe(b);
      check(!p_last_hit, "GPA fill in the fence start cycle dropped");
      put_g_fill(b, 0, 44'h5B);
      put_p_fill(b, SZ_4K, 44'h6B);
      tick();
      tick();
      g_probe(b);
      p_probe(b);
      check(g_last_hit && p_last_hit, "fills after the fence kept");
      idle(3);
      end_test();
    endtask

    // Correctable errors are used and scrubbed, uncorrectable ones drop the entry
    static task automatic test_injection(bit is_gpa);
      ist_wcg_lookup_t a;
      int data_bits;
      int ppn_bit;
      begin_test(is_gpa ? "gpa_single_double_injection" : "g_single_double_injection");
      do_reset();
      data_bits = is_gpa ? P_DATA_BITS : G_DATA_BITS;
      ppn_bit = is_gpa ? P_PPN : G_PPN;
      a = make_key(gpa_of(20, 1, 2, 3), 14'd5, 3'd4);

      // Single data bit
      if (is_gpa) begin
        arm(p_inj, ppn_bit + 13);
        put_p_fill(a, SZ_4K, 44'h1234);
      end else begin
        arm(g_inj, ppn_bit + 13);
        put_g_fill(a, 0, 44'h1234);
      end
      tick();
      idle(2);
      check((is_gpa ? p_inj_pulses : g_inj_pulses) == 1, "injection taken once");
      if (is_gpa) p_probe(a);
      else g_probe(a);
      check(is_gpa ? (p_last_hit && p_last.ppn == 44'h1234) : (g_last_hit && g_last_ppn == 44'h1234),
            "corrected word used");
      if (is_gpa) begin
        check(p_err_log.size() == 1 && p_err_log[0].corrected &&
              p_err_log[0].syndrome == single_syndrome(ppn_bit + 13, data_bits), "single error reported");
        p_probe(a);
        check(p_last_hit && p_err_log.size() == 1, "scrubbed word clean");
      end else begin
        check(g_err_log.size() == 1 && g_err_log[0].corrected &&
              g_err_log[0].syndrome == single_syndrome(ppn_bit + 13, data_bits), "single error reported");
        g_probe(a);
        check(g_last_hit && g_err_log.size() == 1, "scrubbed word clean");
      end

      // Check bit
      g_err_log.delete();
      p_err_log.delete();
      if (is_gpa) begin
        arm(p_inj, data_bits + 3);
        put_p_fill(a, SZ_4K, 44'h2345);
      end else begin
        arm(g_inj, data_bits + 3);
        put_g_fill(a, 0, 44'h2345);
      end
      tick();
      idle(2);
      if (is_gpa) p_probe(a);
      else g_probe(a);
      check(is_gpa ? (p_last_hit && p_last.ppn == 44'h2345 && p_err_log.size() == 1 &&
                      p_err_log[0].syndrome == single_syndrome(data_bits + 3, data_bits)) :
                     (g_last_hit && g_last_ppn == 44'h2345 && g_err_log.size() == 1 &&
                      g_err_log[0].syndrome == single_syndrome(data_bits + 3, data_bits)), "check-bit error corrected");

      // Double error: a miss, one uncorrectable report, the entry gone, and a refill works
      g_err_log.delete();
      p_err_log.delete();
      if (is_gpa) begin
        arm(p_inj, ppn_bit + 2, 1'b1, ppn_bit + 17);
        put_p_fill(a, SZ_4K, 44'h3456);
      end else begin
        arm(g_inj, ppn_bit + 2, 1'b1, ppn_bit + 17);
        put_g_fill(a, 0, 44'h3456);
      end
      tick();
      idle(2);
      if (is_gpa) p_model.delete();
      else g_model.delete();
      if (is_gpa) p_probe(a);
      else g_probe(a);
      if (is_gpa) begin
        check(!p_last_hit && p_err_log.size() == 1 && !p_err_log[0].corrected &&
              p_err_log[0].syndrome == double_syndrome(ppn_bit + 2, ppn_bit + 17, data_bits), "double error dropped");
        p_probe(a);
        check(!p_last_hit && p_err_log.size() == 1, "dropped entry gone without a second report");
        put_p_fill(a, SZ_4K, 44'h4567);
        tick();
        tick();
        p_probe(a);
        check(p_last_hit && p_last.ppn == 44'h4567, "refill after drop");
      end else begin
        check(!g_last_hit && g_err_log.size() == 1 && !g_err_log[0].corrected &&
              g_err_log[0].syndrome == double_syndrome(ppn_bit + 2, ppn_bit + 17, data_bits), "double error dropped");
        g_probe(a);
        check(!g_last_hit && g_err_log.size() == 1, "dropped entry gone without a second report");
        put_g_fill(a, 0, 44'h4567);
        tick();
        tick();
        g_probe(a);
        check(g_last_hit && g_last_ppn == 44'h4567, "refill after drop");
      end

      // A flipped GPA bit makes the stored tag match another page; the corrected word does
      // not, so that lookup misses and drops the entry
      g_err_log.delete();
      p_err_log.delete();
      if (is_gpa) begin
        arm(p_inj, P_GVPN + 27);
        put_p_fill(make_key(gpa_of(24, 0, 0), 14'd5, 3'd4), SZ_4K, 44'h5678);
      end else begin
        arm(g_inj, G_GVPN + 18);
        put_g_fill(make_key(gpa_of(24, 0, 0), 14'd5, 3'd4), 1, 44'h5678);
      end
      tick();
      idle(2);
      if (is_gpa) p_model.delete();
      else g_model.delete();
      if (is_gpa) begin
        p_probe(make_key(gpa_of(24 ^ 1, 0, 0), 14'd5, 3'd4));
        check(!p_last_hit && p_err_log.size() == 1 && p_err_log[0].corrected, "mismatch after correction misses");
        p_probe(make_key(gpa_of(24, 0, 0), 14'd5, 3'd4));
        check(!p_last_hit, "mismatching entry dropped");
      end else begin
        g_probe(make_key(gpa_of(24 ^ 1, 0, 0), 14'd5, 3'd4));
        check(!g_last_hit && g_err_log.size() == 1 && g_err_log[0].corrected, "mismatch after correction misses");
        g_probe(make_key(gpa_of(24, 0, 0), 14'd5, 3'd4));
        check(!g_last_hit, "mismatching entry dropped");
      end
      idle(3);
      end_test();
    endtask

    // A flipped VMID bit hides an entry from the fence's stored-bit compare. The fence sweep
    // must drop it, so it can never hit once corrected.
    static task automatic test_vmid_flip_fence();
      ist_wcg_lookup_t a;
      ist_wcg_lookup_t flipped;
      ist_wcg_lookup_t other;
      begin_test("vmid_flip_fence");
      do_reset();
      a = make_key(gpa_of(30, 4, 4, 4), 14'h0010, 3'd2);
      flipped = make_key(gpa_of(30, 4, 4, 4), 14'h0011, 3'd2);
      other = make_key(gpa_of(31, 4, 4, 4), 14'h0012, 3'd2);

      // GPA-to-HPA entry, VMID-wide fence
      put_p_fill(other, SZ_4K, 44'h77);
      tick();
      tick();
      arm(p_inj, P_VMID + 0);
      put_p_fill(a, SZ_4K, 44'h99);
      tick();
      tick();
      idle(2);
      fence_and_wait(FK_GVMA, 1'b0, '0, 1'b1, 14'h0010);
      check(p_err_log.size() == 1 && p_err_log[0].corrected && p_err_log[0].syndrome == single_syndrome(P_VMID, P_DATA_BITS),
            "fence sweep found the flipped word");
      p_probe(a);
      check(!p_last_hit, "fenced VMID hits the corrected word");
      p_probe(flipped);
      check(!p_last_hit, "flipped VMID hits");
      p_probe(other);
      check(p_last_hit && p_last.ppn == 44'h77, "clean entry of another VMID kept");
      check(p_err_log.size() == 1, "swept word reported again");

      // GPA-to-HPA entry, fence by GPA and VMID
      p_err_log.delete();
      arm(p_inj, P_VMID + 3);
      put_p_fill(a, SZ_2M, 44'h200);
      tick();
      tick();
      idle(2);
      fence_and_wait(FK_GVMA, 1'b1, gpa_of(30, 4, 4, 100), 1'b1, 14'h0010);
      check(p_err_log.size() == 1, "address fence swept the flipped word");
      p_probe(a);
      check(!p_last_hit, "leaf escaped the GPA fence");

      // A flipped size bit (2 MiB stored as 4 KiB) hides the leaf from a fence on another page
      // of its range, and a lookup of its base page would still confirm
      p_err_log.delete();
      arm(p_inj, P_SIZE + 1);
      put_p_fill(a, SZ_2M, 44'h400);
      tick();
      tick();
      idle(2);
      p_model.delete();
      put_fence(FK_GVMA, 1'b1, gpa_of(30, 4, 4, 100), 1'b1, 14'h0010);
      tick();
      p_lookup_valid = 1'b1;
      p_lookup = make_key(gpa_of(30, 4, 4, 0), 14'h0010, 3'd2);
      tick();
      tick();
      tick();
      check(!p_last_hit, "corrected word used while its fence runs");
      wait_fence();
      idle(2);
      p_probe(make_key(gpa_of(30, 4, 4, 0), 14'h0010, 3'd2));
      check(!p_last_hit, "size-flipped leaf survived its fence");
      check(p_err_log.size() == 1, "size-flipped word reported once");

      // G-stage table entry
      arm(g_inj, G_VMID + 5);
      put_g_fill(a, 1, 44'h88);
      tick();
      tick();
      idle(2);
      fence_and_wait(FK_GVMA, 1'b1, a.gvpn, 1'b1, 14'h0010);
      check(g_err_log.size() == 1 && g_err_log[0].syndrome == single_syndrome(G_VMID + 5, G_DATA_BITS),
            "G fence sweep found the flipped word");
      g_probe(a);
      check(!g_last_hit, "G table escaped the fence");
      g_probe(make_key(a.gvpn, 14'h0010 ^ 14'h0020, 3'd2));
      check(!g_last_hit, "G table hits under the flipped VMID");

      // A first-stage fence sweeps too
      g_err_log.delete();
      arm(g_inj, G_PPN + 1, 1'b1, G_CORE);
      put_g_fill(other, 0, 44'h66);
      tick();
      tick();
      idle(2);
      g_model.delete();
      fence_and_wait(FK_VMA, 1'b0, '0, 1'b0, '0);
      check(g_err_log.size() == 1 && !g_err_log[0].corrected, "first-stage fence swept the double error");
      idle(3);
      end_test();
    endtask

    // Random traffic against the model. The exact run stays within capacity, the others do not.
    static task automatic test_random(string name, int cycles, bit wide, bit inject);
      int gpas;
      int pages;
      int vmids;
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
      gpa_hits_seen = 0;
      gpas = wide ? 8 : 2;
      pages = wide ? 64 : 4;
      vmids = wide ? 3 : 2;
      cores = wide ? 3 : 1;
      singles = 0;
      doubles = 0;
      for (int t = 0; t < cycles; t++) begin
        ist_wcg_lookup_t k;
        ist_size_e size;
        int roll;
        k = make_key(gpa_of(rand_below(gpas), rand_below(gpas), rand_below(gpas), rand_below(pages)),
                     14'(rand_below(vmids) + 1), CORE_W'(rand_below(cores)), rand_below(4) != 0);
        if (rand_below(100) < 60) begin
          g_lookup_valid = 1'b1;
          g_lookup = k;
        end
        if (rand_below(100) < 60) begin
          p_lookup_valid = 1'b1;
          p_lookup = k;
          p_lookup.walk = WALK_W'(rand_below(16));
        end
        if (wide) global_mode = rand_below(8) == 0;

        // Fills only outside fences, because each cache takes fills again as soon as its own
        // sweep ends; the start-cycle drop is covered by the fence test
        k = make_key(gpa_of(rand_below(gpas), rand_below(gpas), rand_below(gpas), rand_below(pages)),
                     14'(rand_below(vmids) + 1), CORE_W'(rand_below(cores)), rand_below(4) != 0);
        if (!fence_busy && rand_below(100) < 20) put_g_fill(k, rand_below(3), 44'(rand64()));
        if (!fence_busy && rand_below(100) < 20) begin
          // Leaves of different sizes may overlap, and then either one is a right answer
          case (rand_below(8))
            0, 1, 2: size = SZ_4K;
            3: size = SZ_64K;
            4, 5: size = SZ_2M;
            6: size = SZ_1G;
            default: size = SZ_512G;
          endcase
          put_p_fill(k, size, 44'(rand64()), 4'(rand64()), 2'(rand64()));
        end
        if (inject && !g_inj.armed && rand_below(100) < 3) begin
          roll = rand_below(102);
          if (rand_below(3) == 0) begin
            arm(g_inj, roll, 1'b1, (roll + 1 + rand_below(101)) % 102);
            doubles++;
          end else begin
            arm(g_inj, roll);
            singles++;
          end
        end
        if (inject && !p_inj.armed && rand_below(100) < 3) begin
          roll = rand_below(119);
          if (rand_below(3) == 0) begin
            arm(p_inj, roll, 1'b1, (roll + 1 + rand_below(118)) % 119);
            doubles++;
          end else begin
            arm(p_inj, roll);
            singles++;
          end
        end
        if (!fence_busy && !fence_start && !g_fill_valid && !p_fill_valid && rand_below(100) < 2) begin
          roll = rand_below(5);
          case (roll)
            0: put_fence(FK_GVMA, 1'b0, '0, 1'b0, '0);
            1: put_fence(FK_GVMA, 1'b0, '0, 1'b1, 14'(rand_below(vmids) + 1));
            2: put_fence(FK_GVMA, 1'b1, k.gvpn, 1'b1, 14'(rand_below(vmids) + 1));
            3: put_fence(FK_GVMA, 1'b1, k.gvpn, 1'b0, '0);
            default: put_fence(rand_below(2) == 1 ? FK_VMA : FK_VVMA, rand_below(2) == 1, k.gvpn, 1'b1, 14'd1);
          endcase
        end
        tick();
      end
      g_inj.armed = 1'b0;
      p_inj.armed = 1'b0;
      wait_fence();
      idle(4);
      check(hits_seen > cycles / 20 && misses_seen > cycles / 50 && gpa_hits_seen > cycles / 100, $sformatf(
            "hits %0d (GPA %0d) misses %0d", hits_seen, gpa_hits_seen, misses_seen));
      if (inject) begin
        single_reports = 0;
        double_reports = 0;
        foreach (g_err_log[i]) begin
          if (g_err_log[i].corrected) single_reports++;
          else double_reports++;
        end
        foreach (p_err_log[i]) begin
          if (p_err_log[i].corrected) single_reports++;
          else double_reports++;
        end
        check(single_reports <= singles && double_reports <= doubles, $sformatf(
              "reports %0d/%0d exceed injections %0d/%0d", single_reports, double_reports, singles, doubles));
        check(single_reports > 0 && double_reports > 0, "no injected error was ever found");
      end else begin
        check(g_err_log.size() == 0 && p_err_log.size() == 0, "error reported without injection");
      end
      end_test();
    endtask

    // Reset in mid-traffic empties both caches; a fill in the first cycle after reset is served
    static task automatic test_reset_traffic();
      ist_wcg_lookup_t a;
      begin_test("g_reset_in_traffic");
      do_reset();
      a = make_key(gpa_of(40, 1, 1, 1), 14'd3, 3'd6);
      put_g_fill(a, 0, 44'h99);
      put_p_fill(a, SZ_4K, 44'h98);
      tick();
      tick();
      g_lookup_valid = 1'b1;
      g_lookup = a;
      p_lookup_valid = 1'b1;
      p_lookup = a;
      put_fence(FK_GVMA, 1'b0, '0, 1'b0, '0);
      rst_n = 1'b0;
      @(posedge clk);
      #1;
      check(!g_result_valid && !p_result_valid && !fence_done, "nothing leaves during reset");
      g_lookup_valid = 1'b0;
      p_lookup_valid = 1'b0;
      fence_start = 1'b0;
      @(posedge clk);
      #1;
      check(!g_result_valid && !p_result_valid && !fence_done && !g_err.valid && !p_err.valid, "quiet in reset");
      rst_n = 1'b1;
      g_model.delete();
      p_model.delete();
      g_pipe[0].valid = 1'b0;
      g_pipe[1].valid = 1'b0;
      p_pipe[0].valid = 1'b0;
      p_pipe[1].valid = 1'b0;
      fence_busy = 1'b0;
      g_stage_valid = 1'b0;
      p_stage_valid = 1'b0;
      g_lookup_valid = 1'b1;
      g_lookup = a;
      p_lookup_valid = 1'b1;
      p_lookup = a;
      put_g_fill(a, 1, 44'h97);
      put_p_fill(a, SZ_2M, 44'h200);
      tick();
      tick();
      check(g_result_valid && !g_result.hit && p_result_valid && !p_result.hit, "first lookups after reset miss");
      tick();
      g_probe(a);
      p_probe(a);
      check(g_last_hit && g_last_level == 1 && g_last_ppn == 44'h97, "G fill in the first cycle after reset kept");
      check(p_last_hit && p_last.size == SZ_2M && p_last.ppn == 44'h200, "GPA fill in the first cycle after reset kept");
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
    g_lookup_valid = 1'b0;
    g_lookup = '0;
    p_lookup_valid = 1'b0;
    p_lookup = '0;
    g_fill_valid = 1'b0;
    g_fill = '0;
    p_fill_valid = 1'b0;
    p_fill = '0;
    fence_start = 1'b0;
    fence_op = '0;
    g_inj = '0;
    p_inj = '0;
    done_pulses = 0;
    g_ghosts = 0;
    p_ghosts = 0;
    g_pipe[0].valid = 1'b0;
    g_pipe[1].valid = 1'b0;
    p_pipe[0].valid = 1'b0;
    p_pipe[1].valid = 1'b0;

    if (bench::wanted("g_table_levels")) bench::test_g_levels();
    if (bench::wanted("gpa_leaf_sizes")) bench::test_gpa_sizes();
    if (bench::wanted("g_capacity_and_replacement")) bench::test_capacity(1'b0);
    if (bench::wanted("gpa_capacity_and_replacement")) bench::test_capacity(1'b1);
    if (bench::wanted("gvma_fences")) bench::test_fences();
    if (bench::wanted("g_single_double_injection")) bench::test_injection(1'b0);
    if (bench::wanted("gpa_single_double_injection")) bench::test_injection(1'b1);
    if (bench::wanted("vmid_flip_fence")) bench::test_vmid_flip_fence();
    if (bench::wanted("g_random_exact")) bench::test_random("g_random_exact", 20000, 1'b0, 1'b0);
    if (bench::wanted("g_random_eviction")) bench::test_random("g_random_eviction", 20000, 1'b1, 1'b0);
    if (bench::wanted("g_random_injection")) bench::test_random("g_random_injection", 20000, 1'b1, 1'b1);
    if (bench::wanted("g_reset_in_traffic")) bench::test_reset_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
