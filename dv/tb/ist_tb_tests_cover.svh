// Tests for cover points that no other test reached

// Stuck cells in walk-cache words. Injection never makes a walk-cache word stuck, so the
// testbench sets one stored bit again after every clock edge, and a scrub of the word
// only clears it until the next falling edge. The stored words are copied while a test
// watches them, to find the entry that a walk filled.
localparam int WC_CACHES = 3;

bit               wc_watch = 1'b0;
bit               wc_word_valid[WC_CACHES][ist_cfg_pkg::WC_GPA_ENTRIES];
logic [PPN_W-1:0] wc_word_ppn  [WC_CACHES][ist_cfg_pkg::WC_GPA_ENTRIES];
bit               stuck_wc_on   [WC_CACHES];
int               stuck_wc_entry[WC_CACHES];
int               stuck_wc_bit  [WC_CACHES];

`ifndef IST_NETLIST
always @(negedge clk) begin
  if (wc_watch) begin
    for (int e = 0; e < ist_cfg_pkg::WC_S1_ENTRIES; e++) begin
      wc_word_valid[0][e] = u_dut.u_walk_cache.data_r[e].valid;
      wc_word_ppn[0][e]   = u_dut.u_walk_cache.data_r[e].ppn;
    end
  end
  if (stuck_wc_on[0]) u_dut.u_walk_cache.data_r[stuck_wc_entry[0]][stuck_wc_bit[0]] = 1'b1;
end

if (ist_cfg_pkg::FULL_BUILD) begin : g_stuck_wc_guest
  always @(negedge clk) begin
    if (wc_watch) begin
      for (int e = 0; e < ist_cfg_pkg::WC_G_ENTRIES; e++) begin
        wc_word_valid[1][e] = u_dut.u_walk_cache.g_full.u_g.data_r[e].valid;
        wc_word_ppn[1][e]   = u_dut.u_walk_cache.g_full.u_g.data_r[e].ppn;
      end
      for (int e = 0; e < ist_cfg_pkg::WC_GPA_ENTRIES; e++) begin
        wc_word_valid[2][e] = u_dut.u_walk_cache.g_full.u_gpa.data_r[e].valid;
        wc_word_ppn[2][e]   = u_dut.u_walk_cache.g_full.u_gpa.data_r[e].ppn;
      end
    end
    if (stuck_wc_on[1]) u_dut.u_walk_cache.g_full.u_g.data_r[stuck_wc_entry[1]][stuck_wc_bit[1]] = 1'b1;
    if (stuck_wc_on[2]) u_dut.u_walk_cache.g_full.u_gpa.data_r[stuck_wc_entry[2]][stuck_wc_bit[2]] = 1'b1;
  end
end
`endif

class ist_tb_tests_cover extends ist_tb_tests_answer;

