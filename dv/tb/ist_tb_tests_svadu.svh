// Tests of hardware A/D updating, and of the native build's idle write channels

localparam logic [7:0] ST_M_ADUE = 8'h02;
localparam logic [7:0] ST_H_ADUE = 8'h01;
localparam logic [7:0] ST_ADUE = ST_M_ADUE | ST_H_ADUE;
localparam logic [1:0] RESP_SLVERR = 2'b10;
localparam logic [1:0] RESP_DECERR = 2'b11;

typedef struct {
  longint unsigned addr;
  longint unsigned old_pte;
  longint unsigned new_pte;
} ad_update_t;

// A 4 KiB guest page with 4 KiB G pages, and the PTEs that its walk can update
typedef struct {
  int              guest;
  longint unsigned va;
  longint unsigned gpa;
  longint unsigned vs_slot;        // host address of the VS leaf
  longint unsigned g_slot;         // host address of the G leaf of the final GPA
  longint unsigned table_g_slot;   // host address of the G leaf of the VS leaf's table page
  longint unsigned pte_gpa;        // guest physical address of the VS leaf
  longint unsigned hpa;            // host page of the final GPA
} nested_page_t;

full_result_t    expected_result;
ad_update_t      expected_updates[$];
int              atomic_mark;
bit              pte_rewritten   [longint unsigned];

class ist_tb_tests_svadu extends ist_tb_tests_errors;

// Setup

task automatic svadu_setup();
  full_setup();
  ist_model_set_svadu(1);
  ad_writes_allowed = 1'b1;
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].status = ST_GUEST | ST_ADUE;
  pte_rewritten.delete();
endtask

