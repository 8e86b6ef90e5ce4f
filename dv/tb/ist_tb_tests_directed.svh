// Directed cases of single rules of the interface specification

class ist_tb_tests_directed extends ist_tb_tests_iommu;

function automatic bit same_result(full_result_t a, full_result_t b);
  if (a.fault != b.fault || a.gpa != b.gpa || a.implicit_access != b.implicit_access ||
      a.implicit_write != b.implicit_write)
    return 1'b0;
  if (a.fault) return a.cause == b.cause;
  return a.pa == b.pa && a.size == b.size && a.pbmt == b.pbmt;
endfunction

function automatic full_result_t result_of(ist_core_rsp_t rsp);
  full_result_t r;
  r = '{default: 0};
  r.fault = rsp.fault;
  r.cause = rsp.cause;
  r.pa = rsp.pa;
  r.size = rsp.size;
  r.pbmt = rsp.pbmt;
  r.gpa = rsp.gpa;
  r.implicit_access = rsp.implicit_access;
  r.implicit_write = rsp.implicit_write;
  return r;
endfunction

function automatic string result_text(full_result_t r);
  if (r.fault)
    return $sformatf("fault cause %0d gpa %h implicit %0d write %0d", r.cause, r.gpa, r.implicit_access,
                     r.implicit_write);
  return $sformatf("pa %h size %0d pbmt %0d", r.pa, r.size, r.pbmt);
endfunction

function automatic full_result_t fault_result(int cause, longint unsigned gpa = 0, bit implicit_access = 0,
                                              bit implicit_write = 0);
  full_result_t r;
  r = '{default: 0};
  r.fault = 1;
  r.cause = cause;
  r.gpa = gpa;
  r.implicit_access = implicit_access;
  r.implicit_write = implicit_write;
  return r;
endfunction

function automatic full_result_t ok_result(longint unsigned pa, ist_size_e size, int pbmt);
  full_result_t r;
  r = '{default: 0};
  r.pa = pa;
  r.size = size;
  r.pbmt = pbmt;
  return r;
endfunction

// The model must give the rule's answer, so that the scoreboard checks the same thing
function automatic void expect_model(string what, full_result_t model, full_result_t want, string tag);
  checked++;
  if (!same_result(model, want))
    tb_error($sformatf("%s: the model gives %s, the rule %s", what, result_text(model), result_text(want)), tag);
endfunction

function automatic void expect_answer(string what, ist_core_rsp_t rsp, full_result_t want, string tag);
  checked++;
  if (!same_result(result_of(rsp), want))
    tb_error($sformatf("%s: answered %s, expected %s", what, result_text(result_of(rsp)), result_text(want)), tag);
endfunction

function automatic int guest_fault_cause(ist_access_e access);
  return access == ACC_FETCH ? 20 : (access == ACC_STORE || access == ACC_AMO) ? 23 : 21;
endfunction

// G-only requests whose VA is wider than the G stage

