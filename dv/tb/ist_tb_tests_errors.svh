// Error log, thresholds, bus errors at every walk level and late responses

class ist_tb_tests_errors extends ist_tb_tests_stuck;

// One slice word with one or two flipped payload bits: the fill takes the injection
// and an ITLB miss of the same core reads the word back
task automatic slice_error(int slice, bit two);
  page_t p;
  int    bit0;
  bit0 = random_range(8);
  p = map_at(root39, 3, va_in_slice(slice), SZ_4K, LEAF_RWX, 0);
  arm_injection(ARR_SLICE, slice, two, bit0, bit0 + 1);
  push_req(0, p.va, ACC_LOAD);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << ARR_SLICE, 32'h0, "slice injection taken", "slice_injection_taken");
  push_req(0, p.va + 8, ACC_FETCH);
  drain();
  tick(8);
endtask

task automatic giant_error(bit two);
  page_t p;
  int    bit0;
  bit0 = random_range(8);
  p = map_page(root39, 3, SZ_1G, LEAF_RWX, 0);
  arm_injection(ARR_GIANT, 0, two, bit0, bit0 + 1);
  push_req(0, p.va, ACC_LOAD);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << ARR_GIANT, 32'h0, "giant injection taken", "giant_injection_taken");
  push_req(0, p.va + 8, ACC_FETCH);
  drain();
  tick(8);
endtask

