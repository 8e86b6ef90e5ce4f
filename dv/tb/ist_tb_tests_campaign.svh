// Injection campaign under random traffic and fences

typedef struct {
  int unsigned injections;
  int unsigned doubles;
  int unsigned taken;
  int unsigned corrected;
  int unsigned dropped;
  int unsigned undetected;
  int unsigned walks;
  int unsigned walks_max;
  int unsigned disturbed;
} campaign_stats_t;

// The full build adds the G-stage walk cache and the GPA-to-HPA cache
localparam int CAMPAIGN_ARRAYS = ist_cfg_pkg::FULL_BUILD ? 7 : ARR_COUNT;
localparam string ARRAY_NAMES[7] = '{"itlb", "dtlb", "giant", "slice", "walk_cache", "g_walk_cache", "gpa_cache"};

// Codeword widths, as the interface specification gives them
localparam int GIANT_CODEWORD_BITS = 155;
localparam int SLICE_CODEWORD_BITS = 156;
localparam int WC_CODEWORD_BITS = 120;
localparam int WCG_CODEWORD_BITS = 102;
localparam int GPA_CODEWORD_BITS = 119;

function automatic int codeword_bits(int array);
  case (array)
    ARR_GIANT: return GIANT_CODEWORD_BITS;
    ARR_SLICE: return SLICE_CODEWORD_BITS;
    ARR_WC_S1: return WC_CODEWORD_BITS;
    ARR_WC_G: return WCG_CODEWORD_BITS;
    ARR_WC_GPA: return GPA_CODEWORD_BITS;
    default: return L1_CODEWORD_BITS;
  endcase
endfunction

localparam int POOL_PAGES = 96;
localparam int PROBE_TURN = 100;

page_t           giant_pool[32];
page_t           l1_pool[8][POOL_PAGES];
int              l1_cursor[8];
bit              core_owned[8];
longint unsigned slice_region[8][2];
int              slice_region_next[8][2];
int              slice_target = 0;
int              campaign_guest = -1;

class ist_tb_tests_campaign extends ist_tb_tests_full;

task automatic error_counts(int array, output int unsigned ce, output int unsigned ue);
  logic [31:0] data;
  reg_read(REG_ERR_COUNT + 4 * array, data);
  ce = data[15:0];
  ue = data[31:16];
endtask

task automatic wait_core_idle(int c, int unsigned limit);
  int unsigned n;
  n = 0;
  while ((outstanding[c] != 0 || fences_pending[c] != 0 || directed_req[c].size() != 0 || core_req_valid[c]) &&
         n < limit) begin
    @(posedge clk);
    n++;
  end
  if (n >= limit) tb_error($sformatf("core %0d not idle after %0d cycles", c, limit), "core_idle_timeout");
endtask

// Requests of the directed queue answered, while the core's own traffic goes on
task automatic wait_directed(int c, int unsigned target, int unsigned limit);
  int unsigned n;
  n = 0;
  while (int'(directed_answered[c] - target) < 0 && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (n >= limit) tb_error($sformatf("core %0d: directed requests not answered after %0d cycles", c, limit),
                           "directed_timeout");
endtask

task automatic take_core(int first, int step, output int c);
  forever begin
    for (int k = 0; k < NUM_CORES; k += step) begin
      c = (first + k) % NUM_CORES;
      if (!core_owned[c]) begin
        core_owned[c] = 1'b1;
        return;
      end
    end
    @(posedge clk);
  end
endtask

function automatic longint unsigned root_of(int c);
  return c < 4 ? root39 : root48;
endfunction

function automatic int levels_of(int c);
  return c < 4 ? 3 : 4;
endfunction

// Next 4 KiB page of a 2 MiB region that probes of the given slice reach
function automatic page_t slice_page(int slice, int c);
  int              group;
  longint unsigned va;
  group = c < 4 ? 0 : 1;
  forever begin
    if (slice_region_next[slice][group] == 0 || slice_region_next[slice][group] >= 512) begin
      va = va_in_slice(slice);
      va_used.delete(va >> 12);
      slice_region[slice][group] = va & ~64'h1f_ffff;
      slice_region_next[slice][group] = 1;
    end
    va = slice_region[slice][group] + 64'(slice_region_next[slice][group]) * 4096;
    slice_region_next[slice][group]++;
    if (va_free(va, 4096)) break;
  end
  va_used[va>>12] = 1'b1;
  return map_at(root_of(c), levels_of(c), va, SZ_4K, LEAF_RWX, 0);