task automatic g_only_case(int gi, longint unsigned va, longint unsigned hpa);
  ist_access_e kinds[3];
  kinds = '{ACC_FETCH, ACC_LOAD, ACC_STORE};
  foreach (kinds[i]) begin
    ist_core_req_t r;
    ist_core_rsp_t rsp;
    full_result_t  want;
    string         what;
    what = $sformatf("hgatp mode %0d va %h %s", guests[gi].hgatp >> 60, va, kinds[i].name());
    want = hpa != 0 ? ok_result(hpa | (va & 64'hfff), SZ_4K, 0) : fault_result(guest_fault_cause(kinds[i]));
    r = make_vreq(0, gi, va, kinds[i], PRIV_U, ST_GUEST);
    run_alone(0, r, rsp);
    expect_model(what, expected_result, want, "g_only_wide_model");
    expect_answer(what, rsp, want, "g_only_wide_gpa");
  end
endtask

task automatic test_g_only_wide_va();
  int g39;
  int g48;
  full_setup();
  g39 = new_guest(0, 3, 5, 0);
  g48 = new_guest(0, 4, 6, 0);

  // Guest RAM at the top of each G stage, and at GPA 0x1000, where a VA cut to the
  // width of the gpa field would land
  void'(ist_gpt_map(guests[g39].groot, 3, 64'h0000_01ff_ffff_f000, 0, pte_of(64'h30_0001, G_LEAF), cycle));
  void'(ist_gpt_map(guests[g39].groot, 3, 64'h1000, 0, pte_of(64'h30_0002, G_LEAF), cycle));
  void'(ist_gpt_map(guests[g48].groot, 4, 64'h0003_ffff_ffff_f000, 0, pte_of(64'h30_0003, G_LEAF), cycle));
  void'(ist_gpt_map(guests[g48].groot, 4, 64'h1000, 0, pte_of(64'h30_0004, G_LEAF), cycle));
  start_block();

  g_only_case(g39, 64'hff00_0000_0000_1000, 0);
  g_only_case(g39, 64'h0000_0200_0000_0000, 0);
  g_only_case(g39, 64'h0000_0200_0000_1010, 0);
  g_only_case(g39, 64'h0000_01ff_ffff_f010, 64'h3_0000_1000);
  g_only_case(g39, 64'h0000_0000_0000_1018, 64'h3_0000_2000);
  g_only_case(g48, 64'hff00_0000_0000_1000, 0);
  g_only_case(g48, 64'h0004_0000_0000_0000, 0);
  g_only_case(g48, 64'h0004_0000_0000_1010, 0);
  g_only_case(g48, 64'h0003_ffff_ffff_f010, 64'h3_0000_3000);
  g_only_case(g48, 64'h0000_0000_0000_1018, 64'h3_0000_4000);
endtask

// Native FORM 1 and 2 commands with ADDR, from APB and from the IOMMU, with sixteen
// walks in flight

// Two loads of unheld pages from every core, each page in a 1 GiB region of its own, so
// that every walk makes three reads
task automatic guest_form_walks(int round, output longint unsigned walked[$]);
  int unsigned reads_before;
  int unsigned answered_before;
  int unsigned in_flight;
  walked.delete();
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < 2; i++) begin
      longint unsigned va;
      longint unsigned ppn;
      int              levels;
      levels = c < 4 ? 3 : 4;
      va = (64'(1 + round * 8 + (c % 4) * 2 + i) << 30) | (64'(c) << 21) | (64'(i) << 12);
      ppn = 64'h4_0000 + 64'(round * 16 + c * 2 + i);
      void'(ist_pt_map(c < 4 ? root39 : root48, levels, va, 0, pte_of(ppn, LEAF_RWX), cycle));
      walked.push_back(va);
    end
  end
  reads_before = u_axi.reads;
  answered_before = total_responses();
  for (int k = 0; k < walked.size(); k++) push_req(k / 2, walked[k], ACC_LOAD);
  tick(60);
  in_flight = total_responses() == answered_before ? total_outstanding() : 0;
  require(in_flight == 16 && u_axi.reads - reads_before >= 16, $sformatf(
          "round %0d: sixteen walks in flight at the command (%0d misses out, %0d reads made)", round, in_flight,
          u_axi.reads - reads_before), "guest_form_walks");
endtask

task automatic test_native_guest_form_latency();
  int unsigned worst[2];
  int          round;
  if (ist_cfg_pkg::FULL_BUILD) tb_error("this test needs the native build (rtl/ist_native.f)", "needs_native_build");
  setup_tables();
  u_axi.extra_delay_max = 0;
  u_iommu.gap_min = 0;
  u_iommu.gap_max = 0;
  start_block();
  bcast_reset_state();
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  worst = '{0, 0};
  round = 0;
  for (int channel = 0; channel < 2; channel++) begin
    for (int form = 1; form <= 2; form++) begin
      for (int n = 0; n < 2; n++) begin
        longint unsigned walked[$];
        longint unsigned va;
        int unsigned     latency;
        string           what;
        if (channel == 0) begin
          reg_write(REG_IRQ_STATUS, IRQ_BCAST);
          irq_shoot_armed = 1'b1;
        end
        guest_form_walks(round, walked);
        va = walked[(round * 5 + 3) % walked.size()];
        if (channel == 0) begin
          bcast_t          b;
          bit              refused;
          longint unsigned seen_at;
          b = command(form, 1'b1, va, 1'b0, 0, 1'b0, 0);
          b.irq = 1'b1;
          bcast_issue(b, refused);
          if (refused) tb_error("command refused with an empty queue", "guest_form_refused");
          else bcast_wait(b.seq, 5000, seen_at);
          for (int k = 0; k < 10 && irq_shoot_armed; k++) tick(1);
          require(!irq_shoot_armed, "o_irq_shoot raised by a command with IRQ", "guest_form_irq");
          latency = irq_shoot_armed ? int'(cycle - b.issued) : int'(irq_shoot_cycle - 1 - b.issued);
          reg_write(REG_IRQ_STATUS, IRQ_BCAST);
          bcast_irq_expected--;
        end else begin
          iommu_run(form, 1'b1, va, 1'b0, 0, 1'b0, 0, latency);
        end
        what = $sformatf("%s FORM %0d with ADDR %h", channel == 0 ? "APB" : "IOMMU", form, va);
        $display("%s: %0d cycles", what, latency);
        checked++;
        if (latency > 60) tb_error($sformatf("%s: %0d cycles with sixteen walks in flight, target 60", what, latency),
                                   "guest_form_latency");
        if (latency > worst[channel]) worst[channel] = latency;
        drain();
        round++;
      end
    end
  end
  report_figure("native_guest_form_bcast_latency", real'(worst[0]), "cycles");
  report_figure("native_guest_form_iommu_latency", real'(worst[1]), "cycles");
endtask

// PBMTE of each core in global mode

// Two cores ask one page, core 0 with PBMT enabled and core 1 without. Order 0 asks
// core 0 first and core 1 after its answer, 1 both in one cycle, 2 core 1 one cycle
// after core 0, and 3 core 1 first.
task automatic pbmte_pair(string what, ist_core_req_t enabled, ist_core_req_t disabled, int order,
                          full_result_t want_enabled, full_result_t want_disabled);
  longint unsigned since;
  rsp_log_t        answer[2];
  ist_core_req_t   r[2];
  full_result_t    want[2];
  r = '{enabled, disabled};
  want = '{want_enabled, want_disabled};
  for (int c = 0; c < 2; c++) expect_model($sformatf("%s, core %0d", what, c), model_now(c, r[c]), want[c],
                                           "global_pbmte_model");
  since = cycle;
  case (order)
    0: begin
      directed_req[0].push_back(r[0]);
      settle();
      directed_req[1].push_back(r[1]);
    end
    1: begin
      directed_req[0].push_back(r[0]);
      directed_req[1].push_back(r[1]);
    end
    2: begin
      directed_req[0].push_back(r[0]);
      tick(1);
      directed_req[1].push_back(r[1]);
    end
    default: begin
      directed_req[1].push_back(r[1]);
      settle();
      directed_req[0].push_back(r[0]);
    end
  endcase
  settle();
  for (int c = 0; c < 2; c++) begin
    checked++;
    if (answers_to(c, r[c].va, since, answer[c]) != 1) begin
      tb_error($sformatf("%s: core %0d answered %0d times", what, c, answers_to(c, r[c].va, since, answer[c])),
               "global_pbmte_answered");
      continue;
    end
    expect_answer($sformatf("%s, core %0d (accepted %0d, answered %0d)", what, c, answer[c].accept, answer[c].answer),
                  answer[c].rsp, want[c], "global_pbmte");
  end
endtask

task automatic test_global_pbmte();
  longint unsigned pbmt_nc;
  int              gi;
  longint unsigned gpa[32];
  pbmt_nc = 64'h1 << 61;
  if (ist_cfg_pkg::FULL_BUILD) begin
    full_setup();
    gi = new_guest(3, 3, 7, 5);
  end else begin
    setup_tables();
  end
  for (int c = 0; c < 2; c++) begin
    core_cfg[c].satp = satp_of(SV39, 5, root39);
    core_cfg[c].log_responses = 1'b1;
  end

  // First stage: 4 KiB leaves with PBMT NC, four pages for each order
  for (int k = 0; k < 16; k++)
    void'(ist_pt_map(root39, 3, 64'h4000_0000 + 64'(k) * 4096, 0,
                     pte_of(64'h20_0000 + 64'(k), LEAF_RWX) | pbmt_nc, cycle));

  // Guest pages with PBMT NC in the VS leaf (0 to 15) or in the G leaf (16 to 31)
  if (ist_cfg_pkg::FULL_BUILD) begin
    for (int k = 0; k < 32; k++) begin
      longint unsigned va;
      va = (k < 16 ? 64'h8000_0000 : 64'hc000_0000) + 64'(k % 16) * 4096;
      gpa[k] = alloc_gpa(gi, 64'h1000);
      void'(ist_vpt_map(guests[gi].vroot, 3, guests[gi].groot, 3, va, 0,
                        pte_of(gpa[k] >> 12, LEAF_RWX) | (k < 16 ? pbmt_nc : 0), cycle));
      void'(ist_gpt_map(guests[gi].groot, 3, gpa[k], 0, pte_of(64'h21_0000 + 64'(k), G_LEAF) | (k < 16 ? 0 : pbmt_nc),
                        cycle));
    end
  end
  start_block();

  reg_write(REG_CTRL, 32'h1);
  tick(600);
  reg_expect(REG_CTRL, 32'h1, 32'h1, "global mode set", "global_pbmte_mode");

  for (int k = 0; k < 16; k++) begin
    longint unsigned va;
    va = 64'h4000_0000 + 64'(k) * 4096;
    pbmte_pair($sformatf("first stage page %0d, order %0d", k, k / 4), make_req(0, va + 64'h10, ACC_LOAD, PRIV_S,
               ST_PBMTE), make_req(1, va + 64'h20, ACC_LOAD, PRIV_S, 8'h00), k / 4,
               ok_result((64'h2_0000_0000 + 64'(k) * 4096) | 64'h10, SZ_4K, 1), fault_result(13));
  end
  if (!ist_cfg_pkg::FULL_BUILD) return;

  // VS stage under henvcfg.PBMTE, G stage under menvcfg.PBMTE
  for (int k = 0; k < 32; k++) begin
    longint unsigned va;
    longint unsigned hpa;
    bit              g_side;
    g_side = k >= 16;
    va = (g_side ? 64'hc000_0000 : 64'h8000_0000) + 64'(k % 16) * 4096;
    hpa = (64'h21_0000 + 64'(k)) << 12;
    pbmte_pair($sformatf("%s page %0d, order %0d", g_side ? "G stage" : "VS stage", k % 16, (k % 16) / 4),
               make_vreq(0, gi, va + 64'h10, ACC_LOAD, PRIV_S, ST_GUEST),
               make_vreq(1, gi, va + 64'h20, ACC_LOAD, PRIV_S, g_side ? 8'h00 : ST_PBMTE), (k % 16) / 4,
               ok_result(hpa | 64'h10, SZ_4K, 1), g_side ? fault_result(21, gpa[k] | 64'h20) : fault_result(13));
  end
endtask

// A load merged into the walk of a store whose A/D update fails

// The store is offered in one cycle and the load in the next, both to one page
task automatic merged_behind_store(string what, int c, ist_core_req_t store, ist_core_req_t load,
                                   longint unsigned leaf_slot, full_result_t want_store, full_result_t want_load);
  rsp_log_t    answer[2];
  int unsigned reads_before;
  int unsigned reads_at_store;
  bit          store_seen;
  ist_core_rsp_t rsp;
  expect_model({what, ", store"}, model_now(c, store), want_store, "merged_load_model");
  expect_model({what, ", load"}, model_now(c, load), want_load, "merged_load_model");
  rsp_log[c].delete();
  reads_before = leaf_reads_of(leaf_slot);
  directed_req[c].push_back(store);
  directed_req[c].push_back(load);

  // Leaf reads up to the store's answer. A load that needed no part of the failed update
  // may walk again after it, so only the reads before it show the merge.
  store_seen = 0;
  reads_at_store = 0;
  fork
    begin
      while (!store_seen) begin
        @(posedge clk);
        foreach (rsp_log[c][i]) if (rsp_log[c][i].req.access == ACC_STORE) store_seen = 1;
      end
      reads_at_store = leaf_reads_of(leaf_slot);
    end
  join_none
  settle();
  checked++;
  if (rsp_log[c].size() != 2) begin
    tb_error($sformatf("%s: %0d answers to two requests", what, rsp_log[c].size()), "merged_load_answered");
    return;
  end
  foreach (rsp_log[c][i]) answer[rsp_log[c][i].req.access == ACC_STORE ? 0 : 1] = rsp_log[c][i];
  $display("%s: store accepted %0d answered %0d, load accepted %0d answered %0d, %0d reads of the leaf", what,
           answer[0].accept, answer[0].answer, answer[1].accept, answer[1].answer,
           leaf_reads_of(leaf_slot) - reads_before);
  require(store_seen && answer[1].accept == answer[0].accept + 1 && answer[1].accept < answer[0].answer &&
          reads_at_store == reads_before + 1, $sformatf(
          "%s: the load was accepted the cycle after the store, while its walk was open, and the leaf was read once before the store's answer",
          what), "merged_load_merge");
  expect_answer({what, ", store"}, answer[0].rsp, want_store, "merged_store_answer");
  expect_answer({what, ", merged load"}, answer[1].rsp, want_load, "merged_load_answer");
  checked++;
  if (answer[1].rsp.implicit_write) tb_error($sformatf("%s: a load reports an implicit write", what),
                                             "merged_load_answer");

  // The same load alone
  run_alone(c, load, rsp);
  expect_answer({what, ", the load alone"}, rsp, want_load, "merged_load_alone");
endtask

task automatic test_merged_load_failed_update();
  int              gi;
  longint unsigned table_gpa;
  longint unsigned table_slot;
  svadu_setup();
  gi = new_guest(3, 3, 9, 3);
  u_axi.extra_delay_max = 0;
  start_block();

  // First stage: A set and D clear, SLVERR on the R beat, the B response, or both
  for (int channels = 1; channels <= 3; channels++) begin
    longint unsigned va;
    longint unsigned pa;
    longint unsigned slot;
    va = 64'h5000_0000 + 64'(channels) * 4096;
    pa = (64'h22_0000 + 64'(channels)) << 12;
    slot = ist_pt_map(root39, 3, va, 0, pte_of(pa >> 12, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A), cycle);
    u_axi.set_atomic_error(slot, int'(RESP_SLVERR), channels);
    merged_behind_store($sformatf("V=0, SLVERR on %s", channels == 1 ? "R" : channels == 2 ? "B" : "R and B"), 0,
                        make_req(0, va + 64'h40, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE),
                        make_req(0, va + 64'h48, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE), slot, fault_result(7),
                        ok_result(pa | 64'h48, SZ_4K, 0));
  end

  // Nested: the G leaf of the page that holds the VS leaves has no W, so the store's
  // update of its VS leaf takes a guest-page fault
  for (int k = 0; k < 2; k++) begin
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned hpa;
    longint unsigned slot;
    va = 64'h6000_0000 + 64'(k) * 4096;
    gpa = alloc_gpa(gi, 64'h1000);
    hpa = (64'h23_0000 + 64'(k)) << 12;
    slot = ist_vpt_map(guests[gi].vroot, 3, guests[gi].groot, 3, va, 0,
                       pte_of(gpa >> 12, PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A), cycle);
    void'(ist_gpt_map(guests[gi].groot, 3, gpa, 0, pte_of(hpa >> 12, G_LEAF), cycle));
    table_gpa = ist_vpt_table_gpa(guests[gi].vroot, 3, guests[gi].groot, 3, va, 0);
    table_slot = ist_gpt_slot(guests[gi].groot, 3, table_gpa, 0, cycle);
    clear_bits(table_slot, PTE_W);
    merged_behind_store($sformatf("V=1, VS leaf %0d in a table page without G-stage W", k), 0,
                        make_vreq(0, gi, va + 64'h40, ACC_STORE, PRIV_U, ST_GUEST | ST_ADUE),
                        make_vreq(0, gi, va + 64'h48, ACC_LOAD, PRIV_U, ST_GUEST | ST_ADUE), slot,
                        fault_result(23, table_gpa + ((va >> 12) & 64'h1ff) * 8, 1, 1), ok_result(hpa | 64'h48, SZ_4K, 0));
  end
endtask

// A load sent to walk alone by another request's failed A/D update, while stores of its
// page keep failing the same update. The Bounds of the interface specification give it
// two walks and the wait for a walker, whatever the stores do.

// Acceptance to answer of one request with nothing else in flight
task automatic alone_latency(string what, int c, ist_core_req_t r, full_result_t want, output longint unsigned latency);
  rsp_log[c].delete();
  directed_req[c].push_back(r);
  settle();
  checked++;
  latency = 0;
  if (rsp_log[c].size() != 1) begin
    tb_error($sformatf("%s: %0d answers to one request", what, rsp_log[c].size()), "store_stream_alone");
    return;
  end
  latency = rsp_log[c][0].answer - rsp_log[c][0].accept;
  expect_answer(what, rsp_log[c][0].rsp, want, "store_stream_alone");
endtask

// Stores of the page are offered one every two cycles, in turn by cores 1 to 7 (global
// mode) or by core 0 itself (hart-local mode), each while its core has no request
// waiting to be offered. After 500 cycles core 0 offers the load, and the stores go on
// until it is answered or for 4 bounds.
task automatic load_in_store_stream(string what, bit own_core, int gi, nested_page_t n, full_result_t want_store,
                                    full_result_t want_load, longint unsigned bound);
  ist_core_req_t   load;
  longint unsigned start;
  longint unsigned pushed_at;
  bit              pushed;
  bit              done;
  rsp_log_t        la;
  int unsigned     k;
  int unsigned     stores;
  int unsigned     stores_during;
  int unsigned     wrong;
  for (int c = 0; c < NUM_CORES; c++) rsp_log[c].delete();
  load = make_vreq(0, gi, n.va + 64'h28, ACC_LOAD, PRIV_U, ST_GUEST | ST_ADUE);
  expect_model({what, ", load"}, model_now(0, load), want_load, "store_stream_model");
  expect_model({what, ", store"}, model_now(own_core ? 0 : 1, make_vreq(own_core ? 0 : 1, gi, n.va + 64'h100, ACC_STORE,
               PRIV_U, ST_GUEST | ST_ADUE)), want_store, "store_stream_model");
  start = cycle;
  pushed = 0;
  pushed_at = 0;
  done = 0;
  k = 0;
  while (!done && !(pushed && cycle - pushed_at > 4 * bound)) begin
    if (cycle % 2 == 0) begin
      int c;
      c = own_core ? 0 : 1 + int'(k % 7);
      if (directed_req[c].size() == 0) directed_req[c].push_back(
          make_vreq(c, gi, n.va + 64'h100 + 64'(k % 32) * 8, ACC_STORE, PRIV_U, ST_GUEST | ST_ADUE));
      k++;
    end
    if (!pushed && cycle - start >= 500) begin
      directed_req[0].push_back(load);
      pushed = 1;
      pushed_at = cycle;
    end
    foreach (rsp_log[0][i]) begin
      if (rsp_log[0][i].req.access == ACC_LOAD) begin
        done = 1;
        la = rsp_log[0][i];
      end
    end
    tick(1);
  end
  checked++;
  if (!done) begin
    tb_error($sformatf("%s: the load was not answered in %0d cycles while the stores went on (bound %0d)", what,
                       cycle - pushed_at, bound), "store_stream_bound");
    settle();
    foreach (rsp_log[0][i]) if (rsp_log[0][i].req.access == ACC_LOAD) begin
      done = 1;
      la = rsp_log[0][i];
    end
    if (!done) return;
    $display("%s: the load was answered %0d cycles after acceptance, once the stores had stopped", what,
             la.answer - la.accept);
  end else begin
    settle();
  end
  expect_answer({what, ", load"}, la.rsp, want_load, "store_stream_load");

  // Every store is answered with the update's fault, and they kept failing while the load
  // was outstanding
  stores = 0;
  stores_during = 0;
  wrong = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (rsp_log[c][i]) begin
      if (rsp_log[c][i].req.access != ACC_STORE) continue;
      stores++;
      if (rsp_log[c][i].answer > la.accept && rsp_log[c][i].answer < la.answer) stores_during++;
      if (!same_result(result_of(rsp_log[c][i].rsp), want_store)) begin
        if (wrong == 0) expect_answer($sformatf("%s, store of core %0d accepted %0d", what, c, rsp_log[c][i].accept),
                                      rsp_log[c][i].rsp, want_store, "store_stream_store");
        wrong++;
      end
    end
  end
  $display("%s: load accepted %0d, answered after %0d cycles (bound %0d); %0d stores answered, %0d while it waited",
           what, la.accept, la.answer - la.accept, bound, stores, stores_during);
  checked++;
  if (wrong > 1) tb_error($sformatf("%s: %0d stores answered wrongly", what, wrong), "store_stream_store");
  require(stores_during >= 20, $sformatf("%s: stores kept failing while the load waited", what),
          "store_stream_traffic");
  require(la.answer - la.accept <= bound, $sformatf("%s: load answered within %0d cycles (took %0d)", what, bound,
          la.answer - la.accept), "store_stream_bound");
endtask

task automatic test_load_in_store_stream();
  localparam int VMID = 21;
  localparam int ASID = 1;
  // The wait for a walker: at most every other slot of the requester table ahead of it
  // in the waiting queue, each at the head for at most two cycles while walkers are free
  localparam longint unsigned WALKER_WAIT = 256;
  int              gi;
  nested_page_t    na;
  nested_page_t    nb;
  full_result_t    store_a;
  full_result_t    store_b;
  full_result_t    load_a;
  full_result_t    load_b;
  longint unsigned t_store;
  longint unsigned t_load;
  svadu_setup();
  gi = new_guest(3, 3, VMID, ASID);
  // Nested walk whose VS leaf update fails at step 2: the G leaf of the page that holds
  // the VS leaf has no W
  na = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A, G_LEAF, 64'h4000_0000);
  clear_bits(na.table_g_slot, PTE_W);
  store_a = fault_result(23, na.pte_gpa, 1, 1);
  load_a = ok_result(na.hpa | 64'h28, SZ_4K, 0);
  // Nested walk whose final G-stage leaf update fails: its AtomicCompare gets SLVERR
  nb = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D, G_LEAF & ~PTE_D, 64'h4040_0000);
  u_axi.set_atomic_error(nb.g_slot, int'(RESP_SLVERR), 1);
  store_b = fault_result(7);
  load_b = ok_result(nb.hpa | 64'h28, SZ_4K, 0);
  u_axi.extra_delay_max = 0;
  start_block();

  reg_write(REG_CTRL, 32'h1);
`ifdef IST_NETLIST
  tb_error("this test waits on the global mode flop, which a netlist does not show", "needs_rtl");
`else
  for (int n = 0; n < 4000 && !u_dut.global_mode; n++) tick(1);
  require(u_dut.global_mode, "global mode in effect", "store_stream_global");
`endif

  for (int phase = 0; phase < 3; phase++) begin
    nested_page_t    n;
    full_result_t    ws;
    full_result_t    wl;
    string           what;
    bit              own;
    own = phase == 2;
    n = phase == 1 ? nb : na;
    ws = phase == 1 ? store_b : store_a;
    wl = phase == 1 ? load_b : load_a;
    what = phase == 0 ? "global mode, VS leaf update refused" : phase == 1 ?
        "global mode, final G leaf update with SLVERR" : "hart-local mode, VS leaf update refused, stores of core 0";
    if (own) begin
      reg_write(REG_CTRL, 32'h0);
`ifndef IST_NETLIST
      for (int i = 0; i < 4000 && u_dut.global_mode; i++) tick(1);
      require(!u_dut.global_mode, "hart-local mode in effect", "store_stream_local");
`endif
    end
    // A translation of the load cached by an earlier phase leaves the caches first
    directed_fence[0].push_back(make_hfence(FI_HFENCE_VVMA, 1, n.va, 0, 0, 1, VMID));
    settle();
    alone_latency({what, ", store alone"}, own ? 0 : 1, make_vreq(own ? 0 : 1, gi, n.va + 64'h40, ACC_STORE, PRIV_U,
                  ST_GUEST | ST_ADUE), ws, t_store);
    alone_latency({what, ", load alone"}, 0, make_vreq(0, gi, n.va + 64'h28, ACC_LOAD, PRIV_U, ST_GUEST | ST_ADUE), wl,
                  t_load);
    // The load's translation leaves the caches again
    directed_fence[0].push_back(make_hfence(FI_HFENCE_VVMA, 1, n.va, 0, 0, 1, VMID));
    settle();
    $display("%s: store alone %0d cycles, load alone %0d cycles", what, t_store, t_load);
    load_in_store_stream(what, own, gi, n, ws, wl, t_store + t_load + WALKER_WAIT);
  end
endtask

// A load parked behind a walk of its page that a local fence then marks no-fill, in
// global mode. The walk still answers the requests merged into it, and the parked load
// probes again when the walk ends. The Bounds of the interface specification give it the
// rest of the marked walk, one more wait for a walker and its own walk. Without the fence
// the parked load finds the walk's slice entry and reads no PTE.

// Allowance for the probe again through the port and the slice and the wait for a walker
// with no request waiting ahead of it
localparam longint unsigned PARK_SLACK = 32;

// Requester-table slot that holds a parked miss of core c, or -1
function automatic int parked_slot(int c);
`ifndef IST_NETLIST
  for (int i = 0; i < ist_cfg_pkg::MISSQ_ENTRIES; i++) begin
    int k;
    k = c * ist_cfg_pkg::MISSQ_ENTRIES + i;
    if (u_dut.u_walker.u_req.slot_state_r[k] == ist_walker_pkg::SLOT_PARKED) return k;
  end
`endif
  return -1;
endfunction

// One round. Cores 1 to 3 send twelve loads each of a fresh page, which merge into one
// walk whose leaf read is held. Once the read returns, core 0 offers a load of the page
// after delay cycles. If it parks, the leaf gets a new page and a fence (phase 1: of
// core 1, phase 2: of core 0 itself) names the page. The round counts (reached) when the
// load parked and, with a fence, the walk was marked no-fill while the load was parked
// and the load walked again. Its own walk reads the new leaf, and the fencing core's
// next load must see it too.
task automatic park_fence_round(int phase, int delay, longint unsigned t_alone, output bit reached);
  page_t           p;
  int unsigned     reads_before;
  int unsigned     reads;
  bit              seen;
  bit              marked;
  int              k;
  int              w;
  longint unsigned t_park;
  longint unsigned t_end;
  longint unsigned bound;
  longint unsigned old_pte;
  int              fc;
  rsp_log_t        a;
  string           what;
  reached = 1'b0;
`ifndef IST_NETLIST
  p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  if (phase == 0) what = "no fence";
  else if (phase == 1) what = "fence of a merged core";
  else what = "fence of the parked load's core";
  what = $sformatf("%s, load offered %0d cycles after the leaf read returned", what, delay);
  for (int c = 0; c < 4; c++) begin
    core_cfg[c].log_responses = 1'b1;
    rsp_log[c].delete();
  end
  reads_before = u_axi.reads_at(p.slot);
  u_axi.hold_addr[p.slot] = 1'b1;
  for (int c = 1; c < 4; c++) for (int i = 0; i < 12; i++) push_req(c, p.va + 64'((c * 16 + i) * 8), ACC_LOAD);
  wait_leaf_read(p.slot, reads_before, 2000, seen);
  require(seen, {what, ": leaf read issued"}, "park_leaf_read");
  // Every merged miss reaches the walk while the read is held
  tick(80);
  u_axi.hold_addr.delete(p.slot);
  tick(delay);
  push_req(0, p.va + 64'h800, ACC_LOAD);
  k = -1;
  for (int n = 0; n < 100 && k < 0 && rsp_log[0].size() == 0; n++) begin
    tick(1);
    k = parked_slot(0);
  end
  if (k < 0) begin
    drain();
    return;
  end
  t_park = cycle;
  w = int'(u_dut.u_walker.u_req.slot_walk_r[k]);
  old_pte = p.pte;
  fc = phase == 1 ? 1 : 0;
  if (phase != 0) begin
    p.pte = pte_of(random_ppn(SZ_4K), LEAF_RWX);
    rewrite_leaf(p, p.pte);
    directed_fence[fc].push_back(make_fence(FI_SFENCE_VMA, 1, p.va, 0, 0));
  end
  marked = 1'b0;
  while (u_dut.u_walker.u_req.slot_state_r[k] == ist_walker_pkg::SLOT_PARKED && cycle - t_park < 4000) begin
    if (u_dut.u_walker.u_step.walk_r[w].no_fill) marked = 1'b1;
    tick(1);
  end
  t_end = cycle;
  drain();
  reads = u_axi.reads_at(p.slot) - reads_before;
  checked++;
  if (rsp_log[0].size() != 1) begin
    tb_error($sformatf("%s: %0d answers to the parked load", what, rsp_log[0].size()), "park_answer_count");
    return;
  end
  a = rsp_log[0][0];
  for (int c = 1; c < 4; c++) begin
    checked++;
    if (rsp_log[c].size() != 12)
      tb_error($sformatf("%s: core %0d got %0d answers to 12 merged loads", what, c, rsp_log[c].size()),
               "park_merged_answers");
  end
  checked++;
  if (a.rsp.fault || !(same_page(a.rsp.pa, p.pte, SZ_4K) || same_page(a.rsp.pa, old_pte, SZ_4K)))
    tb_error($sformatf("%s: parked load answered fault %0d pa %h, leaf %h", what, a.rsp.fault, a.rsp.pa, p.pte),
             "park_answer");
  // The bound: the rest of the walk it was parked behind, then the wait and its own walk
  bound = (t_end - a.accept) + t_alone + PARK_SLACK;
  $display("%s: parked %0d cycles after acceptance, walk ended %0d cycles later, marked %0d, answered %0d cycles after acceptance (bound %0d), %0d leaf reads",
           what, t_park - a.accept, t_end - t_park, marked, a.answer - a.accept, bound, reads);
  require(a.answer - a.accept <= bound, $sformatf("%s: parked load answered within %0d cycles (took %0d)", what, bound,
          a.answer - a.accept), "park_bound");
  if (phase == 0) begin
    // The walk filled its slice entry before it ended, and the load probing again finds it
    checked++;
    if (reads != 1) tb_error($sformatf("%s: %0d leaf reads, the parked load should find the slice entry", what, reads),
                             "park_probe_hit");
    reached = 1'b1;
    return;
  end
  if (!marked || reads != 2) return;
  reached = 1'b1;
  // The load's own walk started after the fence and read the new leaf
  checked++;
  if (!same_page(a.rsp.pa, p.pte, SZ_4K))
    tb_error($sformatf("%s: the load walked again but answered pa %h, new leaf %h, old leaf %h", what, a.rsp.pa,
                       p.pte, old_pte), "park_new_leaf");
  // The fencing core's next load of the page is accepted after the fence's done
  rsp_log[fc].delete();
  push_req(fc, p.va + 64'h900, ACC_LOAD);
  drain();
  checked++;
  if (rsp_log[fc].size() != 1 || rsp_log[fc][0].rsp.fault || !same_page(rsp_log[fc][0].rsp.pa, p.pte, SZ_4K))
    tb_error($sformatf("%s: next load of core %0d: %0d answers, pa %h, new leaf %h", what, fc, rsp_log[fc].size(),
                       rsp_log[fc].size() ? rsp_log[fc][0].rsp.pa : 0, p.pte), "park_next_load");
`endif
endtask

task automatic test_park_local_fence();
  page_t           p;
  longint unsigned t_alone;
  int              rounds;
  setup_tables();
  start_block();
`ifdef IST_NETLIST
  tb_error("this test waits on the global mode flop and the requester table, which a netlist does not show",
           "needs_rtl");
`else
  reg_write(REG_CTRL, 32'h1);
  for (int n = 0; n < 4000 && !u_dut.global_mode; n++) tick(1);
  require(u_dut.global_mode, "global mode in effect", "park_global");
  // A load of a fresh page with nothing else in flight
  p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  core_cfg[0].log_responses = 1'b1;
  rsp_log[0].delete();
  push_req(0, p.va, ACC_LOAD);
  drain();
  checked++;
  if (rsp_log[0].size() != 1) begin
    tb_error($sformatf("%0d answers to one load", rsp_log[0].size()), "park_alone");
    return;
  end
  t_alone = rsp_log[0][0].answer - rsp_log[0][0].accept;
  $display("load of a fresh page alone: %0d cycles", t_alone);
  for (int phase = 0; phase < 3; phase++) begin
    bit reached;
    reached = 1'b0;
    rounds = 0;
    for (int delay = 0; delay < 40 && !reached; delay++) begin
      park_fence_round(phase, delay, t_alone, reached);
      rounds++;
    end
    require(reached, $sformatf("phase %0d: a load parked%s within 40 rounds", phase,
                               phase == 0 ? "" : ", its walk marked no-fill and the load walked again"),
            "park_scenario");
    $display("phase %0d: scenario reached in round %0d", phase, rounds);
  end
`endif
endtask

endclass