// A DTLB entry with two flipped PPN bits, found by the next lookup of its page
task automatic dtlb_error(int c);
  page_t p;
  int    bit0;
  bit0 = L1_PPN_BIT + random_range(30);
  p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
  arm_injection(ARR_DTLB, c, 1'b1, bit0, bit0 + 1);
  push_req(c, p.va, ACC_LOAD);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << ARR_DTLB, 32'h0, "DTLB injection taken", "dtlb_injection_taken");
  push_req(c, p.va + 8, ACC_LOAD);
  drain();
  tick(8);
endtask

task automatic test_error_log();
  int          slice;
  int          c;
  logic [31:0] location;
  logic [31:0] syndrome;
  setup_tables();
  start_block();
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h0, "log empty after reset", "log_empty_reset");

  // First error: a corrected slice word
  slice = random_range(7);
  slice_error(slice, 1'b0);
  error_count_is(ARR_SLICE, 1, 0, "one corrected slice error", "log_slice_count");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h5, "first error logged as corrected, no overflow", "log_first_corrected");
  reg_read(REG_LOG_LOCATION, location);
  reg_read(REG_LOG_SYNDROME, syndrome);
  require(location[2:0] == 3'(ARR_SLICE) && location[7:4] == 4'(slice), $sformatf(
          "log location %h names slice %0d", location, slice), "log_slice_location");
  require(syndrome[9:0] != 0, "syndrome of a corrected error is not zero", "log_syndrome_nonzero");

  // Later errors, in another array and uncorrectable, only set OVERFLOW
  c = random_range(NUM_CORES - 1);
  dtlb_error(c);
  error_count_is(ARR_DTLB, 0, 1, "one DTLB error", "log_dtlb_count");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h7, "second error sets OVERFLOW and keeps the first", "log_overflow_set");
  reg_expect(REG_LOG_LOCATION, 32'hffff_ffff, location, "location of the first error kept", "log_location_kept");
  reg_expect(REG_LOG_SYNDROME, 32'hffff_ffff, syndrome, "syndrome of the first error kept", "log_syndrome_kept");
  slice_error((slice + 1) % 8, 1'b1);
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h7, "third error changes nothing", "log_third_error");
  reg_expect(REG_LOG_LOCATION, 32'hffff_ffff, location, "location of the first error still kept",
             "log_location_still_kept");

  // Clearing empties the log, and the next error fills it afresh
  reg_write(REG_RAS_CLEAR, 32'h0100_0000);
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h0, "log cleared with VALID and OVERFLOW", "log_cleared");
  giant_error(1'b1);
  error_count_is(ARR_GIANT, 0, 1, "one uncorrectable giant error", "log_giant_count");
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h1, "error after the clear logged, not corrected, no overflow",
             "log_after_clear");
  reg_expect(REG_LOG_LOCATION, 32'h7f7, location_of(ARR_GIANT, 0, 0, 0), "giant error logged with instance and way 0",
             "log_giant_location");
  giant_error(1'b0);
  reg_expect(REG_LOG_STATUS, 32'h7, 32'h3, "corrected error after it sets OVERFLOW only", "log_overflow_only");
  reg_expect(REG_LOG_LOCATION, 32'h7, ARR_GIANT, "first giant error kept", "log_giant_kept");
  drain();
endtask

task automatic threshold_expect(int array, bit status, string what, string tag);
  reg_expect(REG_IRQ_STATUS, 32'h1 << array, status ? 32'h1 << array : 32'h0, what, tag);
endtask

task automatic test_ce_threshold();
  setup_tables();
  start_block();
  reg_write(REG_THRESHOLD + 4 * ARR_SLICE, 3);
  reg_write(REG_IRQ_ENABLE, 32'h1 << ARR_SLICE);

  // The count reaching the threshold raises the status and the interrupt
  for (int n = 1; n <= 2; n++) begin
    slice_error(random_range(7), 1'b0);
    threshold_expect(ARR_SLICE, 1'b0, $sformatf("below the threshold after %0d corrected errors", n),
                     "threshold_below");
    require(irq_ras === 1'b0, "o_irq_ras low below the threshold", "threshold_irq_below");
  end
  slice_error(random_range(7), 1'b0);
  error_count_is(ARR_SLICE, 3, 0, "three corrected slice errors", "threshold_count_three");
  threshold_expect(ARR_SLICE, 1'b1, "IRQ_STATUS.THRESHOLD[slice] at the threshold", "threshold_reached");
  require(irq_ras === 1'b1, "o_irq_ras raised at the threshold", "threshold_irq_raised");
  reg_expect(REG_IRQ_STATUS, ~(32'h1 << ARR_SLICE), 32'h0, "no other status bit", "threshold_other_bits");

  // Cleared, it stays clear while the count stays above the threshold
  reg_write(REG_IRQ_STATUS, 32'h1 << ARR_SLICE);
  threshold_expect(ARR_SLICE, 1'b0, "THRESHOLD[slice] cleared", "threshold_cleared");
  tick(1);
  require(irq_ras === 1'b0, "o_irq_ras lowered", "threshold_irq_lowered");
  slice_error(random_range(7), 1'b0);
  threshold_expect(ARR_SLICE, 1'b0, "a count already past the threshold raises nothing", "threshold_past_count");

  // Uncorrectable errors do not count toward it
  slice_error(random_range(7), 1'b1);
  error_count_is(ARR_SLICE, 4, 1, "four corrected and one uncorrectable slice error", "threshold_count_five");

  // A threshold raised above the count arms it again
  reg_write(REG_THRESHOLD + 4 * ARR_SLICE, 6);
  slice_error(random_range(7), 1'b0);
  threshold_expect(ARR_SLICE, 1'b0, "count 5 below the new threshold", "threshold_raised_below");
  slice_error(random_range(7), 1'b0);
  threshold_expect(ARR_SLICE, 1'b1, "count 6 at the new threshold", "threshold_raised_at");
  reg_write(REG_IRQ_STATUS, 32'h1 << ARR_SLICE);

  // Clearing the count arms it again too, and the enable only gates the pin
  reg_write(REG_RAS_CLEAR, 32'h1 << ARR_SLICE);
  error_count_is(ARR_SLICE, 0, 1, "corrected count cleared, uncorrectable count kept", "threshold_count_cleared");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_THRESHOLD + 4 * ARR_SLICE, 1);
  slice_error(random_range(7), 1'b0);
  threshold_expect(ARR_SLICE, 1'b1, "threshold 1 reached with the interrupt disabled", "threshold_irq_disabled_status");
  require(irq_ras === 1'b0, "o_irq_ras low while disabled", "threshold_irq_disabled");
  reg_write(REG_IRQ_ENABLE, 32'h1 << ARR_SLICE);
  tick(1);
  require(irq_ras === 1'b1, "o_irq_ras high once enabled", "threshold_irq_enabled");
  reg_write(REG_IRQ_STATUS, 32'h1 << ARR_SLICE);

  // Threshold 0 turns it off
  reg_write(REG_RAS_CLEAR, 32'h1 << ARR_SLICE);
  reg_write(REG_THRESHOLD + 4 * ARR_SLICE, 0);
  slice_error(random_range(7), 1'b0);
  threshold_expect(ARR_SLICE, 1'b0, "threshold 0 raises nothing", "threshold_zero");

  // Each array has its own threshold
  reg_write(REG_THRESHOLD + 4 * ARR_GIANT, 1);
  reg_write(REG_IRQ_ENABLE, 32'h1 << ARR_GIANT);
  giant_error(1'b0);
  error_count_is(ARR_GIANT, 1, 0, "one corrected giant error", "threshold_giant_count");
  reg_expect(REG_IRQ_STATUS, 32'h7f, 32'h1 << ARR_GIANT, "only THRESHOLD[giant] set", "threshold_giant_only");
  require(irq_ras === 1'b1, "o_irq_ras raised by the giant threshold", "threshold_giant_irq");
  drain();
endtask

// Clear every cached pointer and translation of the core, so the next walk reads
// every level from memory
task automatic fence_everything(int c);
  directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
  if (ist_cfg_pkg::FULL_BUILD) begin
    directed_fence[c].push_back(make_fence(FI_HFENCE_VVMA, 0, 0, 0, 0));
    directed_fence[c].push_back(make_fence(FI_HFENCE_GVMA, 0, 0, 0, 0));
  end
  drain();
endtask

// An error response on the read of one PTE: the request takes an access fault of its
// own access type, and once the error is gone the page translates
task automatic bus_error_case(int c, int guest, longint unsigned va, longint unsigned slot, int resp, string what);
  ist_access_e access;
  int          cause;
  int unsigned seen_before;
  int unsigned faults_before;
  int unsigned reads_before;
  access = ist_access_e'(random_range(2));
  cause = int'(ist_access_cause(access));
  fence_everything(c);
  ist_mem_set_err(slot, resp, cycle);
  seen_before = core_stats[c].causes[cause];
  reads_before = leaf_reads_of(slot);
  if (guest >= 0) push_vreq(c, guest, va, access);
  else push_req(c, va, access);
  drain();
  require(leaf_reads_of(slot) > reads_before, $sformatf("%s: the walk read the PTE", what), "bus_error_read");
  require(core_stats[c].causes[cause] == seen_before + 1, $sformatf("%s %s: access fault, cause %0d", what,
                                                                     resp == 2 ? "SLVERR" : "DECERR", cause),
                                                                     "bus_error_cause");
  ist_mem_set_err(slot, 0, cycle);
  fence_everything(c);
  faults_before = core_stats[c].faults;
  if (guest >= 0) push_vreq(c, guest, va + 8, ACC_LOAD);
  else push_req(c, va + 8, ACC_LOAD);
  drain();
  require(core_stats[c].faults == faults_before, $sformatf("%s: translates once the error is gone", what),
          "bus_error_cleared");
endtask

task automatic test_bus_error_levels();
  page_t p;
  int    gi;
  if (ist_cfg_pkg::FULL_BUILD) begin
    full_setup();
    gi = new_guest(3, 3, 5, 7);
  end else begin
    setup_tables();
  end
  start_block();

  // Every level of Sv39 (core 0) and Sv48 (core 4)
  for (int resp = 2; resp <= 3; resp++) begin
    for (int c = 0; c < NUM_CORES; c += 4) begin
      int levels;
      levels = c < 4 ? 3 : 4;
      for (int level = levels - 1; level >= 0; level--) begin
        p = map_page(c < 4 ? root39 : root48, levels, SZ_4K, LEAF_RWX, 0);
        bus_error_case(c, -1, p.va, ist_pt_slot(p.root, levels, p.va, level, cycle), resp, $sformatf(
                       "Sv%0d level %0d", 9 * levels + 12, level));
      end
    end
  end

  // Nested walks: each VS PTE, each G-stage PTE of the VS root table, and each
  // G-stage PTE of the final GPA
  if (ist_cfg_pkg::FULL_BUILD) begin
    for (int resp = 2; resp <= 3; resp++) begin
      for (int level = 2; level >= 0; level--) begin
        guest_page_t pg;
        pg = guest_pages[map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF)];
        bus_error_case(1, gi, pg.va, ist_vpt_slot(guests[gi].vroot, 3, guests[gi].groot, 3, pg.va, level, cycle), resp,
                       $sformatf("VS level %0d", level));
        pg = guest_pages[map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF)];
        bus_error_case(1, gi, pg.va, ist_gpt_slot(guests[gi].groot, 3, guests[gi].vroot, level, cycle), resp,
                       $sformatf("G level %0d of the VS root table", level));
        pg = guest_pages[map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF)];
        bus_error_case(1, gi, pg.va, ist_gpt_slot(guests[gi].groot, 3, pg.gpa, level, cycle), resp, $sformatf(
                       "G level %0d of the final GPA", level));
      end
    end
  end
endtask

// A walk whose leaf read is held back past the watchdog limit while other cores'
// traffic goes on. The expiry answers the request, the late response is dropped, and
// its AXI ID is not reused before it arrives (the AXI model flags any reuse).
task automatic test_watchdog_late();
  page_t           late;
  page_t           p;
  longint unsigned held_until;
  longint unsigned expiry_answer;
  longint unsigned new_pa;
  int unsigned     watchdog_before;
  logic     [31:0] data;
  bit              answered;
  setup_tables();
  for (int i = 0; i < 48; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    for (int c = 1; c < 4; c++) give_page(c, p);
  end
  late = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  core_cfg[0].log_responses = 1'b1;
  start_block();
  reg_write(REG_WD_LIMIT, 1000);
  reg_write(REG_IRQ_ENABLE, 32'h100);
  for (int c = 1; c < 4; c++) core_cfg[c].traffic = 1'b1;
  tick(500);

  // The leaf read is held for 3,000 cycles
  allow_watchdog = 1'b1;
  held_until = cycle + 3000;
  u_axi.hold_until[late.slot] = held_until;
  watchdog_before = core_stats[0].watchdog_faults;
  push_req(0, late.va, ACC_LOAD);
  answered = 1'b0;
  for (int n = 0; n < 2500 && !answered; n++) begin
    @(posedge clk);
    answered = core_stats[0].watchdog_faults != watchdog_before;
  end
  expiry_answer = cycle;
  require(answered, "expired walk answered with an access fault", "watchdog_late_fault");
  require(!u_axi.last_beat.exists(late.slot) || u_axi.last_beat[late.slot] > expiry_answer,
          "answer given before the held read returned", "watchdog_late_order");
  tick(4);
  reg_expect(REG_WD_STATUS, 32'hffff, 32'h1, "one watchdog expiry", "watchdog_late_count");
  reg_expect(REG_IRQ_STATUS, 32'h100, 32'h100, "IRQ_STATUS.WATCHDOG", "watchdog_late_status");
  require(irq_ras === 1'b1, "o_irq_ras raised by the expiry", "watchdog_late_irq");
  allow_watchdog = 1'b0;

  // Software changes the leaf and fences while the stale read is still out, so a late
  // response that reached a walk would hand over the old page
  late.pte = pte_of(random_ppn(SZ_4K), LEAF_RWX);
  rewrite_leaf(late, late.pte);
  new_pa = ((late.pte >> 10) & ((64'd1 << 44) - 1)) << 12;
  directed_fence[0].push_back(make_fence(FI_SFENCE_VMA, 1'b1, late.va, 1'b0, 0));
  while (cycle < held_until + 200) @(posedge clk);
  require(u_axi.last_beat.exists(late.slot) && u_axi.last_beat[late.slot] >= held_until, "late response returned",
          "watchdog_late_returned");
  u_axi.hold_until.delete(late.slot);

  // The page after the late response: exactly the new leaf, with one more walk
  rsp_log[0].delete();
  push_req(0, late.va + 16, ACC_LOAD);
  drain();
  require(rsp_log[0].size() == 1 && !rsp_log[0][0].rsp.fault && rsp_log[0][0].rsp.pa == 56'(new_pa | 16), $sformatf(
          "request after the late response gets the new leaf (%0d answers)", rsp_log[0].size()),
          "watchdog_late_new_leaf");
  reg_read(REG_WD_STATUS, data);
  require(data[15:0] == 1, $sformatf("no further expiry (%0d)", data[15:0]), "watchdog_late_no_expiry");
  require(core_stats[0].watchdog_faults == watchdog_before + 1, "one request answered by the watchdog",
          "watchdog_late_answers");
  reg_write(REG_IRQ_STATUS, 32'h100);
endtask

endclass
