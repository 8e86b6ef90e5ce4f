// Local fences against answers in flight, and fence storms

class ist_tb_tests_fence extends ist_tb_tests_ras;

task automatic wait_leaf_read(longint unsigned slot, int unsigned count_before, int unsigned limit, output bit seen);
  int unsigned n;
  n = 0;
  seen = 1'b0;
  while (n < limit) begin
    if (u_axi.read_count.exists(slot) && u_axi.read_count[slot] > count_before) begin
      seen = 1'b1;
      return;
    end
    @(posedge clk);
    n++;
  end
endtask

// The core model counts a pushed fence as pending only from its next clock edge, so a
// wait that looked at that count alone could return before the fence was even sent.
// These also look at the core's queue, which drops a fence only when it is accepted.
function automatic bit fences_finished(int c);
  return directed_fence[c].size() == 0 && fences_pending[c] == 0;
endfunction

function automatic bit all_fences_finished();
  for (int c = 0; c < NUM_CORES; c++) if (!fences_finished(c)) return 1'b0;
  return 1'b1;
endfunction

task automatic wait_fences(int c, int unsigned limit, output bit done);
  int unsigned n;
  n = 0;
  while (!fences_finished(c) && n < limit) begin
    @(posedge clk);
    n++;
  end
  done = fences_finished(c);
endtask

function automatic bit same_page(longint unsigned pa, longint unsigned pte, ist_size_e size);
  int shift;
  shift = size == SZ_2M ? 21 : 12;
  return (pa >> shift) == ((((pte >> 10) & ((64'd1 << 44) - 1)) << 12) >> shift);
endfunction

// A walk reads the old leaf, the leaf changes, and the core fences while the read is
// still out. The walk may answer the old translation, but requests accepted after the
// fence's done must see the new one, from the L1, the slice or a walk.
task automatic test_fence_stale();
  int unsigned old_answers;
  setup_tables();
  start_block();
  old_answers = 0;
  for (int n = 0; n < 24; n++) begin
    page_t           p;
    int              c;
    int              form;
    int unsigned     reads_before;
    bit              seen;
    bit              done;
    longint unsigned old_pte;
    ist_access_e     first;
    ist_core_fence_t f;
    c = random_range(NUM_CORES - 1);
    p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, n % 3 == 2 ? SZ_2M : SZ_4K, LEAF_RWX, 0);
    first = n % 2 == 0 ? ACC_LOAD : ACC_FETCH;
    reads_before = u_axi.read_count.exists(p.slot) ? u_axi.read_count[p.slot] : 0;
    core_cfg[c].log_responses = 1'b1;
    rsp_log[c].delete();
    push_req(c, p.va, first);
    wait_leaf_read(p.slot, reads_before, 2000, seen);
    if (!seen) begin
      tb_error($sformatf("round %0d: no leaf read for va %h", n, p.va), "stale_leaf_read");
      drain();
      continue;
    end

    // Hold the read's data, change the leaf and fence
    u_axi.stall = 1'b1;
    old_pte = p.pte;
    p.pte = pte_of(random_ppn(p.size), LEAF_RWX);
    rewrite_leaf(p, p.pte);
    form = random_range(3);
    f = make_fence(FI_SFENCE_VMA, form[0], p.va, form[1], int'(core_cfg[c].satp[59:44]));
    directed_fence[c].push_back(f);
    wait_fences(c, 1000, done);
    require(done, $sformatf("round %0d: local fence done while a covered walk waits on memory", n), "stale_fence_done");
    u_axi.stall = 1'b0;
    drain();

    if (rsp_log[c].size() == 1 && !rsp_log[c][0].rsp.fault && same_page(rsp_log[c][0].rsp.pa, old_pte, p.size))
      old_answers++;
    core_cfg[c].log_responses = 1'b0;

    // After the done: same L1, the other L1, then the same L1 again
    push_req(c, p.va + 64'h40, first);
    push_req(c, p.va + 64'h80, first == ACC_LOAD ? ACC_FETCH : ACC_LOAD);
    push_req(c, p.va + 64'hc0, first);
    drain();
  end
  $display("pre-fence requests answered with the old translation: %0d of 24 rounds", old_answers);
endtask

// One core, then all eight, issue blocking SFENCE.VMA back to back with sixteen misses
// out. The storm lasts longer than the answer bound, so a request that every fence
// pushes back is reported as a hang while the storm is still running.
task automatic storm_phase(int first_core, int last_core, int unsigned length);
  int unsigned     fences_before[8];
  int unsigned     answered_before[8];
  int unsigned     rewrites;
  longint unsigned worst;
  for (int c = first_core; c <= last_core; c++) begin
    fences_before[c]   = core_stats[c].fences_done;
    answered_before[c] = core_stats[c].responses;
    core_stats[c].latency_max = 0;
    for (int i = 0; i < 16; i++) begin
      page_t p;
      p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
      push_req(c, p.va, ACC_LOAD);
      give_page(c, p);
    end
  end
  for (int n = 0; n < 400; n++) begin
    bit out;
    out = 1'b1;
    for (int c = first_core; c <= last_core; c++) if (outstanding[c] < 16) out = 1'b0;
    if (out) break;
    tick(1);
  end
  for (int c = first_core; c <= last_core; c++) begin
    require(outstanding[c] >= 16, $sformatf("core %0d: sixteen misses out before the storm", c), "storm_misses_out");
    core_cfg[c].fence_storm = 1'b1;
    core_cfg[c].traffic = 1'b1;
  end

  // Leaves change under the storm, so later requests must see the new ones
  rewrites = 0;
  for (int unsigned t = 0; t < length; t += 250) begin
    page_t p;
    int    index;
    tick(250);
    index = random_range(page_list.size() - 1);
    p = page_list[index];
    p.pte = pte_of(random_ppn(p.size), LEAF_RWX);
    rewrite_leaf(p, p.pte);
    page_list[index] = p;
    rewrites++;
  end
  for (int c = first_core; c <= last_core; c++) core_cfg[c].fence_storm = 1'b0;
  drain();

  worst = 0;
  for (int c = first_core; c <= last_core; c++) begin
    if (core_stats[c].latency_max > worst) worst = core_stats[c].latency_max;
    $display("core %0d: %0d fences, %0d answers during the storm, mean fence %0.1f cycles", c,
             core_stats[c].fences_done - fences_before[c], core_stats[c].responses - answered_before[c],
             real'(core_stats[c].fence_latency_sum) / real'(core_stats[c].fences_done));
    require(core_stats[c].fences_done - fences_before[c] >= 10, $sformatf("core %0d: fences back to back", c),
            "storm_back_to_back");
    require(core_stats[c].responses - answered_before[c] > 16, $sformatf("core %0d: misses answered in the storm", c
            ), "storm_misses_answered");
  end
  $display("storm on cores %0d to %0d: %0d leaf changes, longest answer %0d cycles (bound %0d)", first_core, last_core,
           rewrites, worst, answer_bound);
endtask

task automatic test_fence_storm();
  page_t p;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < 64; i++) begin
      p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, i % 8 == 7 ? SZ_2M : SZ_4K, LEAF_RWX,
                   0);
      give_page(c, p);
    end
    core_cfg[c].rate = 100;
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH;
  end
  u_axi.extra_delay_max = 40;
  start_block();
  storm_phase(0, 0, answer_bound + 4000);
  storm_phase(0, NUM_CORES - 1, answer_bound + 4000);
endtask

endclass
