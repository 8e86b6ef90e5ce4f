// Walk cache stuck-bit testbench: one flop of each cache is held at a stuck value, and the
// testbench plays ist_ras with the retire list rules of the interface specification
module tb_walk_cache_stuck;
  import ist_pkg::*;

  localparam int S1_ENTRIES = 32;
  localparam int G_ENTRIES = 32;
  localparam int GPA_ENTRIES = 64;
  localparam int CACHES = 3;
  localparam int CACHE_S1 = 0;
  localparam int CACHE_G = 1;
  localparam int CACHE_GPA = 2;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int FENCE_BOUND = 64;

  // PPN bit 3 is data bit 3 of every cache word, and every PPN used here has it clear
  localparam int STUCK_BIT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s1_lookup_valid;
  ist_wc_lookup_t s1_lookup;
  logic s1_result_valid;
  ist_wc_result_t s1_result;
  logic s1_fill_valid;
  ist_wc_fill_t s1_fill;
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
  ist_err_t err[CACHES];
  ist_retire_list_t retire[CACHES];
  logic [CACHES-1:0] inj_taken;

  always #5 clk = ~clk;

  ist_walk_cache #(
      .S1_ENTRIES (S1_ENTRIES),
      .G_ENTRIES  (G_ENTRIES),
      .GPA_ENTRIES(GPA_ENTRIES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_global_mode(1'b0),
      .i_lookup_valid(s1_lookup_valid),
      .i_lookup(s1_lookup),
      .o_result_valid(s1_result_valid),
      .o_result(s1_result),
      .i_fill_valid(s1_fill_valid),
      .i_fill(s1_fill),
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
      .i_retire(retire[CACHE_S1]),
      .o_err(err[CACHE_S1]),
      .i_inj('0),
      .o_inj_taken(inj_taken[CACHE_S1]),
      .i_g_retire(retire[CACHE_G]),
      .o_g_err(err[CACHE_G]),
      .i_g_inj('0),
      .o_g_inj_taken(inj_taken[CACHE_G]),
      .i_gpa_retire(retire[CACHE_GPA]),
      .o_gpa_err(err[CACHE_GPA]),
      .i_gpa_inj('0),
      .o_gpa_inj_taken(inj_taken[CACHE_GPA])
  );

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  int checks = 0;
  string test_name = "";
  string selected = "";  // +test, empty for every test
  longint cycle = 0;

  // Stuck flops, put back after every clock edge
  bit stuck_on[CACHES];
  int stuck_entry[CACHES];

  // Retire lists as ist_ras keeps them. A word reported stuck in cycle t is listed from
  // cycle t + 2 in the lowest free entry, never twice, and a full list sets overflow.
  ist_err_t reports[CACHES][$];
  bit overflow[CACHES];
  bit free_request[CACHES][RETIRE_ENTRIES];
  bit pending[CACHES];
  ist_err_t pending_err[CACHES];
  bit preset_request[CACHES];
  ist_retire_list_t preset_list[CACHES];

  // Drivers, one cycle each from a falling edge
  int last_fill_entry;

  // Tasks and functions are static methods of a class, so that Verilator compiles each one
  // as its own C++ function instead of inlining all of them into the process that calls them
  class bench;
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

    static function automatic int entries_of(int c);
      if (c == CACHE_S1) return S1_ENTRIES;
      if (c == CACHE_G) return G_ENTRIES;
      return GPA_ENTRIES;
    endfunction

    static function automatic ist_array_e array_of(int c);
      if (c == CACHE_S1) return ARR_WC_S1;
      if (c == CACHE_G) return ARR_WC_G;
      return ARR_WC_GPA;
    endfunction

    // Stored words, read through the hierarchy to see where a fill landed
    static function automatic bit word_valid(int c, int e);
      if (c == CACHE_S1) return dut.data_r[e].valid;
      if (c == CACHE_G) return dut.g_full.u_g.data_r[e].valid;
      return dut.g_full.u_gpa.data_r[e].valid;
    endfunction

    static function automatic logic [PPN_W-1:0] word_ppn(int c, int e);
      if (c == CACHE_S1) return dut.data_r[e].ppn;
      if (c == CACHE_G) return dut.g_full.u_g.data_r[e].ppn;
      return dut.g_full.u_gpa.data_r[e].ppn;
    endfunction

    // PPN of key n, with the stuck bit clear and nonzero above it
    static function automatic logic [PPN_W-1:0] ppn_of(int n);
      return PPN_W'(longint'(n + 1) << 12) | PPN_W'(5);
    endfunction

    // The stuck bit is left out of the compare
    static function automatic int entry_of(int c, int n);
      logic [PPN_W-1:0] mask;
      mask = ~(PPN_W'(1) << STUCK_BIT);
      for (int e = 0; e < entries_of(c); e++) begin
        if (word_valid(c, e) && ((word_ppn(c, e) ^ ppn_of(n)) & mask) == '0) return e;
      end
      return -1;
    endfunction

    static function automatic ist_retire_list_t list_add(ist_retire_list_t list, ist_err_t e, inout bit full);
      for (int i = 0; i < RETIRE_ENTRIES; i++) begin
        if (list[i].valid && list[i].inst == e.inst && list[i].index == e.index && list[i].way == e.way) return list;
      end
      for (int i = 0; i < RETIRE_ENTRIES; i++) begin
        if (!list[i].valid) begin
          list[i].valid = 1'b1;
          list[i].inst  = e.inst;
          list[i].index = e.index;
          list[i].way   = e.way;
          return list;
        end
      end
      full = 1'b1;
      return list;
    endfunction

    static function automatic bit listed(int c, int e);
      for (int i = 0; i < RETIRE_ENTRIES; i++) begin
        if (retire[c][i].valid && int'(retire[c][i].index) == e) return 1'b1;
      end
      return 1'b0;
    endfunction

    static task automatic step(int n);
      repeat (n) @(negedge clk);
    endtask

    static task automatic idle_inputs();
      s1_lookup_valid = 1'b0;
      s1_lookup = '0;
      s1_fill_valid = 1'b0;
      s1_fill = '0;
      g_lookup_valid = 1'b0;
      g_lookup = '0;
      g_fill_valid = 1'b0;
      g_fill = '0;
      p_lookup_valid = 1'b0;
      p_lookup = '0;
      p_fill_valid = 1'b0;
      p_fill = '0;
      fence_start = 1'b0;
      fence_op = '0;
    endtask

    // Key n is a level-0 table (S1 and G) or a 4 KiB leaf (GPA) at page number n << 9
    static task automatic do_fill(int c, int n);
      logic [VPN_W-1:0] page;
      page = VPN_W'(longint'(n) << 9);
      case (c)
        CACHE_S1: begin
          s1_fill_valid = 1'b1;
          s1_fill = '0;
          s1_fill.vpn = page;
          s1_fill.stage = STG_S;
          s1_fill.asid = 16'h0042;
          s1_fill.core = 3'd1;
          s1_fill.ppn = ppn_of(n);
        end
        CACHE_G: begin
          g_fill_valid = 1'b1;
          g_fill = '0;
          g_fill.gvpn = page;
          g_fill.vmid = 14'h0042;
          g_fill.core = 3'd1;
          g_fill.ppn = ppn_of(n);
        end
        default: begin
          p_fill_valid = 1'b1;
          p_fill = '0;
          p_fill.gvpn = page;
          p_fill.vmid = 14'h0042;
          p_fill.core = 3'd1;
          p_fill.ppn = ppn_of(n);
          p_fill.size = SZ_4K;
          p_fill.gperm = '{r: 1'b1, w: 1'b1, x: 1'b0, d: 1'b1};
        end
      endcase
      step(1);
      s1_fill_valid = 1'b0;
      g_fill_valid = 1'b0;
      p_fill_valid = 1'b0;
      last_fill_entry = entry_of(c, n);
      step(1);
    endtask

    static task automatic do_lookup(int c, int n, output bit hit, output logic [PPN_W-1:0] ppn);
      logic [VPN_W-1:0] page;
      page = VPN_W'(longint'(n) << 9) | VPN_W'(9'h1A5);
      case (c)
        CACHE_S1: begin
          s1_lookup_valid = 1'b1;
          s1_lookup = '0;
          s1_lookup.walk = 4'd3;
          s1_lookup.vpn = page;
          s1_lookup.stage = STG_S;
          s1_lookup.asid = 16'h0042;
          s1_lookup.core = 3'd1;
        end
        CACHE_G: begin
          g_lookup_valid = 1'b1;
          g_lookup = '0;
          g_lookup.walk = 4'd3;
          g_lookup.gvpn = page;
          g_lookup.vmid = 14'h0042;
          g_lookup.core = 3'd1;
        end
        default: begin
          p_lookup_valid = 1'b1;
          p_lookup = '0;
          p_lookup.walk = 4'd3;
          p_lookup.gvpn = VPN_W'(longint'(n) << 9);
          p_lookup.vmid = 14'h0042;
          p_lookup.core = 3'd1;
        end
      endcase
      step(1);
      s1_lookup_valid = 1'b0;
      g_lookup_valid  = 1'b0;
      p_lookup_valid  = 1'b0;
      step(1);
      case (c)
        CACHE_S1: begin
          check(s1_result_valid, "no first-stage result");
          hit = s1_result.hit;
          ppn = s1_result.ppn;
        end
        CACHE_G: begin
          check(g_result_valid, "no G-stage result");
          hit = g_result.hit;
          ppn = g_result.ppn;
        end
        default: begin
          check(p_result_valid, "no GPA-to-HPA result");
          hit = p_result.hit;
          ppn = p_result.ppn;
        end
      endcase
      step(1);
    endtask

    // A fence that covers nothing of key n, so only its sweep for check-bit errors acts
    static task automatic sweep_fence(int c);
      int n;
      fence_op = '0;
      if (c == CACHE_S1) begin
        fence_op.kind = FK_VMA;
        fence_op.has_asid = 1'b1;
        fence_op.asid = 16'h7777;
      end else begin
        fence_op.kind = FK_GVMA;
        fence_op.has_vmid = 1'b1;
        fence_op.vmid = 14'h0777;
      end
      fence_start = 1'b1;
      step(1);
      fence_start = 1'b0;
      n = 0;
      while (!fence_done && n < FENCE_BOUND) begin
        step(1);
        n++;
      end
      check(fence_done, "fence never finished");
      step(2);
    endtask

    static task automatic do_reset();
      idle_inputs();
      rst_n = 1'b0;
      for (int c = 0; c < CACHES; c++) begin
        stuck_on[c] = 1'b0;
        reports[c].delete();
        overflow[c] = 1'b0;
        preset_request[c] = 1'b0;
        for (int i = 0; i < RETIRE_ENTRIES; i++) free_request[c][i] = 1'b0;
      end
      step(3);
      rst_n = 1'b1;
      step(1);
    endtask

    static task automatic free_entry(int c, int e);
      for (int i = 0; i < RETIRE_ENTRIES; i++) begin
        if (retire[c][i].valid && int'(retire[c][i].index) == e) free_request[c][i] = 1'b1;
      end
      step(2);
      check(!listed(c, e), "freed entry still listed");
    endtask

    // Fill fresh keys from n until one lands on entry e; the key that did is returned
    static task automatic fill_onto(int c, int e, inout int n, output int landed);
      landed = -1;
      for (int tries = 0; tries < 2 * entries_of(c) && landed < 0; tries++) begin
        do_fill(c, n);
        if (entry_of(c, n) == e) landed = n;
        n++;
      end
      check(landed >= 0, $sformatf("no fill reached entry %0d", e));
    endtask

    // The two lookups that find a stuck bit: a plain correction and scrub, then the error is
    // back and the word is reported stuck and dropped. Both answer from the corrected word.
    static task automatic find_stuck(int c, int n, int e, string what);
      bit hit;
      logic [PPN_W-1:0] ppn;
      int count;
      count = reports[c].size();
      do_lookup(c, n, hit, ppn);
      check(hit && ppn == ppn_of(n), {what, ": first lookup uses the corrected word"});
      do_lookup(c, n, hit, ppn);
      check(hit && ppn == ppn_of(n), {what, ": lookup that finds the stuck bit uses the corrected word"});
      step(2);
      check(reports[c].size() == count + 2, $sformatf("%s: %0d reports, expected 2", what, reports[c].size() - count));
      if (reports[c].size() == count + 2) begin
        check(reports[c][count].corrected && !reports[c][count].stuck && int'(reports[c][count].index) == e, {
              what, ": first report is a plain correction of the entry"});
        check(reports[c][count+1].corrected && reports[c][count+1].stuck && int'(reports[c][count+1].index) == e, {
              what, ": second report is a stuck correction of the entry"});
      end
    endtask

    static task automatic test_stuck(int c, string name);
      bit hit;
      logic [PPN_W-1:0] ppn;
      int e;
      int n;
      int landed;
      int count;
      int other;
      int race_entry;
      begin_test({"stuck_", name});
      do_reset();

      // Clean fill, then the stuck bit
      do_fill(c, 1);
      e = entry_of(c, 1);
      check(e >= 0, "fill not found in the array");
      if (e < 0) e = 0;
      do_lookup(c, 1, hit, ppn);
      check(hit && ppn == ppn_of(1) && reports[c].size() == 0, "clean fill hits without a report");
      stuck_entry[c] = e;
      stuck_on[c] = 1'b1;
      step(1);

      // Retired after its second corrected error
      find_stuck(c, 1, e, "stuck bit");
      step(2);
      check(listed(c, e), "stuck entry not on the retire list");
      check(!overflow[c], "overflow with a free list entry");
      do_lookup(c, 1, hit, ppn);
      check(!hit, "retired entry still answers");

      // Fills skip it, lookups never use it, and its error is not reported
      count = reports[c].size();
      do_fill(c, 1);
      check(entry_of(c, 1) >= 0 && entry_of(c, 1) != e, "refill placed in the retired entry");
      do_lookup(c, 1, hit, ppn);
      check(hit && ppn == ppn_of(1), "refill answers cleanly");
      for (n = 2; n < entries_of(c) + 4; n++) begin
        do_fill(c, n);
        check(!word_valid(c, e), $sformatf("fill %0d reached the retired entry", n));
        do_lookup(c, n, hit, ppn);
        check(hit && ppn == ppn_of(n), $sformatf("fill %0d does not answer", n));
      end
      sweep_fence(c);
      check(reports[c].size() == count, "retired entry reported");
      check(!word_valid(c, e), "retired entry valid after a fence");

      // A freed entry is used again, and its stuck bit retires it again
      free_entry(c, e);
      fill_onto(c, e, n, landed);
      if (landed >= 0) begin
        find_stuck(c, landed, e, "freed entry");
        step(2);
        check(listed(c, e), "freed entry not listed again");
        do_lookup(c, landed, hit, ppn);
        check(!hit, "relisted entry answers");
      end

      // A fill that lands in the few cycles before the list entry is ignored once listed
      free_entry(c, e);
      fill_onto(c, e, n, landed);
      if (landed >= 0) begin
        do_lookup(c, landed, hit, ppn);
        do_lookup(c, landed, hit, ppn);
        do_fill(c, n);
        other = n;
        race_entry = last_fill_entry;
        n++;
        step(3);
        check(listed(c, e), "entry not listed after the race");
        do_lookup(c, other, hit, ppn);
        if (race_entry == e) check(!hit, "fill that landed in the listing window answers");
        else check(hit && ppn == ppn_of(other), "fill placed elsewhere does not answer");
      end

      // A full list: the word keeps being dropped and its next request walks
      for (int i = 0; i < RETIRE_ENTRIES; i++) free_request[c][i] = 1'b1;
      step(2);
      sweep_fence(c);
      preset_list[c] = '0;
      for (int i = 0; i < RETIRE_ENTRIES; i++) begin
        preset_list[c][i].valid = 1'b1;
        preset_list[c][i].index = SET_W'((e + 1 + i) % entries_of(c));
      end
      preset_request[c] = 1'b1;
      step(2);
      for (int round = 0; round < 2; round++) begin
        fill_onto(c, e, n, landed);
        if (landed >= 0) begin
          find_stuck(c, landed, e, $sformatf("full list round %0d", round));
          step(2);
          check(overflow[c], "full list without overflow");
          check(!listed(c, e), "entry listed in a full list");
          do_lookup(c, landed, hit, ppn);
          check(!hit, "dropped stuck entry answers");
        end
      end

      // A fence sweep also finds the error back after a scrub
      for (int i = 0; i < RETIRE_ENTRIES; i++) free_request[c][i] = 1'b1;
      step(2);
      fill_onto(c, e, n, landed);
      if (landed >= 0) begin
        count = reports[c].size();
        do_lookup(c, landed, hit, ppn);
        check(hit && ppn == ppn_of(landed), "sweep case: corrected word used");
        sweep_fence(c);
        check(reports[c].size() == count + 2, "sweep case: two reports");
        if (reports[c].size() == count + 2) begin
          check(!reports[c][count].stuck && reports[c][count+1].stuck && int'(reports[c][count+1].index) == e,
                "sweep case: the sweep reports the entry stuck");
        end
        check(listed(c, e), "sweep case: entry listed");
      end
      end_test();
    endtask
  endclass
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    #1;
    if (stuck_on[CACHE_S1]) dut.data_r[stuck_entry[CACHE_S1]][STUCK_BIT] = 1'b1;
    if (stuck_on[CACHE_G]) dut.g_full.u_g.data_r[stuck_entry[CACHE_G]][STUCK_BIT] = 1'b1;
    if (stuck_on[CACHE_GPA]) dut.g_full.u_gpa.data_r[stuck_entry[CACHE_GPA]][STUCK_BIT] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CACHES; c++) begin
        retire[c] <= '0;
        pending[c] = 1'b0;
      end
    end else begin
      for (int c = 0; c < CACHES; c++) begin
        ist_retire_list_t list;
        bit full;
        list = preset_request[c] ? preset_list[c] : retire[c];
        preset_request[c] = 1'b0;
        full = 1'b0;
        for (int i = 0; i < RETIRE_ENTRIES; i++) begin
          if (free_request[c][i]) list[i].valid = 1'b0;
          free_request[c][i] = 1'b0;
        end
        if (pending[c]) list = bench::list_add(list, pending_err[c], full);
        if (full) overflow[c] = 1'b1;
        retire[c] <= list;
        pending[c] = err[c].valid && err[c].stuck;
        pending_err[c] = err[c];
        if (err[c].valid) begin
          reports[c].push_back(err[c]);
          bench::check(err[c].array == bench::array_of(c) && err[c].inst == 0 && err[c].way == 0, "report names the wrong array");
        end
      end
    end
  end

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
    bench::idle_inputs();
    for (int c = 0; c < CACHES; c++) retire[c] = '0;
    if (bench::wanted("stuck_first_stage")) bench::test_stuck(CACHE_S1, "first_stage");
    if (bench::wanted("stuck_g_stage")) bench::test_stuck(CACHE_G, "g_stage");
    if (bench::wanted("stuck_gpa")) bench::test_stuck(CACHE_GPA, "gpa");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