function automatic nested_page_t nested_page(int gi, longint unsigned vflags, longint unsigned gflags,
                                             longint unsigned va_hint = 0);
  nested_page_t    n;
  guest_t          g;
  longint unsigned table_gpa;
  g = guests[gi];
  n.guest = gi;
  n.va = va_hint != 0 ? va_hint : pick_va(g.vlevels, SZ_4K);
  va_used[n.va>>12] = 1'b1;
  n.gpa = alloc_gpa(gi, 64'h1000);
  n.hpa = random_ppn(SZ_4K) << 12;
  n.vs_slot = ist_vpt_map(g.vroot, g.vlevels, g.groot, g.glevels, n.va, 0, pte_of(n.gpa >> 12, vflags), cycle);
  n.g_slot = ist_gpt_map(g.groot, g.glevels, n.gpa, 0, pte_of(n.hpa >> 12, gflags), cycle);
  table_gpa = ist_vpt_table_gpa(g.vroot, g.vlevels, g.groot, g.glevels, n.va, 0);
  n.pte_gpa = table_gpa + ((n.va >> 12) & 64'h1ff) * 8;
  n.table_g_slot = ist_gpt_slot(g.groot, g.glevels, table_gpa, 0, cycle);
  return n;
endfunction

// G leaf of the VS table page at one level of a guest VA
function automatic longint unsigned table_g_slot_at(int gi, longint unsigned va, int level);
  guest_t g;
  g = guests[gi];
  return ist_gpt_slot(g.groot, g.glevels, ist_vpt_table_gpa(g.vroot, g.vlevels, g.groot, g.glevels, va, level), 0,
                      cycle);
endfunction

function automatic void clear_bits(longint unsigned slot, longint unsigned bits);
  ist_mem_write(slot, ist_mem_peek(slot) & ~bits, cycle);
endfunction

function automatic ist_core_req_t svadu_req(int c, longint unsigned va, ist_access_e access, logic [7:0] status);
  return make_req(c, va, access, PRIV_S, status);
endfunction

// Model's answer and update list for one request, as memory stands now
function automatic void model_expect_updates(int c, ist_core_req_t r);
  expected_result = model_now(c, r);
  expected_updates.delete();
  for (int i = 0; i < ist_model_ad_count(); i++) begin
    ad_update_t u;
    ist_model_ad_fields(i, u.addr, u.old_pte, u.new_pte);
    expected_updates.push_back(u);
  end
endfunction

// One request with nothing else in flight
task automatic run_alone(int c, ist_core_req_t r, output ist_core_rsp_t rsp);
  model_expect_updates(c, r);
  atomic_mark = u_axi.atomics.size();
  rsp_log[c].delete();
  directed_req[c].push_back(r);
  settle();
  checked++;
  rsp = '0;
  if (rsp_log[c].size() != 1) tb_error($sformatf("%0d responses to one request at va %h", rsp_log[c].size(), r.va),
                                       "single_response");
  else rsp = rsp_log[c][0].rsp;
endtask

function automatic void check_rsp(string what, string tag, ist_core_rsp_t rsp, full_result_t m);
  checked++;
  if (rsp.fault != m.fault || (m.fault && rsp.cause != m.cause) || (!m.fault && (rsp.pa != m.pa || rsp.size != m.size)) ||
      rsp.gpa != m.gpa || rsp.implicit_access != m.implicit_access || rsp.implicit_write != m.implicit_write)
    tb_error($sformatf(
             "%s: fault %0d cause %0d pa %h gpa %h implicit %0d/%0d, expected fault %0d cause %0d pa %h gpa %h implicit %0d/%0d",
             what,
             rsp.fault,
             rsp.cause,
             rsp.pa,
             rsp.gpa,
             rsp.implicit_access,
             rsp.implicit_write,
             m.fault,
             m.cause,
             m.pa,
             m.gpa,
             m.implicit_access,
             m.implicit_write
             ), tag);
endfunction

function automatic void check_fault(string what, string tag, ist_core_rsp_t rsp, int cause,
                                    longint unsigned gpa = 0, bit implicit_access = 0, bit implicit_write = 0);
  full_result_t m;
  m = '{default: 0};
  m.fault = 1;
  m.cause = cause;
  m.gpa = gpa;
  m.implicit_access = implicit_access;
  m.implicit_write = implicit_write;
  check_rsp(what, tag, rsp, m);
endfunction

// The AtomicCompares since the mark must be the model's updates, in order, each one written
function automatic void check_updates(string what, string tag);
  int seen;
  seen = u_axi.atomics.size() - atomic_mark;
  checked++;
  if (seen != expected_updates.size()) begin
    tb_error($sformatf("%s: %0d AtomicCompares, expected %0d", what, seen, expected_updates.size()), tag);
    for (int i = atomic_mark; i < u_axi.atomics.size(); i++)
    $display("  seen     %h: %h -> %h", u_axi.atomics[i].addr, u_axi.atomics[i].compare, u_axi.atomics[i].swap);
    foreach (expected_updates[i])
    $display("  expected %h: %h -> %h", expected_updates[i].addr, expected_updates[i].old_pte,
             expected_updates[i].new_pte);
    return;
  end
  foreach (expected_updates[i]) begin
    axi_atomic_t a;
    a = u_axi.atomics[atomic_mark+i];
    if (a.addr != expected_updates[i].addr || a.compare != expected_updates[i].old_pte ||
        a.swap != expected_updates[i].new_pte || !a.written)
      tb_error($sformatf(
               "%s: AtomicCompare %0d at %h compare %h swap %h written %0d, expected at %h compare %h swap %h",
               what,
               i,
               a.addr,
               a.compare,
               a.swap,
               a.written,
               expected_updates[i].addr,
               expected_updates[i].old_pte,
               expected_updates[i].new_pte
               ), tag);
  end
endfunction

function automatic void expect_pte(string what, string tag, longint unsigned slot, longint unsigned value);
  checked++;
  if (ist_mem_peek(slot) != value)
    tb_error($sformatf("%s: PTE at %h holds %h, expected %h", what, slot, ist_mem_peek(slot), value), tag);
endfunction

function automatic int unsigned atomics_since_mark();
  return u_axi.atomics.size() - atomic_mark;
endfunction

// R2: D clear in the VS leaf and in the G leaves, a store, updates in walk order

task automatic test_svadu_r2_d_both();
  int              gi;
  nested_page_t    n;
  ist_core_rsp_t   rsp;
  ist_core_req_t   r;
  longint unsigned table_g[3];
  longint unsigned vs_old;
  longint unsigned g_old;
  longint unsigned t0_old;
  svadu_setup();

  // Six updates: A on the G leaf of each VS table page, D on the last, the VS leaf, the final G leaf
  gi = new_guest(3, 3, 21, 3);
  n = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, PTE_V | PTE_R | PTE_W | PTE_X | PTE_U);
  for (int level = 2; level >= 0; level--) begin
    table_g[2-level] = table_g_slot_at(gi, n.va, level);
    clear_bits(table_g[2-level], PTE_A | PTE_D);
  end
  start_block();
  r = make_vreq(0, gi, n.va + 64'h238, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE);
  model_expect_updates(0, r);
  require(!expected_result.fault && expected_updates.size() == 6, "R2 setup: the model makes six updates",
          "r2_model_six");
  if (expected_updates.size() == 6) begin
    longint unsigned order[6];
    order = '{table_g[0], table_g[1], table_g[2], table_g[2], n.vs_slot, n.g_slot};
    foreach (order[i])
    require(expected_updates[i].addr == order[i], $sformatf("R2 setup: model update %0d at the expected PTE", i),
            "r2_model_order");
  end
  run_alone(0, r, rsp);
  check_rsp("R2 six updates", "r2_answer", rsp, expected_result);
  check_updates("R2 six updates", "r2_updates");
  expect_pte("R2 VS leaf", "r2_vs_leaf", n.vs_slot, pte_of(n.gpa >> 12, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D));
  expect_pte("R2 final G leaf", "r2_g_leaf", n.g_slot, pte_of(n.hpa >> 12, G_LEAF));
  require((ist_mem_peek(table_g[2]) & (PTE_A | PTE_D)) == (PTE_A | PTE_D), "R2 table page G leaf has A and D",
          "r2_table_g_leaf");
  require((ist_mem_peek(table_g[0]) & (PTE_A | PTE_D)) == PTE_A, "R2 root table page G leaf has A only",
          "r2_root_g_leaf");

  // The same store again needs nothing
  run_alone(0, r, rsp);
  check_rsp("R2 store again", "r2_store_again", rsp, expected_result);
  require(atomics_since_mark() == 0, "R2 store again issues no AtomicCompare", "r2_store_again_quiet");

  // R2 as found by the review: A set and D clear in the VS leaf, the final G leaf and the
  // table page's G leaf. Three D updates, table page first.
  gi = new_guest(3, 3, 22, 4);
  n = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_A, G_LEAF & ~PTE_D);
  clear_bits(n.table_g_slot, PTE_D);
  vs_old = ist_mem_peek(n.vs_slot);
  g_old = ist_mem_peek(n.g_slot);
  t0_old = ist_mem_peek(n.table_g_slot);
  r = make_vreq(1, gi, n.va + 64'h8, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE);
  run_alone(1, r, rsp);
  require(expected_updates.size() == 3, "R2 D case: the model makes three updates", "r2_d_model_three");
  check_rsp("R2 D case", "r2_d_answer", rsp, expected_result);
  check_updates("R2 D case", "r2_d_updates");
  if (atomics_since_mark() == 3) begin
    require(u_axi.atomics[atomic_mark].addr == n.table_g_slot && u_axi.atomics[atomic_mark].swap == (t0_old | PTE_D),
            "R2 D case: table page G leaf first", "r2_d_table_first");
    require(u_axi.atomics[atomic_mark+1].addr == n.vs_slot && u_axi.atomics[atomic_mark+1].swap == (vs_old | PTE_D),
            "R2 D case: VS leaf second", "r2_d_vs_second");
    require(u_axi.atomics[atomic_mark+2].addr == n.g_slot && u_axi.atomics[atomic_mark+2].swap == (g_old | PTE_D),
            "R2 D case: final G leaf last", "r2_d_g_last");
  end

  // Sv48 over Sv48x4 with a 2 MiB VS leaf, both leaves clean
  gi = new_guest(4, 4, 23, 5);
  begin
    int              page;
    guest_page_t     pg;
    longint unsigned va;
    page = map_guest_page(gi, SZ_2M, SZ_4K, PTE_V | PTE_R | PTE_W, PTE_V | PTE_R | PTE_W | PTE_U, 0, 0, 2);
    pg = guest_pages[page];
    va = pieces[pg.first_piece+1].va + 64'h7f8;
    clear_bits(table_g_slot_at(gi, va, 1), PTE_D);
    r = make_vreq(2, gi, va, ACC_AMO, PRIV_S, ST_GUEST | ST_ADUE);
    run_alone(2, r, rsp);
    require(expected_updates.size() == 3, "Sv48x4 case: the model makes three updates", "r2_sv48x4_model");
    check_rsp("R2 Sv48x4 AMO", "r2_sv48x4_answer", rsp, expected_result);
    check_updates("R2 Sv48x4 AMO", "r2_sv48x4_updates");
  end
endtask

// R2: the VS leaf's table page is write-protected in the G stage

task automatic test_svadu_r2_gstage_wp();
  int              gi;
  nested_page_t    n;
  nested_page_t    clean;
  ist_core_rsp_t   rsp;
  ist_core_req_t   r;
  longint unsigned original_pte[3];
  svadu_setup();
  gi = new_guest(3, 3, 31, 6);
  n = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF & ~PTE_D);
  clean = nested_page(gi, LEAF_RWX, G_LEAF & ~PTE_D, n.va ^ 64'h1000);
  require(clean.table_g_slot == n.table_g_slot, "WP setup: both pages share one VS table page", "wp_setup");
  ist_mem_write(n.table_g_slot, ist_mem_peek(n.table_g_slot) & ~(PTE_W | PTE_D), cycle);
  original_pte[0] = ist_mem_peek(n.vs_slot);
  original_pte[1] = ist_mem_peek(n.g_slot);
  original_pte[2] = ist_mem_peek(n.table_g_slot);
  start_block();

  // A store, a load and a fetch that need the VS leaf written take the implicit store's fault
  r = make_vreq(0, gi, n.va + 64'h40, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE);
  run_alone(0, r, rsp);
  check_fault("WP store", "wp_store_fault", rsp, 23, n.pte_gpa, 1, 1);
  check_rsp("WP store against the model", "wp_store_model", rsp, expected_result);
  require(atomics_since_mark() == 0, "WP store writes nothing", "wp_store_quiet");
  r = make_vreq(0, gi, n.va + 64'h80, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE);
  run_alone(0, r, rsp);
  check_fault("WP load", "wp_load_fault", rsp, 21, n.pte_gpa, 1, 1);
  require(atomics_since_mark() == 0, "WP load writes nothing", "wp_load_quiet");
  r = make_vreq(1, gi, n.va + 64'hc0, ACC_FETCH, PRIV_S, ST_GUEST | ST_ADUE);
  run_alone(1, r, rsp);
  check_fault("WP fetch", "wp_fetch_fault", rsp, 20, n.pte_gpa, 1, 1);
  require(atomics_since_mark() == 0, "WP fetch writes nothing", "wp_fetch_quiet");
  expect_pte("WP VS leaf unchanged", "wp_vs_leaf", n.vs_slot, original_pte[0]);
  expect_pte("WP final G leaf unchanged", "wp_g_leaf", n.g_slot, original_pte[1]);
  expect_pte("WP table page G leaf unchanged", "wp_table_g_leaf", n.table_g_slot, original_pte[2]);

  // A leaf with A and D set needs no implicit store, so only the final G leaf gets D
  r = make_vreq(0, gi, clean.va + 64'h10, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE);
  run_alone(0, r, rsp);
  check_rsp("WP clean load", "wp_clean_load", rsp, expected_result);
  require(!rsp.fault && atomics_since_mark() == 0, "WP clean load answered without writes", "wp_clean_load_quiet");
  r = make_vreq(0, gi, clean.va + 64'h18, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE);
  run_alone(0, r, rsp);
  check_rsp("WP clean store", "wp_clean_store", rsp, expected_result);
  check_updates("WP clean store", "wp_clean_store_updates");
  require(!rsp.fault && atomics_since_mark() == 1 && u_axi.atomics[atomic_mark].addr == clean.g_slot,
          "WP clean store sets D on the final G leaf only", "wp_clean_store_d");
  expect_pte("WP table page G leaf still unchanged", "wp_table_g_leaf_kept", n.table_g_slot, original_pte[2]);
endtask

// Merged load, store and fetch where only one of them needs an update

function automatic int unsigned atomics_on(longint unsigned slot, int from);
  int unsigned k;
  k = 0;
  for (int i = from; i < u_axi.atomics.size(); i++) if (u_axi.atomics[i].addr == slot) k++;
  return k;
endfunction

// Either one AtomicCompare sets A and D, or a walk started by the load sets A and the store's own walk sets D
function automatic void check_clean_leaf_updates(string what, string tag, longint unsigned slot,
                                                 longint unsigned old_pte, int from);
  axi_atomic_t all [$];
  axi_atomic_t seen[$];
  int          failed;
  // The store walks beside the load, so one of the two compares may fail once
  failed = 0;
  for (int i = from; i < u_axi.atomics.size(); i++) begin
    if (u_axi.atomics[i].addr != slot) continue;
    all.push_back(u_axi.atomics[i]);
    if (u_axi.atomics[i].written) seen.push_back(u_axi.atomics[i]);
    else failed++;
  end
  checked++;
  if (failed <= 1 && seen.size() == 1 && seen[0].compare == old_pte && seen[0].swap == (old_pte | PTE_A | PTE_D))
    return;
  if (failed <= 1 && seen.size() == 2 && seen[0].compare == old_pte && seen[0].swap == (old_pte | PTE_A) &&
      seen[1].compare == (old_pte | PTE_A) && seen[1].swap == (old_pte | PTE_A | PTE_D))
    return;
  tb_error($sformatf("%s: %0d AtomicCompares on the leaf at %h do not set A and D as specified", what, all.size(),
                     slot), tag);
  foreach (all[i]) $display("  %h -> %h written %0d", all[i].compare, all[i].swap, all[i].written);
endfunction

task automatic merged_round(string what, int c, ist_core_req_t base, longint unsigned slot, bit with_store,
                            bit store_allowed);
  ist_core_req_t r;
  int            answered;
  rsp_log[c].delete();
  atomic_mark = u_axi.atomics.size();
  r = base;
  r.access = ACC_LOAD;
  directed_req[c].push_back(r);
  r.va = base.va + 64'h100;
  r.access = ACC_FETCH;
  directed_req[c].push_back(r);
  if (with_store) begin
    r.va = base.va + 64'h200;
    r.access = ACC_STORE;
    directed_req[c].push_back(r);
  end
  settle();
  answered = 0;
  foreach (rsp_log[c][i]) begin
    checked++;
    answered++;
    if (rsp_log[c][i].req.access == ACC_STORE && !store_allowed) begin
      if (!rsp_log[c][i].rsp.fault) tb_error($sformatf("%s: store without W answered", what), "merged_store_without_w");
    end else if (rsp_log[c][i].rsp.fault) begin
      tb_error($sformatf("%s: %s faulted with cause %0d", what, rsp_log[c][i].req.access.name(),
                         rsp_log[c][i].rsp.cause), "merged_fault");
    end
  end
  require(answered == (with_store ? 3 : 2), $sformatf("%s: every merged request answered", what), "merged_answered");
endtask

task automatic test_svadu_merged_load_store();
  int              gi;
  page_t           p[5];
  nested_page_t    n[3];
  longint unsigned old;
  ist_core_req_t   base;
  svadu_setup();
  gi = new_guest(3, 3, 41, 7);

  // V=0 leaves: A set and D clear, clean, clean, clean without W, A set and D clear
  p[0] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, 0);
  p[1] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  p[2] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  p[3] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_X, 0);
  p[4] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, 0);
  n[0] = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, G_LEAF);
  n[1] = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF);
  n[2] = nested_page(gi, LEAF_RWX, G_LEAF & ~PTE_D);
  start_block();

  // Only the store needs an update: exactly one AtomicCompare, setting D
  old = p[0].pte;
  merged_round("V=0 D only", 0, svadu_req(0, p[0].va, ACC_LOAD, ST_GUEST | ST_ADUE), p[0].slot, 1, 1);
  require(atomics_since_mark() == 1 && u_axi.atomics[atomic_mark].compare == old &&
          u_axi.atomics[atomic_mark].swap == (old | PTE_D), "V=0 D only: one AtomicCompare sets D",
          "merged_v0_d_update");
  expect_pte("V=0 D only", "merged_v0_d_pte", p[0].slot, old | PTE_D);

  old = ist_mem_peek(n[0].vs_slot);
  merged_round("V=1 D only", 1, make_vreq(1, gi, n[0].va, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE), n[0].vs_slot, 1, 1);
  require(atomics_since_mark() == 1 && u_axi.atomics[atomic_mark].addr == n[0].vs_slot &&
          u_axi.atomics[atomic_mark].swap == (old | PTE_D), "V=1 D only: one AtomicCompare sets D on the VS leaf",
          "merged_v1_vs_d_update");

  old = ist_mem_peek(n[2].g_slot);
  merged_round("V=1 final G leaf D only", 2, make_vreq(2, gi, n[2].va, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE),
               n[2].g_slot, 1, 1);
  require(atomics_since_mark() == 1 && u_axi.atomics[atomic_mark].addr == n[2].g_slot &&
          u_axi.atomics[atomic_mark].swap == (old | PTE_D), "V=1 final G leaf: one AtomicCompare sets D",
          "merged_v1_g_d_update");

  // A clean leaf: A and D end up set, in one AtomicCompare or in two, with at most one
  // failed compare between them
  merged_round("V=0 clean", 0, svadu_req(0, p[1].va, ACC_LOAD, ST_GUEST | ST_ADUE), p[1].slot, 1, 1);
  check_clean_leaf_updates("V=0 clean", "merged_v0_clean_updates", p[1].slot, p[1].pte, atomic_mark);
  expect_pte("V=0 clean", "merged_v0_clean_pte", p[1].slot, p[1].pte | PTE_A | PTE_D);
  old = ist_mem_peek(n[1].vs_slot);
  merged_round("V=1 clean", 1, make_vreq(1, gi, n[1].va, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE), n[1].vs_slot, 1, 1);
  check_clean_leaf_updates("V=1 clean", "merged_v1_clean_updates", n[1].vs_slot, old, atomic_mark);

  // Loads and fetches alone never set D, nor does a store that the leaf refuses
  merged_round("V=0 no store", 0, svadu_req(0, p[2].va, ACC_LOAD, ST_GUEST | ST_ADUE), p[2].slot, 0, 1);
  require(atomics_since_mark() == 1, "V=0 no store: one AtomicCompare", "merged_no_store_update");
  expect_pte("V=0 no store sets A only", "merged_no_store_pte", p[2].slot, p[2].pte | PTE_A);
  merged_round("V=0 store without W", 0, svadu_req(0, p[3].va, ACC_LOAD, ST_GUEST | ST_ADUE), p[3].slot, 1, 0);
  expect_pte("V=0 store without W sets A only", "merged_without_w_pte", p[3].slot, p[3].pte | PTE_A);

  // A store that finds D clear in a cached entry walks and sets D
  begin
    ist_core_rsp_t rsp;
    run_alone(3, svadu_req(3, p[4].va + 64'h30, ACC_LOAD, ST_GUEST | ST_ADUE), rsp);
    require(!rsp.fault && atomics_since_mark() == 0, "cached clean entry: load answered without writes",
            "cached_clean_load_quiet");
    run_alone(3, svadu_req(3, p[4].va + 64'h30, ACC_LOAD, ST_GUEST | ST_ADUE), rsp);
    require(core_stats[3].hits > 0, "cached clean entry: the load hits its L1", "cached_clean_load_hit");
    run_alone(3, svadu_req(3, p[4].va + 64'h38, ACC_STORE, ST_GUEST | ST_ADUE), rsp);
    check_rsp("cached clean entry: store", "cached_clean_store", rsp, expected_result);
    check_updates("cached clean entry: store", "cached_clean_store_updates");
    require(expected_updates.size() == 1, "cached clean entry: the model makes one update", "cached_clean_model");
    expect_pte("cached clean entry: store sets D", "cached_clean_store_pte", p[4].slot, p[4].pte | PTE_D);
  end
endtask

// A core's store changes the PTE between the walk's read and its AtomicCompare

task automatic compare_fail_case(string what, int c, ist_core_req_t r, longint unsigned slot,
                                 longint unsigned new_pte, longint unsigned expected_pa);
  ist_core_rsp_t rsp;
  int unsigned   reads_before;
  int unsigned   landed;
  reads_before = u_axi.reads_at(slot);
  landed = u_axi.stores_landed;
  u_axi.store_before_atomic[slot] = new_pte;
  run_alone(c, r, rsp);
  require(u_axi.stores_landed == landed + 1, $sformatf("%s: the store landed original_pte an AtomicCompare", what),
          "compare_fail_store_landed");
  require(atomics_since_mark() >= 1 && !u_axi.atomics[atomic_mark].written &&
          u_axi.atomics[atomic_mark].original == new_pte, $sformatf("%s: the first AtomicCompare fails", what),
          "compare_fail_first");
  require(u_axi.reads_at(slot) >= reads_before + 2, $sformatf("%s: the walk reads the PTE again", what),
          "compare_fail_read_again");
  checked++;
  if (rsp.fault || rsp.pa != expected_pa)
    tb_error($sformatf("%s: fault %0d cause %0d pa %h, expected pa %h from the new PTE", what, rsp.fault, rsp.cause,
                       rsp.pa, expected_pa), "compare_fail_answer");

  // The walk after the restart updates the new PTE, as a walk of memory now would
  atomic_mark++;
  model_expect_updates(c, r);
  for (int i = atomic_mark; i < u_axi.atomics.size(); i++) begin
    checked++;
    if (u_axi.atomics[i].addr == slot && u_axi.atomics[i].compare != new_pte)
      tb_error($sformatf("%s: AtomicCompare after the restart compares %h, not the new PTE %h", what,
                         u_axi.atomics[i].compare, new_pte), "compare_fail_new_compare");
  end
  require(expected_updates.size() == 0, $sformatf("%s: memory holds every update after the restart", what),
          "compare_fail_updates");
endtask

task automatic test_svadu_compare_fail();
  int              gi;
  page_t           p;
  nested_page_t    n;
  nested_page_t    m;
  longint unsigned ppn;
  longint unsigned new_gpa;
  svadu_setup();
  gi = new_guest(3, 3, 51, 8);
  p = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  n = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF);
  m = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D, PTE_V | PTE_R | PTE_W | PTE_U);
  new_gpa = alloc_gpa(gi, 64'h1000);
  void'(ist_gpt_map(guests[gi].groot, 3, new_gpa, 0, pte_of(64'h77_4321, G_LEAF), cycle));
  start_block();

  // V=0 leaf moves to a new clean page: the retry sets A and D on the new PTE
  ppn = random_ppn(SZ_4K);
  compare_fail_case("V=0 leaf", 0, svadu_req(0, p.va + 64'h48, ACC_STORE, ST_GUEST | ST_ADUE), p.slot,
                    pte_of(ppn, PTE_V | PTE_R | PTE_W | PTE_X), (ppn << 12) | 64'h48);
  expect_pte("V=0 leaf after the retry", "compare_fail_v0_leaf", p.slot,
             pte_of(ppn, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D));

  // VS leaf moves to another GPA with A and D already set
  compare_fail_case("VS leaf", 1, make_vreq(1, gi, n.va + 64'h50, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE), n.vs_slot,
                    pte_of(new_gpa >> 12, LEAF_RWX), (64'h77_4321 << 12) | 64'h50);

  // Final G leaf moves to another host page, still clean
  compare_fail_case("final G leaf", 2, make_vreq(2, gi, m.va + 64'h58, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE), m.g_slot,
                    pte_of(64'h12_3456, PTE_V | PTE_R | PTE_W | PTE_U), (64'h12_3456 << 12) | 64'h58);
  expect_pte("final G leaf after the retry", "compare_fail_g_leaf", m.g_slot,
             pte_of(64'h12_3456, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D));
endtask

// SLVERR or DECERR on an AtomicCompare is an access fault of the request's own kind

task automatic atomic_error_case(string what, int c, ist_core_req_t r, longint unsigned slot, int cause);
  ist_core_rsp_t   rsp;
  longint unsigned original_pte;
  original_pte = ist_mem_peek(slot);
  for (int round = 0; round < 2; round++) begin
    run_alone(c, r, rsp);
    check_fault($sformatf("%s, round %0d", what, round), "atomic_error_fault", rsp, cause);
    check_rsp($sformatf("%s against the model, round %0d", what, round), "atomic_error_model", rsp, expected_result);
    require(atomics_on(slot, atomic_mark) == 1, $sformatf("%s: one AtomicCompare per walk, round %0d", what, round),
            "atomic_error_one_per_walk");
  end
  expect_pte($sformatf("%s: PTE not written", what), "atomic_error_pte", slot, original_pte);
endtask

task automatic test_svadu_atomic_error(logic [1:0] resp);
  int           gi[2];
  page_t        p[3];
  nested_page_t n[2];
  svadu_setup();
  gi[0] = new_guest(3, 3, 61, 9);
  gi[1] = new_guest(3, 3, 62, 9);
  for (int i = 0; i < 3; i++) p[i] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  n[0] = nested_page(gi[0], PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF);
  n[1] = nested_page(gi[1], LEAF_RWX, G_LEAF);
  clear_bits(n[1].table_g_slot, PTE_A);

  // R beat, B response, both
  u_axi.set_atomic_error(p[0].slot, int'(resp), 1);
  u_axi.set_atomic_error(p[1].slot, int'(resp), 2);
  u_axi.set_atomic_error(p[2].slot, int'(resp), 3);
  u_axi.set_atomic_error(n[0].vs_slot, int'(resp), 1);
  u_axi.set_atomic_error(n[1].table_g_slot, int'(resp), 2);
  start_block();

  atomic_error_case("V=0 load, error on R", 0, svadu_req(0, p[0].va, ACC_LOAD, ST_GUEST | ST_ADUE), p[0].slot, 5);
  atomic_error_case("V=0 store, error on B", 0, svadu_req(0, p[1].va, ACC_STORE, ST_GUEST | ST_ADUE), p[1].slot, 7);
  atomic_error_case("V=0 fetch, error on both", 1, svadu_req(1, p[2].va, ACC_FETCH, ST_GUEST | ST_ADUE), p[2].slot, 1);
  atomic_error_case("VS leaf store", 2, make_vreq(2, gi[0], n[0].va, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE), n[0].vs_slot,
                    7);
  atomic_error_case("G leaf of a VS table page, fetch", 3, make_vreq(3, gi[1], n[1].va, ACC_FETCH, PRIV_S,
                                                                     ST_GUEST | ST_ADUE), n[1].table_g_slot, 1);
endtask

// Page tables in memory without atomics: reads work, updates are access faults

task automatic test_svadu_no_atomic_region();
  longint unsigned root;
  int              gi;
  page_t           p[2];
  nested_page_t    n[2];
  ist_core_rsp_t   rsp;
  svadu_setup();
  ist_pt_set_pool(64'h80_0000_0000, 64'h80_1000_0000);
  root = ist_pt_alloc(cycle);
  core_cfg[0].satp = satp_of(SV39, 1, root);
  p[0] = map_page(root, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, 0);
  p[1] = map_page(root, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  gi = new_guest(3, 3, 71, 2);
  n[0] = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF);
  n[1] = nested_page(gi, LEAF_RWX, G_LEAF & ~PTE_A);
  require(root >= 64'h80_0000_0000 && n[0].vs_slot >= 64'h80_0000_0000 && n[1].g_slot >= 64'h80_0000_0000 &&
          n[1].g_slot < 64'hc0_0000_0000, "setup: page tables in memory without atomics", "no_atomic_setup");
  start_block();

  run_alone(0, svadu_req(0, p[0].va, ACC_LOAD, ST_GUEST | ST_ADUE), rsp);
  check_rsp("load with A set", "no_atomic_load", rsp, expected_result);
  require(!rsp.fault, "load with A set is answered", "no_atomic_load_answered");
  run_alone(0, svadu_req(0, p[0].va, ACC_STORE, ST_GUEST | ST_ADUE), rsp);
  check_fault("store with D clear", "no_atomic_store", rsp, 7);
  run_alone(0, svadu_req(0, p[1].va, ACC_FETCH, ST_GUEST | ST_ADUE), rsp);
  check_fault("fetch with A clear", "no_atomic_fetch", rsp, 1);
  run_alone(1, make_vreq(1, gi, n[0].va, ACC_LOAD, PRIV_S, ST_GUEST | ST_ADUE), rsp);
  check_fault("VS leaf with A clear", "no_atomic_vs_leaf", rsp, 5);
  run_alone(1, make_vreq(1, gi, n[1].va, ACC_STORE, PRIV_S, ST_GUEST | ST_ADUE), rsp);
  check_fault("final G leaf with A clear", "no_atomic_g_leaf", rsp, 7);
  require(u_axi.aw_beats == 0 && u_axi.w_beats == 0, "no AW or W transfer for PTEs without atomics",
          "no_atomic_writes");
  expect_pte("V=0 leaf unchanged", "no_atomic_v0_leaf", p[1].slot, p[1].pte);
endtask

// ADUE clear: Svade in every stage, and no write at all

task automatic test_svadu_off();
  int              gi;
  page_t           p[2];
  nested_page_t    n[3];
  ist_core_rsp_t   rsp;
  svadu_setup();
  ad_writes_allowed = 1'b0;
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].status = ST_GUEST;
  gi = new_guest(3, 3, 81, 3);
  p[0] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X, 0);
  p[1] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, 0);
  n[0] = nested_page(gi, PTE_V | PTE_R | PTE_W | PTE_X, G_LEAF);
  n[1] = nested_page(gi, LEAF_RWX, G_LEAF & ~PTE_D);
  n[2] = nested_page(new_guest(3, 3, 82, 3), LEAF_RWX, G_LEAF);
  clear_bits(n[2].table_g_slot, PTE_A);
  start_block();

  run_alone(0, svadu_req(0, p[0].va, ACC_LOAD, ST_GUEST), rsp);
  check_fault("V=0 A clear", "svadu_off_v0_a", rsp, 13);
  run_alone(0, svadu_req(0, p[1].va, ACC_STORE, ST_GUEST), rsp);
  check_fault("V=0 D clear", "svadu_off_v0_d", rsp, 15);
  run_alone(1, make_vreq(1, gi, n[0].va, ACC_FETCH, PRIV_S, ST_GUEST), rsp);
  check_fault("VS leaf A clear", "svadu_off_vs_a", rsp, 12);
  run_alone(1, make_vreq(1, gi, n[1].va, ACC_STORE, PRIV_S, ST_GUEST), rsp);
  check_fault("final G leaf D clear", "svadu_off_g_d", rsp, 23, n[1].gpa);
  run_alone(2, make_vreq(2, n[2].guest, n[2].va, ACC_LOAD, PRIV_S, ST_GUEST), rsp);
  check_fault("table page G leaf A clear", "svadu_off_table_g_a", rsp, 21, n[2].pte_gpa, 1, 0);

  // Random traffic over clean pages
  for (int i = 0; i < 16; i++) begin
    page_t q;
    q = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | (random_range(1) ? PTE_A : 0), 0);
    for (int c = 0; c < 4; c++) give_page(c, q);
  end
  for (int i = 0; i < 8; i++) begin
    int page;
    page = map_guest_page(gi, SZ_4K, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | (random_range(1) ? PTE_A : 0),
                          G_LEAF & ~(random_range(1) ? PTE_D : 0));
    for (int c = 4; c < NUM_CORES; c++) give_guest_page(c, page);
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO;
    core_cfg[c].virt_pct = 100;
  end
  traffic_full(1'b1);
  tick(3000);
  settle();
  require(total_cause(13) + total_cause(15) + total_cause(12) > 20, "Svade page faults in random traffic",
          "svadu_off_page_faults");
  require(total_cause(23) > 0, "Svade guest-page faults in random traffic", "svadu_off_guest_faults");
  require(u_axi.aw_beats == 0 && u_axi.w_beats == 0, "no AW or W transfer with ADUE clear", "svadu_off_writes");

  // menvcfg.ADUE alone: the G stage is updated, the VS stage still faults
  ad_writes_allowed = 1'b1;
  run_alone(3, make_vreq(3, gi, n[0].va, ACC_LOAD, PRIV_S, ST_GUEST | ST_M_ADUE), rsp);
  check_fault("menvcfg.ADUE only, VS leaf A clear", "menvcfg_vs_a", rsp, 13);
  run_alone(3, make_vreq(3, gi, n[1].va, ACC_STORE, PRIV_S, ST_GUEST | ST_M_ADUE), rsp);
  check_rsp("menvcfg.ADUE only, final G leaf D clear", "menvcfg_g_d", rsp, expected_result);
  check_updates("menvcfg.ADUE only, final G leaf D clear", "menvcfg_g_d_updates");
  require(!rsp.fault && expected_updates.size() == 1, "menvcfg.ADUE only: the final G leaf gets D", "menvcfg_g_d_set");
endtask

// Two-stage random traffic with updates on, PTE changes, stores between read and compare, fences

function automatic longint unsigned svadu_flags();
  longint unsigned f;
  f = PTE_V | PTE_R;
  if (random_range(3) != 0) f |= PTE_W;
  if (random_range(1) == 1) f |= PTE_X;
  if (random_range(3) == 0) f |= PTE_U;
  if (random_range(3) == 0) f |= PTE_G;
  if (random_range(1) == 1) f |= PTE_A;
  if (random_range(1) == 1) f |= PTE_D;
  if (random_range(31) == 0) f &= ~PTE_V;
  return f;
endfunction

function automatic longint unsigned svadu_g_flags();
  longint unsigned f;
  f = G_LEAF;
  if (random_range(2) == 0) f &= ~PTE_A;
  if (random_range(1) == 0) f &= ~PTE_D;
  if (random_range(7) == 0) f &= ~PTE_W;
  if (random_range(7) == 0) f &= ~PTE_X;
  return f;
endfunction

// Host addresses of a guest page's leaves
function automatic void guest_leaf_slots(int page, int piece, bit vs_side, ref longint unsigned slots[$]);
  guest_page_t pg;
  guest_t      g;
  int          count;
  pg = guest_pages[page];
  g  = guests[pg.guest];
  slots.delete();
  if (vs_side) begin
    count = pg.vs_size == SZ_64K ? 16 : 1;
    for (int j = 0; j < count; j++)
    slots.push_back(ist_vpt_slot(g.vroot, g.vlevels, g.groot, g.glevels, pg.va + 64'(j) * 4096, level_of(pg.vs_size),
                                 cycle));
  end else begin
    longint unsigned gpage;
    gpage = pieces[piece].gpa & ~(span_of(pg.g_size) - 1);
    count = pg.g_size == SZ_64K ? 16 : 1;
    for (int j = 0; j < count; j++)
    slots.push_back(ist_gpt_slot(g.groot, g.glevels, gpage + 64'(j) * 4096, level_of(pg.g_size), cycle));
  end
endfunction

// Rewrite one guest leaf, or arm a store that lands just original_pte its next AtomicCompare
task automatic svadu_change_leaf();
  int              k;
  piece_t          pc;
  guest_page_t     pg;
  guest_t          g;
  bit              vs_side;
  longint unsigned slots[$];
  longint unsigned pte;
  k = random_range(pieces.size() - 1);
  pc = pieces[k];
  pg = guest_pages[pc.page];
  g  = guests[pg.guest];
  vs_side = g.glevels == 0 || (g.vlevels != 0 && random_range(1) == 1);
  guest_leaf_slots(pc.page, k, vs_side, slots);
  pte = ist_mem_peek(slots[0]);
  foreach (slots[i]) pte_rewritten[slots[i]] = 1'b1;
  if (random_range(2) == 0) begin
    // Another agent sets A and D, or clears the leaf's X
    u_axi.store_before_atomic[slots[0]] = random_range(1) ? pte | PTE_A | PTE_D : pte & ~PTE_X;
    return;
  end
  pte = (pte & ~64'hdf) | ((vs_side ? svadu_flags() : svadu_g_flags()) & 64'hdf);
  foreach (slots[i]) ist_mem_write(slots[i], pte, cycle);

  // +no_leaf_fences leaves the rewrites unfenced, to look at updates without fence traffic
  if (random_range(9) < 3 || $test$plusargs("no_leaf_fences")) return;
  for (int c = 0; c < NUM_CORES; c++) begin
    bit uses;
    uses = 1'b0;
    foreach (guest_pieces[c][i]) if (guest_pieces[c][i].hgatp == g.hgatp && guest_pieces[c][i].vsatp == g.vsatp) uses = 1'b1;
    if (!uses) continue;
    if (vs_side) directed_fence[c].push_back(make_hfence(FI_HFENCE_VVMA, 1'b0, 0, 1'b0, 0, 1'b1, g.vmid));
    else directed_fence[c].push_back(make_hfence(FI_HFENCE_GVMA, 1'b0, 0, 1'b0, 0, 1'b1, g.vmid));
  end
endtask

// Every AtomicCompare sets A, or A and D, on a value that memory held
function automatic void check_atomic_log();
  int unsigned failed_compares;
  int unsigned d_sets;
  failed_compares = 0;
  d_sets = 0;
  foreach (u_axi.atomics[i]) begin
    axi_atomic_t a;
    longint unsigned    bits;
    a = u_axi.atomics[i];
    bits = a.swap ^ a.compare;
    checked++;
    if ((a.swap & ~a.compare) != bits || (bits & ~(PTE_A | PTE_D)) != 0 || (a.swap & PTE_A) == 0 || bits == 0)
      tb_error($sformatf("AtomicCompare at %h: compare %h swap %h does not only set A or D", a.addr, a.compare,
                         a.swap), "atomic_sets_only_ad");
    if (!ist_mem_held(a.addr, a.compare, a.aw_cycle))
      tb_error($sformatf("AtomicCompare at %h compares %h, which memory never held", a.addr, a.compare),
               "atomic_compare_held");
    if (!a.written && a.rresp == 0 && a.bresp == 0) failed_compares++;
    if ((bits & PTE_D) != 0) d_sets++;
  end
  require(u_axi.atomics.size() > 100, $sformatf("AtomicCompares in random traffic (%0d)", u_axi.atomics.size()),
          "atomic_random_count");
  require(d_sets > 10, "AtomicCompares that set D", "atomic_random_d");
  require(failed_compares > 0, "AtomicCompares that failed their compare", "atomic_random_failed");
endfunction

// A cached NAPOT leaf answers for all sixteen 4 KiB regions, so the update may have gone to
// any of the aliases
function automatic bit napot_alias_updated(longint unsigned addr, longint unsigned old_pte, longint unsigned new_pte);
  longint unsigned bits;
  if ((old_pte & PTE_N) == 0) return 1'b0;
  bits = new_pte & ~old_pte;
  for (int j = 0; j < 16; j++) begin
    longint unsigned alias_pte;
    alias_pte = ist_mem_peek((addr & ~64'h7f) + 64'(j) * 8);
    if ((alias_pte & PTE_N) != 0 && (alias_pte & bits) == bits) return 1'b1;
  end
  return 1'b0;
endfunction

// An answer that needed A or D finds them in memory, unless the testbench rewrote the PTE
function automatic void check_answers_updated();
  string       missing;
  int unsigned needed;
  needed = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (rsp_log[c][i]) begin
      rsp_log_t     e;
      full_result_t m;
      bit           touched;
      e = rsp_log[c][i];
      if (e.rsp.fault || e.req.priv == PRIV_M) continue;
      m = model_now(c, e.req);
      if (m.fault || m.pa != e.rsp.pa) continue;
      touched = 1'b0;
      missing = "";
      for (int k = 0; k < ist_model_ad_count(); k++) begin
        longint unsigned addr;
        longint unsigned old_pte;
        longint unsigned new_pte;
        ist_model_ad_fields(k, addr, old_pte, new_pte);
        if (pte_rewritten.exists(addr) || napot_alias_updated(addr, old_pte, new_pte)) touched = 1'b1;
        missing = {missing, $sformatf(" %h: %h -> %h", addr, old_pte, new_pte)};
      end
      checked++;
      if (ist_model_ad_count() > 0 && !touched) begin
        needed++;
        if (needed <= 5)
          tb_error($sformatf("core %0d va %h %s V=%0d status %h answered at %0d, but memory still lacks%s", c, e.req.va,
                             e.req.access.name(), e.req.virt, e.req.status, e.answer, missing), "answer_ad_missing");
      end
    end
  end
  if (needed > 5) tb_error($sformatf("%0d answers in all lack their A/D updates in memory", needed),
                           "answer_ad_missing");
endfunction

// b_delay_max holds each B response back by up to that many cycles after its R beat
task automatic test_svadu_two_stage_random(int b_delay_max = 0);
  int group[$];
  int unsigned answers_floor;
  svadu_setup();
  group.push_back(new_guest(3, 3, 1, 1));
  group.push_back(new_guest(4, 4, 14'h2abc, 5));
  group.push_back(new_guest(3, 4, 14'h3fff, 1));
  group.push_back(new_guest(BARE, 3, 1, 0, 0));
  group.push_back(new_guest(3, BARE, 2, 9));
  foreach (group[i]) begin
    guest_t g;
    g = guests[group[i]];
    for (int n = 0; n < 20; n++) begin
      ist_size_e vs_size;
      ist_size_e g_size;
      int        page;
      vs_size = g.vlevels == 0 ? SZ_4K : random_guest_size(g.vlevels);
      if (vs_size == SZ_512G && g.glevels == 3) vs_size = SZ_1G;
      g_size = g.glevels == 0 ? SZ_4K : random_guest_size(g.glevels);
      page = map_guest_page(group[i], vs_size, g_size, svadu_flags(), svadu_g_flags(), random_range(2),
                            random_range(2));
      for (int c = 0; c < NUM_CORES; c++) if ((c + 5 - i) % 5 < 3) give_guest_page(c, page);

      // Some VS table pages start with A and D clear in their G leaves
      if (g.vlevels != 0 && g.glevels != 0 && random_range(3) == 0)
        clear_bits(table_g_slot_at(group[i], guest_pages[page].va, level_of(guest_pages[page].vs_size)),
                   PTE_A | PTE_D);
    end
  end
  for (int r = 0; r < 2; r++) begin
    for (int n = 0; n < 16; n++) begin
      page_t p;
      p = map_page(r == 0 ? root39 : root48, r == 0 ? 3 : 4, random_size(r == 0 ? 3 : 4), svadu_flags(),
                   random_range(2));
      for (int c = r * 4; c < r * 4 + 4; c++) give_page(c, p);
    end
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO | MIX_HLVX;
    core_cfg[c].user_pct = 20;
    core_cfg[c].machine_pct = 3;
    core_cfg[c].status_random = ST_SUM | ST_MXR | ST_VSUM | ST_VMXR | (c >= 6 ? ST_H_ADUE : 8'h0);
    core_cfg[c].rate = random_range(90, 20);
    core_cfg[c].virt_pct = 60;
    core_cfg[c].fence_rate = 15;
    core_cfg[c].fence_mix = 8'hff;
  end
  start_block();
  u_axi.b_delay_max = b_delay_max;
  traffic_full(1'b1);

  // Floor: the walks of two_stage_random (9.1 PTE reads of 41 cycles) plus one
  // AtomicCompare each, as an allowance for the A/D updates of clean PTEs, with no hit
  // credit, shared 60 to 40 between V=1 and V=0
  answers_floor = answer_floor(0.6 * 12.8 + 0.4 * 3.5 + 1.0, 0.0, 20000);
  for (int t = 0; t < 100; t++) begin
    tick(200);
    svadu_change_leaf();
  end
  settle();

  require(virt_responses(1) >= answers_floor * 6 / 10, $sformatf("V=1 responses (%0d, floor %0d)", virt_responses(1),
                                                              answers_floor * 6 / 10), "svadu_random_v1_floor");
  require(virt_responses(0) >= answers_floor * 4 / 10, $sformatf("V=0 responses (%0d, floor %0d)", virt_responses(0),
                                                              answers_floor * 4 / 10), "svadu_random_v0_floor");
  check_atomic_log();
  check_answers_updated();
  if (b_delay_max > 0) require(u_axi.b_after_r > 0, $sformatf("B responses after their R beats (%0d)", u_axi.b_after_r),
                               "svadu_random_b_late");
endtask

// Native build: random traffic over clean pages with ADUE set, and never an AW or W transfer

task automatic test_no_aw_native();
  int unsigned answers_floor;
  if (ist_cfg_pkg::FULL_BUILD) tb_error("this test needs the native build (rtl/ist_native.f)", "needs_native_build");
  setup_tables();
  for (int i = 0; i < 48; i++) begin
    page_t p;
    int    r;
    r = i % 2;
    p = map_page(r == 0 ? root39 : root48, r == 0 ? 3 : 4, random_size(r == 0 ? 3 : 4), svadu_flags(), 0);
    for (int c = r * 4; c < r * 4 + 4; c++) give_page(c, p);
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO;
    core_cfg[c].status = ST_PBMTE | ST_ADUE;
    core_cfg[c].status_random = ST_SUM | ST_MXR;
    core_cfg[c].fence_rate = 10;
    core_cfg[c].fence_mix = 1 << FI_SFENCE_VMA;
  end
  u_axi.ready_pct = 70;
  u_axi.extra_delay_max = 20;
  start_block();
  traffic(1'b1);

  // Floor: most requests fault on a clear A or D bit and walk again. Sv39 and Sv48 tables
  // read in full (3.5 reads a walk) at 40 + 20 / 2 cycles plus the AR wait at 70% ready,
  // with no hit credit, give about 1,780 walks in 20,000 cycles, for a floor of 889.
  answers_floor = answer_floor(3.5, 0.0, 40 * 500);
  for (int t = 0; t < 40; t++) begin
    tick(500);
    rewrite_leaf(page_list[random_range(page_list.size() - 1)], pte_of(random_ppn(SZ_4K), svadu_flags()));
  end
  drain();

  $display("no_aw_native: %0d answers, floor %0d", total_responses(), answers_floor);
  require(total_responses() >= answers_floor, $sformatf("responses (%0d, floor %0d)", total_responses(), answers_floor),
          "no_aw_answer_floor");
  require(total_cause(12) + total_cause(13) + total_cause(15) > 50, "Svade page faults with ADUE set",
          "no_aw_svade_faults");
  require(u_axi.aw_beats == 0 && u_axi.w_beats == 0, "no AW or W transfer in the native build", "no_aw_writes");
endtask

// Core 0 stores to pages with D clear under ADUE while cores 1 to 7, in global mode,
// keep loading the same page and invalidating it between their loads with SINVAL.VMA,
// which does not hold back their requests. Each invalidation closes the walks of the
// page to merges. Each store must be answered within the answer bound, without a fault,
// and leave D set in its PTE.
task automatic test_svadu_store_under_loads();
  localparam int PAGES = 4;
  localparam int ASID = 5;
  page_t           p           [PAGES];
  int unsigned     fence_gap;
  int unsigned     load_rate;
  int unsigned     loads_before;
  int unsigned     fences_before;
  longint unsigned latency     [PAGES];
  svadu_setup();
  fence_gap = 4;
  load_rate = 60;
  void'($value$plusargs("fence_gap=%d", fence_gap));
  void'($value$plusargs("load_rate=%d", load_rate));
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, ASID, root39);
  for (int i = 0; i < PAGES; i++) p[i] = map_page(root39, 3, SZ_4K, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A, 0);
  for (int c = 1; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD;
    core_cfg[c].rate = load_rate;
    core_cfg[c].log_responses = 1'b0;
  end
  start_block();
  fence_all_cores();
  reg_write(REG_CTRL, 32'h1);

  // Loads start once global mode is in effect
`ifdef IST_NETLIST
  tb_error("this test waits on the global mode flop, which a netlist does not show", "needs_rtl");
`else
  for (int n = 0; n < 4000 && !u_dut.global_mode; n++) tick(1);
  require(u_dut.global_mode, "global mode in effect", "store_under_loads_global");
`endif

  loads_before = total_responses();
  fences_before = total_fences_done();
  for (int i = 0; i < PAGES; i++) begin
    ist_core_req_t   r;
    longint unsigned start;
    int              answers;
    for (int c = 1; c < NUM_CORES; c++) begin
      pages[c].delete();
      page_span[c].delete();
      give_page(c, p[i]);
    end
    traffic(1'b1);
    tick(300);

    rsp_log[0].delete();
    r = svadu_req(0, p[i].va + 64'h40, ACC_STORE, ST_GUEST | ST_ADUE);
    directed_req[0].push_back(r);
    start = cycle;
    while (rsp_log[0].size() == 0 && cycle - start < answer_bound + 1000) begin
      for (int c = 1; c < NUM_CORES; c++) begin
        if (fences_pending[c] == 0 && random_range(fence_gap - 1) == 0)
          directed_fence[c].push_back(make_fence(FI_SINVAL_VMA, 1, p[i].va, 1, ASID));
      end
      tick(1);
    end
    answers = rsp_log[0].size();
    latency[i] = answers > 0 ? rsp_log[0][0].answer - rsp_log[0][0].accept : cycle - start;
    $display("store to page %0d: %0d cycles, %0d reads of its leaf so far", i, latency[i], u_axi.reads_at(p[i].slot));
    checked++;
    if (answers == 0) begin
      tb_error($sformatf("store to page %0d not answered in %0d cycles", i, cycle - start), "store_under_loads_answer");
      break;
    end
    if (rsp_log[0][0].rsp.fault)
      tb_error($sformatf("store to page %0d faulted with cause %0d", i, rsp_log[0][0].rsp.cause),
               "store_under_loads_fault");
    expect_pte($sformatf("store to page %0d", i), "store_under_loads_pte", p[i].slot, p[i].pte | PTE_D);
    drain();
  end

  // The loads must have kept walking the pages while the stores waited
  $display("store under loads: %0d load answers, %0d fences", total_responses() - loads_before,
           total_fences_done() - fences_before);
  require(total_responses() - loads_before > 200, "loads answered under the stores", "store_under_loads_loads");
  require(total_fences_done() - fences_before > 50, "page fences between the loads", "store_under_loads_fences");
endtask

endclass
