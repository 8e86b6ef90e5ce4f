// Directed tests: page sizes, faults, merges, L1 and slice behaviour, modes, registers

class ist_tb_tests_basic extends ist_tb_tests;

task automatic test_smoke();
  page_t p;
  setup_tables();
  for (int i = 0; i < 16; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    give_page(0, p);
  end

  // Held from before initialization ends, so it must go in the first ready cycle
  push_req(0, pages[0][0], ACC_LOAD);
  start_block();
  tick(2);
  require(core_stats[0].first_cycle_accepts == 1, "request in the first cycle after initialization",
          "first_cycle_accept");
  core_cfg[0].traffic = 1'b1;
  core_cfg[0].rate = 30;
  tick(1500);

  // One IOMMU command of a page in use, so the netlist runs carry the channel too
  u_iommu.send(u_iommu.make(0, 1'b1, pages[0][5] + 64'h140, 1'b0, 0, 1'b0, 0));
  tick(1500);
  drain();
  require(core_stats[0].responses > 200, "smoke traffic answered", "smoke_answers");
  require(core_stats[0].hits > 0, "L1 hits seen", "smoke_l1_hits");
  require(u_iommu.completed_total == 1 && u_iommu.forms_done[0] == 1, "IOMMU command completed",
          "smoke_iommu_done");
endtask

task automatic test_sizes();
  page_t p;
  setup_tables();
  for (int r = 0; r < 2; r++) begin
    int              levels;
    longint unsigned root;
    levels = r == 0 ? 3 : 4;
    root   = r == 0 ? root39 : root48;
    for (int s = 0; s <= 4; s++) begin
      int count;
      if (s == SZ_512G && levels == 3) continue;
      count = s == SZ_4K ? 16 : s == SZ_512G ? 3 : 5;
      for (int i = 0; i < count; i++) begin
        longint unsigned flags;
        flags = LEAF_RWX | (random_range(3) == 0 ? PTE_U : 0) | (random_range(3) == 0 ? PTE_G : 0);
        p = map_page(root, levels, ist_size_e'(s), flags, random_range(2));
        for (int c = r * 4; c < r * 4 + 4; c++) give_page(c, p);
      end
    end
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO | MIX_HLVX;
    core_cfg[c].user_pct = 20;
    core_cfg[c].machine_pct = 5;
    core_cfg[c].status_random = ST_SUM | ST_MXR;
    core_cfg[c].rate = 40;
  end
  start_block();
  traffic(1'b1);
  tick(6000);
  drain();
  require(total_size(SZ_4K) > 0, "4 KiB translations", "size_4k");
  require(total_size(SZ_64K) > 0, "64 KiB translations", "size_64k");
  require(total_size(SZ_2M) > 0, "2 MiB translations", "size_2m");
  require(total_size(SZ_1G) > 0, "1 GiB translations", "size_1g");
  require(total_size(SZ_512G) > 0, "512 GiB translations", "size_512g");
  for (int c = 0; c < NUM_CORES; c++) require(core_stats[c].responses > 100, $sformatf("core %0d answered", c),
                                              "sizes_core_answers");
endtask

// One crafted leaf or pointer per cause, each with every access type and privilege
task automatic test_faults();
  longint unsigned vas  [$];
  longint unsigned slot;
  longint unsigned va;
  page_t           p;
  setup_tables();

  for (int r = 0; r < 2; r++) begin
    int              levels;
    longint unsigned root;
    levels = r == 0 ? 3 : 4;
    root = r == 0 ? root39 : root48;

    // Leaf encodings
    p = map_page(root, levels, SZ_4K, 0, 0);  // V clear
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_4K, PTE_V | PTE_W | PTE_A | PTE_D, 0);
    vas.push_back(p.va);
    for (int b = 54; b <= 60; b += 3) begin
      p = map_page(root, levels, SZ_4K, LEAF_RWX | (64'd1 << b), 0);
      vas.push_back(p.va);
    end
    p = map_page(root, levels, SZ_4K, LEAF_RWX, 3);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_4K, LEAF_RWX, 1);  // refused where PBMTE is clear
    vas.push_back(p.va);
    va = pick_va(levels, SZ_4K);
    void'(ist_pt_map(root, levels, va, 0, pte_of(64'h1234, LEAF_RWX | PTE_N), cycle));
    vas.push_back(va);
    va = pick_va(levels, SZ_2M);
    void'(ist_pt_map(root, levels, va, 1, pte_of(64'h1200, LEAF_RWX | PTE_N), cycle));
    vas.push_back(va);

    // Pointers with reserved bits, and a pointer at level 0
    for (int k = 0; k < 5; k++) begin
      longint unsigned extra;
      longint unsigned next_table;
      extra = k == 0 ? PTE_D : k == 1 ? PTE_A : k == 2 ? PTE_U : k == 3 ? PTE_N : (64'd1 << 61);
      va = pick_va(levels, SZ_4K);
      next_table = ist_pt_alloc(cycle);
      ist_mem_write(next_table + 8 * ((va >> 12) & 64'h1ff), pte_of(64'h4321, LEAF_RWX), cycle);
      slot = ist_pt_slot(root, levels, va, 1, cycle);
      ist_mem_write(slot, pte_of(next_table >> 12, PTE_V | extra), cycle);
      vas.push_back(va);
    end
    va = pick_va(levels, SZ_4K);
    void'(ist_pt_map(root, levels, va, 0, pte_of(ist_pt_alloc(cycle) >> 12, PTE_V), cycle));
    vas.push_back(va);

    // Misaligned superpages
    va = pick_va(levels, SZ_2M);
    void'(ist_pt_map(root, levels, va, 1, pte_of(64'h4001, LEAF_RWX), cycle));
    vas.push_back(va);
    va = pick_va(levels, SZ_1G);
    void'(ist_pt_map(root, levels, va, 2, pte_of(64'h40200, LEAF_RWX), cycle));
    vas.push_back(va);
    if (levels == 4) begin
      va = pick_va(levels, SZ_512G);
      void'(ist_pt_map(root, levels, va, 3, pte_of(64'h8040000, LEAF_RWX), cycle));
      vas.push_back(va);
    end

    // Svade and permissions
    p = map_page(root, levels, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_D, 0);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, 0);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_2M, PTE_V | PTE_R | PTE_W | PTE_A | PTE_U, 0);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_4K, PTE_V | PTE_X | PTE_A, 0);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_64K, PTE_V | PTE_X | PTE_A | PTE_U | PTE_D, 0);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_4K, PTE_V | PTE_R | PTE_A | PTE_U, 0);
    vas.push_back(p.va);
    p = map_page(root, levels, SZ_1G, LEAF_RWX | PTE_U, 2);
    vas.push_back(p.va);

    // Not canonical, and unmapped
    vas.push_back(levels == 3 ? 64'h0000_0080_0000_0000 : 64'h0001_0000_0000_0000);
    vas.push_back(levels == 3 ? 64'hffff_ff00_0000_1000 : 64'hfff0_8000_0000_0000);
    vas.push_back(canonical(64'h0000_0040_0000_0000 - 64'h1000, levels));

    // Cores 0 and 1 share the Sv39 table, cores 4 and 5 the Sv48 one. The odd core
    // runs with PBMTE clear.
    for (int c = r * 4; c < r * 4 + 2; c++) begin
      core_cfg[c].status = c % 2 == 0 ? ST_PBMTE : 8'h0;
      foreach (vas[i]) begin
        for (int a = 0; a < 5; a++) begin
          for (int pr = 0; pr < 4; pr++) begin
            ist_priv_e priv;
            logic [7:0] status;
            if (pr == 2) continue;
            priv   = ist_priv_e'(pr);
            status = core_cfg[c].status | (8'(random32()) & (ST_SUM | ST_MXR));
            directed_req[c].push_back(make_req(c, vas[i], ist_access_e'(a), priv, status));
          end
        end
      end
    end
    vas.delete();
  end

  // Untranslated requests with high VA bits
  core_cfg[3].satp = 64'h0;
  for (int a = 0; a < 5; a++) begin
    directed_req[2].push_back(make_req(2, 64'h0100_0000_0000_1000, ist_access_e'(a), PRIV_M, ST_PBMTE));
    directed_req[2].push_back(make_req(2, 64'h00ff_ffff_ffff_fff8, ist_access_e'(a), PRIV_M, ST_PBMTE));
    directed_req[3].push_back(make_req(3, 64'h8000_0000_0000_0000, ist_access_e'(a), PRIV_S, ST_PBMTE));
  end
  directed_req[3].push_back(make_req(3, 64'h0000_1234_5678_9000, ACC_STORE, PRIV_U, ST_PBMTE));

  start_block();
  tick(100);
  drain(100000);
  require(total_cause(12) > 0, "fetch page faults", "fetch_page_faults");
  require(total_cause(13) > 0, "load page faults", "load_page_faults");
  require(total_cause(15) > 0, "store page faults", "store_page_faults");
  require(total_cause(1) > 0, "fetch access faults", "fetch_access_faults");
  require(total_cause(5) > 0, "load access faults", "load_access_faults");
  require(total_cause(7) > 0, "store access faults", "store_access_faults");
  require(total_size(SZ_4K) > 0 && total_size(SZ_2M) > 0 && total_size(SZ_1G) > 0 && total_size(SZ_64K) > 0,
          "successful translations between the faults", "faults_translations");
endtask

// Bus errors, PMP and PMA on page-table reads
task automatic test_access_faults();
  page_t           err_pages [$];
  page_t           p;
  longint unsigned err_slots [$];
  longint unsigned slot;
  longint unsigned root_io;
  longint unsigned root_mem1;
  setup_tables();

  // Core 0: SLVERR and DECERR on leaves and on pointers
  for (int i = 0; i < 8; i++) begin
    p = map_page(root39, 3, i < 4 ? SZ_4K : SZ_2M, LEAF_RWX, 0);
    err_pages.push_back(p);
    slot = i % 2 == 0 ? p.slot : ist_pt_slot(root39, 3, p.va, level_of(p.size) + 1, cycle);
    ist_mem_set_err(slot, i % 4 < 2 ? 2 : 3, cycle);
    err_slots.push_back(slot);
  end
  for (int i = 0; i < 8; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    give_page(0, p);
  end

  // Core 2: PMP allows only the root table page, then everything, then denies the root
  pmp_set(2, 0, 8'h19, (root39 >> 2) | 64'h1ff, 1'b0);
  core_cfg[2].satp = satp_of(SV39, 1, root39);

  // Core 3: root table in I/O space. Core 5: tables in the memory without atomics.
  root_io = 64'h00c0_0000_0000;
  core_cfg[3].satp = satp_of(SV39, 1, root_io);
  ist_pt_set_pool(64'h0080_0000_0000, 64'h0080_1000_0000);
  root_mem1 = ist_pt_alloc(cycle);
  core_cfg[5].satp = satp_of(SV48, 4, root_mem1);
  for (int i = 0; i < 8; i++) begin
    p = map_page(root_mem1, 4, ist_size_e'(i % 5), LEAF_RWX, 0);
    give_page(5, p);
  end
  ist_pt_set_pool(64'h1000_0000 + 64'h0800_0000, 64'h2000_0000);

  start_block();
  for (int a = 0; a < 4; a++) begin
    foreach (err_pages[i]) push_req(0, err_pages[i].va + 64'h8, ist_access_e'(a));
    push_req(2, err_pages[0].va, ist_access_e'(a));
    push_req(3, err_pages[0].va, ist_access_e'(a));
  end
  core_cfg[5].traffic = 1'b1;
  tick(2000);
  drain();
  require(core_stats[0].causes[1] + core_stats[0].causes[5] + core_stats[0].causes[7] >= 24,
          "bus errors became access faults", "bus_error_faults");
  require(core_stats[2].causes[5] > 0 && core_stats[3].causes[5] > 0, "PMP and PMA denials", "pmp_pma_denials");
  require(core_stats[5].faults == 0 && core_stats[5].responses > 100, "tables in the second memory region",
          "second_region_tables");

  // Clear the errors and open the PMP, then fence without address or ASID
  foreach (err_slots[i]) ist_mem_set_err(err_slots[i], 0, cycle);
  pmp_set(2, 1, 8'h1f, (64'd1 << 54) - 1, 1'b1);
  tick(4);
  for (int c = 0; c < 4; c++) directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
  drain();
  begin
    int unsigned faults_before0;
    int unsigned faults_before2;
    faults_before0 = core_stats[0].faults;
    faults_before2 = core_stats[2].faults;
    foreach (err_pages[i]) push_req(0, err_pages[i].va + 64'h10, ACC_LOAD);
    push_req(2, err_pages[0].va, ACC_LOAD);
    drain();
    require(core_stats[0].faults == faults_before0, "translations succeed once the bus errors are gone",
            "bus_error_recovered");
    require(core_stats[2].faults == faults_before2, "translations succeed once PMP allows the tables", "pmp_recovered");
  end

  // Entry 0 now matches the root without R, which the lowest entry decides
  pmp_set(2, 0, 8'h18, (root39 >> 2) | 64'h1ff, 1'b1);
  tick(4);
  directed_fence[2].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
  drain();
  begin
    int unsigned faults_before;
    faults_before = core_stats[2].causes[7];
    push_req(2, err_pages[1].va, ACC_STORE);
    drain();
    require(core_stats[2].causes[7] == faults_before + 1, "lowest PMP entry without R denies", "pmp_lowest_entry");
  end
endtask

// Same page from every core at once, and one core's requesters with different rights
task automatic test_merge();
  page_t p;
  page_t q;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 1, root39);
  start_block();
  for (int i = 0; i < 8; i++) begin
    p = map_page(root39, 3, ist_size_e'(i % 3 == 2 ? SZ_2M : SZ_4K), LEAF_RWX, 0);
    for (int c = 0; c < NUM_CORES; c++) push_req(c, p.va + 64'(c * 8), ACC_LOAD);
    drain();
  end

  // Load, store and fetch on one cold page, back to back: store and fetch fault
  for (int i = 0; i < 8; i++) begin
    q = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_A, 0);
    core_cfg[0].log_responses = 1'b1;
    push_req(0, q.va, ACC_LOAD);
    push_req(0, q.va + 8, ACC_STORE);
    push_req(0, q.va + 16, ACC_FETCH);
    push_req(0, q.va + 24, ACC_LOAD);
    drain();
  end
  begin
    int unsigned ok;
    int unsigned bad;
    ok  = 0;
    bad = 0;
    foreach (rsp_log[0][i]) begin
      if (rsp_log[0][i].rsp.fault) bad++;
      else ok++;
    end
    require(ok == 16 && bad == 16, "merged requesters each checked on their own rights", "merge_own_rights");
  end

  // Global mode: all cores share one walk if they like
  for (int c = 0; c < NUM_CORES; c++) directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
  drain();
  reg_write(REG_CTRL, 32'h1);
  for (int i = 0; i < 8; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    for (int c = 0; c < NUM_CORES; c++) push_req(c, p.va + 64'(c * 8), ACC_LOAD);
    drain();
  end
  require(total_responses() == 8 * 8 * 2 + 32, "every merged request answered once", "merge_answered_once");
endtask

// Hits keep their two-cycle answer while misses are outstanding and return
task automatic test_hit_under_miss();
  page_t       warm      [$];
  page_t       cold      [$];
  page_t       p;
  int unsigned under;
  int unsigned late_hits;
  bit          is_warm   [longint unsigned];
  setup_tables();
  for (int i = 0; i < 16; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    warm.push_back(p);
    is_warm[p.va] = 1'b1;
  end
  for (int i = 0; i < 24; i++) cold.push_back(map_page(root39, 3, i % 4 == 0 ? SZ_2M : SZ_4K, LEAF_RWX, 0));
  start_block();
  foreach (warm[i]) push_req(0, warm[i].va, ACC_LOAD);
  drain();

  core_cfg[0].log_responses = 1'b1;
  for (int i = 0; i < 24; i++) begin
    push_req(0, cold[i].va + 64'h40, ACC_LOAD);
    for (int k = 0; k < 40; k++) push_req(0, warm[random_range(15)].va + 64'(8 * k), ACC_LOAD);
  end
  drain();

  under = 0;
  late_hits = 0;
  foreach (rsp_log[0][i]) begin
    rsp_log_t e;
    e = rsp_log[0][i];
    if (!is_warm.exists(e.req.va & ~64'hfff)) continue;
    if (e.answer - e.accept != 2) late_hits++;
    foreach (rsp_log[0][j]) begin
      rsp_log_t m;
      m = rsp_log[0][j];
      if (!is_warm.exists(m.req.va & ~64'hfff) && m.accept < e.accept && m.answer > e.answer) begin
        under++;
        break;
      end
    end
  end
  require(late_hits == 0, $sformatf("%0d L1 hits not answered two cycles after acceptance", late_hits), "hit_latency");
  require(under > 100, $sformatf("hits under misses (%0d seen)", under), "hits_under_misses");
endtask

// Misses under many root contexts at once. Each request names its own ASID, so each
// brings a new set of root pointers. The port holds four sets, so it must take the first
// four before any answer and never hold a fifth.
task automatic test_ctx_many();
  page_t           p[$];
  longint unsigned first_answer;
  int unsigned     early;
  int unsigned     over;
  setup_tables();
  for (int i = 0; i < 12; i++) p.push_back(map_page(root39, 3, SZ_4K, LEAF_RWX, 0));
  start_block();

  core_cfg[0].log_responses = 1'b1;
  foreach (p[i]) begin
    ist_core_req_t r;
    r = make_req(0, p[i].va, ACC_LOAD, PRIV_S, core_cfg[0].status);
    r.satp = satp_of(SV39, 16 + i, root39);
    directed_req[0].push_back(r);
  end
  drain();

  // Every walk reads memory, so the first answer comes long after the last request could
  // have been taken
  first_answer = '1;
  foreach (rsp_log[0][i]) if (rsp_log[0][i].answer < first_answer) first_answer = rsp_log[0][i].answer;
  early = 0;
  foreach (rsp_log[0][i]) if (rsp_log[0][i].accept < first_answer) early++;
  over = 0;
  foreach (rsp_log[0][i]) begin
    int unsigned open;
    open = 0;
    foreach (rsp_log[0][j]) begin
      if (j != i && rsp_log[0][j].accept <= rsp_log[0][i].accept && rsp_log[0][j].answer > rsp_log[0][i].accept) open++;
    end
    if (open >= 4) over++;
  end
  require(rsp_log[0].size() == p.size(), "every request answered", "ctx_answered");
  require(early == 4, $sformatf("%0d of %0d requests with their own contexts taken before the first answer, expected 4",
                                early, p.size()), "ctx_taken_late");
  require(over == 0, $sformatf("%0d requests taken while four other sets were open", over), "ctx_fifth_taken");
endtask

task automatic test_l1_evict();
  page_t p;
  setup_tables();
  for (int i = 0; i < 120; i++) begin
    p = map_page(root39, 3, i % 10 == 0 ? SZ_64K : SZ_4K, LEAF_RWX, 0);
    give_page(0, p);
    if (i < 80) give_page(1, p);
  end
  core_cfg[0].cyclic = 1'b1;
  core_cfg[0].access_mix = MIX_LOAD | MIX_STORE;
  core_cfg[1].cyclic = 1'b1;
  core_cfg[1].access_mix = MIX_FETCH;
  core_cfg[0].rate = 100;
  core_cfg[1].rate = 100;
  start_block();
  traffic(1'b1);
  tick(8000);
  drain();
  require(core_stats[0].responses > 1000 && core_stats[1].responses > 1000, "evicting traffic answered",
          "evict_answers");
  require(core_stats[0].hits * 2 < core_stats[0].responses, "DTLB evictions (few hits)", "dtlb_evictions");
  require(core_stats[1].hits * 2 < core_stats[1].responses, "ITLB evictions (few hits)", "itlb_evictions");
endtask

// The DTLB replaces every one of its entries. Pages A fill the free entries, and as many
// new pages B then take as many victims, with nothing else in between. Pseudo-LRU fills
// that take only the victim go round every entry once, so no A page may hit afterwards. The
// A pages loaded again go round once more, so a second pass over them must hit throughout.
task automatic test_dtlb_capacity();
  page_t       a           [$];
  page_t       b           [$];
  int unsigned entries;
  int unsigned hits;
  int unsigned misses;
  setup_tables();
  entries = ist_cfg_pkg::DTLB_ENTRIES;
  for (int i = 0; i < entries; i++) a.push_back(map_page(root39, 3, SZ_4K, LEAF_RWX, 0));
  for (int i = 0; i < entries; i++) b.push_back(map_page(root39, 3, SZ_4K, LEAF_RWX, 0));
  start_block();
  core_cfg[0].log_responses = 1'b1;

  // Fill, then evict
  foreach (a[i]) push_req(0, a[i].va, ACC_LOAD);
  drain();
  foreach (b[i]) push_req(0, b[i].va, ACC_LOAD);
  drain();
  hits = 0;
  foreach (rsp_log[0][i]) if (rsp_log[0][i].answer - rsp_log[0][i].accept == 2) hits++;
  require(rsp_log[0].size() == 2 * entries && hits == 0, $sformatf(
          "%0d answers to %0d new pages, %0d of them L1 hits", rsp_log[0].size(), 2 * entries, hits), "dtlb_fill_misses");

  // Every A page was replaced
  rsp_log[0].delete();
  foreach (a[i]) push_req(0, a[i].va + 64'h80, ACC_LOAD);
  drain();
  hits = 0;
  foreach (rsp_log[0][i]) begin
    if (rsp_log[0][i].answer - rsp_log[0][i].accept == 2) begin
      hits++;
      if (hits <= 8) $display("dtlb capacity: page %h still hit after %0d new pages", rsp_log[0][i].req.va, entries);
    end
  end
  $display("dtlb capacity: %0d of %0d old pages hit after %0d new pages", hits, entries, entries);
  require(rsp_log[0].size() == entries && hits == 0, $sformatf("%0d of %0d old pages still in the DTLB", hits, entries),
          "dtlb_old_page_hit");

  // The A pages now fill the DTLB
  rsp_log[0].delete();
  foreach (a[i]) push_req(0, a[i].va + 64'h100, ACC_LOAD);
  drain();
  misses = 0;
  foreach (rsp_log[0][i]) if (rsp_log[0][i].answer - rsp_log[0][i].accept != 2) misses++;
  $display("dtlb capacity: %0d of %0d refilled pages missed", misses, entries);
  require(rsp_log[0].size() == entries && misses == 0, $sformatf(
          "%0d of %0d refilled pages missed", misses, entries), "dtlb_refill_hit");
endtask

// Many pages of one core in one slice set, so the ways must be replaced
task automatic test_slice_evict();
  page_t                 p;
  longint unsigned       slots      [$];
  int unsigned           leaf_reads;
  logic            [2:0] slice;
  logic                  group;
  logic            [7:0] set4k;
  logic            [7:0] set2m;
  int                    found4k;
  int                    found2m;
  setup_tables();
  slice   = 3'(random32());
  group   = 1'(random32());
  set4k   = 8'(random32());
  set2m   = 8'(random32());
  found4k = 0;
  found2m = 0;
  // Sv48 gives enough 2 MiB regions to find thirty in one set
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV48, 2, root48);
  for (int tries = 0; tries < 4000000 && (found4k < 60 || found2m < 30); tries++) begin
    longint unsigned va;
    logic [VPN_W-1:0] vpn;
    bit big;
    big = found2m < 30 && (tries % 2 == 1 || found4k >= 60);
    va  = {16'h0, 8'(random_range(127, 1)), 1'b0, 9'(random32()), 9'(random32()), big ? 9'h0 : 9'(random32()), 12'h0};
    vpn = va[49:12];
    if (ist_slice_hash(vpn) != slice || ist_group_hash(vpn) != group) continue;
    // The set hashes share bits with the slice and group hashes, so the first page
    // found of each size picks the set that the others must match
    if (big && found2m == 0) set2m = ist_set_2m(vpn);
    if (!big && found4k == 0) set4k = ist_set_4k(vpn);
    if (big ? ist_set_2m(vpn) != set2m : ist_set_4k(vpn) != set4k) continue;
    if (!va_free(va, big ? 64'h20_0000 : 64'h1000)) continue;
    va_used[va>>12] = 1'b1;
    p = map_at(root48, 4, va, big ? SZ_2M : SZ_4K, LEAF_RWX, 0);
    give_page(0, p);
    slots.push_back(p.slot);
    if (big) found2m++;
    else found4k++;
  end
  require(found4k == 60 && found2m == 30, $sformatf("pages that share a slice set (%0d and %0d found)", found4k, found2m
          ), "slice_set_pages");
  core_cfg[0].cyclic = 1'b1;
  core_cfg[0].rate = 100;
  core_cfg[0].access_mix = MIX_LOAD;
  shuffle_pages(0);
  start_block();
  traffic(1'b1);
  tick(6000);
  drain();
  leaf_reads = 0;
  foreach (slots[i]) if (u_axi.read_count.exists(slots[i])) leaf_reads += u_axi.read_count[slots[i]];
  $display("slice set pressure: %0d pages, %0d leaf reads", slots.size(), leaf_reads);
  require(leaf_reads > 2 * slots.size(), "slice evictions forced walks again", "slice_evict_walks");
endtask

// Two cores, one ASID, two roots: each must get its own translation
task automatic test_hart_local();
  longint unsigned root_b;
  page_t           p;
  int unsigned     differ;
  setup_tables();
  root_b = ist_pt_alloc(cycle);
  core_cfg[0].satp = satp_of(SV39, 9, root39);
  core_cfg[1].satp = satp_of(SV39, 9, root_b);
  for (int i = 0; i < 24; i++) begin
    ist_size_e size;
    size = ist_size_e'(i % 4 == 3 ? SZ_2M : i % 4 == 2 ? SZ_64K : SZ_4K);
    p = map_page(root39, 3, size, LEAF_RWX | (i % 2 == 0 ? PTE_G : 0), 0);
    void'(map_at(root_b, 3, p.va, size, LEAF_RWX | (i % 3 == 0 ? PTE_G : 0), 0));
    give_page(0, p);
    give_page(1, p);
  end
  differ = 0;
  foreach (pages[0][i]) begin
    model_result_t a;
    model_result_t b;
    ist_model_translate(0, pages[0][i], ACC_LOAD, PRIV_S, core_cfg[0].satp, ST_PBMTE, cycle + 4, a);
    ist_model_translate(1, pages[0][i], ACC_LOAD, PRIV_S, core_cfg[1].satp, ST_PBMTE, cycle + 4, b);
    if (a.pa != b.pa) differ++;
  end
  require(differ == pages[0].size(), "the two roots map every page differently", "hart_local_roots");
  core_cfg[0].rate = 60;
  core_cfg[1].rate = 60;
  start_block();
  traffic(1'b1);
  tick(5000);
  drain();
  require(core_stats[0].responses > 1000 && core_stats[1].responses > 1000, "both cores answered",
          "hart_local_answers");
endtask

// Global mode: every core shares one table and one ASID
task automatic test_global_mode();
  page_t p;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 3, root39);
  for (int i = 0; i < 64; i++) begin
    p = map_page(root39, 3, ist_size_e'(i % 8 == 0 ? SZ_2M : i % 8 == 1 ? SZ_64K : SZ_4K), random_flags(1'b0), 0);
    for (int c = 0; c < NUM_CORES; c++) give_page(c, p);
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO;
    core_cfg[c].status_random = ST_SUM | ST_MXR;
    core_cfg[c].user_pct = 30;
    core_cfg[c].rate = 40;
  end
  start_block();
  fence_all_cores();
  reg_write(REG_CTRL, 32'h1);
  reg_expect(REG_CTRL, 32'h1, 32'h1, "global mode set", "global_mode_set");
  traffic(1'b1);
  tick(8000);
  drain();
  for (int c = 0; c < NUM_CORES; c++) require(core_stats[c].responses > 500, $sformatf("core %0d answered", c),
                                              "global_mode_answers");
endtask

// Core 1 walks its own tables in hart-local mode, then software sets global mode with no
// fence and core 0 runs the same ASID on other tables. Core 1's entries must not reach
// core 0, so the switch has to remove them before global mode takes effect.
task automatic test_global_switch();
  longint unsigned root_b;
  page_t           p;
  int unsigned     reads_before;
  setup_tables();
  root_b = ist_pt_alloc(cycle);
  core_cfg[0].satp = satp_of(SV39, 9, root39);
  core_cfg[1].satp = satp_of(SV39, 9, root_b);
  core_cfg[2].satp = satp_of(SV39, 9, root39);
  core_cfg[3].satp = satp_of(SV39, 9, root39);
  for (int i = 0; i < 24; i++) begin
    ist_size_e size;
    size = ist_size_e'(i % 4 == 3 ? SZ_2M : i % 4 == 2 ? SZ_64K : SZ_4K);
    p = map_page(root39, 3, size, LEAF_RWX | (i % 2 == 0 ? PTE_G : 0), 0);
    void'(map_at(root_b, 3, p.va, size, LEAF_RWX | (i % 3 == 0 ? PTE_G : 0), 0));
    give_page(0, p);
  end
  start_block();

  // Core 1 fills the slices from its own tables
  foreach (pages[0][i]) push_req(1, pages[0][i], ACC_LOAD);
  drain();
  require(core_stats[1].responses == pages[0].size(), "core 1 answered", "switch_core1_answers");

  // Global mode, and from now on every core of ASID 9 uses the first tables
  reg_write(REG_CTRL, 32'h1);
  foreach (pages[0][i]) push_req(0, pages[0][i], ACC_LOAD);
  drain();
  require(core_stats[0].responses == pages[0].size(), "core 0 answered after the switch", "switch_core0_answers");

  // Once the switch is done, entries are shared. Fills that the flush removed are
  // walked again by core 2, and core 3 then finds every page in the slices.
  tick(2000);
  foreach (pages[0][i]) push_req(2, pages[0][i], ACC_LOAD);
  drain();
  require(core_stats[2].responses == pages[0].size(), "core 2 answered", "switch_core2_answers");
  reads_before = u_axi.reads;
  foreach (pages[0][i]) push_req(3, pages[0][i], ACC_LOAD);
  drain();
  require(core_stats[3].responses == pages[0].size(), "core 3 answered", "switch_core3_answers");
  require(u_axi.reads == reads_before, $sformatf("core 3 shares the entries of cores 0 and 2 (%0d reads)",
                                                 u_axi.reads - reads_before), "switch_shared_entries");
endtask

// Seven cores load the pages of one ASID and one table from the cycle of the CTRL write
// that sets global mode, so walks that start during the switch's flush fill the slices
// and the giant array in hart-local mode. No key may find two words once global mode
// takes effect. Two more switches follow, each after a spell of hart-local traffic.
task automatic test_global_switch_traffic();
  page_t       p;
  int unsigned waited;
  int unsigned switches;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 5, root39);
  for (int i = 0; i < 40; i++) begin
    ist_size_e size;
    size = ist_size_e'(i % 10 == 9 ? SZ_1G : i % 4 == 3 ? SZ_2M : i % 4 == 2 ? SZ_64K : SZ_4K);
    p = map_page(root39, 3, size, LEAF_RWX | (i % 5 == 0 ? PTE_G : 0), 0);
    for (int c = 0; c < 7; c++) give_page(c, p);
  end
  for (int c = 0; c < 7; c++) begin
    shuffle_pages(c);
    core_cfg[c].access_mix = MIX_LOAD;
    core_cfg[c].rate = 70;
  end
  start_block();

  switches = 0;
  for (int round = 0; round < 3; round++) begin
    if (round > 0) begin
      reg_write(REG_CTRL, 32'h0);
      tick(500 + random_range(500));
    end
    reg_write(REG_CTRL, 32'h1);
    traffic(1'b1);
`ifdef IST_NETLIST
    tick(4000);
`else
    waited = 0;
    while (!u_dut.global_mode && waited < 4000) begin
      tick(1);
      waited++;
    end
    if (u_dut.global_mode) switches++;
`endif
    tick(3000);
  end
  drain();

`ifdef IST_NETLIST
  tb_error("the test waits for global mode to take effect, which a netlist does not show", "needs_rtl");
`else
  require(switches == 3, $sformatf("global mode took effect under traffic (%0d of 3)", switches),
          "switch_traffic_global");
`endif
  for (int c = 0; c < 7; c++)
  require(core_stats[c].responses > 1000, $sformatf("core %0d answered (%0d)", c, core_stats[c].responses),
          "switch_traffic_answers");
endtask

task automatic test_regs();
  logic [31:0] data;
  bit          err;
  start_block();
  reg_expect(REG_ID, 32'hffff_ffff, 32'h4953_0100, "ID", "reg_id");
  reg_expect(REG_BUILD, 32'hffff_ffff, 32'h1008_0800 | 32'(ist_cfg_pkg::FULL_BUILD), "BUILD", "reg_build");
  reg_expect(REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL reset", "reg_ctrl_reset");
  reg_expect(REG_WD_LIMIT, 32'hffff_ffff, 32'h1000, "WD_LIMIT reset", "reg_wd_limit_reset");
  reg_expect(REG_IRQ_STATUS, 32'hffff_ffff, 32'h0, "IRQ_STATUS reset", "reg_irq_status_reset");
  reg_expect(REG_LOG_STATUS, 32'hffff_ffff, 32'h0, "LOG_STATUS reset", "reg_log_status_reset");

  // RW registers keep only their fields
  reg_write(REG_WD_LIMIT, 32'hfff1_2345);
  reg_expect(REG_WD_LIMIT, 32'hffff_ffff, 32'h0001_2345, "WD_LIMIT field", "reg_wd_limit_field");
  reg_write(REG_IRQ_ENABLE, 32'hffff_ffff);
  reg_expect(REG_IRQ_ENABLE, 32'hffff_ffff, 32'h0001_017f, "IRQ_ENABLE fields", "reg_irq_enable_fields");
  reg_write(REG_THRESHOLD + 4 * 3, 32'h1234_5678);
  reg_expect(REG_THRESHOLD + 4 * 3, 32'hffff_ffff, 32'h0000_5678, "THRESHOLD field", "reg_threshold_field");
  reg_write(REG_INJ_BITS, 32'hffff_ffff);
  reg_expect(REG_INJ_BITS, 32'hffff_ffff, 32'h01ff_01ff, "INJ_BITS fields", "reg_inj_bits_fields");
  reg_write(REG_INJ_CTRL, 32'h0000_0713);
  reg_expect(REG_INJ_CTRL, 32'hffff_ffff, 32'h0000_0713, "INJ_CTRL fields without ARM", "reg_inj_ctrl_fields");

  // Faulted accesses
  u_apb.write(REG_ID, 32'h0, err);
  require(err, "write to RO raises pslverr", "reg_ro_write");
  reg_expect(REG_ID, 32'hffff_ffff, 32'h4953_0100, "ID unchanged", "reg_id_unchanged");
  u_apb.read('h01c, data, err);
  require(err && data == 0, "unmapped offset raises pslverr and reads zero", "reg_unmapped");
  u_apb.read('h009, data, err);
  require(err, "unaligned offset raises pslverr", "reg_unaligned");
  u_apb.read('h09c, data, err);
  require(err, "eighth word of a bank is unmapped", "reg_bank_eighth_word");
  u_apb.read('h130, data, err);
  require(err, "reserved range raises pslverr", "reg_reserved_range");
  u_apb.transfer(1'b1, REG_CTRL, 32'h1, 4'h3, data, err);
  require(err, "partial strobe raises pslverr", "reg_partial_strobe");
  reg_expect(REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL unchanged by a faulted write", "reg_ctrl_unchanged");
  reg_expect(REG_INJ_PENDING, 32'hffff_ffff, 32'h0, "nothing pending", "reg_nothing_pending");
endtask

// L1 miss that hits in its slice, one request at a time
task automatic test_perf_latency();
  page_t           measured[$];
  page_t           p;
  int unsigned     worst;
  longint unsigned sum;
  int unsigned     count;
  setup_tables();
  for (int i = 0; i < 16; i++) measured.push_back(map_page(root39, 3, i % 4 == 0 ? SZ_2M : SZ_4K, LEAF_RWX, 0));
  for (int i = 0; i < 60; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    give_page(0, p);
  end
  start_block();

  // Walk every measured page into the slices and the DTLB
  foreach (measured[i]) begin
    push_req(0, measured[i].va, ACC_LOAD);
    drain();
  end
  // ITLB misses on pages that a load walked
  core_cfg[0].log_responses = 1'b1;
  foreach (measured[i]) begin
    push_req(0, measured[i].va + 64'h100, ACC_FETCH);
    drain();
  end

  // DTLB misses after other pages have pushed the measured ones out
  core_cfg[0].log_responses = 1'b0;
  foreach (pages[0][i]) push_req(0, pages[0][i], ACC_LOAD);
  drain();
  core_cfg[0].log_responses = 1'b1;
  foreach (measured[i]) begin
    push_req(0, measured[i].va + 64'h200, ACC_LOAD);
    drain();
  end

  worst = 0;
  sum   = 0;
  count = 0;
  foreach (rsp_log[0][i]) begin
    int unsigned latency;
    latency = int'(rsp_log[0][i].answer - rsp_log[0][i].accept);
    if (rsp_log[0][i].rsp.fault) tb_error("measured request faulted", "latency_sample_fault");
    if (latency == 2) continue;
    if (latency > worst) worst = latency;
    sum += latency;
    count++;
  end
  require(rsp_log[0].size() == 2 * measured.size(), "every latency sample answered", "latency_samples_answered");
  require(count >= 3 * measured.size() / 2, $sformatf("L1 misses among the samples (%0d)", count),
          "latency_samples_missed");
  $display("L1 miss, slice hit: %0d samples, mean %0.2f cycles", count, count ? real'(sum) / real'(count) : 0.0);
  figure("l1_miss_slice_hit_latency_max", real'(worst), 9.0, 1'b0, "cycles");
endtask

endclass
