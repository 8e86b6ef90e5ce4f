// Broadcast streams against the answer bound, G-stage address commands and the latency of every form

localparam int STREAM_SLACK = 400;
localparam int FOREIGN_VMID = 13;
localparam int FOREIGN_ASID = 9;
localparam longint unsigned STREAM_GPA_BASE = 64'hc0_0000_0000;
localparam int STREAM_GPA_PAGES = 32;

// A request whose answer the stream tests judge against the bound. The bound is the
// spec's two walks and the wait for a walker, plus one walk for each covering command,
// and walks are counted by reads of the leaf PTE.
typedef struct {
  int              core;
  ist_core_req_t   req;
  int              asid;
  int              vmid;
  longint unsigned leaf_slot;
  int              g_count;
  longint unsigned g_page[4];
  int unsigned     walk_cycles;
  int unsigned     allowance;
  bit              bounded;
  bit              repeat_request;
  bit              waiting;
  longint unsigned queued;
  int unsigned     reads_at_queue;
  int unsigned     answers;
  int unsigned     restarted;
} tracked_t;

typedef struct {
  bcast_t          b;
  longint unsigned completed;
} sent_t;

typedef struct {
  int unsigned     commands;
  int unsigned     refusals;
  int unsigned     answers;
  int unsigned     over;
  int unsigned     late;
  int unsigned     restarted;
  int unsigned     latency_max;
  int unsigned     bound_margin_min;
} stream_tally_t;

tracked_t        tracked[$];
sent_t           sent[$];
int              sent_open;
int unsigned     rsp_cursor[NUM_CORES];
stream_tally_t   tally;
string           stream_tag;

// Cases that the tests require to have happened
int unsigned     marked_in_flight;
int unsigned     gvma_table_cases;
int unsigned     gvma_final_cases;
int unsigned     gvma_slice_cases;

class ist_tb_tests_stream extends ist_tb_tests_corner;

// Bookkeeping

function automatic void stream_reset(string tag);
  tracked.delete();
  sent.delete();
  sent_open = 0;
  tally = '{default: 0};
  tally.bound_margin_min = 32'hffff_ffff;
  stream_tag = tag;
  for (int c = 0; c < NUM_CORES; c++) rsp_cursor[c] = rsp_log[c].size();
endfunction

function automatic int unsigned host_walk_cycles(int levels);
  return levels * (MEM_LATENCY + u_axi.extra_delay_max + 8);
endfunction

// Sv39 over Sv39x4 with cold walk caches: three VS reads and four G-stage walks
function automatic int unsigned guest_walk_cycles();
  return 15 * (MEM_LATENCY + u_axi.extra_delay_max + 8);
endfunction

