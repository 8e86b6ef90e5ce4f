// Tests of the full build

localparam logic [7:0] ST_VSUM = 8'h20;
localparam logic [7:0] ST_VMXR = 8'h10;
localparam logic [7:0] ST_H_PBMTE = 8'h04;
localparam logic [7:0] ST_GUEST = ST_PBMTE | ST_H_PBMTE;
localparam longint unsigned G_LEAF = PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D;
localparam longint unsigned GUEST_POOL = 64'h1c0_0000_0000;
localparam int BARE = 0;

typedef struct {
  int              vlevels;   // 0 for vsatp Bare
  int              glevels;   // 0 for hgatp Bare
  longint unsigned vroot;     // a GPA, or an HPA under hgatp Bare
  longint unsigned groot;
  longint unsigned vsatp;
  longint unsigned hgatp;
  int              vmid;
  int              asid;
  longint unsigned next_gpa;
  longint unsigned gpa_limit;
} guest_t;

typedef struct {
  int              guest;
  longint unsigned va;
  longint unsigned gpa;       // base of the guest physical range that the VS leaf maps
  ist_size_e       vs_size;
  ist_size_e       g_size;
  longint unsigned vs_pte;
  int              first_piece;
  int              pieces;
} guest_page_t;

// One G leaf of a guest page and the VA range that it serves
typedef struct {
  int              page;
  longint unsigned va;
  longint unsigned span;
  longint unsigned gpa;
  longint unsigned g_pte;
} piece_t;

typedef struct {
  int              fault;
  int              cause;
  longint unsigned pa;
  int              size;
  int              pbmt;
  longint unsigned gpa;
  int              implicit_access;
  int              implicit_write;
} full_result_t;

guest_t guests[$];
guest_page_t guest_pages[$];
piece_t pieces[$];
bit ad_writes_allowed;
bit ad_write_seen;

// The first full build treats ADUE as clear, so the AXI write channels must stay idle
always @(posedge clk) begin
  if (rst_n && (axi_awvalid || axi_wvalid) && !ad_writes_allowed && !ad_write_seen) begin
    ad_write_seen = 1'b1;
    tb_error($sformatf("AXI write (awaddr %h) while ADUE is clear", axi_awaddr), "axi_write_without_adue");
  end
end

class ist_tb_tests_full extends ist_tb_tests_bcast;

// Guests and their page tables

function automatic int mode_of(int levels);
  return levels == 3 ? SV39 : levels == 4 ? SV48 : 0;
endfunction

function automatic int new_guest(int vlevels, int glevels, int vmid, int asid, int share_g = -1);
  guest_t g;
  g.vlevels = vlevels;
  g.glevels = glevels;
  g.vmid = vmid;
  g.asid = asid;
  if (share_g >= 0) g.groot = guests[share_g].groot;
  else if (glevels != 0) g.groot = ist_pt_alloc_root(1, cycle);
  else g.groot = 0;
  g.hgatp = (longint'(mode_of(glevels)) << 60) | (longint'(vmid) << 44) | (glevels != 0 ? g.groot >> 12 : 0);
  g.vroot = vlevels != 0 ? ist_guest_alloc(g.groot, glevels, cycle) : 0;
  g.vsatp = vlevels != 0 ? satp_of(mode_of(vlevels), asid, g.vroot) : 0;

  // A guest that shares another's G-stage tables takes its GPAs from a range of its own
  case (glevels)
    3: begin
      g.next_gpa  = share_g >= 0 ? 64'h100_0000_0000 : 64'h40_0000_0000;
      g.gpa_limit = share_g >= 0 ? GUEST_POOL : 64'h100_0000_0000;
    end
    4: begin
      g.next_gpa  = share_g >= 0 ? 64'h3_0000_0000_0000 : (vmid % 2 == 1) ? 64'h2_0000_0000_0000 : 64'h400_0000_0000;
      g.gpa_limit = share_g >= 0 ? 64'h3_f000_0000_0000 : 64'h3_0000_0000_0000;
    end
    default: begin
      g.next_gpa  = 64'h40_0000_0000;
      g.gpa_limit = 64'h80_0000_0000_0000;
    end
  endcase
  guests.push_back(g);
  return guests.size() - 1;
endfunction

function automatic longint unsigned alloc_gpa(int gi, longint unsigned span);
  longint unsigned gpa;
  gpa = (guests[gi].next_gpa + span - 1) & ~(span - 1);
  if (gpa + span > guests[gi].gpa_limit) begin
    tb_error($sformatf("guest %0d: guest physical space exhausted", gi), "gpa_exhausted");
    return gpa;
  end
  guests[gi].next_gpa = gpa + span;
  return gpa;
endfunction

function automatic ist_size_e max_size(int levels);
  return levels == 4 ? SZ_512G : SZ_1G;
endfunction

// G leaf of one G page; a NAPOT leaf fills all sixteen slots
function automatic void g_write(int gi, longint unsigned gpage, ist_size_e size, longint unsigned pte);
  guest_t g;
  g = guests[gi];
  if (size == SZ_64K) begin
    for (int j = 0; j < 16; j++) void'(ist_gpt_map(g.groot, g.glevels, gpage + 64'(j) * 4096, 0, pte, cycle));
  end else begin
    void'(ist_gpt_map(g.groot, g.glevels, gpage, level_of(size), pte, cycle));
  end
endfunction

function automatic longint unsigned g_pte_of(ist_size_e size, longint unsigned flags, int pbmt);
  return pte_of(random_ppn(size), flags) | (longint'(pbmt) << 61) | (size == SZ_64K ? PTE_N : 0);
endfunction

function automatic void vs_write(int gi, longint unsigned va, ist_size_e size, longint unsigned pte);
  guest_t g;
  g = guests[gi];
  if (size == SZ_64K) begin
    for (int j = 0; j < 16; j++)
    void'(ist_vpt_map(g.vroot, g.vlevels, g.groot, g.glevels, va + 64'(j) * 4096, 0, pte, cycle));
  end else begin
    void'(ist_vpt_map(g.vroot, g.vlevels, g.groot, g.glevels, va, level_of(size), pte, cycle));
  end
endfunction