// Resets under traffic while the cores keep fences of every kind outstanding
task automatic test_reset_fences();
  int unsigned fences;
  setup_random_pages(32, 0);
  u_axi.ready_pct = 80;
  u_axi.extra_delay_max = 60;
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].rate = 70;
    core_cfg[c].fence_rate = 200;
    core_cfg[c].fence_mix = 8'hff;
  end
  start_block();
  traffic(1'b1);
  for (int k = 0; k < 4; k++) begin
    tick(random_range(4000, 1500));
    reset_block(random_range(20, 1));
    wait_init();
  end
  tick(2000);
  drain();
  fences = 0;
  for (int c = 0; c < NUM_CORES; c++) fences += core_stats[c].fences_done;
  require(fences > 0, "fences done between the resets", "reset_fences_done");
  require(total_responses() > 0, "requests answered after the resets", "reset_fences_answers");
endtask

// Global mode set and cleared again. Cores 0 and 1 run one ASID on different tables, so
// once GLOBAL is clear each must get only its own translations.
task automatic test_global_clear();
  longint unsigned root_b;
  page_t           p;
  setup_tables();
  root_b = ist_pt_alloc(cycle);
  core_cfg[0].satp = satp_of(SV39, 9, root39);
  core_cfg[1].satp = satp_of(SV39, 9, root_b);
  core_cfg[2].satp = satp_of(SV39, 9, root39);
  for (int i = 0; i < 24; i++) begin
    ist_size_e size;
    size = ist_size_e'(i % 4 == 3 ? SZ_2M : i % 4 == 2 ? SZ_64K : SZ_4K);
    p = map_page(root39, 3, size, LEAF_RWX | (i % 2 == 0 ? PTE_G : 0), 0);
    void'(map_at(root_b, 3, p.va, size, LEAF_RWX | (i % 3 == 0 ? PTE_G : 0), 0));
    give_page(0, p);
  end
  start_block();

  // Cores 0 and 2 share the first tables in global mode
  reg_write(REG_CTRL, 32'h1);
  tick(2000);
  foreach (pages[0][i]) push_req(0, pages[0][i], ACC_LOAD);
  drain();
  foreach (pages[0][i]) push_req(2, pages[0][i], ACC_LOAD);
  drain();

  // Back to hart-local mode, then core 1 walks its own tables and core 0 must not see them
  reg_write(REG_CTRL, 32'h0);
  reg_expect(REG_CTRL, 32'h1, 32'h0, "global mode cleared", "global_clear_ctrl");
  foreach (pages[0][i]) push_req(1, pages[0][i], ACC_LOAD);
  drain();
  foreach (pages[0][i]) push_req(0, pages[0][i], ACC_STORE);
  drain();

  // Cleared while the flush of a switch may still run, then set again
  reg_write(REG_CTRL, 32'h1);
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_CTRL, 32'h1);
  tick(2000);
  foreach (pages[0][i]) push_req(2, pages[0][i], ACC_LOAD);
  drain();
  reg_write(REG_CTRL, 32'h0);
  foreach (pages[0][i]) push_req(1, pages[0][i], ACC_LOAD);
  drain();
  require(core_stats[0].responses == 2 * pages[0].size(), "core 0 answered", "global_clear_core0_answers");
  require(core_stats[1].responses == 2 * pages[0].size(), "core 1 answered", "global_clear_core1_answers");
endtask

// Stuck walk-cache words

function automatic int wc_cache_of(int array);
  return array == ARR_WC_S1 ? 0 : array == ARR_WC_G ? 1 : 2;
endfunction

function automatic int wc_entries_of(int cache);
  return cache == 0 ? ist_cfg_pkg::WC_S1_ENTRIES : cache == 1 ? ist_cfg_pkg::WC_G_ENTRIES : ist_cfg_pkg::WC_GPA_ENTRIES;
endfunction

// Valid entries whose PPN is the one of a PTE: the next table of a pointer, or a G leaf
function automatic void wc_entries_holding(int cache, longint unsigned pte, ref int found[$]);
  logic [PPN_W-1:0] ppn;
  ppn = PPN_W'((pte >> 10) & ((64'd1 << PPN_W) - 1));
  found.delete();
  for (int e = 0; e < wc_entries_of(cache); e++)
  if (wc_word_valid[cache][e] && wc_word_ppn[cache][e] == ppn) found.push_back(e);
endfunction

// The first page's walk fills the shared entry, then one PPN bit that the entry holds
// clear sticks at one. The second page's walk corrects and scrubs the word, and the
// third finds the error again and reports it stuck. Both are answered from the corrected
// word. The fourth page misses, walks the table again and refills another entry, which
// the fifth page hits.
task automatic wc_stuck_round(int array, shared_set_t s, int list_entry);
  int              cache;
  int              found         [$];
  int              entry;
  int              stuck_bit;
  logic     [31:0] location;
  logic     [31:0] previous      [4];
  logic     [31:0] status_before;
  int unsigned     entry_reads;
  int unsigned     leaf_reads    [5];
  string           name;
  cache = wc_cache_of(array);
  name  = ARRAY_NAMES[array];
  retire_snapshot(array, previous, status_before);
  reg_write(REG_RAS_CLEAR, 32'h0100_0000 | (32'h101 << array));

  // Clean fill
  entry_reads = leaf_reads_of(s.entry_slot);
  push_shared(0, s, 0, 0);
  drain();
  require(leaf_reads_of(s.entry_slot) == entry_reads + 1, $sformatf("%s: the first walk reads the PTE at %h", name,
                                                                     s.entry_slot), "wc_stuck_fill_read");
  wc_entries_holding(cache, ist_mem_peek(s.entry_slot), found);
  require(found.size() == 1, $sformatf("%s: one entry holds the PTE at %h (%0d)", name, s.entry_slot, found.size()),
          "wc_stuck_entry_found");
  if (found.size() != 1) return;
  entry = found[0];
  stuck_bit = -1;
  for (int b = 8; b >= 0; b--) if (!wc_word_ppn[cache][entry][b]) stuck_bit = b;
  require(stuck_bit >= 0, $sformatf("%s entry %0d: a clear PPN bit to stick", name, entry), "wc_stuck_bit_found");
  if (stuck_bit < 0) return;
  location = location_of(array, 0, 0, entry);
  $display("%s: entry %0d holds the PTE at %h, PPN bit %0d sticks", name, entry, s.entry_slot, stuck_bit);

  stuck_wc_entry[cache] = entry;
  stuck_wc_bit[cache] = stuck_bit;
  stuck_wc_on[cache] = 1'b1;
  tick(4);
  error_count_is(array, 0, 0, {name, ": no error before a lookup reads the stuck word"}, "wc_stuck_quiet");
  for (int k = 1; k < 5; k++) leaf_reads[k] = leaf_reads_of(s.leaf_slot[k]);
  entry_reads = leaf_reads_of(s.entry_slot);

  // Corrected and scrubbed
  push_shared(0, s, 1, 0);
  drain();
  tick(8);
  error_count_is(array, 1, 0, {name, ": the first lookup corrects the word"}, "wc_stuck_first_ce");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h5, {name, ": the log holds the corrected error"}, "wc_stuck_log_first");
  reg_expect(REG_LOG_LOCATION, RETIRE_FIELDS | 32'h7, location, {name, ": log location"}, "wc_stuck_log_location");
  for (int i = 0; i < 4; i++)
  reg_expect(REG_RETIRE + 16 * array + 4 * i, 32'hffff_ffff, previous[i], {name, ": a scrub lists nothing"},
             "wc_stuck_scrub_unlisted");

  // Found stuck, dropped and listed
  push_shared(0, s, 2, 0);
  drain();
  tick(8);
  error_count_is(array, 2, 0, {name, ": corrected, then corrected again and reported stuck"}, "wc_stuck_count");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h7, {name, ": the stuck report overflowed the log"}, "wc_stuck_log");
  require(leaf_reads_of(s.entry_slot) == entry_reads, $sformatf(
          "%s: the second and third pages are answered from the entry (%0d reads of its PTE)", name,
          leaf_reads_of(s.entry_slot) - entry_reads), "wc_stuck_answered_from_entry");
  expect_retired(array, list_entry, location, previous, status_before, name);

  // Walked again and refilled elsewhere
  push_shared(0, s, 3, 0);
  drain();
  require(leaf_reads_of(s.entry_slot) == entry_reads + 1, $sformatf("%s: the fourth page reads the PTE again", name),
          "wc_stuck_rewalk");
  wc_entries_holding(cache, ist_mem_peek(s.entry_slot), found);
  require(found.size() == 1 && found[0] != entry, $sformatf("%s: the refill takes another entry than %0d (%p)", name,
                                                            entry, found), "wc_stuck_refill_elsewhere");
  push_shared(0, s, 4, 0);
  drain();
  tick(8);
  require(leaf_reads_of(s.entry_slot) == entry_reads + 1, $sformatf("%s: the fifth page hits the refilled entry", name),
          "wc_stuck_refill_hit");
  for (int k = 1; k < 5; k++)
  require(leaf_reads_of(s.leaf_slot[k]) == leaf_reads[k] + 1, $sformatf("%s: page %0d walked once (%0d)", name, k,
                                                                         leaf_reads_of(s.leaf_slot[k]) - leaf_reads[k]),
          "wc_stuck_one_walk");
  error_count_is(array, 2, 0, {name, ": no error from the listed word"}, "wc_stuck_listed_quiet");
  expect_retired(array, list_entry, location, previous, status_before, {name, " after the refill"});