endfunction

// A page under a level-0 table that no walk has read yet, so its walk must write a
// walk-cache pointer, and a sibling under the same table. Neither probes the slice
// that a slice injection may be waiting in.
function automatic void fresh_table_pages(int c, int avoid_slice, output page_t p, output page_t sibling);
  longint unsigned va;
  for (int tries = 0; tries < 1000; tries++) begin
    va = pick_va(3, SZ_4K);
    if ((ist_mem_peek(ist_pt_slot(root_of(c), levels_of(c), va, 1, cycle)) & PTE_V) == 0 &&
        ist_slice_hash(va[49:12]) != 3'(avoid_slice))
      break;
  end
  p = map_at(root_of(c), levels_of(c), va, SZ_4K, LEAF_RWX, 0);
  va = va ^ 64'h1000;
  if (!va_free(va, 4096)) va = va ^ 64'h3000;
  va_used[va>>12] = 1'b1;
  sibling = map_at(root_of(c), levels_of(c), va, SZ_4K, LEAF_RWX, 0);
endfunction

// Fences of any core outstanding at some point between two cycles
function automatic int unsigned fences_between(longint unsigned from, longint unsigned to, bit show);
  int unsigned n;
  n = 0;
  for (int i = fence_records.size() - 1; i >= 0; i--) begin
    if (fence_records[i].done != 0 && fence_records[i].done < from) begin
      if (fence_records[i].accepted + 100000 < from) break;
      continue;
    end
    if (fence_records[i].accepted > to) continue;
    n++;
    if (show)
      $display("  fence core %0d insn %0d addr %0d %h asid %0d %h accepted %0d done %0d", fence_records[i].core,
               fence_records[i].fence.insn, fence_records[i].fence.has_addr, fence_records[i].fence.addr,
               fence_records[i].fence.has_asid, fence_records[i].fence.asid, fence_records[i].accepted,
               fence_records[i].done);
  end
  return n;
endfunction

// One readback request and the walks that it costs, counted as reads of the page's leaf
task automatic readback_walks(int c, ist_core_req_t r, longint unsigned slot, inout int unsigned target,
                              output int unsigned walks);
  int unsigned reads_before;
  reads_before = leaf_reads_of(slot);
  directed_req[c].push_back(r);
  target++;
  wait_directed(c, target, 40000);
  walks = leaf_reads_of(slot) - reads_before;
endtask

// Outcome of one episode. Readbacks with a fence of any core outstanding are counted
// for the report only, since a local fence never makes one request walk twice.
task automatic campaign_verdict(int array, int c, int bit0, int bit1, bit two, longint unsigned va,
                                int unsigned walks, longint unsigned readback_start, int unsigned ce_before,
                                int unsigned ue_before, int unsigned ce_after, int unsigned ue_after,
                                inout campaign_stats_t stats);
  if (ce_after > ce_before) stats.corrected++;
  if (ue_after > ue_before) stats.dropped++;
  if (ce_after == ce_before && ue_after == ue_before) stats.undetected++;
  if (ce_after > ce_before || ue_after > ue_before) stats.walks += walks;
  if (fences_between(readback_start, cycle, 1'b0) != 0) stats.disturbed++;
  if (walks > stats.walks_max) stats.walks_max = walks;
  checked++;
  if (walks > 1) begin
    tb_error($sformatf("%s core %0d bits %0d %0d two %0d va %h: one readback cost %0d walks", ARRAY_NAMES[array], c,
                       bit0, bit1, two, va, walks), "campaign_walks");
    void'(fences_between(readback_start - 2000, cycle, 1'b1));
  end
endtask

// One injection. The L1 episodes run on a quiet probe core so that its L1s see
// nothing else. The others run on a core whose own traffic goes on, and arm once
// the walk has issued the read whose answer it writes, so that other cores' fills
// have little time to take the injection.
task automatic campaign_episode(int array, int probe, inout campaign_stats_t stats);
  int              inst;
  int              c;
  bit              two;
  int              bit0;
  int              bit1;
  int              width;
  page_t           p;
  page_t           readback;
  int unsigned     ce_before;
  int unsigned     ue_before;
  int unsigned     ce_after;
  int unsigned     ue_after;
  int unsigned     walks;
  int unsigned     second_walks;
  int unsigned     target;
  logic     [31:0] pending;
  ist_access_e     fill_access;
  ist_access_e     read_access;
  int              saved_fence_rate;
  longint unsigned readback_start;

  if (array <= ARR_DTLB) begin
    c = probe;
  end else begin
    take_core(random_range(NUM_CORES - 1), 1, c);
    saved_fence_rate = core_cfg[c].fence_rate;
    core_cfg[c].fence_rate = 0;
  end
  inst = array <= ARR_DTLB ? c : array == ARR_SLICE ? random_range(7) : 0;
  if (array == ARR_SLICE) slice_target = inst;
  two = random_range(1) == 1;
  width = codeword_bits(array);
  bit0 = random_range(width - 1);
  bit1 = (bit0 + random_range(width - 1, 1)) % width;
  fill_access = array == ARR_ITLB ? ACC_FETCH : ACC_LOAD;
  read_access = array == ARR_DTLB ? ACC_LOAD : ACC_FETCH;

  // Page whose fill takes the injection
  case (array)
    ARR_GIANT: begin
      // Few 1 GiB pages exist, so one is reused with a new leaf and fenced
      int          index;
      int unsigned fences_target;
      index = c < 4 ? random_range(15) : 16 + random_range(15);
      p = giant_pool[index];
      p.pte = pte_of(random_ppn(SZ_1G), LEAF_RWX);
      rewrite_leaf(p, p.pte);
      giant_pool[index] = p;
      fences_target = core_stats[c].fences_done + fences_pending[c] + 1;
      directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 1, p.va, 0, 0));
      for (int n = 0; n < 40000 && core_stats[c].fences_done < fences_target; n++) @(posedge clk);
      readback = p;
    end
    ARR_SLICE: begin
      p = slice_page(inst, c);
      readback = p;
    end
    ARR_WC_S1: fresh_table_pages(c, slice_target, p, readback);
    default: begin
      p = l1_pool[c][l1_cursor[c] % POOL_PAGES];
      l1_cursor[c]++;
      readback = p;
    end
  endcase

  target = directed_answered[c] + 1;
  if (array <= ARR_DTLB) begin
    arm_injection(array, inst, two, bit0, bit1);
    push_req(c, p.va, fill_access);
  end else begin
    longint unsigned slot;
    int unsigned     slot_reads;
    bit              seen;
    slot = array == ARR_WC_S1 ? ist_pt_slot(p.root, p.levels, p.va, 1, cycle) : p.slot;
    slot_reads = leaf_reads_of(slot);
    push_req(c, p.va, fill_access);
    wait_leaf_read(slot, slot_reads, 8000, seen);
    if (!seen) tb_error($sformatf("%s episode: no read of %h", ARRAY_NAMES[array], slot), "campaign_no_read");
    arm_injection(array, inst, two, bit0, bit1);
  end
  wait_directed(c, target, 40000);
  reg_read(REG_INJ_PENDING, pending);

  // An L1 fill happens only on an L1 miss, so we move on through the pool until the
  // injection is taken
  for (int n = 0; n < 8 && pending[array] && array <= ARR_DTLB; n++) begin
    p = l1_pool[c][l1_cursor[c] % POOL_PAGES];
    l1_cursor[c]++;
    readback = p;
    push_req(c, p.va, fill_access);
    target++;
    wait_directed(c, target, 40000);
    reg_read(REG_INJ_PENDING, pending);
  end
  stats.injections++;
  if (two) stats.doubles++;
  if (!pending[array]) stats.taken++;

  // Readback from the array that holds the word: the same L1, the other L1 so that
  // the shared arrays answer, or a sibling walk through the same pointer. The second
  // readback goes once the first is answered, because the bound is per request and two
  // misses of one page may or may not share a walk.
  error_counts(array, ce_before, ue_before);
  core_cfg[c].log_responses = 1'b1;
  rsp_log[c].delete();
  readback_start = cycle;
  readback_walks(c, make_req(c, readback.va + 8, read_access, PRIV_S, core_cfg[c].status), readback.slot, target,
                 walks);

  // The sibling's first walk is its own
  if (array == ARR_WC_S1 && walks > 0) walks--;
  if (array != ARR_WC_S1) begin
    readback_walks(c, make_req(c, readback.va + 16, read_access, PRIV_S, core_cfg[c].status), readback.slot, target,
                   second_walks);
    if (second_walks > walks) walks = second_walks;
  end
  tick(4);
  error_counts(array, ce_after, ue_after);
  if (array > ARR_DTLB) begin
    core_cfg[c].fence_rate = saved_fence_rate;
    core_owned[c] = 1'b0;
  end
  campaign_verdict(array, c, bit0, bit1, two, readback.va, walks, readback_start, ce_before, ue_before, ce_after,
                   ue_after, stats);
  foreach (rsp_log[c][i])
    if (walks > 1 && rsp_log[c][i].req.va >> 12 == readback.va >> 12)
      $display("  readback accepted %0d answered %0d pa %h fault %0d, last leaf read %0d", rsp_log[c][i].accept,
               rsp_log[c][i].answer, rsp_log[c][i].rsp.pa, rsp_log[c][i].rsp.fault, u_axi.last_read[readback.slot]);
  core_cfg[c].log_responses = 1'b0;
  rsp_log[c].delete();
