// Stuck cells in slice and giant-array words

// Injection only changes a word as it is written, and the scrub or drop then removes
// the error, so a stuck cell is modelled by forcing one stored bit. These are the only
// paths into the design that the testbench names.
localparam int STUCK_SET = 'h5a;
localparam int STUCK_SLICE_PPN_BIT = 5;
localparam int STUCK_GIANT_PPN_BIT = 20;

// Codeword position of the PPN in a slice word and in ist_entry_t
localparam int SLICE_PPN_LSB = 2 * $bits(ist_size_e) + 1 + $bits(ist_stage_e) + 2 + ASID_W + 1 + SLOT_W + VMID_W + CORE_W +
    $bits(ist_perm_t) + $bits(ist_gperm_t) + 2;
localparam int ENTRY_PPN_LSB = SLICE_PPN_LSB;

bit stuck_slice_way[ist_cfg_pkg::NUM_SLICES][ist_slice_pkg::WAYS];
bit stuck_giant_entry[ist_cfg_pkg::GIANT_ENTRIES];

`ifndef IST_NETLIST
for (genvar s = 0; s < ist_cfg_pkg::NUM_SLICES; s++) begin : g_stuck_slice
  for (genvar w = 0; w < ist_slice_pkg::WAYS; w++) begin : g_way
    initial begin
      wait (stuck_slice_way[s][w]);
      force u_dut.g_slice[s].u_slice.g_way[w].u_ram.mem[STUCK_SET][SLICE_PPN_LSB+STUCK_SLICE_PPN_BIT] = 1'b1;
    end
  end
end

for (genvar e = 0; e < ist_cfg_pkg::GIANT_ENTRIES; e++) begin : g_stuck_giant
  initial begin
    wait (stuck_giant_entry[e]);
    force u_dut.u_router.u_giant.data_r[e][ENTRY_PPN_LSB+STUCK_GIANT_PPN_BIT] = 1'b1;
  end
end
`endif

class ist_tb_tests_stuck extends ist_tb_tests_review;

function automatic void check_ppn_positions();
  ist_slice_pkg::ist_slice_word_t word;
  ist_entry_t entry;
  logic [$bits(ist_slice_pkg::ist_slice_word_t)-1:0] word_bits;
  logic [$bits(ist_entry_t)-1:0] entry_bits;
  word = '0;
  word.ppn = 1;
  word_bits = '0;
  word_bits[SLICE_PPN_LSB] = 1'b1;
  entry = '0;
  entry.ppn = 1;
  entry_bits = '0;
  entry_bits[ENTRY_PPN_LSB] = 1'b1;
  require(word == word_bits, "slice PPN position", "ppn_slice_position");
  require(entry == entry_bits, "entry PPN position", "ppn_entry_position");
endfunction

function automatic bit listed_in(int value, int list[$]);
  foreach (list[i]) if (list[i] == value) return 1'b1;
  return 1'b0;
endfunction