function automatic longint unsigned vs_pte_of(longint unsigned gpa, ist_size_e size, longint unsigned flags, int pbmt);
  return pte_of((gpa >> 12) | (size == SZ_64K ? 64'h8 : 64'h0), flags) | (longint'(pbmt) << 61) |
      (size == SZ_64K ? PTE_N : 0);
endfunction

function automatic void add_piece(int page, longint unsigned va, longint unsigned span, longint unsigned gpa,
                                  longint unsigned g_pte);
  piece_t p;
  p.page = page;
  p.va = va;
  p.span = span;
  p.gpa = gpa;
  p.g_pte = g_pte;
  pieces.push_back(p);
endfunction

// A guest page: a VS leaf of vs_size over G leaves of g_size. When the G pages are
// smaller, at most max_pieces of them are mapped, spread over the VS page.
function automatic int map_guest_page(int gi, ist_size_e vs_size, ist_size_e g_size, longint unsigned vflags,
                                      longint unsigned gflags, int vpbmt = 0, int gpbmt = 0, int max_pieces = 4,
                                      longint unsigned va_hint = 0);
  guest_page_t     pg;
  guest_t          g;
  longint unsigned vspan;
  longint unsigned gspan;
  int              index;
  g = guests[gi];
  index = guest_pages.size();
  pg.guest = gi;
  pg.vs_size = vs_size;
  pg.g_size = g_size;
  pg.first_piece = pieces.size();
  vspan = span_of(vs_size);
  gspan = span_of(g_size);

  if (g.vlevels == 0) begin
    // vsatp Bare: the VA is the GPA
    pg.gpa = alloc_gpa(gi, gspan);
    pg.va = pg.gpa;
    pg.vs_size = g_size;
    pg.vs_pte = 0;
    add_piece(index, pg.va, gspan, pg.gpa, g_pte_of(g_size, gflags, gpbmt));
    g_write(gi, pg.gpa, g_size, pieces[$].g_pte);
  end else begin
    pg.va = va_hint != 0 ? va_hint : pick_va(g.vlevels, vs_size);
    pg.gpa = alloc_gpa(gi, vspan > gspan ? vspan : gspan);
    pg.vs_pte = vs_pte_of(pg.gpa, vs_size, vflags, vpbmt);
    vs_write(gi, pg.va, vs_size, pg.vs_pte);
    if (g.glevels == 0) begin
      add_piece(index, pg.va, vspan, pg.gpa, 0);
    end else if (gspan >= vspan) begin
      add_piece(index, pg.va, vspan, pg.gpa, g_pte_of(g_size, gflags, gpbmt));
      g_write(gi, pg.gpa, g_size, pieces[$].g_pte);
    end else begin
      longint unsigned count;
      count = vspan / gspan;
      if (count > max_pieces) count = max_pieces;
      for (longint unsigned k = 0; k < count; k++) begin
        longint unsigned offset;
        offset = (k * (vspan / count)) & ~(gspan - 1);
        add_piece(index, pg.va + offset, gspan, pg.gpa + offset, g_pte_of(g_size, gflags, gpbmt));
        g_write(gi, pg.gpa + offset, g_size, pieces[$].g_pte);
      end
    end
  end
  pg.pieces = pieces.size() - pg.first_piece;
  guest_pages.push_back(pg);
  return index;
endfunction

function automatic void give_guest_page(int c, int page);
  guest_page_t pg;
  guest_t      g;
  pg = guest_pages[page];
  g  = guests[pg.guest];
  for (int k = pg.first_piece; k < pg.first_piece + pg.pieces; k++) begin
    guest_piece_t gp;
    guest_gpa_t   target;
    gp.va = pieces[k].va;
    gp.span = pieces[k].span;
    gp.vsatp = g.vsatp;
    gp.hgatp = g.hgatp;
    guest_pieces[c].push_back(gp);
    target.gpa = pieces[k].gpa;
    target.span = pieces[k].span;
    target.vmid = g.vmid;
    if (g.glevels != 0) guest_gpas[c].push_back(target);
  end
endfunction

function automatic ist_core_req_t make_vreq(int c, int gi, longint unsigned va, ist_access_e access, ist_priv_e priv,
                                            logic [7:0] status);
  ist_core_req_t r;
  r = make_req(c, va, access, priv, status);
  r.virt = 1'b1;
  r.vsatp = guests[gi].vsatp;
  r.hgatp = guests[gi].hgatp;
  return r;
endfunction

function automatic void push_vreq(int c, int gi, longint unsigned va, ist_access_e access, ist_priv_e priv = PRIV_S,
                                  logic [7:0] status = ST_GUEST);
  directed_req[c].push_back(make_vreq(c, gi, va, access, priv, status));
endfunction

// Model's walk of memory a few cycles ahead, once PMP writes of this cycle are in effect
function automatic full_result_t model_now(int c, ist_core_req_t r);
  full_result_t m;
  ist_model_expect_full(c, r.va, int'(r.access), int'(r.priv), int'(r.virt), r.satp, r.vsatp, r.hgatp, int'(r.status),
                        cycle + 4, m.fault, m.cause, m.pa, m.size, m.pbmt, m.gpa, m.implicit_access, m.implicit_write);
  return m;
endfunction

function automatic ist_core_fence_t make_hfence(ist_fence_insn_e insn, bit has_addr, longint unsigned addr,
                                                bit has_asid, int asid, bit has_vmid, int vmid);
  ist_core_fence_t f;
  f = make_fence(insn, has_addr, addr, has_asid, asid);
  f.has_vmid = has_vmid;
  f.vmid = 14'(vmid);
  return f;
endfunction

function automatic void traffic_full(bit on);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].traffic = on && (pages[c].size() > 0 || guest_pieces[c].size() > 0);
    if (!on) core_cfg[c].fence_rate = 0;
  end
endfunction

function automatic int unsigned total_fences_done();
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) n += core_stats[c].fences_done;
  return n;
endfunction

