// Broadcast FORM 2 over VS leaves, execute-only table pages, and errors in shared walk-cache entries

class ist_tb_tests_open extends ist_tb_tests_vmid;

// Responses logged for one core and VA page since the log was cleared
function automatic int unsigned logged_answers(int c, longint unsigned va, output ist_core_rsp_t last);
  int unsigned n;
  n = 0;
  last = '0;
  foreach (rsp_log[c][i]) begin
    if (rsp_log[c][i].req.va >> 12 != va >> 12) continue;
    last = rsp_log[c][i].rsp;
    n++;
  end
  return n;
endfunction

// FORM 2 and a changed VS leaf

// Every core loads one guest page, the VS leaf moves to another GPA, and a FORM 2
// command without ADDR must make every core see the new page. The second round names
// no VMID.
task automatic test_bcast_gvma_vs_leaf();
  int              gi;
  int              other;
  int              page;
  longint unsigned va;
  longint unsigned gpa_old;
  longint unsigned gpa_new;
  longint unsigned pa_old;
  bcast_t          b;
  int unsigned     refusals;
  full_setup();
  gi = new_guest(3, 3, 5, 7);
  other = new_guest(3, 3, 6, 7);
  page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
  va = guest_pages[page].va;
  gpa_old = guest_pages[page].gpa;
  gpa_new = alloc_gpa(gi, 64'h1000);
  g_write(gi, gpa_new, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
  void'(map_guest_page(other, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 4, va));
  start_block();
  bcast_reset_state();
  bcast_date_by_register(1'b1);

  for (int round = 0; round < 2; round++) begin
    full_result_t expect_old;
    full_result_t expect_new;
    ist_core_rsp_t last;

    // Every L1 and the slices hold the translation
    expect_old = model_now(0, make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST));
    require(!expect_old.fault, $sformatf("round %0d: guest page mapped before the change", round), "vs_leaf_setup");
    pa_old = expect_old.pa;
    for (int c = 0; c < NUM_CORES; c++) begin
      push_vreq(c, gi, va + 8, ACC_LOAD);
      push_vreq(c, other, va + 8, ACC_LOAD);
    end
    settle();
    for (int c = 0; c < NUM_CORES; c++) begin
      push_vreq(c, gi, va + 16, ACC_FETCH);
      push_vreq(c, gi, va + 24, ACC_LOAD);
    end
    settle();

    // New VS leaf, then FORM 2 of VMID 5, or of every VMID
    vs_write(gi, va, SZ_4K, vs_pte_of(round == 0 ? gpa_new : gpa_old, SZ_4K, LEAF_RWX, 0));
    expect_new = model_now(0, make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST));
    require(!expect_new.fault && expect_new.pa != pa_old, $sformatf(
            "round %0d: the new VS leaf gives another page (%h, was %h)", round, expect_new.pa, pa_old), "vs_leaf_changed");
    b = '{default: 0};
    b.form = 2;
    b.has_vmid = round == 0;
    b.vmid = 5;
    bcast_issue_retry(b, 5000, refusals);
    bcast_wait_dated(b.seq, 5000);

    // Every core, both L1s, sees the new page
    for (int c = 0; c < NUM_CORES; c++) begin
      core_cfg[c].log_responses = 1'b1;
      rsp_log[c].delete();
      push_vreq(c, gi, va + 32, c % 2 == 0 ? ACC_LOAD : ACC_FETCH);
    end
    settle();
    for (int c = 0; c < NUM_CORES; c++) begin
      int unsigned n;
      n = logged_answers(c, va, last);
      checked++;
      if (n != 1 || last.fault || last.pa[55:12] != expect_new.pa[55:12])
        tb_error($sformatf("round %0d core %0d: %0d answers, fault %0d pa %h after FORM 2, expected pa %h (old %h)",
                           round, c, n, last.fault, last.pa, expect_new.pa, pa_old), "vs_leaf_after_form2");
    end
  end
  bcast_date_by_register(1'b0);
endtask

// Execute-only G-stage leaf over a VS table page

typedef struct {
  ist_core_req_t req;
  int            core;
  string         what;
} mxr_case_t;

// The implicit read of a VS table page needs R in its G-stage leaf, and mstatus.MXR
// does not change that. We map the leaf table page, a level-1 table page and the root
// table page of three guest pages X-only in the G stage, and send loads and fetches
// with MXR set and clear, one at a time so that no two share a walk. The first
// request of each page reads the G leaf from memory and the next ones may use the
// GPA-to-HPA cache. A guest page whose final GPA is X-only must still give its load
// to MXR.
task automatic test_mxr_table_page();
  int              gi;
  int              root_guest;
  int              page;
  longint unsigned va[3];
  longint unsigned final_va;
  mxr_case_t       cases[$];
  full_setup();
  gi = new_guest(3, 3, 21, 3);
  root_guest = new_guest(3, 3, 22, 3);

  // Page 0 under an X-only leaf table page, page 1 under an X-only level-1 table page
  for (int i = 0; i < 2; i++) begin
    longint unsigned table_gpa;
    longint unsigned slot;
    va[i] = canonical((64'(i) + 3) << 30 | 64'h7000, 3);
    page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 1, va[i]);
    table_gpa = ist_vpt_table_gpa(guests[gi].vroot, 3, guests[gi].groot, 3, va[i], i == 0 ? 0 : 1);
    slot = ist_gpt_slot(guests[gi].groot, 3, table_gpa, 0, cycle);
    ist_mem_write(slot, pte_of(ist_mem_peek(slot) >> 10, PTE_V | PTE_X | PTE_U | PTE_A | PTE_D), cycle);
  end

  // Page 2 of another guest whose root table page is X-only
  va[2] = canonical(64'h5_4321_0000, 3);
  page = map_guest_page(root_guest, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 1, va[2]);
  begin
    longint unsigned slot;
    slot = ist_gpt_slot(guests[root_guest].groot, 3, guests[root_guest].vroot, 0, cycle);
    ist_mem_write(slot, pte_of(ist_mem_peek(slot) >> 10, PTE_V | PTE_X | PTE_U | PTE_A | PTE_D), cycle);
  end

  // Explicit load of an X-only final GPA, which MXR makes readable
  final_va = canonical(64'h6_0000_5000, 3);
  page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, PTE_V | PTE_X | PTE_U | PTE_A | PTE_D, 0, 0, 1, final_va);

  for (int i = 0; i < 3; i++) begin
    int g;
    g = i == 2 ? root_guest : gi;
    cases.push_back('{make_vreq(1, g, va[i] + 8, ACC_LOAD, PRIV_S, ST_GUEST | ST_MXR), 1, "load, MXR set"});
    cases.push_back('{make_vreq(2, g, va[i] + 16, ACC_LOAD, PRIV_S, ST_GUEST), 2, "load, MXR clear"});
    cases.push_back('{make_vreq(1, g, va[i] + 24, ACC_LOAD, PRIV_S, ST_GUEST | ST_MXR | ST_VMXR), 1,
                      "load, both MXR bits set"});
    cases.push_back('{make_vreq(3, g, va[i] + 32, ACC_FETCH, PRIV_S, ST_GUEST | ST_MXR), 3, "fetch, MXR set"});
    cases.push_back('{make_vreq(2, g, va[i] + 40, ACC_STORE, PRIV_U, ST_GUEST | ST_MXR), 2, "store, MXR set"});
    cases.push_back('{make_vreq(3, g, va[i] + 48, ACC_HLVX, PRIV_S, ST_GUEST | ST_MXR), 3, "HLVX, MXR set"});
  end
  start_block();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;

  foreach (cases[i]) begin
    full_result_t  m;
    ist_core_rsp_t last;
    int unsigned   n;
    int            c;
    c = cases[i].core;
    m = model_now(c, cases[i].req);
    require(m.fault && m.implicit_access && m.cause == (cases[i].req.access == ACC_FETCH ? 20 :
            cases[i].req.access == ACC_STORE ? 23 : 21), $sformatf(
            "setup of case %0d (%s): model gives fault %0d cause %0d implicit %0d", i, cases[i].what, m.fault,
            m.cause, m.implicit_access), "mxr_table_fault");
    rsp_log[c].delete();
    directed_req[c].push_back(cases[i].req);
    settle();
    n = logged_answers(c, cases[i].req.va, last);
    checked++;
    if (n != 1 || !last.fault || last.cause != m.cause || !last.implicit_access || last.gpa != m.gpa)
      tb_error($sformatf("X-only table page, %s, va %h: %0d answers, fault %0d cause %0d gpa %h implicit %0d%s",
                         cases[i].what, cases[i].req.va, n, last.fault, last.cause, last.gpa, last.implicit_access,
                         $sformatf(", expected cause %0d gpa %h", m.cause, m.gpa)), "mxr_table_answer");
  end

  // MXR still applies to the explicit load of the final GPA
  begin
    ist_core_req_t  r;
    ist_core_rsp_t  last;
    full_result_t   m;
    int unsigned    n;
    r = make_vreq(4, gi, final_va + 8, ACC_LOAD, PRIV_S, ST_GUEST | ST_MXR);
    m = model_now(4, r);
    require(!m.fault, "setup: explicit load of an X-only final GPA with mstatus.MXR", "mxr_final_setup");
    rsp_log[4].delete();
    directed_req[4].push_back(r);
    settle();
    n = logged_answers(4, r.va, last);
    checked++;
    if (n != 1 || last.fault || last.pa != m.pa)
      tb_error($sformatf("X-only final GPA with MXR: %0d answers, fault %0d cause %0d pa %h, expected pa %h", n,
                         last.fault, last.cause, last.pa, m.pa), "mxr_final_answer");
  end
endtask

// Uncorrectable error in a walk-cache entry shared by three walks

// Three pages, and a filler page, whose walks all use one entry of the array: the
// first-stage pointer to a level-0 table, the G-stage pointer to a G level-0 table, or
// a 2 MiB G leaf in the GPA-to-HPA cache. Each target page has its own leaf slot to
// count its walks. Every page is new, so nothing of it is cached yet.
typedef struct {
  longint unsigned va[5];
  longint unsigned leaf_slot[5];
  longint unsigned entry_slot;
  int              guest;
} shared_set_t;

function automatic longint unsigned near_va(longint unsigned va, int k);
  longint unsigned candidate;
  for (int step = k; step < 512; step += 5) begin
    candidate = (va & ~64'h1f_ffff) | (((va >> 12) + 64'(step)) & 64'h1ff) << 12;
    if (va_free(candidate, 4096)) begin
      va_used[candidate>>12] = 1'b1;
      return candidate;
    end
  end
  tb_error("no free page left in the 2 MiB region", "open_page_exhausted");
  return va;
endfunction

function automatic shared_set_t shared_pages(int array, int gi);
  shared_set_t s;
  s.guest = gi;
  if (array == ARR_WC_S1) begin
    page_t p;

    // A 2 MiB VA region whose level-0 table does not exist yet
    for (int tries = 0; tries < 1000; tries++) begin
      s.va[0] = pick_va(3, SZ_4K);
      if ((ist_mem_peek(ist_pt_slot(root39, 3, s.va[0], 1, cycle)) & PTE_V) == 0) break;
      va_used.delete(s.va[0] >> 12);
    end
    p = map_at(root39, 3, s.va[0], SZ_4K, LEAF_RWX, 0);
    s.leaf_slot[0] = p.slot;
    s.entry_slot = ist_pt_slot(root39, 3, s.va[0], 1, cycle);
    for (int k = 1; k < 5; k++) begin
      s.va[k] = near_va(s.va[0], k);
      p = map_at(root39, 3, s.va[k], SZ_4K, LEAF_RWX, 0);
      s.leaf_slot[k] = p.slot;
    end
  end else begin
    guest_page_t     pg;
    longint unsigned gpa;
    int              pi;

    // A GPA range of its own: a fresh G level-0 table of 4 KiB leaves, or one 2 MiB G leaf
    guests[gi].next_gpa = (guests[gi].next_gpa + 64'h1f_ffff) & ~64'h1f_ffff;
    pi = map_guest_page(gi, SZ_4K, array == ARR_WC_G ? SZ_4K : SZ_2M, LEAF_RWX, G_LEAF);
    pg = guest_pages[pi];
    s.va[0] = pg.va;
    s.entry_slot = ist_gpt_slot(guests[gi].groot, 3, pg.gpa, 1, cycle);
    for (int k = 1; k < 5; k++) begin
      gpa = pg.gpa + 64'(k) * 64'h1000;
      s.va[k] = near_va(pg.va, k);
      vs_write(gi, s.va[k], SZ_4K, vs_pte_of(gpa, SZ_4K, LEAF_RWX, 0));
      if (array == ARR_WC_G) g_write(gi, gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
    end
    guests[gi].next_gpa = pg.gpa + 64'h20_0000;
    for (int k = 0; k < 5; k++)
      s.leaf_slot[k] = ist_vpt_slot(guests[gi].vroot, 3, guests[gi].groot, 3, s.va[k], 0, cycle);
  end
  return s;
endfunction

function automatic void push_shared(int c, shared_set_t s, int k, int offset);
  if (s.guest < 0) push_req(c, s.va[k] + 64'(offset), ACC_LOAD);
  else push_vreq(c, s.guest, s.va[k] + 64'(offset), ACC_LOAD);
endfunction

// One injection. Core 0 walks the filler page and the injection is armed once the read
// of the entry's PTE has been issued, so that the entry is the next word that the array
// fills. Cores 1 to 3 then miss in the same cycle, each on its own page (merged is
// clear) or all on one page (merged is set, so that in global mode they may share one
// walk). Each request must be answered right, the entry dropped and its PTE read
// again, and no request may walk twice. A fifth page walks last and must find the
// entry refilled and clean.
task automatic shared_entry_round(int array, shared_set_t s, bit merged);
  int              bit0;
  int              bit1;
  bit              seen;
  logic     [31:0] data;
  int unsigned     ce_before;
  int unsigned     ue_before;
  int unsigned     ce_after;
  int unsigned     ue_after;
  int unsigned     entry_reads;
  int unsigned     leaf_reads[5];
  int unsigned     requests;
  string           name;
  name = $sformatf("%s %s", ARRAY_NAMES[array], merged ? "one page" : "three pages");

  // Payload bit and check bit, so that the stored tag still matches and the lookup must
  // find the error
  bit0 = random_range(9);
  bit1 = codeword_bits(array) - 1 - random_range(7);

  // Fill with the injection
  entry_reads = leaf_reads_of(s.entry_slot);
  push_shared(0, s, 0, 0);
  wait_leaf_read(s.entry_slot, entry_reads, 8000, seen);
  if (!seen) tb_error($sformatf("%s: the filler walk did not read %h", name, s.entry_slot), "wc_shared_filler_read");
  arm_injection(array, 0, 1'b1, bit0, bit1);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h0, $sformatf("%s: injection taken by the filler walk", name), "wc_shared_injection_taken");
  error_counts(array, ce_before, ue_before);

  // Three cores miss at once
  reg_write(REG_RAS_CLEAR, 32'h0100_0000);
  entry_reads = leaf_reads_of(s.entry_slot);
  for (int k = 0; k < 5; k++) leaf_reads[k] = leaf_reads_of(s.leaf_slot[k]);
  for (int c = 1; c <= 3; c++) begin
    core_cfg[c].log_responses = 1'b1;
    rsp_log[c].delete();
    push_shared(c, s, merged ? 1 : c, 8 * c);
  end
  drain();
  tick(4);
  error_counts(array, ce_after, ue_after);
  reg_read(REG_LOG_LOCATION, data);
  $display("%s: bits %0d %0d, entry PTE read %0d times, UE %0d, leaf reads %0d %0d %0d", name, bit0, bit1,
           leaf_reads_of(s.entry_slot) - entry_reads, ue_after - ue_before,
           leaf_reads_of(s.leaf_slot[1]) - leaf_reads[1], leaf_reads_of(s.leaf_slot[2]) - leaf_reads[2],
           leaf_reads_of(s.leaf_slot[3]) - leaf_reads[3]);

  for (int c = 1; c <= 3; c++) begin
    ist_core_rsp_t last;
    int unsigned   n;
    n = logged_answers(c, s.va[merged ? 1 : c], last);
    checked++;
    if (n != 1 || last.fault) tb_error($sformatf("%s: core %0d got %0d answers, fault %0d cause %0d", name, c, n,
                                                 last.fault, last.cause), "wc_shared_answer");
  end
  require(ue_after > ue_before && ce_after == ce_before, $sformatf(
          "%s: double-bit error reported as uncorrectable (CE %0d to %0d, UE %0d to %0d)", name, ce_before, ce_after,
          ue_before, ue_after), "wc_shared_ue_counted");
  require(data[2:0] == 3'(array), $sformatf("%s: error log names array %0d (%0d)", name, array, data[2:0]), "wc_shared_log_array");
  require(leaf_reads_of(s.entry_slot) > entry_reads, $sformatf("%s: entry PTE read again after the drop", name), "wc_shared_entry_reread");

  // At most one walk for each request: one leaf read for each page, or for the one page
  // at most one for each of its three requests
  requests = merged ? 3 : 1;
  for (int k = 1; k <= 3; k++) begin
    if (merged && k > 1) break;
    require(leaf_reads_of(s.leaf_slot[k]) - leaf_reads[k] >= 1 &&
            leaf_reads_of(s.leaf_slot[k]) - leaf_reads[k] <= requests, $sformatf(
            "%s: page %0d walked %0d times for %0d requests", name, k, leaf_reads_of(s.leaf_slot[k]) - leaf_reads[k],
            requests), "wc_shared_leaf_walked");
  end
  require(leaf_reads_of(s.entry_slot) - entry_reads <= 3, $sformatf(
          "%s: entry PTE read %0d times by three requests", name, leaf_reads_of(s.entry_slot) - entry_reads), "wc_shared_entry_reads");

  // The refilled entry serves the next walk without an error
  reg_write(REG_RAS_CLEAR, 32'h037f_7f7f);
  entry_reads = leaf_reads_of(s.entry_slot);
  rsp_log[1].delete();
  push_shared(1, s, 4, 0);
  drain();
  error_counts(array, ce_before, ue_before);
  require(ue_before == 0 && ce_before == 0, $sformatf("%s: no error after the refill", name), "wc_shared_refill_clean");
  require(leaf_reads_of(s.entry_slot) == entry_reads, $sformatf(
          "%s: the walk after the refill uses the cached entry (%0d reads of its PTE)", name,
          leaf_reads_of(s.entry_slot) - entry_reads), "wc_shared_refill_hit");
  require(leaf_reads_of(s.leaf_slot[4]) - leaf_reads[4] == 1, $sformatf("%s: one walk after the refill", name), "wc_shared_refill_walk");
endtask

// Three cores share one walk-cache entry in global mode, so the caches compare no core
task automatic test_wc_ue_shared(int array);
  int gi;
  if (array == ARR_WC_S1) begin
    setup_tables();
  end else begin
    full_setup();
    for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b0;
  end
  start_block();
  reg_write(REG_CTRL, 32'h1);
  tick(1000);
  reg_expect(REG_CTRL, 32'h1, 32'h1, "global mode set", "wc_shared_global_mode");
  gi = array == ARR_WC_S1 ? -1 : new_guest(3, 3, 17, 5);
  for (int round = 0; round < 4; round++) shared_entry_round(array, shared_pages(array, gi), round % 2 == 1);
endtask

endclass
