// Random traffic, fences racing page-table changes, resets under traffic, throughput

class ist_tb_tests_stress extends ist_tb_tests_basic;

function automatic ist_size_e random_size(int levels);
  int roll;
  roll = random_range(99);
  if (roll < 50) return SZ_4K;
  if (roll < 60) return SZ_64K;
  if (roll < 85) return SZ_2M;
  if (roll < 95 || levels == 3) return SZ_1G;
  return SZ_512G;
endfunction

// Shared tables for each group of four cores, mostly valid leaves
task automatic setup_random_pages(int per_root, int error_pages);
  page_t p;
  setup_tables();
  for (int r = 0; r < 2; r++) begin
    int              levels;
    longint unsigned root;
    levels = r == 0 ? 3 : 4;
    root   = r == 0 ? root39 : root48;
    for (int i = 0; i < per_root; i++) begin
      p = map_page(root, levels, random_size(levels), random_flags(random_range(3) != 0), random_range(2));
      for (int c = r * 4; c < r * 4 + 4; c++) give_page(c, p);
    end
  end
  if ($test$plusargs("no_bus_errors")) error_pages = 0;
  for (int i = 0; i < error_pages; i++) begin
    p = page_list[random_range(page_list.size()-1)];
    ist_mem_set_err(p.slot, random_range(1) == 1 ? 2 : 3, cycle);
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO | MIX_HLVX;
    core_cfg[c].user_pct = 20;
    core_cfg[c].machine_pct = 3;
    core_cfg[c].status_random = ST_SUM | ST_MXR;
    core_cfg[c].rate = random_range(100, 20);
  end
endtask