endtask

// First-stage cache in both builds, and the G-stage and GPA-to-HPA caches in the full build
task automatic test_stuck_walk_cache_word();
`ifdef IST_NETLIST
  tb_error("a stuck cell is set on a stored bit, which a netlist does not name", "needs_rtl");
`endif
  if (ist_cfg_pkg::FULL_BUILD) begin
    full_setup();
    for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b0;
  end else begin
    setup_tables();
  end
  start_block();
  wc_watch = 1'b1;
  reg_expect(REG_RETIRE_STATUS, 32'h7f, 32'h0, "RETIRE_STATUS after reset", "wc_stuck_retire_reset");
  wc_stuck_round(ARR_WC_S1, shared_pages(ARR_WC_S1, -1), 0);
  if (ist_cfg_pkg::FULL_BUILD) begin
    int gi;
    gi = new_guest(3, 3, 23, 6);
    wc_stuck_round(ARR_WC_G, shared_pages(ARR_WC_G, gi), 0);
    wc_stuck_round(ARR_WC_GPA, shared_pages(ARR_WC_GPA, gi), 0);
  end
  wc_watch = 1'b0;
  drain();
endtask

// AtomicCompares whose B response comes after their R beat

task automatic b_late_case(string what, int c, ist_core_req_t r, int delay);
  ist_core_rsp_t rsp;
  int unsigned   late_before;
  u_axi.b_delay_max = delay;
  late_before = u_axi.b_after_r;
  run_alone(c, r, rsp);
  check_rsp(what, "b_late_answer", rsp, expected_result);
  check_updates(what, "b_late_updates");
  require(u_axi.b_after_r > late_before, $sformatf("%s: a B response came after its R beat", what), "b_late_seen");