endtask

// One injection into the G-stage walk cache or the GPA-to-HPA cache. Only this thread
// makes two-stage walks. Each attempt walks a new guest page whose last G-stage fill is
// the target: the pointer to a new G-stage level-0 table (a 4 KiB G leaf at a new 2 MiB
// GPA), or the 2 MiB G leaf of a new GPA range. We arm once that read has been issued,
// and the sibling one page over then reads the same word. Other cores' fences can keep
// a walk from filling, so an attempt that leaves the injection pending is followed by
// another, and the pending injection then goes to that walk's first fill of the array.
task automatic campaign_guest_episode(int array, inout campaign_stats_t stats);
  int              c;
  int              pi;
  bit              two;
  bit              armed;
  int              bit0;
  int              bit1;
  int              width;
  guest_page_t     pg;
  longint unsigned sibling_va;
  longint unsigned slot;
  int unsigned     slot_reads;
  bit              seen;
  page_t           readback;
  int unsigned     ce_before;
  int unsigned     ue_before;
  int unsigned     ce_after;
  int unsigned     ue_after;
  int unsigned     walks;
  int unsigned     target;
  logic     [31:0] pending;
  int              saved_fence_rate;
  longint unsigned readback_start;

  take_core(random_range(NUM_CORES - 1), 1, c);
  saved_fence_rate = core_cfg[c].fence_rate;
  core_cfg[c].fence_rate = 0;
  two = random_range(1) == 1;
  width = codeword_bits(array);
  bit0 = random_range(width - 1);
  bit1 = (bit0 + random_range(width - 1, 1)) % width;
  armed = 1'b0;
  pending = 32'h1 << array;
  target = directed_answered[c];

  for (int attempt = 0; attempt < 8 && pending[array]; attempt++) begin
    if (array == ARR_WC_G) begin
      guests[campaign_guest].next_gpa = (guests[campaign_guest].next_gpa + 64'h1f_ffff) & ~64'h1f_ffff;
      pi = map_guest_page(campaign_guest, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
    end else begin
      pi = map_guest_page(campaign_guest, SZ_4K, SZ_2M, LEAF_RWX, G_LEAF);
    end
    pg = guest_pages[pi];
    sibling_va = pg.va ^ 64'h1000;
    if (!va_free(sibling_va, 4096)) sibling_va = pg.va ^ 64'h3000;
    va_used[sibling_va>>12] = 1'b1;
    vs_write(campaign_guest, sibling_va, SZ_4K, vs_pte_of(pg.gpa + 64'h1000, SZ_4K, LEAF_RWX, 0));
    if (array == ARR_WC_G) begin
      g_write(campaign_guest, pg.gpa + 64'h1000, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
      guests[campaign_guest].next_gpa = pg.gpa + 64'h2000;
    end
    readback = '{va: sibling_va, span: 4096, size: SZ_4K, levels: 3, root: guests[campaign_guest].vroot, pte: 0,
                 slot: ist_vpt_slot(guests[campaign_guest].vroot, 3, guests[campaign_guest].groot, 3, sibling_va, 0,
                                    cycle)};

    // The G-stage level-1 PTE of the page's GPA: a table pointer or the 2 MiB leaf
    slot = ist_gpt_slot(guests[campaign_guest].groot, 3, pg.gpa, 1, cycle);
    slot_reads = leaf_reads_of(slot);
    push_vreq(c, campaign_guest, pg.va, ACC_LOAD);
    target++;
    if (!armed) begin
      wait_leaf_read(slot, slot_reads, 8000, seen);
      if (!seen) tb_error($sformatf("%s episode: no read of %h", ARRAY_NAMES[array], slot), "campaign_guest_no_read");
      arm_injection(array, 0, two, bit0, bit1);
      armed = 1'b1;
    end
    wait_directed(c, target, 40000);
    reg_read(REG_INJ_PENDING, pending);
  end
  stats.injections++;
  if (two) stats.doubles++;
  if (!pending[array]) stats.taken++;

  error_counts(array, ce_before, ue_before);
  readback_start = cycle;
  readback_walks(c, make_vreq(c, campaign_guest, sibling_va + 8, ACC_LOAD, PRIV_S, ST_GUEST), readback.slot, target,
                 walks);
  tick(4);
  error_counts(array, ce_after, ue_after);

  // An injection that no attempt took would land in the next episode's walk, so walks
  // of fresh pages take it here
  for (int n = 0; n < 8 && pending[array]; n++) begin
    pi = map_guest_page(campaign_guest, SZ_4K, SZ_2M, LEAF_RWX, G_LEAF);
    push_vreq(c, campaign_guest, guest_pages[pi].va, ACC_LOAD);
    target++;
    wait_directed(c, target, 40000);
    reg_read(REG_INJ_PENDING, pending);
  end
  core_cfg[c].fence_rate = saved_fence_rate;
  core_owned[c] = 1'b0;

  // The sibling's first walk is its own
  if (walks > 0) walks--;
  campaign_verdict(array, c, bit0, bit1, two, sibling_va, walks, readback_start, ce_before, ue_before, ce_after,
                   ue_after, stats);
endtask

task automatic campaign_guest_thread(int unsigned count, inout campaign_stats_t stats_g,
                                     inout campaign_stats_t stats_gpa);
  for (int unsigned n = 0; n < count; n++) begin
    if (n % 2 == 0) campaign_guest_episode(ARR_WC_G, stats_g);
    else campaign_guest_episode(ARR_WC_GPA, stats_gpa);
  end
endtask

// Injections into one array kind. An L1 thread keeps a quiet probe core for
// PROBE_TURN injections and walks its pool into the slices first, so that its L1
// fills mostly come from slice hits.
task automatic campaign_thread(int array, int unsigned count, inout campaign_stats_t stats);
  int        probe;
  core_cfg_t saved;
  probe = -1;
  for (int unsigned n = 0; n < count; n++) begin
    if (array <= ARR_DTLB && n % PROBE_TURN == 0) begin
      if (probe >= 0) begin
        core_cfg[probe].traffic = saved.traffic;
        core_cfg[probe].fence_rate = saved.fence_rate;
        core_owned[probe] = 1'b0;
      end
      take_core(array == ARR_ITLB ? 2 * (n / PROBE_TURN) : 2 * (n / PROBE_TURN) + 1, 2, probe);
      saved = core_cfg[probe];
      core_cfg[probe].traffic = 1'b0;
      core_cfg[probe].fence_rate = 0;
      wait_core_idle(probe, 40000);
      for (int i = 0; i < POOL_PAGES; i++) push_req(probe, l1_pool[probe][i].va, ACC_LOAD);
      wait_core_idle(probe, 40000);
    end
    campaign_episode(array, probe, stats);
  end
  if (probe >= 0) begin
    core_cfg[probe].traffic = saved.traffic;
    core_cfg[probe].fence_rate = saved.fence_rate;
    core_owned[probe] = 1'b0;
  end
endtask

function automatic int unsigned share_of(int unsigned injections, int array);
  return injections / CAMPAIGN_ARRAYS + (array < int'(injections % CAMPAIGN_ARRAYS) ? 1 : 0);
endfunction

task automatic test_campaign();
  int unsigned          injections;
  campaign_stats_t      stats[CAMPAIGN_ARRAYS];
  ist_tb_tests_campaign threads[CAMPAIGN_ARRAYS];
  int unsigned          total_walks;
  int unsigned          worst;
  int unsigned          recoveries;
  logic          [31:0] data;
  if (!$value$plusargs("injections=%d", injections)) injections = 2000;
  raise_cycle_limit(400000 + 64'(injections) * 1000);
  setup_random_pages(48, 0);

  // The giant array is left to the episodes
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = pages[c].size() - 1; i >= 0; i--) begin
      if (page_span[c][i] >= 64'h4000_0000) begin
        pages[c].delete(i);
        page_span[c].delete(i);
      end
    end
  end
  for (int i = 0; i < 32; i++) giant_pool[i] = map_page(i < 16 ? root39 : root48, i < 16 ? 3 : 4, SZ_1G, LEAF_RWX, 0);
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < POOL_PAGES; i++) l1_pool[c][i] = map_page(root_of(c), levels_of(c), SZ_4K, LEAF_RWX, 0);
    core_cfg[c].fence_rate = 2;
    core_cfg[c].fence_mix  = 8'hff;
    core_owned[c] = 1'b0;
    l1_cursor[c] = 0;
  end
  foreach (slice_region_next[s, g]) slice_region_next[s][g] = 0;
  if (ist_cfg_pkg::FULL_BUILD) campaign_guest = new_guest(3, 3, 9, 5);
  start_block();
  traffic(1'b1);
  foreach (stats[a]) stats[a] = '{default: 0};
  foreach (threads[a]) begin
    threads[a] = new;
    threads[a].stream = STREAM_TEST + 1 + a;
  end
  fork
    threads[ARR_ITLB].campaign_thread(ARR_ITLB, share_of(injections, ARR_ITLB), stats[ARR_ITLB]);
    threads[ARR_DTLB].campaign_thread(ARR_DTLB, share_of(injections, ARR_DTLB), stats[ARR_DTLB]);
    threads[ARR_GIANT].campaign_thread(ARR_GIANT, share_of(injections, ARR_GIANT), stats[ARR_GIANT]);
    threads[ARR_SLICE].campaign_thread(ARR_SLICE, share_of(injections, ARR_SLICE), stats[ARR_SLICE]);
    threads[ARR_WC_S1].campaign_thread(ARR_WC_S1, share_of(injections, ARR_WC_S1), stats[ARR_WC_S1]);
    if (CAMPAIGN_ARRAYS > ARR_COUNT)
      threads[ARR_WC_G].campaign_guest_thread(share_of(injections, ARR_WC_G) + share_of(injections, ARR_WC_GPA),
                                              stats[ARR_WC_G], stats[ARR_WC_GPA]);
  join
  drain(80000);

  total_walks = 0;
  worst = 0;
  recoveries = 0;
  for (int a = 0; a < CAMPAIGN_ARRAYS; a++) begin
    reg_read(REG_INJ_COUNT + 4 * a, data);
    $display(
        "FIGURE campaign_%s = %0d injections (%0d double, %0d taken by their episode, INJ_COUNT %0d), %0d corrected, %0d dropped, %0d not detected, walks per readback max %0d, %0d readbacks with a fence of any core outstanding (reported, no target) measured by make campaign",
        ARRAY_NAMES[a], stats[a].injections, stats[a].doubles, stats[a].taken, data[15:0], stats[a].corrected,
        stats[a].dropped, stats[a].undetected, stats[a].walks_max, stats[a].disturbed);
    total_walks += stats[a].walks;
    recoveries += stats[a].corrected + stats[a].dropped;
    if (stats[a].walks_max > worst) worst = stats[a].walks_max;
    require(stats[a].corrected + stats[a].dropped > 0, $sformatf("errors detected in array %s", ARRAY_NAMES[a]),
            "campaign_array_errors");
  end
  figure("campaign_walks_per_recovery_max", real'(worst), 1.0, 1'b0, "walks");
  report_figure("campaign_walks_per_recovery_mean", recoveries ? real'(total_walks) / real'(recoveries) : 0.0,
                "walks");
  require(injections >= CAMPAIGN_ARRAYS, "injections into every array", "campaign_every_array");
endtask

// An uncorrectable giant word found by one readback, with a second request for the page
// sent after a fence of another core has closed the first walk. The second request must
// walk again and the first must not, so the recovery costs each request one walk at
// most while the page sees two.
task automatic test_campaign_fence();
  page_t           p;
  int unsigned     reads_before;
  int unsigned     page_walks;
  int unsigned     later_walks;
  int unsigned     target;
  int unsigned     ue_before;
  int unsigned     ue_after;
  int unsigned     ce;
  int              record;
  bit              seen;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 1, root39);
  start_block();

  for (int round = 0; round < 2; round++) begin
    p = map_page(root39, 3, SZ_1G, LEAF_RWX, 0);
    arm_injection(ARR_GIANT, 0, 1'b1, 0, 1);
    push_req(1, p.va, ACC_LOAD);
    drain();
    reg_expect(REG_INJ_PENDING, 32'h1 << ARR_GIANT, 32'h0, "giant injection taken", "campaign_fence_injection");
    error_counts(ARR_GIANT, ce, ue_before);

    // First request finds the error and walks
    target = directed_answered[1];
    reads_before = leaf_reads_of(p.slot);
    push_req(1, p.va + 8, ACC_FETCH);
    target++;
    wait_leaf_read(p.slot, reads_before, 2000, seen);
    require(seen, "first request walks", "campaign_fence_first_walk");

    // Fence of everything from the requesting core while that walk waits for memory, then the
    // second request, which must not merge into the closed walk
    record = fence_records.size();
    if (round == 1) begin
      directed_fence[1].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
`ifdef IST_NETLIST
      tb_error("the fence campaign reads the walkers' fence start, which a netlist does not show", "needs_rtl");
`else
      for (int n = 0; n < 200 && !u_dut.walk_fence_start; n++) @(posedge clk);
      require(u_dut.walk_fence_start, "fence reached the walkers", "campaign_fence_reached");
`endif
      tick(2);
    end
    push_req(1, p.va + 16, ACC_FETCH);
    target++;
    wait_directed(1, target, 4000);
    tick(4);
    error_counts(ARR_GIANT, ce, ue_after);
    page_walks = leaf_reads_of(p.slot) - reads_before;
    $display("round %0d: %0d walks for two requests, %0d detections", round, page_walks, ue_after - ue_before);
    require(ue_after == ue_before + 1, "uncorrectable giant word detected once", "campaign_fence_detected");
    if (round == 0) require(page_walks == 1, $sformatf("two requests shared the recovery walk (%0d)", page_walks),
                            "campaign_fence_shared_walk");
    else require(page_walks == 2, $sformatf("request after the fence walked on its own (%0d)", page_walks),
                 "campaign_fence_own_walk");

    // A third request finds the page refilled, or walks once if the fence kept the fill out
    drain();
    reads_before = leaf_reads_of(p.slot);
    push_req(1, p.va + 24, ACC_FETCH);
    drain();
    later_walks = leaf_reads_of(p.slot) - reads_before;
    require(later_walks <= 1, $sformatf("later request walks at most once (%0d)", later_walks),
            "campaign_fence_later_walk");
    if (round == 1) require(fence_records.size() == record + 1 && fence_records[record].done != 0, "fence done",
                            "campaign_fence_done");
  end
endtask

endclass