// A leaf changes, and the cores that use it may fence it
task automatic change_random_leaf(bit always_fence);
  page_t           p;
  longint unsigned pte;
  int              group;
  int              form;
  int              index;
  bit              was_global;
  index = random_range(page_list.size() - 1);
  p = page_list[index];
  was_global = (p.pte & PTE_G) != 0;
  pte = pte_of(random_ppn(p.size), random_flags(random_range(3) != 0)) | (longint'(random_range(2)) << 61) |
      (p.size == SZ_64K ? PTE_N : 0);
  rewrite_leaf(p, pte);
  p.pte = pte;
  page_list[index] = p;
  if (!always_fence && random_range(9) < 3) return;
  group = p.levels == 3 ? 0 : 4;
  // Mostly address fences, as an operating system issues for one leaf
  form  = random_range(9);
  form  = form < 6 ? 0 : form < 8 ? 2 : form == 8 ? 1 : 3;
  for (int c = group; c < group + 4; c++) begin
    ist_core_fence_t f;
    if (form == 0 && p.size != SZ_64K) f = make_fence(FI_SFENCE_VMA, 1, p.va + (rand64() & (p.span - 1)), 0, 0);
    else if (form == 1) f = make_fence(FI_SFENCE_VMA, 0, 0, 1, int'(core_cfg[c].satp[59:44]));
    else if (form == 2 && p.size != SZ_64K)
      f = make_fence(FI_SINVAL_VMA, 1, p.va, random_range(1), int'(core_cfg[c].satp[59:44]));
    else f = make_fence(FI_SFENCE_VMA, 0, 0, 0, 0);
    // The ASID forms leave global leaves alone, so they fence without ASID there
    if (was_global || (p.pte & PTE_G) != 0) f.has_asid = 1'b0;
    directed_fence[c].push_back(f);
    if (f.insn == FI_SINVAL_VMA) directed_fence[c].push_back(make_fence(FI_SFENCE_INVAL_IR, 0, 0, 0, 0));
  end
endtask

// Answer floor of a random test. The walkers bound the answers that need a walk, at
// `reads` PTE reads per walk and the memory's mean read time (latency, half the extra
// delay, and the AR wait at ready_pct), and a share hit_share of answers needs no walk.
// The cores bound them too, each offering a request in rate percent of the cycles. The
// floor is half the lower bound, so that a stall fails the test and a slow seed does not.
function automatic int unsigned answer_floor(real reads, real hit_share, longint unsigned cycles);
  real read_time;
  real walked;
  real offered;
  read_time = MEM_LATENCY + u_axi.extra_delay_max / 2.0 + 100.0 / u_axi.ready_pct;
  walked = ist_cfg_pkg::NUM_WALKERS * cycles / (reads * read_time) / (1.0 - hit_share);
  offered = 0.0;
  for (int c = 0; c < NUM_CORES; c++) offered += cycles * core_cfg[c].rate / 100.0;
  return int'((walked < offered ? walked : offered) / 2.0);
endfunction

// Where the L1 misses of random traffic come from. Each answer that is no L1 hit is
// compared with the last translated answer of the same page on the same core and L1 side:
// none yet (cold), still in flight at acceptance, a fault, a fence of the core in between,
// or neither, split by how many other pages of that side were answered in between.
// The L1 is written two cycles after a miss is answered, so a request accepted in the
// next cycle still counts as in flight. A local fence stops the L1 fill of every miss in
// flight that it could cover, so a fence counts from the previous request's acceptance.
// SINVAL and the other forms acknowledged when queued run until the core's next
// SFENCE.INVAL.IR or blocking fence is done.
localparam string HIT_TRACE_CLASSES[8] = '{"hit", "cold", "in_flight", "after_fault", "fenced", "capacity", "other",
                                           "machine"};

function automatic void print_hit_trace();
  int unsigned     count[2][8];
  int unsigned     slice_hits[2];
  longint unsigned last_answer[int];
  longint unsigned last_accept[int];
  bit              last_fault[int];
  longint unsigned fence_end[$];
  count = '{default: 0};
  slice_hits = '{default: 0};

  // End of each fence's effect, zero while it runs
  foreach (fence_records[f]) begin
    fence_end.push_back(fence_records[f].done);
    if (fence_records[f].fence.insn inside {FI_SINVAL_VMA, FI_HINVAL_VVMA, FI_HINVAL_GVMA, FI_SFENCE_W_INVAL}) begin
      fence_end[f] = 0;
      for (int g = f + 1; g < fence_records.size(); g++)
      if (fence_records[g].core == fence_records[f].core &&
          fence_records[g].fence.insn inside {FI_SFENCE_VMA, FI_HFENCE_VVMA, FI_HFENCE_GVMA, FI_SFENCE_INVAL_IR}) begin
        fence_end[f] = fence_records[g].done;
        break;
      end
    end
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    last_answer.delete();
    last_accept.delete();
    last_fault.delete();
    foreach (rsp_log[c][i]) begin
      rsp_log_t        e;
      int              side;
      int              page;
      int              key;
      int              cause;
      int              between;
      longint unsigned previous;
      e = rsp_log[c][i];
      side = e.req.access == ACC_FETCH ? 0 : 1;
      page = -1;
      foreach (pages[c][k]) if (e.req.va >= pages[c][k] && e.req.va - pages[c][k] < page_span[c][k]) page = k;
      key = side * 1024 + page;
      if (e.req.priv == PRIV_M || page < 0) cause = 7;
      else if (e.answer - e.accept == 2) cause = 0;
      else if (!last_answer.exists(key)) cause = 1;
      else begin
        previous = last_answer[key];
        between = 0;
        foreach (last_answer[k]) if (k / 1024 == side && k != key && last_answer[k] > previous) between++;
        if (previous + 2 > e.accept) cause = 2;
        else if (last_fault[key]) cause = 3;
        else cause = between >= (side == 0 ? ist_cfg_pkg::ITLB_ENTRIES : ist_cfg_pkg::DTLB_ENTRIES) ? 5 : 6;
        if (cause > 3)
          foreach (fence_records[f])
          if (fence_records[f].core == c && fence_records[f].accepted <= e.accept &&
              (fence_end[f] == 0 || fence_end[f] >= last_accept[key]))
            cause = 4;
      end
      count[side][cause]++;
      if (cause != 0 && cause != 7 && e.answer - e.accept < MEM_LATENCY) slice_hits[side]++;
      if (cause != 7) begin
        last_answer[key] = e.answer;
        last_accept[key] = e.accept;
        last_fault[key]  = e.rsp.fault;
      end
    end
  end
  for (int side = 0; side < 2; side++) begin
    $write("hit trace %s:", side == 0 ? "ITLB" : "DTLB");
    for (int k = 0; k < 8; k++) $write(" %s %0d", HIT_TRACE_CLASSES[k], count[side][k]);
    $display(", misses answered by a slice %0d", slice_hits[side]);
  end
endfunction

task automatic test_random(bit fence_heavy);
  int period;
  int unsigned kinds[8];
  int unsigned answers_floor;
  setup_random_pages(48, 3);
  fence_deck_on = 1'b1;
  fence_dealt = '{default: 0};
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].fence_rate = fence_heavy ? 6 : 2;
    core_cfg[c].fence_mix  = 8'hff;
    core_cfg[c].log_responses = 1'b1;
  end
  u_axi.ready_pct = 70;
  u_axi.extra_delay_max = 120;
  start_block();
  traffic(1'b1);
  iommu_random(1'b1);
  // A leaf changes every period cycles. Each change can cost every core of its group a
  // fence, and every covering fence may cost a request one more walk, so the period
  // keeps the answer bound of the specification within the testbench's 20,000 cycles.
  if (!$value$plusargs("change_period=%d", period)) period = fence_heavy ? 200 : 500;

  // Floor: Sv39 and Sv48 tables read in full (3.5 reads a walk, no walk-cache credit) at
  // 40 + 120 / 2 cycles plus the AR wait at 70% ready, and no hit credit, because faulting
  // pages, leaf changes and fences leave no share of hits that the test can promise. That
  // is about 900 walks in 20,000 cycles, for a floor of about 450.
  answers_floor = answer_floor(3.5, 0.0, (20000 / period) * period);
  for (int n = 0; n < 20000 / period || n == 0; n++) begin
    tick(period);
    if (!$test$plusargs("no_leaf_changes")) change_random_leaf(fence_heavy);
    if (random_range(29) == 0) begin
      int c;
      int index;
      logic [7:0] cfg;
      c = random_range(NUM_CORES - 1);
      index = random_range(15, 1);
      cfg = 8'(random32()) & 8'h9f;
      if (cfg[1] && !cfg[0]) cfg[1] = 1'b0;
      pmp_set(c, index, cfg, rand64(), 1'b1);
    end
    if (random_range(49) == 0) begin
      int c;
      c = random_range(NUM_CORES - 1);
      core_cfg[c].rate = random_range(100, 5);
    end
  end
  iommu_random(1'b0);
  drain(80000);
  for (int k = 0; k < 8; k++) begin
    kinds[k] = 0;
    for (int c = 0; c < NUM_CORES; c++) kinds[k] += core_stats[c].fence_kinds[k];
  end
  $display("fences done by kind: %0d %0d %0d %0d %0d %0d %0d %0d", kinds[0], kinds[1], kinds[2], kinds[3], kinds[4],
           kinds[5], kinds[6], kinds[7]);
  begin
    longint unsigned sum;
    int unsigned     count;
    int unsigned     worst;
    sum   = 0;
    count = 0;
    worst = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      sum += core_stats[c].fence_latency_sum;
      count += core_stats[c].fences_done;
      if (core_stats[c].fence_latency_max > worst) worst = core_stats[c].fence_latency_max;
    end
    $display("fence acceptance to done: mean %0.1f, max %0d cycles over %0d fences", count ? real'(sum) / count : 0.0,
             worst, count);
  end
  print_core_stats();
  print_sequencer_stats();
  print_hit_trace();
  for (int k = 0; k < 8; k++) require(kinds[k] > 0, $sformatf("fence kind %0d carried out", k), "random_fence_kinds");
  require(total_responses() >= answers_floor, $sformatf("random traffic answered (%0d, floor %0d)", total_responses(),
                                                       answers_floor), "random_answer_floor");
  require(total_cause(5) + total_cause(7) + total_cause(1) > 0, "bus errors in random traffic", "random_bus_errors");
endtask

// The traffic and fences of random, on twelve pages a root that fit every L1 and slice,
// over a fixed 40-cycle memory, so that most answers are L1 hits
task automatic test_random_fast();
  int          period;
  int unsigned cycles;
  int unsigned answers_floor;
  int unsigned hits;
  setup_random_pages(12, 1);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].fence_rate = 2;
    core_cfg[c].fence_mix  = 8'hff;
    core_cfg[c].log_responses = 1'b1;
  end
  u_axi.ready_pct = 100;
  u_axi.extra_delay_max = 0;
  start_block();
  traffic(1'b1);
  iommu_random(1'b1);
  period = 500;
  if (!$value$plusargs("traffic_cycles=%d", cycles)) cycles = 4000;

  // Floor: 3.5 reads a walk at 40 cycles plus one for the AR and R handshakes, with at
  // least half the answers taken as hits (checked below), allows about 900 answers in
  // 4,000 cycles, far below what the cores offer, for a floor of about 450.
  answers_floor = answer_floor(3.5, 0.5, cycles);
  for (int n = 0; n < cycles / period; n++) begin
    tick(period);
    change_random_leaf(1'b0);
    if (random_range(29) == 0) begin
      int c;
      int index;
      logic [7:0] cfg;
      c = random_range(NUM_CORES - 1);
      index = random_range(15, 1);
      cfg = 8'(random32()) & 8'h9f;
      if (cfg[1] && !cfg[0]) cfg[1] = 1'b0;
      pmp_set(c, index, cfg, rand64(), 1'b1);
    end
    if (random_range(49) == 0) begin
      int c;
      c = random_range(NUM_CORES - 1);
      core_cfg[c].rate = random_range(100, 5);
    end
  end
  iommu_random(1'b0);
  drain(80000);
  print_core_stats();
  print_hit_trace();
  hits = 0;
  for (int c = 0; c < NUM_CORES; c++) hits += core_stats[c].hits;
  require(total_responses() >= answers_floor, $sformatf("random_fast traffic answered (%0d, floor %0d)",
                                                       total_responses(), answers_floor), "random_fast_answer_floor");
  require(2 * hits >= total_responses(), $sformatf("L1 hits are most answers (%0d of %0d)", hits, total_responses()),
          "random_fast_hit_share");
endtask

task automatic test_reset_traffic();
  int unsigned first;
  int unsigned reissued;
  setup_random_pages(32, 0);
  u_axi.ready_pct = 80;
  u_axi.extra_delay_max = 60;
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].rate = 70;
  start_block();
  traffic(1'b1);
  for (int k = 0; k < 4; k++) begin
    tick(random_range(4000, 1500));
    reset_block(random_range(20, 1));
    wait_init();
  end
  tick(2000);
  drain();
  first = 0;
  reissued = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    first += core_stats[c].first_cycle_accepts;
    reissued += core_stats[c].reissued;
  end
  $display("requests reissued after reset %0d, accepted in the first cycle %0d", reissued, first);
  require(reissued > 0, "abandoned requests reissued", "reset_reissued");
  require(first >= 4 * NUM_CORES, "requests accepted in the first cycle after each initialization",
          "reset_first_cycle");
endtask

// Eight cores missing every cycle on pages resident in the slices
task automatic test_perf_tput(bit mixed);
  int unsigned start_count;
  int unsigned end_count;
  int unsigned start_hits;
  int unsigned end_hits;
  int unsigned start_reads;
  int unsigned end_reads;
  int unsigned hits;
  int unsigned misses;
  real         rate;
  page_t       p;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].satp = satp_of(SV39, 1, root39);
    for (int i = 0; i < 256; i++) begin
      p = map_page(root39, 3, mixed && i % 2 == 1 ? SZ_2M : SZ_4K, LEAF_RWX, 0);
      give_page(c, p);
    end
    shuffle_pages(c);
    core_cfg[c].cyclic = 1'b1;
    core_cfg[c].rate = 100;
    core_cfg[c].access_mix = MIX_LOAD;
  end
  start_block();

  // Two passes to walk every page into the slices
  traffic(1'b1);
  for (int n = 0; n < 200; n++) begin
    bit done;
    tick(500);
    done = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) if (core_stats[c].responses < 2 * 256) done = 1'b0;
    if (done) break;
  end
  drain();

  // Measured window
  traffic(1'b1);
  tick(500);
  start_count = total_responses();
  start_reads = u_axi.reads;
  start_hits  = 0;
  for (int c = 0; c < NUM_CORES; c++) start_hits += core_stats[c].hits;
  tick(10000);
  end_count = total_responses();
  end_reads = u_axi.reads;
  end_hits  = 0;
  for (int c = 0; c < NUM_CORES; c++) end_hits += core_stats[c].hits;
  drain();

  // An answer two cycles after acceptance is an L1 hit, and only misses count
  hits = end_hits - start_hits;
  misses = end_count - start_count - hits;
  rate = real'(misses) / 10000.0;
  $display("throughput window: %0d L1 misses answered, %0d L1 hits, %0d AXI reads in 10000 cycles", misses, hits,
           end_reads - start_reads);
  report_figure(mixed ? "l1_hits_per_cycle_4k_2m_mix" : "l1_hits_per_cycle_4k", real'(hits) / 10000.0, "per cycle");
  figure(mixed ? "translations_per_cycle_4k_2m_mix" : "translations_per_cycle_4k", rate, 5.0, 1'b1, "per cycle");
endtask

endclass