endtask

task automatic test_svadu_b_late();
  int              gi;
  page_t           p        [3];
  nested_page_t    n        [2];
  ist_core_rsp_t   rsp;
  longint unsigned original;
  int unsigned     late_before;
  svadu_setup();
  gi = new_guest(3, 3, 71, 9);
  for (int i = 0; i < 3; i++) p[i] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  n[0] = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF);
  n[1] = nested_page(gi, LEAF_RWX, G_LEAF);
  clear_bits(n[1].g_slot, PTE_A | PTE_D);
  u_axi.set_atomic_error(p[2].slot, int'(RESP_SLVERR), 2);
  start_block();

  // Updates of each kind, B one cycle to thirty cycles behind
  b_late_case("V=0 load sets A", 0, svadu_req(0, p[0].va + 64'h18, ACC_LOAD, ST_GUEST | ST_ADUE), 1);
  expect_pte("V=0 leaf after the load", "b_late_pte", p[0].slot, p[0].pte | PTE_A);
  b_late_case("V=0 store sets A and D", 1, svadu_req(1, p[1].va + 64'h20, ACC_STORE, ST_GUEST | ST_ADUE), 8);
  expect_pte("V=0 leaf after the store", "b_late_pte", p[1].slot, p[1].pte | PTE_A | PTE_D);
  b_late_case("VS leaf store", 2, make_vreq(2, gi, n[0].va + 64'h28, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE), 30);
  b_late_case("G leaf load", 3, make_vreq(3, gi, n[1].va + 64'h30, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE), 3);
  b_late_case("V=0 store after the load sets D", 0, svadu_req(0, p[0].va + 64'h38, ACC_STORE, ST_GUEST | ST_ADUE), 5);
  expect_pte("V=0 leaf after the store", "b_late_pte", p[0].slot, p[0].pte | PTE_A | PTE_D);

  // SLVERR on a B that comes after a clean R is still an access fault, and nothing is written
  original = ist_mem_peek(p[2].slot);
  u_axi.b_delay_max = 12;
  late_before = u_axi.b_after_r;
  run_alone(3, svadu_req(3, p[2].va, ACC_STORE, ST_GUEST | ST_ADUE), rsp);
  check_fault("V=0 store, SLVERR on a late B", "b_late_error_fault", rsp, 7);
  check_rsp("V=0 store, SLVERR on a late B, against the model", "b_late_error_model", rsp, expected_result);
  require(u_axi.b_after_r > late_before, "the SLVERR response came after its R beat", "b_late_error_seen");
  expect_pte("V=0 leaf after SLVERR", "b_late_error_pte", p[2].slot, original);
  u_axi.b_delay_max = 0;
endtask

endclass