// Wait until every core is idle, with traffic off. A hang is a stretch of limit cycles in
// which no request is answered and no fence completes. Queued fences can take far longer
// than that to drain, because every local fence of a guest sweeps the slices, and that
// wait is reported but is not a hang.
task automatic settle(int unsigned limit = 40000);
  int unsigned n;
  int unsigned quiet;
  int unsigned progress;
  int unsigned fences_before[NUM_CORES];
  traffic_full(1'b0);
  for (int c = 0; c < NUM_CORES; c++) fences_before[c] = core_stats[c].fences_done;
  n = 0;
  quiet = 0;
  progress = total_responses() + total_fences_done();
  while (!(all_idle() && all_fences_finished()) && quiet < limit) begin
    @(posedge clk);
    n++;
    if (total_responses() + total_fences_done() != progress) begin
      progress = total_responses() + total_fences_done();
      quiet = 0;
    end else begin
      quiet++;
    end
  end
  if (n > limit || !(all_idle() && all_fences_finished()))
    $display("settling took %0d cycles, %0d fences carried out meanwhile", n, total_fences_done() - fences_before.sum());
  if (!(all_idle() && all_fences_finished())) begin
    tb_error($sformatf("requests or fences still outstanding and nothing completed for %0d cycles", limit),
             "settle_timeout");
    for (int c = 0; c < NUM_CORES; c++) begin
      $write("core %0d: %0d requests outstanding, %0d fences pending, %0d directed requests waiting, ", c,
             outstanding[c], fences_pending[c] + directed_fence[c].size(), directed_req[c].size());
      $display("%0d fences done (%0d while settling, mean latency %0d)", core_stats[c].fences_done,
               core_stats[c].fences_done - fences_before[c],
               core_stats[c].fences_done ? core_stats[c].fence_latency_sum / core_stats[c].fences_done : 0);
    end
    dump_stuck();
  end
  tick(4);
endtask

task automatic full_setup();
  if (!ist_cfg_pkg::FULL_BUILD) tb_error("this test needs the full build (rtl/ist_full.f)", "needs_full_build");
  guests.delete();
  guest_pages.delete();
  pieces.delete();
  ad_writes_allowed = 1'b0;
  ad_write_seen = 1'b0;
  for (int c = 0; c < NUM_CORES; c++) begin
    guest_pieces[c].delete();
    guest_gpas[c].delete();
    core_cfg[c].status = ST_GUEST;
    core_cfg[c].log_responses = 1'b1;
    rsp_log[c].delete();
  end
  setup_tables();
endtask

// Guest-fault responses seen, by cause and implicit flag
function automatic int unsigned guest_faults_seen(int cause, bit implicit_access);
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++)
  foreach (rsp_log[c][i])
  if (rsp_log[c][i].rsp.fault && rsp_log[c][i].rsp.cause == cause &&
      rsp_log[c][i].rsp.implicit_access == implicit_access)
    n++;
  return n;
endfunction

function automatic int unsigned virt_responses(bit virt);
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) foreach (rsp_log[c][i]) if (rsp_log[c][i].req.virt == virt) n++;
  return n;
endfunction

// Successful V=1 responses for the pieces of one guest page
function automatic int unsigned page_successes(int page);
  guest_page_t pg;
  guest_t      g;
  int unsigned n;
  pg = guest_pages[page];
  g  = guests[pg.guest];
  n  = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (rsp_log[c][i]) begin
      rsp_log_t e;
      e = rsp_log[c][i];
      if (!e.req.virt || e.rsp.fault || e.req.vsatp != g.vsatp || e.req.hgatp != g.hgatp) continue;
      for (int k = pg.first_piece; k < pg.first_piece + pg.pieces; k++)
      if (e.req.va >= pieces[k].va && e.req.va - pieces[k].va < pieces[k].span) n++;
    end
  end
  return n;
endfunction

// Random guest leaves: mostly usable, sometimes without a permission or A or D
function automatic longint unsigned random_g_flags(bit always_ok);
  longint unsigned f;
  f = G_LEAF;
  if (always_ok) return f;
  if (random_range(5) == 0) f &= ~PTE_W;
  if (random_range(5) == 0) f &= ~PTE_X;
  if (random_range(7) == 0) f &= ~PTE_R;
  if (random_range(15) == 0) f &= ~PTE_U;
  if (random_range(15) == 0) f &= ~PTE_A;
  if (random_range(7) == 0) f &= ~PTE_D;
  if (random_range(31) == 0) f &= ~PTE_V;
  if ((f & PTE_R) == 0 && (f & PTE_W) != 0) f &= ~PTE_W;
  return f;
endfunction

function automatic ist_size_e random_guest_size(int levels);
  if (levels == 0) return SZ_4K;
  return random_size(levels);
endfunction

// Tests

