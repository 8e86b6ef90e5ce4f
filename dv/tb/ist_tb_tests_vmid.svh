// Many VMIDs, late fills across VMIDs, and fence and broadcast latency figures

localparam int unsigned REG_WD_LIMIT_MAX = 32'h000f_ffff;

bit vmid_taken[int];

// Host pages of G leaves, by 4 KiB and 2 MiB page number, and the guest that owns each
int host_owner_4k[longint unsigned];
int host_owner_2m[longint unsigned];
int guest_of_hgatp[longint unsigned];

class ist_tb_tests_vmid extends ist_tb_tests_svadu;

function automatic int fresh_vmid();
  int vmid;
  do vmid = random_range(16383, 1); while (vmid_taken.exists(vmid));
  vmid_taken[vmid] = 1'b1;
  return vmid;
endfunction

function automatic int vmid_guest(int vlevels, int glevels, int asid);
  int gi;
  gi = new_guest(vlevels, glevels, fresh_vmid(), asid);
  guest_of_hgatp[guests[gi].hgatp] = gi;
  return gi;
endfunction

function automatic void note_host_page(int gi, ist_size_e g_size, longint unsigned g_pte);
  longint unsigned hpa;
  hpa = ((g_pte >> 10) & ((64'd1 << 44) - 1)) << 12;
  if (g_size == SZ_2M) host_owner_2m[hpa >> 21] = gi;
  else host_owner_4k[hpa >> 12] = gi;
endfunction

function automatic void note_guest_page(int page);
  guest_page_t pg;
  pg = guest_pages[page];
  for (int k = pg.first_piece; k < pg.first_piece + pg.pieces; k++) note_host_page(pg.guest, pg.g_size, pieces[k].g_pte);
endfunction

// Every successful V=1 answer must land in a host page of its own guest
function automatic int unsigned check_host_owners();
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (rsp_log[c][i]) begin
      rsp_log_t        e;
      int              owner;
      int              asker;
      longint unsigned pa;
      e = rsp_log[c][i];
      if (!e.req.virt || e.rsp.fault || !guest_of_hgatp.exists(e.req.hgatp)) continue;
      pa = 64'(e.rsp.pa);
      if (host_owner_4k.exists(pa >> 12)) owner = host_owner_4k[pa >> 12];
      else if (host_owner_2m.exists(pa >> 21)) owner = host_owner_2m[pa >> 21];
      else owner = -1;
      asker = guest_of_hgatp[e.req.hgatp];
      n++;
      checked++;
      if (owner != asker)
        tb_error($sformatf("core %0d va %h VMID %0d accepted %0d: pa %h belongs to guest %0d (VMID %0d), not %0d", c,
                           e.req.va, guests[asker].vmid, e.accept, pa, owner, owner >= 0 ? guests[owner].vmid : -1,
                           asker), "vmid_host_page");
    end
  end
  return n;
endfunction

// Commands go to the model with their VMID
task automatic vmid_command(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid, bit has_vmid,
                            int vmid);
  bcast_t b;
  b = command(form, has_addr, addr, has_asid, asid, has_vmid, vmid);
  issue_command(b, 20000);
endtask

task automatic vmid_command_wait(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid, bit has_vmid,
                                 int vmid);
  vmid_command(form, has_addr, addr, has_asid, asid, has_vmid, vmid);
  review_wait_all(20000);
endtask

// Cores run the pieces of a few guests each
function automatic void run_guests(int c, int list[$]);
  guest_pieces[c].delete();
  guest_gpas[c].delete();
  foreach (list[i]) for (int p = 0; p < guest_pages.size(); p++) if (guest_pages[p].guest == list[i]) give_guest_page(c, p);
endfunction

function automatic bit core_runs(int c, int gi);
  foreach (guest_pieces[c][i]) if (guest_pieces[c][i].hgatp == guests[gi].hgatp) return 1'b1;
  return 1'b0;
endfunction

// Many VMIDs

typedef struct {
  int unsigned gvma_local;
  int unsigned vvma_local;
  int unsigned gvma_bcast;
  int unsigned vvma_bcast;
  int unsigned vmid_wide;
  int unsigned leaf_changes;
  int unsigned split_moves;
  int unsigned foreign_bursts;
} vmid_stats_t;

// A guest page of 4 KiB over 4 KiB moves to a new GPA with a new host page
function automatic void move_vs_leaf(int page);
  guest_page_t     pg;
  longint unsigned gpa;
  longint unsigned g_pte;
  pg = guest_pages[page];
  gpa = alloc_gpa(pg.guest, 4096);
  g_pte = g_pte_of(SZ_4K, G_LEAF, 0);
  g_write(pg.guest, gpa, SZ_4K, g_pte);
  note_host_page(pg.guest, SZ_4K, g_pte);
  pg.gpa = gpa;
  pg.vs_pte = vs_pte_of(gpa, SZ_4K, LEAF_RWX, 0);
  vs_write(pg.guest, pg.va, SZ_4K, pg.vs_pte);
  pieces[pg.first_piece].gpa = gpa;
  pieces[pg.first_piece].g_pte = g_pte;
  guest_pages[page] = pg;
endfunction

// One piece gets a new host page behind the same GPA
function automatic void move_g_leaf(int k);
  piece_t      pc;
  guest_page_t pg;
  pc = pieces[k];
  pg = guest_pages[pc.page];
  pc.g_pte = g_pte_of(pg.g_size, G_LEAF, 0);
  g_write(pg.guest, pc.gpa & ~(span_of(pg.g_size) - 1), pg.g_size, pc.g_pte);
  note_host_page(pg.guest, pg.g_size, pc.g_pte);
  pieces[k] = pc;
endfunction

// A 2 MiB VS leaf over 4 KiB G pages moves to a new GPA range, each piece to a new host page
function automatic void move_vs_superpage(int page);
  guest_page_t     pg;
  longint unsigned gpa;
  pg = guest_pages[page];
  gpa = alloc_gpa(pg.guest, span_of(SZ_2M));
  for (int k = pg.first_piece; k < pg.first_piece + pg.pieces; k++) begin
    piece_t pc;
    pc = pieces[k];
    pc.gpa = gpa + (pc.gpa - pg.gpa);
    pc.g_pte = g_pte_of(SZ_4K, G_LEAF, 0);
    g_write(pg.guest, pc.gpa, SZ_4K, pc.g_pte);
    note_host_page(pg.guest, SZ_4K, pc.g_pte);
    pieces[k] = pc;
  end
  pg.gpa = gpa;
  pg.vs_pte = vs_pte_of(gpa, SZ_2M, LEAF_RWX, 0);
  vs_write(pg.guest, pg.va, SZ_2M, pg.vs_pte);
  guest_pages[page] = pg;
endfunction

task automatic vmid_change(inout vmid_stats_t stats);
  int          k;
  int          gi;
  int          roll;
  bit          local_fence;
  bit          has_addr;
  piece_t      pc;
  guest_page_t pg;
  k = random_range(pieces.size() - 1);
  pc = pieces[k];
  pg = guest_pages[pc.page];
  gi = pg.guest;
  roll = random_range(9);
  local_fence = random_range(1) == 1;
  has_addr = random_range(2) != 0;

  // Sometimes a stream of G-stage address commands of this VMID that name no page of it
  if (random_range(4) == 0) begin
    int unsigned refused;
    foreign_burst(random_range(16, 8), guests[gi].vmid, refused);
    stats.foreign_bursts++;
  end

  // A VMID-wide invalidation with nothing changed, which only retires
  if (roll < 2) begin
    int form;
    form = random_range(2, 1);
    if (local_fence) begin
      int c;
      c = random_range(NUM_CORES - 1);
      directed_fence[c].push_back(make_hfence(form == 2 ? FI_HFENCE_GVMA : FI_HFENCE_VVMA, 1'b0, 0, 1'b0, 0, 1'b1,
                                              guests[gi].vmid));
    end else begin
      vmid_command(form, 1'b0, 0, 1'b0, 0, 1'b1, guests[gi].vmid);
    end
    stats.vmid_wide++;
    return;
  end
  stats.leaf_changes++;

  // The VS leaf moves, and HFENCE.VVMA covers it. A split superpage is fenced at any
  // address of its 2 MiB, which need not be one of its pieces.
  if (roll < 5 && pg.g_size == SZ_4K) begin
    longint unsigned addr;
    addr = pg.va;
    if (pg.vs_size == SZ_2M) begin
      move_vs_superpage(pc.page);
      addr = pg.va + (64'(random_range(511)) << 12);
      stats.split_moves++;
    end else begin
      move_vs_leaf(pc.page);
    end
    if (local_fence) begin
      for (int c = 0; c < NUM_CORES; c++)
      if (core_runs(c, gi) || random_range(3) == 0)
        directed_fence[c].push_back(make_hfence(FI_HFENCE_VVMA, has_addr, addr, random_range(1), guests[gi].asid,
                                                1'b1, guests[gi].vmid));
      stats.vvma_local++;
    end else begin
      vmid_command(1, has_addr, addr, random_range(1), guests[gi].asid, 1'b1, guests[gi].vmid);
      stats.vvma_bcast++;
    end
    return;
  end

  // A G leaf moves, and HFENCE.GVMA of its GPA or of the whole VMID covers it
  move_g_leaf(k);
  if (local_fence) begin
    for (int c = 0; c < NUM_CORES; c++)
    if (core_runs(c, gi) || random_range(3) == 0)
      directed_fence[c].push_back(make_hfence(FI_HFENCE_GVMA, has_addr, pc.gpa, 1'b0, 0, 1'b1, guests[gi].vmid));
    stats.gvma_local++;
  end else begin
    vmid_command(2, has_addr, pc.gpa, 1'b0, 0, 1'b1, guests[gi].vmid);
    stats.gvma_bcast++;
  end
endtask

task automatic test_vmid_many();
  int              count;
  int              epochs;
  int              per_core;
  int              order        [$];
  longint unsigned small_va     [$];
  longint unsigned split_va;
  int              most_live;
  int unsigned     owner_checks;
  longint unsigned traffic_cycles;
  int unsigned     owner_floor;
  bit              run_live     [int];
  vmid_stats_t     stats;
  if (!$value$plusargs("vmid_guests=%d", count)) count = 48;
  if (!$value$plusargs("epochs=%d", epochs)) epochs = 30;
  per_core = 5;
  stats = '{default: 0};
  full_setup();

  // The same guest VAs in every guest, each guest with G tables of its own
  for (int i = 0; i < 5; i++) small_va.push_back(pick_va(3, SZ_4K));
  split_va = pick_va(3, SZ_2M);
  for (int n = 0; n < count; n++) begin
    int gi;
    int page;
    gi = vmid_guest(n % 3 == 1 ? 4 : 3, n % 2 == 0 ? 3 : 4, 1 + n % 4);
    foreach (small_va[i]) begin
      page = map_guest_page(gi, SZ_4K, (n + i) % 5 == 0 ? SZ_2M : SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 4, small_va[i]);
      note_guest_page(page);
    end
    page = map_guest_page(gi, SZ_2M, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 2, split_va);
    note_guest_page(page);
    order.push_back(gi);
  end

  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].rate = 40;
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH;
    core_cfg[c].virt_pct = 100;
  end
  u_axi.extra_delay_max = 20;
  start_block();
  reg_write(REG_WD_LIMIT, REG_WD_LIMIT_MAX);
  most_live = 0;
  traffic_cycles = 0;

  // Each epoch gives every core five guests, forty VMIDs in all, then changes one mapping
  for (int e = 0; e < epochs; e++) begin
    longint unsigned start;
    bit              live [int];
    order.shuffle();
    for (int c = 0; c < NUM_CORES; c++) begin
      int list[$];
      for (int k = 0; k < per_core; k++) list.push_back(order[(c * per_core + k) % order.size()]);
      run_guests(c, list);
    end
    start = cycle;
    traffic_full(1'b1);
    tick(random_range(250, 100));
    vmid_change(stats);
    tick(random_range(450, 200));
    if (random_range(2) == 0) vmid_change(stats);
    begin
      int unsigned completed;
      review_poll(completed);
    end

    // VMIDs answered in this epoch
    for (int c = 0; c < NUM_CORES; c++)
    for (int i = rsp_log[c].size() - 1; i >= 0 && rsp_log[c][i].answer >= start; i--)
    if (rsp_log[c][i].req.virt && !rsp_log[c][i].rsp.fault) live[rsp_log[c][i].req.hgatp[57:44]] = 1'b1;
    if (live.num() > most_live) most_live = live.num();
    foreach (live[v]) run_live[v] = 1'b1;
    traffic_cycles += cycle - start;
  end
  review_wait_all(20000);
  settle();
  review_wait_all(20000);
  print_core_stats();

  // Every guest answered, more VMIDs live at once than there are slots, no guest saw another's page
  foreach (guests[gi]) begin
    int unsigned n;
    n = 0;
    for (int c = 0; c < NUM_CORES; c++)
    foreach (rsp_log[c][i]) if (rsp_log[c][i].req.virt && !rsp_log[c][i].rsp.fault && rsp_log[c][i].req.hgatp == guests[gi].hgatp) n++;
    require(n > 0, $sformatf("guest %0d (VMID %0d) answered", gi, guests[gi].vmid), "vmid_guest_answered");
  end
  owner_checks = check_host_owners();
  $display("vmid_many: %0d guests, most VMIDs answered in one epoch %0d, %0d answers checked for their host page",
           guests.size(), most_live, owner_checks);
  $display("vmid_many: local GVMA %0d, local VVMA %0d, broadcast GVMA %0d, broadcast VVMA %0d, VMID-wide %0d, split moves %0d, streams covering nothing %0d",
           stats.gvma_local, stats.vvma_local, stats.gvma_bcast, stats.vvma_bcast, stats.vmid_wide, stats.split_moves,
           stats.foreign_bursts);
  // Sixteen walkers, a first-touch nested walk of at least 15 reads and a memory of 40 plus
  // up to 20 cycles give at most 16 T / (15 * 50) walked answers in T cycles of traffic,
  // about 11 in an epoch, so more than 32 VMIDs cannot be answered within one epoch. Every
  // guest is answered over the run, and more than 32 VMIDs then need slots taken back
  // from other VMIDs. The host-page floor is half of the walked bound.
  owner_floor = int'(16 * traffic_cycles / (15 * 50) / 2);
  $display("vmid_many: %0d VMIDs answered in the run, %0d cycles of traffic, host-page floor %0d", run_live.num(),
           traffic_cycles, owner_floor);
  require(run_live.num() > 32, $sformatf("more than 32 VMIDs answered in the run (%0d)", run_live.num()), "vmid_run_count");
  require(owner_checks > owner_floor, $sformatf("V=1 answers checked for their host page (%0d, floor %0d)", owner_checks,
                                                owner_floor), "vmid_many_host_checked");
  require(stats.gvma_local + stats.gvma_bcast > 0 && stats.vvma_local + stats.vvma_bcast > 0,
          "HFENCE.GVMA and HFENCE.VVMA of single VMIDs", "vmid_single_fences");
  require(stats.gvma_bcast + stats.vvma_bcast > 0 && stats.gvma_local + stats.vvma_local > 0,
          "local and broadcast guest fences", "vmid_guest_fences");
endtask

// A late fill across VMIDs. A nested walk for VMID A waits on a held read, a broadcast
// HFENCE.GVMA of A completes, and a burst of new VMIDs maps the same guest VA elsewhere.
// Whatever slot A had, the old walk's result must never reach another VMID.

task automatic late_fill_round(int round);
  int              a;
  int              kind;
  int              glevels;
  int              page;
  int              burst;
  int              fresh        [$];
  longint unsigned va;
  longint unsigned hold;
  longint unsigned old_gpa;
  int unsigned     answered_before;
  int unsigned     reads_before;
  int unsigned     target       [NUM_CORES];
  bit              seen;
  bit              done;
  bcast_t          b;
  guest_page_t     pg;
  guest_t          g;
  ist_core_req_t   req;
  full_result_t    expected;
  rsp_log_t        answer;
  kind = round % 3;
  glevels = random_range(1) == 1 ? 4 : 3;
  burst = random_range(44, 34);
  u_axi.extra_delay_max = random_range(3) == 0 ? 0 : random_range(80);
  va = pick_va(3, SZ_4K);

  // Guest A and the read its walk waits on
  a = vmid_guest(3, glevels, 1);
  page = map_guest_page(a, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 4, va);
  note_guest_page(page);
  pg = guest_pages[page];
  g = guests[a];
  old_gpa = pg.gpa;
  case (kind)
    0: hold = ist_gpt_slot(g.groot, g.glevels, pg.gpa, 0, cycle);
    1: hold = ist_vpt_slot(g.vroot, g.vlevels, g.groot, g.glevels, va, 0, cycle);
    default:
    hold = ist_gpt_slot(g.groot, g.glevels, ist_vpt_table_gpa(g.vroot, g.vlevels, g.groot, g.glevels, va, 0), 0, cycle);
  endcase
  u_axi.hold_addr[hold] = 1'b1;
  reads_before = leaf_reads_of(hold);
  answered_before = directed_answered[0];
  req = make_vreq(0, a, va + 64'(8 * random_range(511)), ACC_LOAD, PRIV_S, ST_GUEST);
  directed_req[0].push_back(req);
  seen = 1'b0;
  for (int n = 0; n < 6000 && !seen; n++) begin
    if (leaf_reads_of(hold) > reads_before) seen = 1'b1;
    else tick(1);
  end
  require(seen, $sformatf("round %0d: walk of VMID %0d read %h", round, g.vmid, hold), "late_fill_read");
  tick(random_range(30));

  // A gets a new host page, and a broadcast HFENCE.GVMA of A completes with the read still held
  move_g_leaf(pg.first_piece);
  b = command(2, random_range(1), old_gpa, 1'b0, 0, 1'b1, g.vmid);
  issue_command(b, 4000);
  review_wait(b.seq, 4000, done);
  require(done, $sformatf("round %0d: command %0d completed while the walk waits", round, b.seq),
          "late_fill_command_done");
  require(directed_answered[0] == answered_before, $sformatf("round %0d: no answer while the read is held", round),
          "late_fill_no_answer");
  expected = model_now(0, req);

  // New VMIDs map the same guest VA to pages of their own, on every core
  for (int c = 0; c < NUM_CORES; c++) target[c] = directed_answered[c];
  for (int n = 0; n < burst; n++) begin
    int gi;
    int c;
    gi = vmid_guest(3, glevels, 1);
    page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 4, va);
    note_guest_page(page);
    fresh.push_back(gi);
    c = 1 + n % (NUM_CORES - 1);
    push_vreq(c, gi, va + 64'(8 * random_range(511)), ACC_LOAD);
    target[c]++;
    if (random_range(3) == 0) tick(random_range(20));
  end
  for (int c = 1; c < NUM_CORES; c++) wait_directed(c, target[c], 15000);

  // Ask again, and bring more new VMIDs, with the held read let go at a random point.
  // A's slot can only be freed once A is answered, so the late VMIDs are the ones that
  // may take it over.
  begin
    int release_at;
    int late;
    late = random_range(16, 8);
    for (int n = 0; n < late; n++) begin
      int gi;
      gi = vmid_guest(3, glevels, 1);
      page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 4, va);
      note_guest_page(page);
      fresh.push_back(gi);
    end
    release_at = random_range(fresh.size() - late, fresh.size() - late / 2);
    foreach (fresh[i]) begin
      if (i == release_at) u_axi.hold_addr.delete(hold);
      push_vreq(i % NUM_CORES, fresh[i], va + 64'(8 * random_range(511)), random_range(1) == 1 ? ACC_LOAD : ACC_STORE);
      if (random_range(2) == 0) tick(random_range(40));
    end
    u_axi.hold_addr.delete(hold);
  end
  settle();

  // A gets its new page, and a third pass of every VMID finds its own page
  answer = last_answer(0, req);
  require(answer.answer > 0 && !answer.rsp.fault && expected.fault == 0 && 64'(answer.rsp.pa) == expected.pa,
          $sformatf("round %0d kind %0d: VMID %0d answered pa %h fault %0d, expected the new pa %h", round, kind, g.vmid,
                    answer.rsp.pa, answer.rsp.fault, expected.pa), "late_fill_new_pa");
  push_vreq(0, a, va ^ 64'h100, ACC_FETCH);
  foreach (fresh[i]) push_vreq((i + 3) % NUM_CORES, fresh[i], va ^ 64'h200, ACC_FETCH);
  settle();
  $display("late fill round %0d: kind %0d, G levels %0d, %0d new VMIDs, memory delay up to %0d, read of %h held",
           round, kind, glevels, fresh.size(), u_axi.extra_delay_max, hold);
endtask

task automatic test_vmid_late_fill();
  int rounds;
  int unsigned owner_checks;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  full_setup();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].virt_pct = 100;
  start_block();
  reg_write(REG_WD_LIMIT, REG_WD_LIMIT_MAX);
  for (int r = 0; r < rounds; r++) late_fill_round(r);
  owner_checks = check_host_owners();
  $display("vmid_late_fill: %0d guests, %0d answers checked for their host page", guests.size(), owner_checks);
  require(owner_checks > rounds * 60, "V=1 answers checked for their host page", "late_fill_host_checked");
endtask

// Broadcast latency with nested walks in flight

// Sixteen nested walks of fresh pages, two per core, each past its first read
task automatic nested_walks(int group[$], output guest_page_t walked[$]);
  int unsigned reads_before;
  int unsigned answered_before;
  int unsigned in_flight;
  reads_before = u_axi.reads;
  answered_before = total_responses();
  walked.delete();
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < 2; i++) begin
      int gi;
      int page;
      gi = group[(2 * c + i) % group.size()];
      page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
      walked.push_back(guest_pages[page]);
      push_vreq(c, gi, guest_pages[page].va, ACC_LOAD);
    end
  end
  for (int n = 0; n < 400 && (u_axi.reads - reads_before < 16 || total_outstanding() < 16); n++) tick(1);
  in_flight = total_responses() == answered_before ? total_outstanding() : 0;
  require(in_flight >= 16 && u_axi.reads - reads_before >= 16, $sformatf(
          "sixteen nested walks in flight (%0d misses out, %0d reads made)", in_flight, u_axi.reads - reads_before),
          "nested_walks_in_flight");
endtask

// Walk caches empty, every translation gone
task automatic flush_everything();
  vmid_command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
  if (ist_cfg_pkg::FULL_BUILD) begin
    vmid_command(1, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    vmid_command(2, 1'b0, 0, 1'b0, 0, 1'b0, 0);
  end
  review_wait_all(20000);
endtask

// From the BCAST_CMD access phase to the first cycle of BCAST_COMPLETED showing the
// command, dated by the interrupt, which follows one cycle later
task automatic nested_sample(bcast_t b, output int unsigned latency);
  bit              refused;
  bit              done;
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  irq_shoot_armed = 1'b1;
  b.irq = 1'b1;
  bcast_issue(b, refused);
  latency = 0;
  if (refused) begin
    tb_error("latency command refused", "nested_command_refused");
    return;
  end
  review_wait(b.seq, 5000, done);
  if (!done) tb_error($sformatf("command %0d not complete after 5000 cycles", b.seq), "nested_command_timeout");
  for (int n = 0; n < 10 && irq_shoot_armed; n++) tick(1);
  require(!irq_shoot_armed, "o_irq_shoot raised by a command with IRQ", "nested_irq_raised");
  latency = int'(irq_shoot_cycle - 1 - b.issued);
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
endtask

function automatic void print_latency(string name, int unsigned worst, int unsigned target, string note);
  bit ok;
  ok = worst <= target;
  $display("FIGURE %s = %0d cycles (target <= %0d%s), make test, full-build top test %s: %s", name, worst, target, note,
           test_name, ok ? "met" : "MISSED");
  checked++;
  if (!ok) begin
    figures_failed++;
    tb_error($sformatf("%s: %0d cycles against %0d", name, worst, target), name);
  end
endfunction

// Kinds: 0 one GPA (HFENCE.GVMA), 1 one guest VA (HFENCE.VVMA), 2 one VMID, 3 first-stage address and every ASID
task automatic test_bcast_latency_nested(int kind);
  int             group [$];
  int unsigned    worst [2];
  int unsigned    samples;
  guest_page_t    walked[$];
  full_setup();
  for (int i = 0; i < 4; i++) group.push_back(vmid_guest(3, 3, 1 + i));
  u_axi.extra_delay_max = 0;
  start_block();
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  worst = '{0, 0};
  samples = 8;
  for (int n = 0; n < samples * (kind == 3 ? 2 : 1); n++) begin
    guest_page_t    p;
    bcast_t         b;
    int unsigned    latency;
    int             figure_index;
    string          what;
    flush_everything();
    nested_walks(group, walked);
    p = walked[random_range(walked.size() - 1)];
    figure_index = 0;
    case (kind)
      0: begin
        b = command(2, 1'b1, p.gpa, 1'b0, 0, 1'b1, guests[p.guest].vmid);
        what = "HFENCE.GVMA of one GPA";
      end
      1: begin
        b = command(1, 1'b1, p.va, n % 2 == 1, guests[p.guest].asid, 1'b1, guests[p.guest].vmid);
        what = "HFENCE.VVMA of one guest VA";
      end
      2: begin
        b = command(n % 2 == 0 ? 2 : 1, 1'b0, 0, 1'b0, 0, 1'b1, guests[p.guest].vmid);
        what = n % 2 == 0 ? "HFENCE.GVMA of one VMID" : "HFENCE.VVMA of one VMID";
      end
      default: begin
        figure_index = n % 2;
        b = command(0, n % 2 == 0, p.va, 1'b0, 0, 1'b0, 0);
        what = n % 2 == 0 ? "SFENCE.VMA of one address" : "SFENCE.VMA of every ASID";
      end
    endcase
    nested_sample(b, latency);
    $display("broadcast %s with sixteen nested walks in flight: %0d cycles", what, latency);
    if (latency > worst[figure_index]) worst[figure_index] = latency;
    settle();
  end
  review_wait_all(20000);
  case (kind)
    0: print_latency("bcast_gvma_address_latency_nested", worst[0], 60, "");
    1: print_latency("bcast_vvma_address_latency_nested", worst[0], 60, "");
    2: print_latency("bcast_vmid_latency_nested", worst[0], 400, ", a VMID is a scope of the every-ASID target");
    default: begin
      print_latency("bcast_address_latency_nested", worst[0], 60, "");
      print_latency("bcast_all_asid_latency_nested", worst[1], 400, "");
    end
  endcase
endtask

// Local fence latency

typedef struct {
  ist_fence_insn_e insn;
  bit              has_addr;
  bit              has_asid;
  bit              has_vmid;
} fence_form_t;

function automatic string form_name(fence_form_t f);
  string name;
  name = f.insn == FI_SFENCE_VMA ? "SFENCE.VMA" : f.insn == FI_HFENCE_VVMA ? "HFENCE.VVMA" : "HFENCE.GVMA";
  if (!f.has_addr && !f.has_asid && !f.has_vmid) return {name, " all"};
  if (f.has_addr) name = {name, " addr"};
  if (f.has_asid) name = {name, " asid"};
  if (f.has_vmid) name = {name, " vmid"};
  return name;
endfunction

task automatic test_local_fence_latency();
  fence_form_t     forms   [$];
  int              group   [$];
  int unsigned     samples;
  longint unsigned sum     [$];
  int unsigned     worst   [$];
  int unsigned     done_n  [$];
  bit              full;
  full = ist_cfg_pkg::FULL_BUILD;
  if (!$value$plusargs("samples=%d", samples)) samples = full ? 2 : 3;
  for (int a = 0; a < 4; a++) forms.push_back('{FI_SFENCE_VMA, a[0], a[1], 1'b0});
  if (full) begin
    for (int a = 0; a < 8; a++) forms.push_back('{FI_HFENCE_VVMA, a[0], a[1], a[2]});
    for (int a = 0; a < 4; a++) forms.push_back('{FI_HFENCE_GVMA, a[0], 1'b0, a[1]});
    full_setup();
    for (int i = 0; i < 4; i++) group.push_back(vmid_guest(3, 3, 1 + i));
  end else begin
    setup_tables();
  end
  u_axi.extra_delay_max = 0;
  start_block();
  foreach (forms[f]) begin
    sum.push_back(0);
    worst.push_back(0);
    done_n.push_back(0);
  end

  for (int n = 0; n < samples; n++) begin
    foreach (forms[f]) begin
      ist_core_fence_t fence;
      guest_page_t     walked[$];
      page_t           native[$];
      longint unsigned addr;
      int              asid;
      int              vmid;
      int              c;
      int              record;
      longint unsigned waited;
      c = (n * forms.size() + f) % NUM_CORES;

      // Sixteen walks out, nested in the full build
      if (full) begin
        guest_page_t p;
        nested_walks(group, walked);
        p = walked[random_range(walked.size() - 1)];
        addr = forms[f].insn == FI_HFENCE_GVMA ? p.gpa : p.va;
        asid = forms[f].insn == FI_SFENCE_VMA ? int'(core_cfg[c].satp[59:44]) : guests[p.guest].asid;
        vmid = guests[p.guest].vmid;
      end else begin
        int unsigned reads_before;
        reads_before = u_axi.reads;
        for (int k = 0; k < NUM_CORES; k++) begin
          for (int i = 0; i < 2; i++) begin
            page_t p;
            p = map_page(k < 4 ? root39 : root48, k < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
            native.push_back(p);
            push_req(k, p.va, ACC_LOAD);
          end
        end
        for (int w = 0; w < 400 && (u_axi.reads - reads_before < 16 || total_outstanding() < 16); w++) tick(1);
        require(total_outstanding() >= 16, $sformatf("sixteen walks in flight (%0d)", total_outstanding()),
                "local_latency_walks");
        addr = native[random_range(native.size() - 1)].va;
        asid = int'(core_cfg[c].satp[59:44]);
        vmid = 0;
      end

      // The fence, from acceptance to done
      fence = make_hfence(forms[f].insn, forms[f].has_addr, addr, forms[f].has_asid, asid, forms[f].has_vmid, vmid);
      record = fence_records.size();
      directed_fence[c].push_back(fence);
      waited = 0;
      while ((fence_records.size() <= record || fence_records[record].done == 0) && waited < answer_bound) begin
        tick(1);
        waited++;
      end
      checked++;
      if (fence_records.size() <= record || fence_records[record].done == 0) begin
        tb_error($sformatf("core %0d %s not done within %0d cycles", c, form_name(forms[f]), answer_bound),
                 "local_fence_timeout");
      end else begin
        int unsigned latency;
        latency = int'(fence_records[record].done - fence_records[record].accepted);
        sum[f] += latency;
        done_n[f]++;
        if (latency > worst[f]) worst[f] = latency;
      end
      settle();
    end
  end

  $display("local fence latency, acceptance to done, sixteen %s walks in flight, 40-cycle memory, %s build:",
           full ? "nested" : "first-stage", full ? "full" : "native");
  $display("  %-28s %8s %8s %8s", "form", "samples", "mean", "max");
  foreach (forms[f])
  $display("  %-28s %8d %8d %8d", form_name(forms[f]), done_n[f], done_n[f] ? sum[f] / done_n[f] : 0, worst[f]);
  foreach (forms[f]) begin
    string name;
    name = form_name(forms[f]);
    for (int i = 0; i < name.len(); i++) if (name[i] == " " || name[i] == ".") name.putc(i, "_");
    $display("FIGURE local_fence_%s = %0d cycles worst (reported, no target), make test, %s top test %s", name,
             worst[f], full ? "full-build" : "native", test_name);
  end
endtask

endclass