function automatic int track_host(int c, page_t p, bit bounded, int unsigned allowance);
  tracked_t t;
  t = '{default: 0};
  t.core = c;
  t.req = make_req(c, p.va + 64'(8 * random_range(511)), ACC_LOAD, PRIV_S, core_cfg[c].status);
  t.asid = int'(core_cfg[c].satp[59:44]);
  t.leaf_slot = p.slot;
  t.walk_cycles = host_walk_cycles(p.levels);
  t.allowance = allowance;
  t.bounded = bounded;
  t.repeat_request = 1'b1;
  tracked.push_back(t);
  return tracked.size() - 1;
endfunction

// A guest page with the G pages of its walk: the three VS table pages and the final GPA
function automatic int track_guest(int c, int page, bit bounded, int unsigned allowance);
  tracked_t    t;
  guest_page_t pg;
  guest_t      g;
  pg = guest_pages[page];
  g = guests[pg.guest];
  t = '{default: 0};
  t.core = c;
  t.req = make_vreq(c, pg.guest, pg.va + 64'(8 * random_range(511)), ACC_LOAD, PRIV_S, ST_GUEST);
  t.asid = g.asid;
  t.vmid = g.vmid;
  t.leaf_slot = ist_vpt_slot(g.vroot, g.vlevels, g.groot, g.glevels, pg.va, 0, cycle);
  for (int l = 0; l < g.vlevels; l++) t.g_page[l] = ist_vpt_table_gpa(g.vroot, g.vlevels, g.groot, g.glevels, pg.va, l);
  t.g_page[g.vlevels] = pg.gpa;
  t.g_count = g.vlevels + 1;
  t.walk_cycles = guest_walk_cycles();
  t.allowance = allowance;
  t.bounded = bounded;
  t.repeat_request = 1'b1;
  tracked.push_back(t);
  return tracked.size() - 1;
endfunction

function automatic void ask(int k);
  tracked[k].waiting = 1'b1;
  tracked[k].queued = cycle;
  tracked[k].reads_at_queue = leaf_reads_of(tracked[k].leaf_slot);
  directed_req[tracked[k].core].push_back(tracked[k].req);
endfunction

// What a command covers, from the interface's table: FORM 0 only first-stage
// translations, FORM 1 guest VA pages, FORM 2 with ADDR only the G-stage translations
// of that guest physical page
function automatic bit command_covers(bcast_t b, tracked_t t);
  if (!t.req.virt) return b.form == 0 && (!b.has_addr || (b.addr >> 12) == (t.req.va >> 12)) &&
      (!b.has_asid || b.asid == t.asid);
  if (b.form == 0 || (b.has_vmid && b.vmid != t.vmid)) return 1'b0;
  if (b.form == 1) return (!b.has_addr || (b.addr >> 12) == (t.req.va >> 12)) && (!b.has_asid || b.asid == t.asid);
  if (!b.has_addr) return 1'b1;
  for (int i = 0; i < t.g_count; i++) if ((b.addr >> 12) == (t.g_page[i] >> 12)) return 1'b1;
  return 1'b0;
endfunction

// Covering commands outstanding at some time while the request was. A command counts
// as outstanding up to the poll that shows it complete, so the count is never too small.
function automatic int unsigned covering_during(tracked_t t, longint unsigned accepted, longint unsigned answered);
  int unsigned n;
  n = 0;
  foreach (sent[i]) begin
    if (sent[i].b.issued > answered) break;
    if (sent[i].completed != 0 && sent[i].completed < accepted) continue;
    if (command_covers(sent[i].b, t)) n++;
  end
  return n;
endfunction

function automatic int unsigned bound_of(tracked_t t, int unsigned covering);
  return (2 + covering) * t.walk_cycles + t.allowance + STREAM_SLACK;
endfunction

function automatic void judge(int k, rsp_log_t e);
  int unsigned covering;
  int unsigned reads;
  int unsigned latency;
  int unsigned bound;
  tracked_t    t;
  t = tracked[k];
  covering = covering_during(t, e.accept, e.answer);
  reads = leaf_reads_of(t.leaf_slot) - t.reads_at_queue;
  latency = int'(e.answer - e.accept);
  bound = bound_of(t, covering);
  tracked[k].answers++;
  tracked[k].waiting = 1'b0;
  if (reads > 1) begin
    tracked[k].restarted++;
    tally.restarted++;
  end
  if (!t.bounded) return;
  tally.answers++;
  if (latency > tally.latency_max) tally.latency_max = latency;
  if (latency <= bound && bound - latency < tally.bound_margin_min) tally.bound_margin_min = bound - latency;
  checked++;
  if (reads > covering + 1 || latency > bound) begin
    tally.over++;
    tb_error($sformatf(
             "core %0d %s va %h: accepted %0d answered %0d (%0d cycles, bound %0d), %0d leaf reads with %0d covering commands",
             t.core, t.req.virt ? "guest" : "host", t.req.va, e.accept, e.answer, latency, bound, reads, covering),
             stream_tag);
  end
endfunction

// New answers of the cores, matched to the waiting requests by page and context
function automatic void scan_answers();
  for (int c = 0; c < NUM_CORES; c++) begin
    while (rsp_cursor[c] < rsp_log[c].size()) begin
      rsp_log_t e;
      e = rsp_log[c][rsp_cursor[c]];
      rsp_cursor[c]++;
      foreach (tracked[k]) begin
        if (!tracked[k].waiting || tracked[k].core != c || e.accept < tracked[k].queued) continue;
        if ((e.req.va >> 12) != (tracked[k].req.va >> 12) || e.req.virt != tracked[k].req.virt ||
            e.req.satp != tracked[k].req.satp || e.req.hgatp != tracked[k].req.hgatp)
          continue;
        judge(k, e);
        break;
      end
    end
  end
endfunction

// A request that has waited past any bound its commands could give fails at once
function automatic void check_waiting(int unsigned commands_outstanding);
  foreach (tracked[k]) begin
    int unsigned covering;
    if (!tracked[k].waiting || !tracked[k].bounded) continue;
    covering = covering_during(tracked[k], tracked[k].queued, cycle);
    if (cycle - tracked[k].queued > bound_of(tracked[k], covering + commands_outstanding)) begin
      tally.late++;
      tb_error($sformatf("core %0d %s va %h: queued at %0d and unanswered after %0d cycles with %0d covering commands",
                         tracked[k].core, tracked[k].req.virt ? "guest" : "host", tracked[k].req.va,
                         tracked[k].queued, cycle - tracked[k].queued, covering), stream_tag);
      tracked[k].bounded = 1'b0;
    end
  end
endfunction

function automatic void ask_again();
  foreach (tracked[k])
  if (!tracked[k].waiting && tracked[k].repeat_request && directed_req[tracked[k].core].size() < 4) ask(k);
endfunction

task automatic stream_poll_once();
  int unsigned completed;
  review_poll(completed);
  while (sent_open < sent.size() && int'(completed - sent[sent_open].b.seq) >= 0) begin
    sent[sent_open].completed = cycle;
    sent_open++;
  end
endtask

// Queue one command, polling and scanning while the queue refuses it
task automatic stream_send(bcast_t b);
  bit              refused;
  longint unsigned start;
  sent_t           s;
  start = cycle;
  forever begin
    bcast_issue(b, refused);
    if (!refused) break;
    tally.refusals++;
    stream_poll_once();
    scan_answers();
    if (cycle - start > 20000) begin
      tb_error("broadcast queue refused a command for 20000 cycles", "stream_queue_stuck");
      return;
    end
  end
  s.b = b;
  s.completed = 0;
  sent.push_back(s);
  tally.commands++;
endtask

task automatic stream_settle(int unsigned limit);
  longint unsigned start;
  bit              any;
  start = cycle;
  do begin
    stream_poll_once();
    scan_answers();
    any = 1'b0;
    foreach (tracked[k]) if (tracked[k].waiting) any = 1'b1;
  end while ((any || bcast_queue.size() > 0) && cycle - start < limit);
  foreach (tracked[k])
  if (tracked[k].waiting)
    tb_error($sformatf("core %0d va %h: unanswered %0d cycles after the stream", tracked[k].core, tracked[k].req.va,
                       cycle - tracked[k].queued), "stream_unanswered");
endtask

function automatic void print_tally(string what);
  $display("%s: %0d commands, %0d refusals on a full queue, %0d bounded answers, longest %0d cycles, closest to the bound by %0d cycles, %0d restarted requests, %0d over the bound, %0d unanswered past it",
           what, tally.commands, tally.refusals, tally.answers, tally.latency_max, tally.bound_margin_min,
           tally.restarted, tally.over, tally.late);
endfunction

// An address in a 512 GiB region that no table of the tests maps, canonical for Sv48
function automatic longint unsigned far_va();
  return (64'(random_range(191, 128)) << 39) | (64'(random_range(32'h7ff_ffff)) << 12);
endfunction

// Commands that cover no first-stage walk of ASIDs 1 and 2
function automatic bcast_t host_foreign_command(longint unsigned near_va);
  int roll;
  roll = random_range(ist_cfg_pkg::FULL_BUILD ? 5 : 4);
  case (roll)
    0, 1: return command(0, 1'b1, far_va(), 1'b0, 0, 1'b0, 0);
    2: return command(0, 1'b1, far_va(), 1'b1, FOREIGN_ASID, 1'b0, 0);
    3: return command(0, 1'b1, near_va, 1'b1, FOREIGN_ASID, 1'b0, 0);
    4: return command(random_range(2, 1), 1'b1, near_va, 1'b0, 0, 1'b1, FOREIGN_VMID);
    default: return command(2, 1'b1, STREAM_GPA_BASE, 1'b0, 0, 1'b1, FOREIGN_VMID);
  endcase
endfunction

// Page-fault and leaf misses, marked once by a covering command, then commands that
// cover none of them with the queue kept full

task automatic test_bcast_stream_uncovered();
  int unsigned stream_cycles;
  if (ist_cfg_pkg::FULL_BUILD) full_setup();
  else setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;
  u_axi.extra_delay_max = 400;
  stream_cycles = 12000;
  raise_cycle_limit(200000);
  start_block();
  bcast_reset_state();
  stream_reset("uncovered_bound");

  for (int round = 0; round < 3; round++) begin
    int              victims[$];
    int              reads_before;
    longint unsigned stop;
    tracked.delete();
    reads_before = u_axi.reads;
    for (int k = 0; k < 2; k++) begin
      int c;
      c = k == 0 ? (round + seed) % 4 : 4 + (round + seed) % 4;
      for (int i = 0; i < 4; i++) begin
        page_t p;
        p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, i % 2 == 0 ? 64'h0 : LEAF_RWX, 0);
        victims.push_back(track_host(c, p, 1'b1, 0));
      end
    end
    foreach (victims[i]) begin
      tracked[victims[i]].repeat_request = 1'b0;
      ask(victims[i]);
    end
    for (int n = 0; n < 400 && u_axi.reads - reads_before < 8; n++) tick(1);

    // One covering command: every first-stage translation, or each victim's page
    if (round % 2 == 0) begin
      stream_send(command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0));
    end else begin
      foreach (victims[i]) stream_send(command(0, 1'b1, tracked[victims[i]].req.va, 1'b1, tracked[victims[i]].asid,
                                               1'b0, 0));
    end
    foreach (victims[i]) if (tracked[victims[i]].waiting) marked_in_flight++;

    // The stream. Faulting victims ask again once answered, so later walks meet it too.
    stop = cycle + stream_cycles;
    foreach (victims[i]) if (i % 2 == 0) tracked[victims[i]].repeat_request = 1'b1;
    while (cycle < stop) begin
      stream_send(host_foreign_command(tracked[victims[random_range(victims.size() - 1)]].req.va));
      stream_poll_once();
      scan_answers();
      check_waiting(0);
      ask_again();
    end
    foreach (tracked[k]) tracked[k].repeat_request = 1'b0;
    stream_settle(4 * answer_bound);
  end
  drain();
  print_tally("uncovered stream");
  require(tally.refusals > 0, "the stream filled the command queue", "uncovered_queue_full");
  require(tally.answers >= 24, "victims answered", "uncovered_answers");
  require(marked_in_flight > 0, "victims in flight at the covering command", "uncovered_marked");
endtask

// Sixteen walks that a stream covers hold every walker, while uncovered misses of
// another core wait for one. Full build: a FORM 1 stream of one VMID over guest walks,
// and host misses. Native build: FORM 0 with ADDR and ASID over four pages that four
// cores walk, and misses of another ASID.

task automatic test_bcast_stream_walkers();
  int              gi;
  int              covered_vmid;
  int              hosts[$];
  longint unsigned shared_va[4];
  int unsigned     allowance;
  int unsigned     covered_answers;
  int unsigned     rotation;
  int              covered_cores;
  longint unsigned stop;
  if (ist_cfg_pkg::FULL_BUILD) full_setup();
  else setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;
  u_axi.extra_delay_max = ist_cfg_pkg::FULL_BUILD ? 40 : 160;
  raise_cycle_limit(200000);
  covered_cores = 4;
  covered_vmid = 21;

  // Covered requests: sixteen faulting walks, four for each of cores 0 to 3
  if (ist_cfg_pkg::FULL_BUILD) begin
    gi = new_guest(3, 3, covered_vmid, 5);
    allowance = guest_walk_cycles();
  end else begin
    allowance = host_walk_cycles(3);
    for (int i = 0; i < 4; i++) shared_va[i] = map_page(root39, 3, SZ_4K, 64'h0, 0).va;
  end

  // Uncovered requests: faulting host pages of cores 6 and 7 (Sv48, ASID 2)
  stream_reset("walkers_bound");
  for (int c = 6; c < 8; c++) begin
    for (int i = 0; i < 2; i++) hosts.push_back(track_host(c, map_page(root48, 4, SZ_4K, 64'h0, 0), 1'b1, allowance));
  end
  start_block();
  bcast_reset_state();

  for (int c = 0; c < covered_cores; c++) begin
    for (int i = 0; i < 4; i++) begin
      if (ist_cfg_pkg::FULL_BUILD) begin
        void'(track_guest(c, map_guest_page(gi, SZ_4K, SZ_4K, 64'h0, G_LEAF), 1'b0, 0));
      end else begin
        page_t p;
        p.va = shared_va[i];
        p.slot = ist_pt_slot(root39, 3, shared_va[i], 0, cycle);
        p.levels = 3;
        void'(track_host(c, p, 1'b0, 0));
      end
    end
  end
  foreach (tracked[k]) tracked[k].repeat_request = !tracked[k].bounded;
  ask_again();
  for (int n = 0; n < 600 && total_outstanding() < 16; n++) tick(1);
  require(total_outstanding() >= 16, $sformatf("sixteen covered misses out (%0d)", total_outstanding()),
          "walkers_covered_out");
  tick(100);

  // The stream, with the uncovered misses asked once it runs
  stop = cycle + 8000;
  rotation = 0;
  covered_answers = 0;
  while (cycle < stop) begin
    if (ist_cfg_pkg::FULL_BUILD) stream_send(command(1, 1'b0, 0, 1'b0, 0, 1'b1, covered_vmid));
    else stream_send(command(0, 1'b1, shared_va[rotation % 4], 1'b1, 1, 1'b0, 0));
    rotation++;
    if (rotation == 4) foreach (hosts[i]) tracked[hosts[i]].repeat_request = 1'b1;
    stream_poll_once();
    scan_answers();
    check_waiting(0);
    ask_again();
  end
  foreach (tracked[k]) tracked[k].repeat_request = 1'b0;
  foreach (hosts[i]) covered_answers += tracked[hosts[i]].answers;
  stream_settle(4 * answer_bound);
  drain();
  print_tally("covering stream over sixteen walks");
  $display("covering stream: %0d uncovered answers while the stream ran", covered_answers);
  require(covered_answers >= 8, "uncovered misses answered while the stream ran", "walkers_uncovered_answered");
  require(tally.commands > 200, "commands in the stream", "walkers_commands");
endtask

// A per-page FORM 2 stream of one VMID while that VMID's cores miss outside the range.
// One page of the VMID has its final GPA in the range, and its G leaf moves before each
// command for it, so its walk is restarted and must come back with the new mapping.

task automatic test_bcast_stream_gvma_pages();
  int              gi;
  int              vmid;
  int              moving;
  int              moving_k;
  longint unsigned moving_gpa;
  longint unsigned moving_pte;
  longint unsigned moving_seen;
  int unsigned     moving_new;
  int unsigned     moving_checked;
  int unsigned     moving_commands;
  longint unsigned saved_gpa;
  longint unsigned stop;
  int unsigned     next_page;
  int              moving_seq;
  full_setup();
  vmid = 37;
  gi = new_guest(3, 3, vmid, 6);
  u_axi.extra_delay_max = 40;
  raise_cycle_limit(200000);
  stream_reset("gvma_pages_bound");

  // Requests of cores 0 to 3 outside the range, half of them faulting
  for (int c = 0; c < 4; c++) begin
    for (int i = 0; i < 3; i++) begin
      int page;
      page = map_guest_page(gi, SZ_4K, SZ_4K, i == 0 ? 64'h0 : LEAF_RWX, G_LEAF);
      void'(track_guest(c, page, 1'b1, 0));
    end
  end

  // The page inside the range, asked by core 4
  saved_gpa = guests[gi].next_gpa;
  guests[gi].next_gpa = STREAM_GPA_BASE;
  moving = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
  guests[gi].next_gpa = saved_gpa;
  moving_gpa = guest_pages[moving].gpa;
  moving_pte = pieces[guest_pages[moving].first_piece].g_pte;
  moving_k = track_guest(4, moving, 1'b0, 0);
  foreach (tracked[k]) begin
    for (int i = 0; i < tracked[k].g_count; i++) begin
      if (k != moving_k && (tracked[k].g_page[i] >> 30) == (STREAM_GPA_BASE >> 30))
        tb_error($sformatf("G page %h of a request lies in the 1 GiB of the range", tracked[k].g_page[i]),
                 "gvma_pages_setup");
    end
  end
  start_block();
  bcast_reset_state();
  ask_again();
  tick(200);

  stop = cycle + 8000;
  next_page = 1;
  moving_seq = -1;
  moving_seen = 0;
  moving_new = 0;
  moving_checked = 0;
  moving_commands = 0;
  while (cycle < stop) begin
    longint unsigned gpa;
    if (tally.commands % 8 == 7) begin
      moving_pte = g_pte_of(SZ_4K, G_LEAF, 0);
      g_write(gi, moving_gpa, SZ_4K, moving_pte);
      gpa = moving_gpa;
      moving_commands++;
    end else begin
      gpa = STREAM_GPA_BASE + 64'(next_page) * 4096;
      next_page = next_page % (STREAM_GPA_PAGES - 1) + 1;
    end
    stream_send(command(2, 1'b1, gpa, 1'b0, 0, 1'b1, vmid));
    if (gpa == moving_gpa) moving_seq = int'(sent[$].b.seq);
    stream_poll_once();
    scan_answers();
    check_waiting(0);
    ask_again();
  end
  foreach (tracked[k]) tracked[k].repeat_request = 1'b0;
  stream_settle(4 * answer_bound);

  // Answers of the moving page after the last command for it completed carry its last G leaf
  foreach (sent[i]) if (int'(sent[i].b.seq) == moving_seq) moving_seen = sent[i].completed;
  foreach (rsp_log[4][i]) begin
    rsp_log_t e;
    e = rsp_log[4][i];
    if (!e.req.virt || (e.req.va >> 12) != (tracked[moving_k].req.va >> 12) || moving_seen == 0 ||
        e.answer <= moving_seen)
      continue;
    moving_checked++;
    if (!e.rsp.fault && same_page(64'(e.rsp.pa), moving_pte, SZ_4K)) moving_new++;
    else tb_error($sformatf("moving page answered at %0d with fault %0d pa %h, expected the G leaf %h", e.answer,
                            e.rsp.fault, e.rsp.pa, moving_pte), "gvma_pages_new_mapping");
  end
  if (moving_checked == 0) begin
    push_vreq(4, guest_pages[moving].guest, tracked[moving_k].req.va, ACC_LOAD);
    drain();
    foreach (rsp_log[4][i]) begin
      rsp_log_t e;
      e = rsp_log[4][i];
      if (e.answer <= moving_seen || !e.req.virt || (e.req.va >> 12) != (tracked[moving_k].req.va >> 12)) continue;
      moving_checked++;
      if (!e.rsp.fault && same_page(64'(e.rsp.pa), moving_pte, SZ_4K)) moving_new++;
      else tb_error($sformatf("moving page answered at %0d with fault %0d pa %h, expected the G leaf %h", e.answer,
                              e.rsp.fault, e.rsp.pa, moving_pte), "gvma_pages_new_mapping");
    end
  end
  drain();
  print_tally("per-page FORM 2 stream");
  $display("per-page FORM 2 stream: %0d commands for the moving page, %0d of its requests restarted, %0d answers after the last one checked",
           moving_commands, tracked[moving_k].restarted, moving_checked);
  require(tally.answers >= 40, "requests outside the range answered", "gvma_pages_answers");
  require(moving_new > 0, "the moving page answered with its last G leaf", "gvma_pages_moving_answered");
  require(moving_commands >= 10, "commands for the moving page", "gvma_pages_moving_commands");
endtask

// FORM 2 with ADDR against a walk in flight that used the page as a VS table page or as
// its final GPA, and against a slice entry whose final GPA is the page

// A VS table page moves to a new host page, which holds the same PTEs except that the
// request's leaf points to a new GPA. Returns the G leaf of that GPA.
function automatic longint unsigned move_table_page(int gi, longint unsigned va, longint unsigned table_gpa);
  longint unsigned old_hpa;
  longint unsigned new_hpa;
  longint unsigned new_gpa;
  longint unsigned g_pte;
  longint unsigned index;
  old_hpa = ist_gpa_to_hpa(guests[gi].groot, guests[gi].glevels, table_gpa);
  new_hpa = ist_pt_alloc(cycle);
  new_gpa = alloc_gpa(gi, 64'h1000);
  g_pte = g_pte_of(SZ_4K, G_LEAF, 0);
  g_write(gi, new_gpa, SZ_4K, g_pte);
  index = (va >> 12) & 64'h1ff;
  for (longint unsigned i = 0; i < 512; i++) begin
    longint unsigned word;
    word = i == index ? vs_pte_of(new_gpa, SZ_4K, LEAF_RWX, 0) : ist_mem_peek(old_hpa + 8 * i);
    if (word != 0) ist_mem_write(new_hpa + 8 * i, word, cycle);
  end
  g_write(gi, table_gpa, SZ_4K, pte_of(new_hpa >> 12, G_LEAF));
  return g_pte;
endfunction

function automatic bit answered_with(rsp_log_t e, longint unsigned g_pte);
  return !e.rsp.fault && same_page(64'(e.rsp.pa), g_pte, SZ_4K);
endfunction

// The last answer on core c to the page of va, accepted from `since` on
function automatic bit answer_since(int c, longint unsigned va, longint unsigned since, output rsp_log_t found);
  found = '{default: 0};
  for (int i = rsp_log[c].size() - 1; i >= 0; i--) begin
    if (rsp_log[c][i].accept < since) break;
    if (rsp_log[c][i].req.virt && (rsp_log[c][i].req.va >> 12) == (va >> 12)) begin
      found = rsp_log[c][i];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// One case: 0 a walk in flight over the VS leaf table page, 1 a walk in flight past
// its VS leaf, 2 a slice entry by its final GPA
task automatic gvma_cover_case(int gi, int kind, int round);
  int              page;
  guest_page_t     pg;
  longint unsigned va;
  longint unsigned table_gpa;
  longint unsigned watch_slot;
  longint unsigned g_pte;
  longint unsigned gpa;
  longint unsigned start;
  longint unsigned done_at;
  int unsigned     reads_before;
  bit              in_flight;
  bit              done;
  bcast_t          b;
  rsp_log_t        e;
  string           what;
  int              c;
  int              other;
  c = round % 4;
  other = 4 + round % 4;
  page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
  pg = guest_pages[page];
  va = pg.va + 64'(8 * random_range(511));
  table_gpa = ist_vpt_table_gpa(guests[gi].vroot, guests[gi].vlevels, guests[gi].groot, guests[gi].glevels, pg.va, 0);
  what = kind == 0 ? "VS table page" : kind == 1 ? "final GPA in flight" : "final GPA of a slice entry";

  // The walk reaches the point where it has used the G-stage translation of the page
  if (kind == 2) begin
    push_vreq(c, gi, va, ACC_LOAD);
    drain();
    start = cycle;
    reads_before = u_axi.reads;
    push_vreq(other, gi, va + 8, ACC_LOAD);
    drain();
    require(answer_since(other, va, start, e) && u_axi.reads == reads_before && e.answer - e.accept < 20, $sformatf(
            "%s: core %0d hit the slice entry of core %0d (%0d reads, %0d cycles)", what, other, c,
            u_axi.reads - reads_before, e.answer - e.accept), "gvma_cover_slice_hit");
    gvma_slice_cases++;
  end else begin
    watch_slot = kind == 0 ? table_g_slot_at(gi, pg.va, 0) :
        ist_vpt_slot(guests[gi].vroot, guests[gi].vlevels, guests[gi].groot, guests[gi].glevels, pg.va, 0, cycle);
    reads_before = leaf_reads_of(watch_slot);
    start = cycle;
    push_vreq(c, gi, va, ACC_LOAD);
    for (int n = 0; n < 4000 && leaf_reads_of(watch_slot) == reads_before; n++) tick(1);
    require(leaf_reads_of(watch_slot) > reads_before, $sformatf("%s: the walk read %h", what, watch_slot),
            "gvma_cover_walk_read");
  end

  // Memory changes, then the command
  if (kind == 0) begin
    g_pte = move_table_page(gi, pg.va, table_gpa);
    gpa = table_gpa;
  end else begin
    g_pte = g_pte_of(SZ_4K, G_LEAF, 0);
    g_write(gi, pg.gpa, SZ_4K, g_pte);
    gpa = pg.gpa;
  end
  b = command(2, 1'b1, gpa + 64'(8 * random_range(511)), 1'b0, 0, round % 3 != 2, guests[gi].vmid);
  b.irq = 1'b1;
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  irq_shoot_armed = 1'b1;
  issue_command(b, 4000);
  in_flight = kind != 2 && !answer_since(c, va, start, e);
  for (int n = 0; n < 2000 && irq_shoot_armed; n++) tick(1);
  require(!irq_shoot_armed, $sformatf("%s: command %0d completed", what, b.seq), "gvma_cover_completed");
  done_at = irq_shoot_armed ? cycle : irq_shoot_cycle - 1;
  review_wait(b.seq, 2000, done);
  drain();

  // The walk in flight, if it answered after the completion
  if (in_flight) begin
    if (kind == 0) gvma_table_cases++;
    else gvma_final_cases++;
    if (answer_since(c, va, start, e) && e.answer > done_at) begin
      checked++;
      if (!answered_with(e, g_pte))
        tb_error($sformatf("%s: walk in flight at command %0d answered at %0d after completion at %0d with fault %0d pa %h, expected G leaf %h",
                           what, b.seq, e.answer, done_at, e.rsp.fault, e.rsp.pa, g_pte), "gvma_cover_new_mapping");
    end
  end

  // Later requests of both cores, through the L1, the slice or a walk
  start = cycle;
  push_vreq(c, gi, va + 16, ACC_LOAD);
  push_vreq(other, gi, va + 24, ACC_LOAD);
  drain();
  for (int k = 0; k < 2; k++) begin
    int who;
    who = k == 0 ? c : other;
    checked++;
    if (!answer_since(who, va, start, e) || !answered_with(e, g_pte))
      tb_error($sformatf("%s: core %0d after command %0d (VMID %0d) answered with fault %0d pa %h, expected G leaf %h",
                         what, who, b.seq, b.has_vmid, e.rsp.fault, e.rsp.pa, g_pte), "gvma_cover_new_mapping");
  end
  $display("G-stage address command, %s: round %0d, command %0d %s VMID, walk %s at the command", what, round, b.seq,
           b.has_vmid ? "with" : "without", kind == 2 ? "none" : in_flight ? "in flight" : "answered");
endtask

task automatic test_gvma_addr_cover();
  int gi;
  full_setup();
  gi = new_guest(3, 3, 41, 8);
  u_axi.extra_delay_max = 160;
  raise_cycle_limit(300000);
  start_block();
  bcast_reset_state();
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);

  // Global mode, so another core's probe reaches the slice entry
  fence_all_cores();
  reg_write(REG_CTRL, 32'h1);
  reg_expect(REG_CTRL, 32'h1, 32'h1, "global mode set", "gvma_cover_global");
  for (int round = 0; round < 6; round++) begin
    for (int kind = 0; kind < 3; kind++) gvma_cover_case(gi, kind, round);
  end
  review_wait_all(20000);
  drain();
  require(gvma_table_cases >= 2 && gvma_final_cases >= 2, $sformatf(
          "walks in flight at the command (%0d over the table page, %0d past the leaf)", gvma_table_cases,
          gvma_final_cases), "gvma_cover_in_flight");
endtask

// Latency of every form with sixteen walks in flight

function automatic string latency_form_name(int form, bit has_addr, bit has_asid, bit has_vmid);
  string name;
  name = $sformatf("bcast_form%0d", form);
  if (has_addr) name = {name, "_addr"};
  if (has_asid) name = {name, "_asid"};
  if (has_vmid) name = {name, "_vmid"};
  if (!has_addr && !has_asid && !has_vmid) name = {name, "_none"};
  return {name, "_latency"};
endfunction

// Eight guest walks (cores 0 to 3) and eight host walks (cores 4 to 7) in the full
// build, sixteen host walks in the native build, each past its first read
task automatic form_walks(int gi, output page_t host[$], output guest_page_t guest[$]);
  int unsigned reads_before;
  int unsigned answered_before;
  int unsigned in_flight;
  reads_before = u_axi.reads;
  answered_before = total_responses();
  host.delete();
  guest.delete();
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < 2; i++) begin
      if (ist_cfg_pkg::FULL_BUILD && c < 4) begin
        int page;
        page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF);
        guest.push_back(guest_pages[page]);
        push_vreq(c, gi, guest_pages[page].va, ACC_LOAD);
      end else begin
        page_t p;
        p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
        host.push_back(p);
        push_req(c, p.va, ACC_LOAD);
      end
    end
  end
  for (int n = 0; n < 400 && (u_axi.reads - reads_before < 16 || total_outstanding() < 16); n++) tick(1);
  in_flight = total_responses() == answered_before ? total_outstanding() : 0;
  require(in_flight >= 16 && u_axi.reads - reads_before >= 16, $sformatf(
          "sixteen walks in flight at the command (%0d misses out, %0d reads made)", in_flight,
          u_axi.reads - reads_before), "forms_walks_in_flight");
endtask

task automatic test_bcast_latency_forms();
  int          gi;
  int          forms;
  int          samples;
  int unsigned worst[3][2][2][2];
  if (ist_cfg_pkg::FULL_BUILD) begin
    full_setup();
    gi = new_guest(3, 3, 29, 4);
  end else begin
    setup_tables();
    gi = -1;
  end
  forms = ist_cfg_pkg::FULL_BUILD ? 3 : 1;
  samples = 2;
  if ($value$plusargs("form_samples=%d", samples)) samples = samples < 1 ? 1 : samples;
  u_axi.extra_delay_max = 0;
  raise_cycle_limit(600000);
  start_block();
  bcast_reset_state();
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  worst = '{default: 0};
  for (int form = 0; form < forms; form++) begin
    for (int operands = 0; operands < 8; operands++) begin
      for (int n = 0; n < samples; n++) begin
        page_t           host[$];
        guest_page_t     guest[$];
        bcast_t          b;
        bit              has_addr;
        bit              has_asid;
        bit              has_vmid;
        longint unsigned addr;
        int              asid;
        int unsigned     latency;
        has_addr = operands[0];
        has_asid = operands[1];
        has_vmid = operands[2];
        form_walks(gi, host, guest);
        if (form == 0) begin
          page_t p;
          p = host[random_range(host.size() - 1)];
          addr = p.va;
          asid = p.levels == 3 ? 1 : 2;
        end else begin
          guest_page_t g;
          g = guest[random_range(guest.size() - 1)];
          addr = form == 1 ? g.va : g.gpa;
          asid = guests[gi].asid;
        end
        b = command(form, has_addr, addr, has_asid, asid, has_vmid, gi >= 0 ? guests[gi].vmid : 3);
        nested_sample(b, latency);
        $display("%s sample %0d: %0d cycles", latency_form_name(form, has_addr, has_asid, has_vmid), n, latency);
        if (latency > worst[form][has_addr][has_asid][has_vmid]) worst[form][has_addr][has_asid][has_vmid] = latency;
        settle();
      end
    end
  end
  review_wait_all(20000);
  for (int form = 0; form < forms; form++) begin
    for (int operands = 0; operands < 8; operands++) begin
      int unsigned target;
      int unsigned value;
      string       name;
      bit          ok;
      target = operands[0] ? 60 : 400;
      value = worst[form][operands[0]][operands[1]][operands[2]];
      name = latency_form_name(form, operands[0], operands[1], operands[2]);
      ok = value <= target;
      $display("FIGURE %s = %0d cycles (target <= %0d, 16 walks in flight, worst of %0d) measured by make test: %s",
               name, value, target, samples, ok ? "met" : "MISSED");
      checked++;
      if (!ok) begin
        figures_failed++;
        tb_error($sformatf("%s: %0d cycles against %0d", name, value, target), "forms_latency");
      end
    end
  end
endtask

endclass