// A page whose PPN has the stuck bit clear, so the forced one is an error
function automatic page_t stuck_map(longint unsigned va, ist_size_e size, int ppn_bit);
  page_t p;
  p = map_at(root39, 3, va, size, LEAF_RWX, 0);
  p.pte = p.pte & ~(64'd1 << (10 + ppn_bit));
  rewrite_leaf(p, p.pte);
  return p;
endfunction

// A 4 KiB page whose word goes to the stuck set of the slice, in the given way group
function automatic page_t stuck_set_page(int slice, int group);
  longint unsigned va;
  for (int tries = 0; tries < 400000; tries++) begin
    va = pick_va(3, SZ_4K);
    if (ist_slice_hash(va[49:12]) == 3'(slice) && ist_group_hash(va[49:12]) == (group == 0) &&
        ist_set_4k(va[49:12]) == 8'(STUCK_SET))
      return stuck_map(va, SZ_4K, STUCK_SLICE_PPN_BIT);
    va_used.delete(va >> 12);
  end
  tb_error($sformatf("no page found for set %0h of slice %0d", STUCK_SET, slice), "stuck_set_page_missing");
  return stuck_map(pick_va(3, SZ_4K), SZ_4K, STUCK_SLICE_PPN_BIT);
endfunction

// A lookup from a fresh L1 and the walks that it costs
task automatic stuck_lookup(page_t p, output int unsigned walks);
  int unsigned reads_before;
  reads_before = leaf_reads_of(p.slot);
  fresh_lookup(p);
  walks = leaf_reads_of(p.slot) - reads_before;
  checked++;
  if (walks > 1) tb_error($sformatf("va %h: one lookup cost %0d walks", p.va, walks), "stuck_lookup_walks");
endtask

task automatic stuck_lookup_no_walk(page_t p, string what);
  int unsigned walks;
  stuck_lookup(p, walks);
  require(walks == 0, $sformatf("%s: va %h answered without a walk (%0d)", what, p.va, walks), "stuck_no_walk");
endtask

task automatic stuck_lookup_one_walk(page_t p, string what);
  int unsigned walks;
  stuck_lookup(p, walks);
  require(walks == 1, $sformatf("%s: va %h walked once (%0d)", what, p.va, walks), "stuck_one_walk");
endtask

function automatic logic [31:0] location_of(int array, int inst, int way, int index);
  return {8'h0, 8'(index), 5'h0, 3'(way), 4'(inst), 1'b0, 3'(array)};
endfunction

// The list holds `location` in `entry` and is otherwise unchanged, or with entry -1
// is unchanged and OVERFLOW is set
task automatic expect_retired(int array, int entry, logic [31:0] location, logic [31:0] previous[4],
                              logic [31:0] status_before, string what);
  for (int i = 0; i < 4; i++) begin
    if (i == entry)
      reg_expect(REG_RETIRE + 16 * array + 4 * i, RETIRE_VALID | RETIRE_FIELDS, RETIRE_VALID | location, $sformatf(
                 "%s: RETIRE[%0d][%0d]", what, array, i), "stuck_retire_entry");
    else reg_expect(REG_RETIRE + 16 * array + 4 * i, 32'hffff_ffff, previous[i], $sformatf(
                    "%s: RETIRE[%0d][%0d] unchanged", what, array, i), "stuck_retire_unchanged");
  end
  if (entry < 0) reg_expect(REG_RETIRE_STATUS, 32'h7f, status_before | (32'h1 << array), $sformatf(
                            "%s: OVERFLOW set by a stuck word with a full list", what), "stuck_overflow_set");
  else reg_expect(REG_RETIRE_STATUS, 32'h7f, status_before, $sformatf("%s: OVERFLOW unchanged", what),
                  "stuck_overflow_unchanged");
endtask

// One stuck cell in way `way` of the stuck set of one slice. Four pages fill the
// way group, then the cell sticks. The first lookup of the set corrects and scrubs
// the word, the second finds the error again and reports it stuck.
task automatic slice_stuck_word(int slice, int way, int entry);
  page_t           set_pages[$];
  page_t           stuck_page;
  page_t           other;
  logic     [31:0] location;
  logic     [31:0] previous [4];
  logic     [31:0] status_before;
  int unsigned     walks;
  int              found;
  string           what;
  what = $sformatf("slice %0d way %0d set %0h", slice, way, STUCK_SET);
  location = location_of(ARR_SLICE, slice, way, STUCK_SET);
  retire_snapshot(ARR_SLICE, previous, status_before);
  reg_write(REG_RAS_CLEAR, 32'h0100_0000 | (32'h101 << ARR_SLICE));

  for (int i = 0; i < 4; i++) set_pages.push_back(stuck_set_page(slice, way / ist_slice_pkg::GROUP_WAYS));
  foreach (set_pages[i]) stuck_lookup_one_walk(set_pages[i], {what, ", fill"});
  tick(8);
  error_count_is(ARR_SLICE, 0, 0, {what, ": no error before the cell sticks"}, "stuck_slice_quiet");

  // Found, scrubbed, then found stuck, and every answer still comes from the slice
  stuck_slice_way[slice][way] = 1'b1;
  tick(2);
  stuck_lookup_no_walk(set_pages[0], {what, ", first read"});
  stuck_lookup_no_walk(set_pages[1], {what, ", second read"});
  tick(8);
  error_count_is(ARR_SLICE, 2, 0, {what, ": corrected once, then corrected and reported stuck"}, "stuck_slice_count");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h7, {what, ": log holds the corrected error and the stuck report overflowed it"},
             "stuck_slice_log");
  reg_expect(REG_LOG_LOCATION, RETIRE_FIELDS | 32'h7, location, {what, ": log location"}, "stuck_slice_location");
  expect_retired(ARR_SLICE, entry, location, previous, status_before, what);

  // The dropped page walks once; the others still hit
  found = -1;
  for (int i = 0; i < 4 && found < 0; i++) begin
    stuck_lookup(set_pages[i], walks);
    if (walks == 1) found = i;
  end
  require(found >= 0, {what, ": the page of the stuck word walks again"}, "stuck_slice_walks");
  if (found < 0) return;
  stuck_page = set_pages[found];
  other = set_pages[found == 0 ? 1 : 0];

  if (entry >= 0) begin
    // Dropped, the word is the only invalid way of the group, and a listed word never
    // answers, so a fill that took it would leave its page walking again
    stuck_lookup_no_walk(stuck_page, {what, ", refilled page"});
    for (int i = 0; i < 4; i++) begin
      page_t p;
      p = stuck_set_page(slice, way / ist_slice_pkg::GROUP_WAYS);
      set_pages.push_back(p);
      stuck_lookup_one_walk(p, {what, ", fill after the retirement"});
      stuck_lookup_no_walk(p, {what, ", page reread after its fill"});
    end
    tick(8);
    error_count_is(ARR_SLICE, 2, 0, {what, ": no error from the retired word after later fills"},
                   "stuck_slice_retired_quiet");
    expect_retired(ARR_SLICE, entry, location, previous, status_before, {what, " after later fills"});
  end else begin
    // With a full list the word is only dropped, so its page's refill takes it again,
    // the error comes back and the page walks once more each time
    for (int round = 1; round <= 2; round++) begin
      stuck_lookup_no_walk(other, {what, ", overflow round read"});
      stuck_lookup_no_walk(other, {what, ", overflow round reread"});
      tick(8);
      error_count_is(ARR_SLICE, 2 + 2 * round, 0, $sformatf("%s: overflow round %0d found the word stuck again",
                                                            what, round), "stuck_slice_overflow_round");
      stuck_lookup_one_walk(stuck_page, $sformatf("%s, overflow round %0d", what, round));
    end
    expect_retired(ARR_SLICE, -1, location, previous, status_before, {what, " after the overflow rounds"});
  end
endtask

task automatic stuck_setup();
`ifdef IST_NETLIST
  tb_error("a stuck cell is forced on a stored bit, which a netlist does not name", "needs_rtl");
`endif
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 1, root39);
  lookup_turn.delete();
  start_block();

  // Global mode lets every fresh L1 reach the entry that another core filled
  reg_write(REG_CTRL, 32'h1);
  tick(4);
  check_ppn_positions();
  reg_expect(REG_RETIRE_STATUS, 32'h7f, 32'h0, "RETIRE_STATUS after reset", "stuck_retire_reset");
endtask

task automatic test_stuck_slice_word();
  int slices[$];
  stuck_setup();
  for (int s = 0; s < ist_cfg_pkg::NUM_SLICES; s++) slices.push_back(s);
  slices.shuffle();

  // Four words fill the slice list, and a fifth only sets OVERFLOW
  for (int k = 0; k < 5; k++) slice_stuck_word(slices[k], random_range(ist_slice_pkg::WAYS - 1), k < 4 ? k : -1);
  drain();
endtask

// 1 GiB page with the stuck PPN bit clear
function automatic page_t stuck_giant_page();
  return stuck_map(pick_va(3, SZ_1G), SZ_1G, STUCK_GIANT_PPN_BIT);
endfunction

// The giant array decodes every entry all the time, so the lookup that scrubs a stuck
// word is followed at once by its stuck report
task automatic test_stuck_giant_word();
  page_t           giant[$];
  page_t           stuck_page;
  page_t           dropped  [$];
  int              stuck_entries[$];
  int              entry;
  int              found;
  logic     [31:0] previous [4];
  logic     [31:0] status_before;
  logic     [31:0] data;
  logic     [31:0] first;
  int unsigned     ce;
  int unsigned     ue;
  int unsigned     ce_before;
  stuck_setup();

  // Every entry holds a page, then one cell sticks
  for (int i = 0; i < ist_cfg_pkg::GIANT_ENTRIES; i++) giant.push_back(stuck_giant_page());
  foreach (giant[i]) stuck_lookup_one_walk(giant[i], "giant fill");
  tick(8);
  error_count_is(ARR_GIANT, 0, 0, "giant: no error before the cell sticks", "stuck_giant_quiet");
  retire_snapshot(ARR_GIANT, previous, status_before);
  reg_write(REG_RAS_CLEAR, 32'h0100_0000 | (32'h101 << ARR_GIANT));
  entry = random_range(ist_cfg_pkg::GIANT_ENTRIES - 1);
  stuck_giant_entry[entry] = 1'b1;
  tick(2);

  // Only the lookup that matches the word finds it, and it still answers from it
  found = -1;
  for (int i = 0; i < giant.size() && found < 0; i++) begin
    stuck_lookup_no_walk(giant[i], "giant lookup after the cell stuck");
    tick(8);
    error_counts(ARR_GIANT, ce, ue);
    if (ce != 0 || ue != 0) found = i;
  end
  require(found >= 0, $sformatf("giant entry %0d: some page finds the stuck word", entry), "stuck_giant_found");
  if (found < 0) return;
  stuck_page = giant[found];
  error_count_is(ARR_GIANT, 2, 0, $sformatf("giant entry %0d: corrected, then reported stuck", entry),
                 "stuck_giant_count");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h7, "giant: log holds the corrected error and the stuck report overflowed it",
             "stuck_giant_log");
  reg_expect(REG_LOG_LOCATION, RETIRE_FIELDS | 32'h7, location_of(ARR_GIANT, 0, 0, entry), "giant: log location",
             "stuck_giant_location");
  expect_retired(ARR_GIANT, 0, location_of(ARR_GIANT, 0, 0, entry), previous, status_before, "giant");

  // The retired entry is the only free one, and a listed word never answers, so a
  // fill that took it would leave its page walking again
  stuck_lookup_one_walk(stuck_page, "giant page of the retired word");
  stuck_lookup_no_walk(stuck_page, "giant page refilled elsewhere");
  for (int i = 0; i < 4; i++) begin
    page_t p;
    p = stuck_giant_page();
    stuck_lookup_one_walk(p, "giant fill after the retirement");
    stuck_lookup_no_walk(p, "giant page reread after its fill");
  end
  tick(8);
  error_count_is(ARR_GIANT, 2, 0, "giant: no error from the retired word after later fills",
                 "stuck_giant_retired_quiet");
  expect_retired(ARR_GIANT, 0, location_of(ARR_GIANT, 0, 0, entry), previous, status_before,
                 "giant after later fills");

  // Overflow: after a reset, which empties the lists, five stuck entries are filled
  // and read once each. The first four are listed and the fifth only dropped.
  stuck_entries.push_back(entry);
  while (stuck_entries.size() < 5) begin
    int e;
    e = random_range(ist_cfg_pkg::GIANT_ENTRIES - 1);
    if (!listed_in(e, stuck_entries)) stuck_entries.push_back(e);
  end
  foreach (stuck_entries[i]) stuck_giant_entry[stuck_entries[i]] = 1'b1;
  lookup_turn.delete();
  start_block();
  reg_write(REG_CTRL, 32'h1);
  tick(4);
  reg_expect(REG_RETIRE + 16 * ARR_GIANT, RETIRE_VALID, 32'h0, "giant list empty after reset",
             "stuck_giant_list_reset");
  giant.delete();
  for (int i = 0; i < ist_cfg_pkg::GIANT_ENTRIES; i++) giant.push_back(stuck_giant_page());
  foreach (giant[i]) stuck_lookup_one_walk(giant[i], "giant fill before the overflow");
  reg_write(REG_RAS_CLEAR, 32'h0100_0000 | (32'h101 << ARR_GIANT));
  foreach (giant[i]) begin
    error_counts(ARR_GIANT, ce_before, ue);
    stuck_lookup_no_walk(giant[i], "giant lookup of a stuck word");
    tick(8);
    error_counts(ARR_GIANT, ce, ue);
    if (ce != ce_before) dropped.push_back(giant[i]);
  end
  error_count_is(ARR_GIANT, 10, 0, "giant: five stuck words each corrected and reported stuck",
                 "stuck_giant_five_count");
  require(dropped.size() == 5, $sformatf("five giant pages found stuck words (%0d)", dropped.size()),
          "stuck_giant_five_found");
  reg_expect(REG_RETIRE_STATUS, 32'h1 << ARR_GIANT, 32'h1 << ARR_GIANT, "giant OVERFLOW set by the fifth stuck word",
             "stuck_giant_overflow");
  reg_read(REG_LOG_LOCATION, first);
  for (int i = 0; i < 4; i++) begin
    reg_read(REG_RETIRE + 16 * ARR_GIANT + 4 * i, data);
    checked++;
    if (!data[31] || data[10:4] != 0 || !listed_in(int'(data[23:16]), stuck_entries))
      tb_error($sformatf("giant RETIRE[%0d] reads %h, expected one of the stuck entries", i, data),
               "stuck_giant_listed");
    for (int j = 0; j < i; j++) begin
      logic [31:0] earlier;
      reg_read(REG_RETIRE + 16 * ARR_GIANT + 4 * j, earlier);
      if (earlier[23:16] == data[23:16]) tb_error($sformatf("giant entry %0d listed twice", data[23:16]),
                                                  "stuck_giant_listed_twice");
    end
    if (i == 0)
      require(first[23:16] == data[23:16] && first[2:0] == 3'(ARR_GIANT), "first logged error is the first listed word",
              "stuck_giant_first_logged");
  end

  // The unlisted word is the only free entry, so every refill takes it again and
  // each time its page walks once more
  if (dropped.size() == 5) begin
    page_t p;
    p = dropped[0];
    for (int round = 1; round <= 3; round++) begin
      stuck_lookup_one_walk(p, $sformatf("giant overflow round %0d, dropped page", round));
      stuck_lookup_no_walk(p, $sformatf("giant overflow round %0d, refilled page", round));
      tick(8);
      error_count_is(ARR_GIANT, 10 + 2 * round, 0, $sformatf("giant overflow round %0d: word found stuck again",
                                                              round), "stuck_giant_overflow_round");
    end
    reg_expect(REG_RETIRE_STATUS, 32'h1 << ARR_GIANT, 32'h1 << ARR_GIANT, "giant OVERFLOW still set",
               "stuck_giant_overflow_kept");
  end
  drain();
endtask

endclass
