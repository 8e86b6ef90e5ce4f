// Tests for cover points that no other test reached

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
    tick($urandom_range(4000, 1500));
    reset_block($urandom_range(20, 1));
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

endclass