task automatic test_two_stage_smoke();
  int gi;
  int page;
  full_setup();
  gi = new_guest(3, 3, 5, 7);
  for (int i = 0; i < 16; i++) begin
    page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
    give_guest_page(0, page);
  end

  // Held from before initialization ends, so it must go in the first ready cycle
  push_vreq(0, gi, guest_pieces[0][0].va, ACC_LOAD);
  start_block();
  tick(2);
  require(core_stats[0].first_cycle_accepts == 1, "V=1 request in the first cycle after initialization",
          "v1_first_cycle_accept");
  core_cfg[0].rate = 30;
  traffic_full(1'b1);
  tick(3000);
  settle();
  require(core_stats[0].responses > 200, "V=1 smoke traffic answered", "v1_smoke_answers");
  require(core_stats[0].hits > 0, "V=1 L1 hits seen", "v1_smoke_l1_hits");
  require(core_stats[0].faults == 0, "no faults on fully mapped guest pages", "v1_smoke_no_faults");
endtask

// Every pair of VS-stage and G-stage page sizes, and each stage alone
task automatic test_two_stage_sizes();
  int group[$];
  int page;
  full_setup();

  // Guests: both mode pairs, the crossed pairs, and each stage Bare
  group.push_back(new_guest(3, 3, 1, 1));
  group.push_back(new_guest(4, 4, 14'h2001, 2));
  group.push_back(new_guest(3, 4, 14'h3fff, 3));
  group.push_back(new_guest(4, 3, 14'h0155, 4));
  group.push_back(new_guest(BARE, 3, 1, 0, 0));
  group.push_back(new_guest(BARE, 4, 14'h2001, 0, 1));
  group.push_back(new_guest(3, BARE, 6, 5));
  group.push_back(new_guest(4, BARE, 7, 6));

  foreach (group[i]) begin
    guest_t g;
    g = guests[group[i]];
    for (int s = 0; s <= 4; s++) begin
      if (g.vlevels == 0 && s != 0) continue;
      if (s == SZ_512G && g.vlevels != 4) continue;
      // GPA space of Sv39x4 holds no 512 GiB VS pages besides the pool
      if (s == SZ_512G && g.glevels == 3) continue;
      for (int gs = 0; gs <= 4; gs++) begin
        if (g.glevels == 0 && gs != 0) continue;
        if (gs == SZ_512G && g.glevels != 4) continue;
        page = map_guest_page(group[i], ist_size_e'(s), ist_size_e'(gs),
                              LEAF_RWX | (random_range(3) == 0 ? PTE_G : 0),
                              G_LEAF, random_range(2), random_range(2));
        give_guest_page(i, page);
        for (int k = guest_pages[page].first_piece; k < guest_pages[page].first_piece + guest_pages[page].pieces; k++)
        push_vreq(i, group[i], pieces[k].va + (rand64() & (pieces[k].span - 1) & ~64'h7), ACC_LOAD);
      end
    end
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO | MIX_HLVX;
    core_cfg[c].user_pct = 20;
    core_cfg[c].status_random = ST_SUM | ST_MXR | ST_VSUM | ST_VMXR;
    core_cfg[c].rate = 40;
  end
  start_block();
  traffic_full(1'b1);
  tick(8000);
  settle();

  foreach (guest_pages[p]) begin
    guest_page_t pg;
    pg = guest_pages[p];
    require(page_successes(p) > 0, $sformatf(
            "guest %0d VS size %0d over G size %0d translated", pg.guest, pg.vs_size, pg.g_size),
            "two_stage_size_pair");
  end
  for (int s = 0; s <= 4; s++) require(total_size(ist_size_e'(s)) > 0, $sformatf("effective size %0d seen", s),
                                       "two_stage_size_seen");
endtask

// One request with the outcome that its setup intends (cause 0 for a translation)
typedef struct {
  ist_core_req_t req;
  int            cause;
  int            implicit_access;
  string         what;
} fault_case_t;

// One crafted case per guest-page fault, then the same faults found on an L1 hit and on a slice hit
task automatic test_guest_faults();
  fault_case_t     cases[$];
  int              gi;
  int              root_less;
  int              bare_vs;
  int              wide;
  int              bare_g;
  int              pmp_guest;
  int              page;
  int              index;
  longint unsigned va;
  longint unsigned slot;
  longint unsigned table_gpa;
  full_setup();
  gi = new_guest(3, 3, 9, 4);

  // Final GPA and G leaf cases, one 1 GiB VS region each, so table pages are not shared
  index = 0;
  begin
    longint unsigned gflags[$];
    int              kind   [$];
    // kind 0 plain G leaf flags, 1 reserved bit, 2 PBMT 3, 3 bad NAPOT, 4 misaligned 2 MiB, 5 non-leaf A,
    // 6 unmapped, 7 GPA bit 41, 8 VS invalid over an unmapped GPA
    gflags = '{G_LEAF & ~PTE_U, PTE_V | PTE_R | PTE_U | PTE_A | PTE_D, PTE_V | PTE_X | PTE_U | PTE_A,
               PTE_V | PTE_R | PTE_U | PTE_A | PTE_D, G_LEAF & ~PTE_A, G_LEAF & ~PTE_D, G_LEAF, G_LEAF, G_LEAF,
               G_LEAF, G_LEAF, G_LEAF, G_LEAF, G_LEAF};
    kind = '{0, 0, 0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 8};
    foreach (kind[i]) begin
      longint unsigned gpa;
      longint unsigned vs_pte;
      va = canonical((64'(i) + 1) << 30 | 64'h5000, 3);
      gpa = alloc_gpa(gi, 64'h20_0000);
      vs_pte = pte_of(gpa >> 12 | 64'h5, LEAF_RWX);
      if (kind[i] == 7) vs_pte = pte_of((64'd1 << 29) | 64'h5, LEAF_RWX);
      if (kind[i] == 8) vs_pte = pte_of(gpa >> 12 | 64'h5, LEAF_RWX & ~PTE_V);
      void'(ist_vpt_map(guests[gi].vroot, 3, guests[gi].groot, 3, va, 0, vs_pte, cycle));
      case (kind[i])
        0: void'(ist_gpt_map(guests[gi].groot, 3, gpa + 64'h5000, 0, pte_of(64'h7770 + i, gflags[i]), cycle));
        1:
        void'(ist_gpt_map(guests[gi].groot, 3, gpa + 64'h5000, 0, pte_of(64'h7770 + i, G_LEAF) | (64'd1 << 60), cycle));
        2:
        void'(ist_gpt_map(guests[gi].groot, 3, gpa + 64'h5000, 0, pte_of(64'h7770 + i, G_LEAF) | (64'd3 << 61), cycle));
        3: void'(ist_gpt_map(guests[gi].groot, 3, gpa + 64'h5000, 0, pte_of(64'h7774, G_LEAF | PTE_N), cycle));
        4: void'(ist_gpt_map(guests[gi].groot, 3, gpa, 1, pte_of(64'h40001, G_LEAF), cycle));
        5:
        void'(ist_gpt_map(guests[gi].groot, 3, gpa, 1, pte_of(ist_pt_alloc(cycle) >> 12, PTE_V | PTE_A), cycle));
        default: ;
      endcase
      case (kind[i])
        0: begin
          case (i)
            0: begin
              cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "G leaf without U"});
              cases.push_back('{make_vreq(0, gi, va, ACC_FETCH, PRIV_S, ST_GUEST), 20, 0, "G leaf without U, fetch"});
            end
            1: begin
              cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_S, ST_GUEST), 23, 0, "read-only G leaf, store"});
              cases.push_back('{make_vreq(0, gi, va, ACC_AMO, PRIV_S, ST_GUEST), 23, 0, "read-only G leaf, AMO"});
              cases.push_back('{make_vreq(0, gi, va, ACC_FETCH, PRIV_S, ST_GUEST), 20, 0, "read-only G leaf, fetch"});
              cases.push_back('{make_vreq(0, gi, va, ACC_HLVX, PRIV_S, ST_GUEST), 21, 0, "read-only G leaf, HLVX"});
              cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 0, 0, "read-only G leaf, load"});
            end
            2: begin
              cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "execute-only G leaf"});
              cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST | ST_VMXR), 21, 0,
                                "execute-only G leaf, vsstatus.MXR"});
              cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST | ST_MXR), 0, 0,
                                "execute-only G leaf, mstatus.MXR"});
              cases.push_back('{make_vreq(0, gi, va, ACC_HLVX, PRIV_S, ST_GUEST), 0, 0, "execute-only G leaf, HLVX"});
            end
            3: begin
              cases.push_back('{make_vreq(0, gi, va, ACC_HLVX, PRIV_S, ST_GUEST), 21, 0, "G leaf without X, HLVX"});
              cases.push_back('{make_vreq(0, gi, va, ACC_FETCH, PRIV_S, ST_GUEST), 20, 0, "G leaf without X, fetch"});
            end
            4: cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "G leaf A clear"});
            default: begin
              cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_S, ST_GUEST), 23, 0, "G leaf D clear, store"});
              cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 0, 0, "G leaf D clear, load"});
            end
          endcase
        end
        1: cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "G leaf reserved bit"});
        2: cases.push_back('{make_vreq(0, gi, va, ACC_FETCH, PRIV_S, ST_GUEST), 20, 0, "G leaf PBMT 3"});
        3: cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_S, ST_GUEST), 23, 0, "G NAPOT leaf with bad PPN"});
        4: cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "misaligned G 2 MiB leaf"});
        5: cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "G non-leaf with A"});
        6: begin
          cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "final GPA unmapped, load"});
          cases.push_back('{make_vreq(0, gi, va, ACC_FETCH, PRIV_S, ST_GUEST), 20, 0, "final GPA unmapped, fetch"});
          cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_S, ST_GUEST), 23, 0, "final GPA unmapped, store"});
        end
        7: cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0, "GPA bit 41 under Sv39x4"});
        default:
        cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 13, 0, "VS fault ahead of the G-stage"});
      endcase
    end
  end

  // Implicit accesses: the G leaf of a VS table page
  for (int i = 0; i < 5; i++) begin
    int              level;
    longint unsigned gslot;
    va = canonical((64'(i) + 40) << 30 | 64'h3000, 3);
    page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 1, va);
    level = i == 1 ? 1 : 0;
    table_gpa = ist_vpt_table_gpa(guests[gi].vroot, 3, guests[gi].groot, 3, va, level);
    gslot = ist_gpt_slot(guests[gi].groot, 3, table_gpa, 0, cycle);
    case (i)
      0: begin
        ist_mem_write(gslot, 0, cycle);
        cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 1, "leaf table page unmapped, load"});
        cases.push_back('{make_vreq(0, gi, va, ACC_FETCH, PRIV_S, ST_GUEST), 20, 1, "leaf table page unmapped, fetch"});
        cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_U, ST_GUEST), 23, 1, "leaf table page unmapped, store"});
      end
      1: begin
        ist_mem_write(gslot, ist_mem_peek(gslot) & ~(PTE_R | PTE_W), cycle);
        cases.push_back('{make_vreq(0, gi, va, ACC_LOAD, PRIV_S, ST_GUEST), 21, 1, "level 1 table page not readable"});
        cases.push_back('{make_vreq(0, gi, va, ACC_AMO, PRIV_S, ST_GUEST | ST_MXR), 23, 1,
                          "level 1 table page not readable, MXR"});
      end
      2: begin
        ist_mem_write(gslot, ist_mem_peek(gslot) & ~PTE_U, cycle);
        cases.push_back('{make_vreq(0, gi, va, ACC_HLVX, PRIV_S, ST_GUEST), 21, 1, "leaf table page without U"});
      end
      3: begin
        ist_mem_write(gslot, ist_mem_peek(gslot) & ~PTE_A, cycle);
        cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_S, ST_GUEST), 23, 1, "leaf table page A clear"});
      end
      default: begin
        // A read-only table page is enough while nothing writes the VS-stage PTE
        ist_mem_write(gslot, ist_mem_peek(gslot) & ~(PTE_W | PTE_D), cycle);
        cases.push_back('{make_vreq(0, gi, va, ACC_STORE, PRIV_S, ST_GUEST), 0, 0, "read-only leaf table page"});
      end
    endcase
  end

  // A guest whose VS root page has no G-stage mapping
  root_less = new_guest(3, 3, 10, 4);
  guests[root_less].vsatp = satp_of(SV39, 4, 64'h3000_0000);
  cases.push_back('{make_vreq(0, root_less, 64'h1234_5000, ACC_LOAD, PRIV_S, ST_GUEST), 21, 1, "root table unmapped"});
  cases.push_back('{make_vreq(0, root_less, 64'h1234_5000, ACC_FETCH, PRIV_U, ST_GUEST), 20, 1,
                    "root table unmapped, fetch"});

  // vsatp Bare: the VA is the GPA and must fit Sv39x4 or Sv48x4
  bare_vs = new_guest(BARE, 3, 11, 0);
  page = map_guest_page(bare_vs, SZ_4K, SZ_4K, 0, PTE_V | PTE_R | PTE_U | PTE_A | PTE_D);
  cases.push_back('{make_vreq(0, bare_vs, guest_pages[page].va + 64'h18, ACC_STORE, PRIV_S, ST_GUEST), 23, 0,
                    "vsatp Bare, read-only G leaf"});
  cases.push_back('{make_vreq(0, bare_vs, 64'h200_0000_1010, ACC_LOAD, PRIV_S, ST_GUEST), 21, 0,
                    "vsatp Bare, GPA bit 41"});
  wide = new_guest(BARE, 4, 12, 0);
  void'(ist_gpt_map(guests[wide].groot, 4, 64'h2_0000_4000_0000, 2, pte_of(64'h4_0000, G_LEAF), cycle));
  cases.push_back('{make_vreq(0, wide, 64'h2_0000_4000_0ff8, ACC_FETCH, PRIV_U, ST_GUEST), 0, 0,
                    "Sv48x4 GPA bit 49"});
  cases.push_back('{make_vreq(0, wide, 64'h4_0000_4000_0ff8, ACC_FETCH, PRIV_U, ST_GUEST), 20, 0,
                    "Sv48x4 GPA bit 50"});

  // hgatp Bare: VS-stage faults are page faults
  bare_g = new_guest(3, BARE, 13, 4);
  cases.push_back('{make_vreq(0, bare_g, 64'h7777_7000, ACC_STORE, PRIV_S, ST_GUEST), 15, 0, "hgatp Bare, VS unmapped"});

  // PMP denies the G-stage root: an access fault without a GPA
  pmp_guest = new_guest(3, 3, 14, 4);
  pmp_set(0, 0, 8'h18, (guests[pmp_guest].groot >> 2) | 64'h7ff, 1'b0);
  pmp_set(0, 1, 8'h1f, (64'd1 << 54) - 1, 1'b0);
  cases.push_back('{make_vreq(0, pmp_guest, 64'h1000, ACC_LOAD, PRIV_S, ST_GUEST), 5, 0, "PMP denies the G root"});

  // The model must give each case its intended outcome
  foreach (cases[i]) begin
    full_result_t m;
    m = model_now(0, cases[i].req);
    require(cases[i].cause == 0 ? !m.fault : (m.fault && m.cause == cases[i].cause &&
                                             m.implicit_access == cases[i].implicit_access),
            $sformatf("setup of case '%s': model gives fault %0d cause %0d implicit %0d", cases[i].what, m.fault,
                      m.cause, m.implicit_access), "guest_fault_setup");
    directed_req[0].push_back(cases[i].req);
  end
  start_block();
  settle();

  // R7: a guest-page fault on a translation that a load or fetch has just cached
  begin
    int              r7;
    longint unsigned gpa;
    full_result_t    m;
    ist_core_req_t   first[$];
    ist_core_req_t   second[$];
    r7 = new_guest(3, 3, 15, 8);
    for (int i = 0; i < 4; i++) begin
      longint unsigned gflags;
      gflags = i % 2 == 0 ? PTE_V | PTE_R | PTE_X | PTE_U | PTE_A | PTE_D : PTE_V | PTE_R | PTE_U | PTE_A | PTE_D;
      page = map_guest_page(r7, i < 2 ? SZ_4K : SZ_2M, SZ_4K, LEAF_RWX, gflags, 0, 0, 2);
      va = pieces[guest_pages[page].first_piece + (i < 2 ? 0 : 1)].va + 64'h468;
      case (i % 2)
        // Load fills the DTLB, the store hits it; fetch fills the ITLB and the slice, the store hits the slice
        0: begin
          first.push_back(make_vreq(1, r7, va, ACC_LOAD, PRIV_S, ST_GUEST));
          second.push_back(make_vreq(1, r7, va, ACC_STORE, PRIV_S, ST_GUEST));
          first.push_back(make_vreq(2, r7, va, ACC_FETCH, PRIV_S, ST_GUEST));
          second.push_back(make_vreq(2, r7, va, ACC_STORE, PRIV_S, ST_GUEST));
        end
        // Load fills the DTLB, HLVX hits it; load fills the slice, the fetch misses its ITLB and hits the slice
        default: begin
          first.push_back(make_vreq(1, r7, va, ACC_LOAD, PRIV_S, ST_GUEST));
          second.push_back(make_vreq(1, r7, va, ACC_HLVX, PRIV_S, ST_GUEST));
          first.push_back(make_vreq(2, r7, va, ACC_LOAD, PRIV_S, ST_GUEST));
          second.push_back(make_vreq(2, r7, va, ACC_FETCH, PRIV_S, ST_GUEST));
        end
      endcase
    end
    foreach (first[i]) begin
      int c;
      c = i % 2 == 0 ? 1 : 2;
      m = model_now(c, second[i]);
      require(m.fault && m.cause >= 20 && m.implicit_access == 0, "R7 setup: the second access takes a guest-page fault",
              "r7_setup");
      directed_req[c].push_back(first[i]);
      settle();
      rsp_log[c].delete();
      directed_req[c].push_back(second[i]);
      settle();
      require(rsp_log[c].size() == 1, "R7: one response to the second access", "r7_one_response");
      if (rsp_log[c].size() == 1) begin
        ist_core_rsp_t rsp;
        rsp = rsp_log[c][0].rsp;
        checked++;
        if (!rsp.fault || rsp.cause != m.cause || rsp.gpa != m.gpa || rsp.implicit_access)
          tb_error($sformatf(
                   "R7 %s after %s on core %0d: cause %0d gpa %h, expected cause %0d gpa %h",
                   second[i].access.name(),
                   first[i].access.name(),
                   c,
                   rsp.cause,
                   rsp.gpa,
                   m.cause,
                   m.gpa
                   ), "r7_fault");
      end
    end
  end

  for (int cause = 20; cause <= 23; cause++) begin
    if (cause == 22) continue;
    for (int imp = 0; imp < 2; imp++)
    require(guest_faults_seen(cause, imp) > 0, $sformatf("guest-page fault cause %0d implicit %0d seen", cause, imp),
            "guest_fault_causes");
  end
endtask

// A random change to one guest leaf, VS-stage or G-stage, and maybe its fence on the cores that use it
task automatic change_guest_leaf();
  int          k;
  piece_t      pc;
  guest_page_t pg;
  guest_t      g;
  bit          vs_side;
  k = random_range(pieces.size() - 1);
  pc = pieces[k];
  pg = guest_pages[pc.page];
  g  = guests[pg.guest];
  vs_side = g.glevels == 0 || (g.vlevels != 0 && random_range(1) == 1);
  if (vs_side) begin
    longint unsigned flags;
    flags = random_flags(random_range(3) != 0);
    pg.vs_pte = (pg.vs_pte & ~64'hff) | (flags & 64'hff);
    vs_write(pg.guest, pg.va, pg.vs_size, pg.vs_pte);
    guest_pages[pc.page] = pg;
  end else begin
    pc.g_pte = g_pte_of(pg.g_size, random_g_flags(random_range(3) != 0), random_range(2));
    g_write(pg.guest, pc.gpa & ~(span_of(pg.g_size) - 1), pg.g_size, pc.g_pte);
    pieces[k] = pc;
  end
  if (random_range(9) < 3) return;
  for (int c = 0; c < NUM_CORES; c++) begin
    bit uses;
    uses = 1'b0;
    foreach (guest_pieces[c][i]) if (guest_pieces[c][i].hgatp == g.hgatp && guest_pieces[c][i].vsatp == g.vsatp) uses = 1'b1;
    if (!uses) continue;
    if (vs_side)
      directed_fence[c].push_back(make_hfence(FI_HFENCE_VVMA, random_range(3) != 0 && pg.vs_size != SZ_64K,
                                              pc.va, 1'b0, 0, 1'b1, g.vmid));
    else if (random_range(3) == 0) begin
      directed_fence[c].push_back(make_hfence(FI_HINVAL_GVMA, 1'b1, pc.gpa, 1'b0, 0, 1'b1, g.vmid));
      directed_fence[c].push_back(make_fence(FI_SFENCE_INVAL_IR, 0, 0, 0, 0));
    end else
      directed_fence[c].push_back(make_hfence(FI_HFENCE_GVMA, pg.g_size != SZ_64K, pc.gpa, 1'b0, 0, 1'b1, g.vmid));
  end
endtask

task automatic test_two_stage_random();
  int group[$];
  page_t p;
  int guest_mask;
  int guest_page_count;
  int native_page_count;
  int unsigned answers_floor;
  if (!$value$plusargs("guests=%d", guest_mask)) guest_mask = 'h1f;
  if (!$value$plusargs("guest_pages=%d", guest_page_count)) guest_page_count = 20;
  if (!$value$plusargs("native_pages=%d", native_page_count)) native_page_count = 16;
  full_setup();
  group.push_back(new_guest(3, 3, 1, 1));
  group.push_back(new_guest(4, 4, 14'h2abc, 5));
  group.push_back(new_guest(3, 4, 14'h3fff, 1));
  group.push_back(new_guest(BARE, 3, 1, 0, 0));
  group.push_back(new_guest(3, BARE, 2, 9));
  foreach (group[i]) begin
    guest_t g;
    g = guests[group[i]];
    if (((guest_mask >> i) & 1) == 0) continue;
    for (int n = 0; n < guest_page_count; n++) begin
      ist_size_e vs_size;
      ist_size_e g_size;
      int        page;
      vs_size = g.vlevels == 0 ? SZ_4K : random_guest_size(g.vlevels);
      if (vs_size == SZ_512G && g.glevels == 3) vs_size = SZ_1G;
      g_size = g.glevels == 0 ? SZ_4K : random_guest_size(g.glevels);
      page = map_guest_page(group[i], vs_size, g_size, random_flags(random_range(3) != 0),
                            random_g_flags(random_range(3) != 0), random_range(2), random_range(2));
      // Each core runs three of the five guests, so VMIDs meet on every core
      for (int c = 0; c < NUM_CORES; c++) if ((c + 5 - i) % 5 < 3) give_guest_page(c, page);
    end
  end

  // V=0 pages next to the guests
  for (int r = 0; r < 2; r++) begin
    for (int n = 0; n < native_page_count; n++) begin
      p = map_page(r == 0 ? root39 : root48, r == 0 ? 3 : 4, random_size(r == 0 ? 3 : 4),
                   random_flags(random_range(3) != 0), random_range(2));
      for (int c = r * 4; c < r * 4 + 4; c++) give_page(c, p);
    end
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO | MIX_HLVX;
    core_cfg[c].user_pct = 20;
    core_cfg[c].machine_pct = 3;
    core_cfg[c].status_random = ST_SUM | ST_MXR | ST_VSUM | ST_VMXR;
    core_cfg[c].rate = random_range(90, 20);
    core_cfg[c].virt_pct = 60;
    core_cfg[c].fence_rate = 15;
    core_cfg[c].fence_mix = 8'hff;
  end
  start_block();
  traffic_full(1'b1);
  iommu_random(1'b1);

  // Floor: a V=1 walk reads 15, 24, 19, 3 or 3 PTEs in the five guests (12.8 on average,
  // every G-stage level read, no walk-cache credit) and a V=0 walk 3.5. With 60% of the
  // requests V=1, a walk reads 9.1 PTEs of 41 cycles, and with no hit credit that is about
  // 860 walks in 20,000 cycles, shared 60 to 40 between V=1 and V=0.
  answers_floor = answer_floor(0.6 * 12.8 + 0.4 * 3.5, 0.0, 20000);
  for (int t = 0; t < 100; t++) begin
    tick(200);
    if (!$test$plusargs("no_leaf_changes")) change_guest_leaf();
  end
  iommu_random(1'b0);
  settle();
  print_core_stats();
  print_sequencer_stats();

  require(virt_responses(1) >= answers_floor * 6 / 10, $sformatf("V=1 responses (%0d, floor %0d)", virt_responses(1),
                                                              answers_floor * 6 / 10), "two_stage_v1_answers");
  require(virt_responses(0) >= answers_floor * 4 / 10, $sformatf("V=0 responses (%0d, floor %0d)", virt_responses(0),
                                                              answers_floor * 4 / 10), "two_stage_v0_answers");
  for (int k = 0; k < 8; k++) begin
    int unsigned n;
    n = 0;
    for (int c = 0; c < NUM_CORES; c++) n += core_stats[c].fence_kinds[k];
    require(n > 0, $sformatf("fence kind %0d done", k), "two_stage_fence_kinds");
  end
  require(guest_faults_seen(21, 0) + guest_faults_seen(23, 0) + guest_faults_seen(20, 0) > 0, "guest-page faults seen",
          "two_stage_guest_faults");
endtask

// R1: V=1 requests under vsatp Bare, under Sv39, under hgatp Bare and a V=0 request, all to one
// page number, must never share a walk or an entry
task automatic r1_round(int ctx[4], longint unsigned vas[$], bit two_cores);
  for (int round = 0; round < 2; round++) begin
    foreach (vas[i]) begin
      int order[$];
      order = '{0, 1, 2, 3};
      order.shuffle();
      for (int j = 0; j < 4; j++) begin
        int c;
        c = two_cores ? j % 2 : 0;
        if (order[j] == 3) push_req(c, vas[i], ACC_LOAD);
        else push_vreq(c, ctx[order[j]], vas[i], ACC_LOAD);
      end
    end
    settle();
  end
endtask

task automatic test_r1_merge();
  int              ctx[4];
  longint unsigned vas[$];
  longint unsigned vroot_bare;
  int              differ;
  full_setup();
  ctx[0] = new_guest(3, 3, 3, 6);
  ctx[1] = new_guest(BARE, 3, 3, 0, ctx[0]);
  // hgatp Bare takes its own VMID, because a MODE change of one VMID needs HFENCE.GVMA
  ctx[2] = new_guest(3, BARE, 14'h203, 6);
  vroot_bare = guests[ctx[2]].vroot;
  ctx[3] = -1;
  for (int i = 0; i < 24; i++) begin
    longint unsigned va;
    longint unsigned gpa;
    va  = 64'h10_0000_0000 + 64'(i) * 64'h20_3000;
    gpa = alloc_gpa(ctx[0], 64'h1000);
    void'(ist_vpt_map(guests[ctx[0]].vroot, 3, guests[ctx[0]].groot, 3, va, 0, pte_of(gpa >> 12, LEAF_RWX), cycle));
    void'(ist_gpt_map(guests[ctx[0]].groot, 3, gpa, 0, pte_of(random_ppn(SZ_4K), G_LEAF), cycle));
    void'(ist_gpt_map(guests[ctx[0]].groot, 3, va, 0, pte_of(random_ppn(SZ_4K), G_LEAF), cycle));
    void'(ist_pt_map(vroot_bare, 3, va, 0, pte_of(random_ppn(SZ_4K), LEAF_RWX), cycle));
    void'(ist_pt_map(root39, 3, va, 0, pte_of(random_ppn(SZ_4K), LEAF_RWX), cycle));
    vas.push_back(va);
  end

  // The four contexts must translate every page differently
  differ = 0;
  foreach (vas[i]) begin
    full_result_t m[4];
    for (int j = 0; j < 3; j++) m[j] = model_now(0, make_vreq(0, ctx[j], vas[i], ACC_LOAD, PRIV_S, ST_GUEST));
    m[3] = model_now(0, make_req(0, vas[i], ACC_LOAD, PRIV_S, ST_GUEST));
    if (!m[0].fault && !m[1].fault && !m[2].fault && !m[3].fault && m[0].pa != m[1].pa && m[0].pa != m[2].pa &&
        m[0].pa != m[3].pa && m[1].pa != m[2].pa && m[1].pa != m[3].pa && m[2].pa != m[3].pa)
      differ++;
  end
  require(differ == vas.size(), "the four contexts map every page differently", "r1_contexts_differ");

  start_block();
  r1_round(ctx, vas, 1'b0);
  r1_round(ctx, vas, 1'b1);

  // Global mode after a fence of every entry
  for (int c = 0; c < NUM_CORES; c++) begin
    directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
    directed_fence[c].push_back(make_hfence(FI_HFENCE_GVMA, 0, 0, 0, 0, 0, 0));
    directed_fence[c].push_back(make_hfence(FI_HFENCE_VVMA, 0, 0, 0, 0, 0, 0));
  end
  settle();
  reg_write(REG_CTRL, 32'h1);
  reg_expect(REG_CTRL, 32'h1, 32'h1, "global mode set", "r1_global_mode_set");
  r1_round(ctx, vas, 1'b0);
  r1_round(ctx, vas, 1'b1);
  require(core_stats[0].responses >= 8 * vas.size(), "R1 requests answered", "r1_answers");
endtask

// A VS 2 MiB leaf over 4 KiB G pages: after HFENCE.VVMA of any address in it, no piece survives
function automatic longint unsigned va_for_slice(int slice);
  for (int tries = 0; tries < 100000; tries++) begin
    longint unsigned va;
    va = (64'(random_range(63, 1)) << 30) | (64'(random_range(511)) << 21);
    if (ist_slice_hash(VPN_W'(va >> 12)) == 3'(slice) && va_free(va, 64'h20_0000)) begin
      for (longint unsigned off = 0; off < 64'h20_0000; off += 4096) va_used[(va+off)>>12] = 1'b1;
      return va;
    end
  end
  tb_error("no VA found for a slice", "slice_va_missing");
  return 0;
endfunction

task automatic touch_pieces(int cores, int page_list_in[$]);
  for (int c = 0; c < cores; c++)
  foreach (page_list_in[i]) begin
    guest_page_t pg;
    pg = guest_pages[page_list_in[i]];
    for (int k = pg.first_piece; k < pg.first_piece + pg.pieces; k++)
    push_vreq(c, pg.guest, pieces[k].va + 64'h10 * k, ACC_LOAD);
  end
  settle();
endtask

task automatic split_round(int gi, int split_pages[$], longint unsigned old_gpa[$], longint unsigned new_gpa[$],
                           bit to_new);
  int unsigned hits_before;

  // Fill every L1 and the slices, twice so the second pass can hit
  touch_pieces(NUM_CORES, split_pages);
  hits_before = 0;
  for (int c = 0; c < NUM_CORES; c++) hits_before += core_stats[c].hits;
  touch_pieces(NUM_CORES, split_pages);
  begin
    int unsigned hits_after;
    hits_after = 0;
    for (int c = 0; c < NUM_CORES; c++) hits_after += core_stats[c].hits;
    require(hits_after > hits_before, "split pieces cached before the fence", "split_pieces_cached");
  end

  // Move every VS leaf, then core 0 fences one piece's address per page
  foreach (split_pages[i]) begin
    guest_page_t pg;
    pg = guest_pages[split_pages[i]];
    pg.vs_pte = vs_pte_of(to_new ? new_gpa[i] : old_gpa[i], SZ_2M, LEAF_RWX, 0);
    vs_write(gi, pg.va, SZ_2M, pg.vs_pte);
    guest_pages[split_pages[i]] = pg;
    directed_fence[0].push_back(make_hfence(FI_HFENCE_VVMA, 1'b1, pieces[pg.first_piece + 1 + i % (pg.pieces - 1)].va +
                                            64'h3000, i % 2, guests[gi].asid, 1'b1, guests[gi].vmid));
  end
  settle();
  touch_pieces(NUM_CORES, split_pages);

  // Every other core fences too, with the address of another piece
  for (int c = 1; c < NUM_CORES; c++)
  foreach (split_pages[i]) begin
    guest_page_t pg;
    pg = guest_pages[split_pages[i]];
    directed_fence[c].push_back(make_hfence(FI_HFENCE_VVMA, 1'b1, pieces[pg.first_piece + (c + i) % pg.pieces].va,
                                            1'b0, 0, 1'b1, guests[gi].vmid));
  end
  settle();
  touch_pieces(NUM_CORES, split_pages);

  // A G leaf of one piece moves, and HFENCE.GVMA of its GPA drops it
  foreach (split_pages[i]) begin
    guest_page_t     pg;
    longint unsigned gpa;
    pg  = guest_pages[split_pages[i]];
    gpa = (to_new ? new_gpa[i] : old_gpa[i]) + (pieces[pg.first_piece + 2].va - pg.va);
    g_write(gi, gpa, SZ_4K, pte_of(random_ppn(SZ_4K), G_LEAF));
    for (int c = 0; c < NUM_CORES; c++)
    directed_fence[c].push_back(make_hfence(FI_HFENCE_GVMA, 1'b1, gpa + 64'h88, 1'b0, 0, 1'b1, guests[gi].vmid));
  end
  settle();
  touch_pieces(NUM_CORES, split_pages);
endtask

task automatic test_split_superpage();
  int              gi;
  int              split_pages[$];
  longint unsigned old_gpa    [$];
  longint unsigned new_gpa    [$];
  full_setup();
  gi = new_guest(3, 3, 4, 2);
  for (int s = 0; s < ist_cfg_pkg::NUM_SLICES; s++) begin
    int              page;
    guest_page_t     pg;
    longint unsigned target;
    page = map_guest_page(gi, SZ_2M, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 8, va_for_slice(s));
    pg = guest_pages[page];
    split_pages.push_back(page);
    old_gpa.push_back(pg.gpa);

    // A second GPA range with its own G pages at the same offsets
    target = alloc_gpa(gi, 64'h20_0000);
    new_gpa.push_back(target);
    for (int k = pg.first_piece; k < pg.first_piece + pg.pieces; k++)
    g_write(gi, target + (pieces[k].va - pg.va), SZ_4K, pte_of(random_ppn(SZ_4K), G_LEAF));
  end
  start_block();
  split_round(gi, split_pages, old_gpa, new_gpa, 1'b1);

  // Global mode after a fence of every entry, and back to the first ranges
  for (int c = 0; c < NUM_CORES; c++) begin
    directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
    directed_fence[c].push_back(make_hfence(FI_HFENCE_GVMA, 0, 0, 0, 0, 0, 0));
    directed_fence[c].push_back(make_hfence(FI_HFENCE_VVMA, 0, 0, 0, 0, 0, 0));
  end
  settle();
  reg_write(REG_CTRL, 32'h1);
  reg_expect(REG_CTRL, 32'h1, 32'h1, "global mode set", "split_global_mode_set");
  split_round(gi, split_pages, old_gpa, new_gpa, 1'b0);
endtask

endclass
