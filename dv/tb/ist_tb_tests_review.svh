// Review tests: fence streams, stuck words, NAPOT remaps and broadcasts against walks

localparam int unsigned REG_RETIRE_STATUS = 'h300;
localparam int unsigned REG_RETIRE = 'h380;
localparam logic [31:0] RETIRE_FIELDS = 32'h00ff_07f0;
localparam logic [31:0] RETIRE_VALID = 32'h8000_0000;
localparam int UNRELATED_ASID = 9;
localparam int UNRELATED_VMID = 13;

longint unsigned stream_pages[$];
int              stream_guest;

// What reached the block during the current round, printed when the round fails
string           round_notes [$];

// PTE reads of the current victim's walk, noted with their cycle
longint unsigned watched_slots[$];

always @(posedge clk) begin
  if (rst_n && axi_arvalid && axi_arready) begin
    foreach (watched_slots[i])
    if (64'(axi_araddr) == watched_slots[i]) round_notes.push_back($sformatf("cycle %0d read of level %0d PTE", cycle, i));
  end
end

// Next L1 that has not yet seen the page, so every access reaches the shared arrays
// in global mode: the DTLBs of cores 0 to 7, then their ITLBs
int lookup_turn[longint unsigned];

class ist_tb_tests_review extends ist_tb_tests_campaign;

// Broadcast completions

// The model gets each completed command with its VMID, so that the H forms cover
// guest translations as their instructions do
task automatic review_poll(output int unsigned completed);
  logic [31:0] data;
  reg_read(REG_BCAST_COMPLETED, data);
  completed = data;
  checked++;
  if (int'(data - bcast_completed_seen) < 0)
    tb_error($sformatf("BCAST_COMPLETED went back from %0d to %0d", bcast_completed_seen, data),
             "review_completed_backward");
  while (bcast_queue.size() > 0 && int'(data - bcast_queue[0].seq) >= 0) begin
    bcast_t b;
    b = bcast_queue.pop_front();
    ist_model_broadcast_vmid(b.form, b.has_addr, b.addr, b.has_asid, b.asid, b.has_vmid, b.vmid, b.issued, cycle);
  end
  bcast_completed_seen = data;
endtask

task automatic review_wait(int unsigned seq, int unsigned limit, output bit done);
  int unsigned     completed;
  longint unsigned start;
  start = cycle;
  do begin
    review_poll(completed);
  end while (int'(completed - seq) < 0 && cycle - start < limit);
  done = int'(completed - seq) >= 0;
endtask

task automatic review_wait_all(int unsigned limit);
  bit done;
  if (bcast_queue.size() == 0) return;
  review_wait(bcast_queue[$].seq, limit, done);
  if (!done) tb_error($sformatf("broadcast %0d not complete after %0d cycles", bcast_queue[$].seq, limit),
                      "review_bcast_timeout");
endtask

function automatic bcast_t command(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid,
                                   bit has_vmid, int vmid);
  bcast_t b;
  b = '{default: 0};
  b.form = form;
  b.has_addr = has_addr;
  b.addr = addr;
  b.has_asid = has_asid;
  b.asid = asid;
  b.has_vmid = has_vmid;
  b.vmid = vmid;
  return b;
endfunction

// Queue a command, polling while the queue is full
task automatic issue_command(inout bcast_t b, input int unsigned limit);
  bit              refused;
  int unsigned     completed;
  longint unsigned start;
  start = cycle;
  forever begin
    bcast_issue(b, refused);
    if (!refused) return;
    review_poll(completed);
    if (cycle - start > limit) begin
      tb_error($sformatf("broadcast queue still full after %0d cycles", limit), "review_queue_full");
      return;
    end
  end
endtask

// The latest answer to a request of the same address and translation context. Another
// VMID or address space on the same core may ask for the same address.
function automatic rsp_log_t last_answer(int c, ist_core_req_t req);
  rsp_log_t found;
  found.req = '0;
  found.rsp = '0;
  found.accept = 0;
  found.answer = 0;
  for (int i = rsp_log[c].size() - 1; i >= 0; i--) begin
    if (rsp_log[c][i].req.va == req.va && rsp_log[c][i].req.virt == req.virt && rsp_log[c][i].req.satp == req.satp &&
        rsp_log[c][i].req.vsatp == req.vsatp && rsp_log[c][i].req.hgatp == req.hgatp)
      return rsp_log[c][i];
  end
  return found;
endfunction

// Fence streams

// A walk that a stream of fences meets: one request and the PTE addresses of its
// walk, leaf first
typedef struct {
  int              core;
  ist_core_req_t   req;
  bit              virt;
  int              levels;
  int              asid;
  int              vmid;
  longint unsigned va;
  longint unsigned gpa;
  longint unsigned slot[4];
  page_t           page;
  int              guest_page;
} victim_t;

typedef struct {
  int unsigned commands;
  int unsigned covering;
  int unsigned locals;
  int unsigned rounds;
  int unsigned restarts;
  int unsigned latency_max;
} stream_stats_t;

function automatic string describe_command(bcast_t b);
  return $sformatf("cycle %0d command %0d FORM %0d%s%s%s", cycle, b.seq, b.form,
                   b.has_addr ? $sformatf(" ADDR %h", b.addr) : "", b.has_asid ? $sformatf(" ASID %0d", b.asid) : "",
                   b.has_vmid ? $sformatf(" VMID %0d", b.vmid) : "");
endfunction

function automatic string describe_fence(int c, ist_core_fence_t f);
  return $sformatf("cycle %0d core %0d local %s%s%s%s", cycle, c, f.insn.name(),
                   f.has_addr ? $sformatf(" addr %h", f.addr) : "", f.has_asid ? $sformatf(" asid %0d", f.asid) : "",
                   f.has_vmid ? $sformatf(" vmid %0d", f.vmid) : "");
endfunction

function automatic void print_notes();
  foreach (round_notes[i]) $display("  %s", round_notes[i]);
endfunction

function automatic int unsigned slot_reads(victim_t v, bit leaf_only);
  int unsigned n;
  n = 0;
  for (int l = 0; l < v.levels; l++) if (!leaf_only || l == 0) n += leaf_reads_of(v.slot[l]);
  return n;
endfunction

// A fresh page whose leaf is invalid, so its walk ends in a page fault
function automatic victim_t new_victim(int c, bit virt);
  victim_t v;
  v.core = c;
  v.gpa = 0;
  v.guest_page = -1;
  v.virt = virt;
  if (virt) begin
    guest_page_t pg;
    guest_t      g;
    g = guests[stream_guest];
    v.guest_page = map_guest_page(stream_guest, SZ_4K, SZ_4K, 64'h0, G_LEAF);
    pg = guest_pages[v.guest_page];
    v.va = pg.va;
    v.gpa = pg.gpa;
    v.levels = g.vlevels;
    v.asid = g.asid;
    v.vmid = g.vmid;
    for (int l = 0; l < v.levels; l++) v.slot[l] = ist_vpt_slot(g.vroot, g.vlevels, g.groot, g.glevels, v.va, l, cycle);
    v.req = make_vreq(c, stream_guest, v.va + 64'(8 * random_range(511)), ACC_LOAD, PRIV_S, ST_GUEST);
  end else begin
    longint unsigned root;
    v.levels = c < 4 ? 3 : 4;
    root = c < 4 ? root39 : root48;
    v.page = map_page(root, v.levels, SZ_4K, 64'h0, 0);
    v.va = v.page.va;
    v.asid = int'(core_cfg[c].satp[59:44]);
    for (int l = 0; l < v.levels; l++) v.slot[l] = ist_pt_slot(root, v.levels, v.va, l, cycle);
    v.req = make_req(c, v.va + 64'(8 * random_range(511)), ACC_LOAD, PRIV_S, core_cfg[c].status);
  end
  return v;
endfunction

// The leaf becomes a valid translation
function automatic void victim_map(inout victim_t v);
  if (v.virt) begin
    vs_write(stream_guest, v.va, SZ_4K, vs_pte_of(v.gpa, SZ_4K, LEAF_RWX, 0));
  end else begin
    v.page.pte = pte_of(random_ppn(SZ_4K), LEAF_RWX);
    rewrite_leaf(v.page, v.page.pte);
  end
endfunction

function automatic longint unsigned other_page();
  return stream_pages[random_range(stream_pages.size() - 1)] + 64'(16 * random_range(255));
endfunction

// Fences and commands that leave the victim's walk alone
function automatic ist_core_fence_t unrelated_local(int c, victim_t v);
  int roll;
  roll = random_range(5);
  if (c != v.core && roll == 0) return make_fence(FI_SFENCE_VMA, 1'b0, 0, 1'b0, 0);
  if (v.virt) begin
    case (roll % 3)
      0: return make_fence(FI_SFENCE_VMA, 1'b1, other_page(), 1'b0, 0);
      1: return make_hfence(FI_HFENCE_VVMA, 1'b0, 0, 1'b0, 0, 1'b1, UNRELATED_VMID);
      default: return make_hfence(FI_HFENCE_GVMA, 1'b0, 0, 1'b0, 0, 1'b1, UNRELATED_VMID);
    endcase
  end
  case (roll % 3)
    0: return make_fence(FI_SFENCE_VMA, 1'b1, other_page(), 1'b0, 0);
    1: return make_fence(FI_SFENCE_VMA, 1'b0, 0, 1'b1, UNRELATED_ASID);
    default: return make_fence(FI_SFENCE_VMA, 1'b1, other_page(), 1'b1, v.asid);
  endcase
endfunction

function automatic bcast_t unrelated_command(victim_t v);
  int roll;
  roll = random_range(5);
  if (v.virt) begin
    case (roll)
      0: return command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
      1: return command(0, 1'b1, v.va, 1'b1, v.asid, 1'b0, 0);
      2: return command(1, 1'b1, other_page(), 1'b0, 0, 1'b1, v.vmid);
      3: return command(1, 1'b0, 0, 1'b1, v.asid, 1'b1, UNRELATED_VMID);
      default: return command(2, roll == 4, v.gpa, 1'b0, 0, 1'b1, UNRELATED_VMID);
    endcase
  end
  case (roll)
    0: return command(0, 1'b1, other_page(), 1'b0, 0, 1'b0, 0);
    1: return command(0, 1'b0, 0, 1'b1, UNRELATED_ASID, 1'b0, 0);
    2: return command(0, 1'b1, other_page(), 1'b1, v.asid, 1'b0, 0);
    3: return command(0, 1'b1, v.va, 1'b1, UNRELATED_ASID, 1'b0, 0);
    default: return command(roll - 3, 1'b1, v.va, 1'b0, 0, 1'b1, UNRELATED_VMID);
  endcase
endfunction

// Fences and commands that cover the victim's walk
function automatic ist_core_fence_t covering_local(victim_t v);
  int roll;
  roll = random_range(2);
  if (v.virt) begin
    if (roll == 0) return make_hfence(FI_HFENCE_GVMA, 1'b0, 0, 1'b0, 0, 1'b1, v.vmid);
    return make_hfence(FI_HFENCE_VVMA, 1'b1, v.va, roll == 1, v.asid, 1'b1, v.vmid);
  end
  return make_fence(FI_SFENCE_VMA, roll != 1, v.va, roll != 0, v.asid);
endfunction

function automatic bcast_t covering_command(victim_t v);
  int roll;
  roll = random_range(3);
  if (v.virt) begin
    case (roll)
      0: return command(1, 1'b1, v.va, 1'b1, v.asid, 1'b1, v.vmid);
      1: return command(1, 1'b1, v.va, 1'b0, 0, 1'b0, 0);
      2: return command(1, 1'b0, 0, 1'b1, v.asid, 1'b1, v.vmid);
      default: return command(2, 1'b0, 0, 1'b0, 0, 1'b1, v.vmid);
    endcase
  end
  case (roll)
    0: return command(0, 1'b1, v.va, 1'b0, 0, 1'b0, 0);
    1: return command(0, 1'b1, v.va, 1'b1, v.asid, 1'b0, 0);
    2: return command(0, 1'b0, 0, 1'b1, v.asid, 1'b0, 0);
    default: return command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
  endcase
endfunction

// One step of an unrelated stream: a local fence on some core, or a command
task automatic unrelated_step(victim_t v, inout stream_stats_t stats);
  int          c;
  int unsigned completed;
  c = random_range(NUM_CORES - 1);
  if (random_range(2) == 0) begin
    // The victim's own core fences less often, so that its request is still taken
    if (directed_fence[c].size() == 0 && (c != v.core || random_range(3) == 0)) begin
      ist_core_fence_t f;
      f = unrelated_local(c, v);
      directed_fence[c].push_back(f);
      round_notes.push_back(describe_fence(c, f));
      stats.locals++;
    end
  end else if (bcast_queue.size() < BCAST_DEPTH) begin
    bcast_t b;
    bit     refused;
    b = unrelated_command(v);
    bcast_issue(b, refused);
    if (!refused) begin
      stats.commands++;
      round_notes.push_back(describe_command(b));
    end
  end
  review_poll(completed);
endtask

// Unrelated fences keep coming until the faulting walk answers. It must answer
// with one walk, because nothing covers it.
task automatic unrelated_round(victim_t v, inout stream_stats_t stats);
  int unsigned     leaf_before;
  int unsigned     all_before;
  int unsigned     answered_before;
  int unsigned     faults_before;
  int unsigned     commands_before;
  int unsigned     locals_before;
  longint unsigned start;
  int unsigned     leaf;
  int unsigned     all;
  int unsigned     latency;

  // Commands of the previous round complete first. One that left its own victim alone
  // can still cover this one, as FORM 0 without operands does for every V = 0 walk.
  review_wait_all(20000);

  leaf_before = slot_reads(v, 1'b1);
  all_before = slot_reads(v, 1'b0);
  answered_before = directed_answered[v.core];
  faults_before = core_stats[v.core].faults;
  commands_before = stats.commands;
  locals_before = stats.locals;
  start = cycle;
  round_notes.delete();
  watched_slots.delete();
  for (int l = 0; l < v.levels; l++) watched_slots.push_back(v.slot[l]);
  directed_req[v.core].push_back(v.req);
  while (directed_answered[v.core] == answered_before && cycle - start < answer_bound) begin
    unrelated_step(v, stats);
    tick(random_range(24, 2));
  end
  latency = int'(cycle - start);
  leaf = slot_reads(v, 1'b1) - leaf_before;
  all = slot_reads(v, 1'b0) - all_before;
  stats.rounds++;
  if (latency > stats.latency_max) stats.latency_max = latency;
  if (leaf > 1) stats.restarts += leaf - 1;
  $display("unrelated round: core %0d %s va %h answered after %0d cycles, %0d commands and %0d local fences meanwhile, %0d leaf reads, %0d PTE reads",
           v.core, v.virt ? "nested" : "single-stage", v.req.va, latency, stats.commands - commands_before,
           stats.locals - locals_before, leaf, all);
  require(directed_answered[v.core] > answered_before, $sformatf(
          "core %0d va %h: faulting walk answered while unrelated fences kept coming", v.core, v.req.va),
          "unrelated_walk_answered");
  require(core_stats[v.core].faults > faults_before, $sformatf("core %0d va %h: answered with its page fault", v.core,
                                                                v.req.va), "unrelated_page_fault");
  require(stats.commands - commands_before + stats.locals - locals_before >= 2, $sformatf(
          "core %0d va %h: fences arrived while the walk was in flight", v.core, v.req.va), "unrelated_fences_arrived");
  require(leaf == 1 && all <= v.levels, $sformatf(
          "core %0d va %h: one walk without restart (%0d leaf reads, %0d PTE reads)", v.core, v.req.va, leaf, all),
          "unrelated_no_restart");
  if (leaf != 1 || all > v.levels) begin
    $display("round from cycle %0d, leaf read last at cycle %0d:", start, u_axi.last_read[v.slot[0]]);
    print_notes();
  end
endtask

// Covering commands arrive while the walk is in flight, with local fences and
// unrelated commands between them. Each command may restart the walk once and local
// fences never do, so the leaf is read at most once more than the covering commands
// that arrived before the answer. Sometimes the leaf becomes valid in the middle,
// and an answer after a later covering command has completed must be the new one.
task automatic covering_round(victim_t v, inout stream_stats_t stats);
  int unsigned     leaf_before;
  int unsigned     all_before;
  int unsigned     answered_before;
  longint unsigned start;
  longint unsigned answered_at;
  int unsigned     covering_before_answer;
  int unsigned     count;
  int              remap_at;
  int unsigned     remap_seq;
  bit              remapped;
  longint unsigned remap_seen;
  int unsigned     completed;
  int unsigned     leaf;
  int unsigned     all;
  bit              seen;
  rsp_log_t        answer;
  leaf_before = slot_reads(v, 1'b1);
  all_before = slot_reads(v, 1'b0);
  answered_before = directed_answered[v.core];
  count = random_range(6, 3);
  remap_at = random_range(1) == 1 ? random_range(count - 2) : -1;
  remapped = 1'b0;
  remap_seq = 0;
  remap_seen = 0;
  covering_before_answer = 0;
  answered_at = 0;
  start = cycle;
  round_notes.delete();
  watched_slots.delete();
  for (int l = 0; l < v.levels; l++) watched_slots.push_back(v.slot[l]);
  directed_req[v.core].push_back(v.req);

  // Walk in flight
  seen = 1'b0;
  for (int n = 0; n < 3000 && !seen; n++) begin
    if (slot_reads(v, 1'b0) > all_before) seen = 1'b1;
    else tick(1);
  end
  require(seen, $sformatf("core %0d va %h: walk started", v.core, v.req.va), "covering_walk_started");

  for (int k = 0; k < count; k++) begin
    bcast_t          b;
    longint unsigned gap_end;
    if (k == remap_at) begin
      victim_map(v);
      remapped = 1'b1;
    end
    b = covering_command(v);
    issue_command(b, 4000);
    round_notes.push_back({describe_command(b), " (covering)"});
    if (remapped && remap_seq == 0) remap_seq = b.seq;
    if (directed_answered[v.core] == answered_before) covering_before_answer++;
    stats.commands++;
    stats.covering++;

    // Local fences, covering ones from the victim's core, and unrelated commands
    gap_end = cycle + random_range(300, 40);
    while (cycle < gap_end) begin
      int c;
      c = random_range(NUM_CORES - 1);
      if (directed_fence[c].size() == 0) begin
        ist_core_fence_t f;
        f = c == v.core ? covering_local(v) : unrelated_local(c, v);
        directed_fence[c].push_back(f);
        round_notes.push_back(describe_fence(c, f));
        stats.locals++;
      end
      if (random_range(3) == 0 && bcast_queue.size() < BCAST_DEPTH - 1) begin
        bcast_t other;
        bit     refused;
        other = unrelated_command(v);
        bcast_issue(other, refused);
        if (!refused) begin
          stats.commands++;
          round_notes.push_back(describe_command(other));
        end
      end
      review_poll(completed);
      if (remap_seq != 0 && remap_seen == 0 && int'(completed - remap_seq) >= 0) remap_seen = cycle;
      if (answered_at == 0 && directed_answered[v.core] > answered_before) answered_at = cycle;
      tick(random_range(30, 4));
    end
  end

  // The stream stops and the walk must answer
  while (bcast_queue.size() > 0 && cycle - start < answer_bound) begin
    review_poll(completed);
    if (remap_seq != 0 && remap_seen == 0 && int'(completed - remap_seq) >= 0) remap_seen = cycle;
    if (answered_at == 0 && directed_answered[v.core] > answered_before) answered_at = cycle;
  end
  while (directed_answered[v.core] == answered_before && cycle - start < 2 * answer_bound) tick(1);
  if (answered_at == 0 && directed_answered[v.core] > answered_before) answered_at = cycle;
  leaf = slot_reads(v, 1'b1) - leaf_before;
  all = slot_reads(v, 1'b0) - all_before;
  stats.rounds++;
  if (leaf > 1) stats.restarts += leaf - 1;
  if (answered_at != 0 && int'(answered_at - start) > int'(stats.latency_max))
    stats.latency_max = int'(answered_at - start);
  $display("covering round: core %0d %s va %h, %0d covering commands (%0d before the answer), answered after %0d cycles, %0d leaf reads, %0d PTE reads%s",
           v.core, v.virt ? "nested" : "single-stage", v.req.va, count, covering_before_answer, answered_at - start,
           leaf, all, remapped ? ", leaf made valid" : "");
  require(directed_answered[v.core] > answered_before, $sformatf(
          "core %0d va %h: walk answered once the covering commands stopped", v.core, v.req.va),
          "covering_walk_answered");
  require(leaf <= 1 + covering_before_answer && all <= v.levels * (1 + covering_before_answer), $sformatf(
          "core %0d va %h: at most one restart per covering command (%0d leaf reads, %0d PTE reads, %0d commands)",
          v.core, v.req.va, leaf, all, covering_before_answer), "covering_restarts");
  if (leaf > 1 + covering_before_answer || all > v.levels * (1 + covering_before_answer)) begin
    $display("round from cycle %0d, answered at cycle %0d:", start, answered_at);
    print_notes();
  end

  // An answer after the completion of a command that followed the change is the new translation
  answer = last_answer(v.core, v.req);
  if (remapped && remap_seen != 0 && answered_at > remap_seen + 1) begin
    require(answer.answer > remap_seen && !answer.rsp.fault, $sformatf(
            "core %0d va %h: answered after the covering command %0d completed with the new translation (fault %0d cause %0d)",
            v.core, v.req.va, remap_seq, answer.rsp.fault, answer.rsp.cause), "covering_new_translation");
  end
endtask

task automatic test_fence_stream(bit covering);
  stream_stats_t stats;
  int            kinds;
  stats = '{default: 0};
  if (ist_cfg_pkg::FULL_BUILD) begin
    full_setup();
    stream_guest = new_guest(3, 3, 5, 7);
  end else begin
    setup_tables();
  end
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;
  stream_pages.delete();
  for (int i = 0; i < 16; i++) begin
    page_t p;
    p = map_page(i % 2 == 0 ? root39 : root48, i % 2 == 0 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
    stream_pages.push_back(p.va);
  end

  // Reads answer within 200 cycles, so a walk takes long enough for many fences
  u_axi.extra_delay_max = 160;
  start_block();
  kinds = ist_cfg_pkg::FULL_BUILD ? 3 : 2;
  for (int n = 0; n < 8 * kinds; n++) begin
    victim_t v;
    case (n % kinds)
      0: v = new_victim(0, 1'b0);
      1: v = new_victim(4, 1'b0);
      default: v = new_victim(n % 2 == 0 ? 2 : 6, 1'b1);
    endcase
    if (covering) covering_round(v, stats);
    else unrelated_round(v, stats);
  end
  review_wait_all(20000);
  drain();
  $display("fence stream: %0d rounds, %0d commands (%0d covering), %0d local fences, %0d restarts, longest answer %0d cycles",
           stats.rounds, stats.commands, stats.covering, stats.locals, stats.restarts, stats.latency_max);
  require(stats.commands > 8 * kinds, "broadcast commands in the stream", "stream_commands");
  require(stats.locals > 8 * kinds, "local fences in the stream", "stream_local_fences");
endtask

// Stuck words and retire lists

task automatic fresh_lookup(page_t p);
  int n;
  n = lookup_turn.exists(p.va) ? lookup_turn[p.va] : 0;
  lookup_turn[p.va] = n + 1;
  if (n >= 2 * NUM_CORES) begin
    tb_error($sformatf("no fresh L1 left for va %h", p.va), "fresh_l1_missing");
    return;
  end
  push_req(n % NUM_CORES, p.va + 64'(8 * (n + 1)), n < NUM_CORES ? ACC_LOAD : ACC_FETCH);
  drain();
endtask

task automatic error_count_is(int array, int unsigned ce, int unsigned ue, string what, string tag);
  reg_expect(REG_ERR_COUNT + 4 * array, 32'hffff_ffff, {16'(ue), 16'(ce)}, what, tag);
endtask

task automatic retire_snapshot(int array, output logic [31:0] entries[4], output logic [31:0] status);
  for (int i = 0; i < 4; i++) reg_read(REG_RETIRE + 16 * array + 4 * i, entries[i]);
  reg_read(REG_RETIRE_STATUS, status);
endtask

// The list holds the logged word in `entry` and is otherwise unchanged, or with
// entry -1 is unchanged and OVERFLOW is set
task automatic expect_listed(int array, int entry, logic [31:0] location, logic [31:0] previous[4],
                             logic [31:0] status_before);
  logic [31:0] data;
  for (int i = 0; i < 4; i++) begin
    reg_read(REG_RETIRE + 16 * array + 4 * i, data);
    checked++;
    if (i == entry) begin
      if ((data & (RETIRE_VALID | RETIRE_FIELDS)) != (RETIRE_VALID | (location & RETIRE_FIELDS & ~32'h700)))
        tb_error($sformatf("array %0d: RETIRE[%0d] reads %h, expected the logged entry %h with way 0", array, i, data,
                           location), "retire_logged_entry");
    end else if (data[31] != previous[i][31] || (data[31] && data != previous[i])) begin
      tb_error($sformatf("array %0d: RETIRE[%0d] changed from %h to %h", array, i, previous[i], data),
               "retire_entry_changed");
    end
  end
  reg_read(REG_RETIRE_STATUS, data);
  checked++;
  if (entry < 0 && !data[array]) tb_error($sformatf("array %0d: OVERFLOW not set by a stuck entry with a full list", array),
                                          "retire_overflow_missing");
  if (entry >= 0 && data[array] != status_before[array])
    tb_error($sformatf("array %0d: OVERFLOW changed by a stuck entry with room in the list", array),
             "retire_overflow_changed");
endtask

// An L1 only detects errors, so a stuck flop is modelled by two injected words in a
// row in one entry. The first lookup drops the entry, the refill goes back into it
// with the second injection, and the next lookup reports it stuck.
task automatic l1_stuck(int array, int c, page_t p, int entry, output logic [31:0] location);
  ist_access_e access;
  int          codeword_bit;
  int unsigned hits_before;
  logic [31:0] previous[4];
  logic [31:0] status_before;
  access = array == ARR_ITLB ? ACC_FETCH : ACC_LOAD;
  retire_snapshot(array, previous, status_before);
  reg_write(REG_RAS_CLEAR, 32'h0100_0000 | (32'h101 << array));
  codeword_bit = L1_PPN_BIT + random_range(39);

  // The fill takes the first injection
  arm_injection(array, c, 1'b0, codeword_bit, codeword_bit);
  push_req(c, p.va, access);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h0, $sformatf("array %0d core %0d: fill took the injection", array, c),
             "l1_stuck_fill");

  // The lookup drops the entry, and the refill takes the second injection
  arm_injection(array, c, 1'b0, codeword_bit, codeword_bit);
  push_req(c, p.va + 8, access);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h0, $sformatf("array %0d core %0d: refill took the injection", array,
                                                                c), "l1_stuck_refill");
  tick(8);
  error_count_is(array, 0, 1, $sformatf("array %0d core %0d: first error counted as UE", array, c),
                 "l1_stuck_first_count");
  reg_expect(REG_LOG_STATUS, 32'h5, 32'h1, "L1 error logged, not corrected", "l1_stuck_log");
  reg_read(REG_LOG_LOCATION, location);
  require(location[2:0] == 3'(array) && location[7:4] == 4'(c) && location[10:8] == 3'h0, $sformatf(
          "array %0d core %0d: log location %h", array, c, location), "l1_stuck_location");

  // Found again before any clean lookup: stuck, dropped and listed
  push_req(c, p.va + 16, access);
  drain();
  tick(8);
  error_count_is(array, 0, 2, $sformatf("array %0d core %0d: stuck report counted as UE", array, c),
                 "l1_stuck_report_count");
  expect_listed(array, entry, location, previous, status_before);

  // The page is refilled elsewhere and hits cleanly
  hits_before = core_stats[c].hits;
  push_req(c, p.va + 24, access);
  drain();
  tick(8);
  require(core_stats[c].hits == hits_before + 1, $sformatf("array %0d core %0d: refilled page hits", array, c),
          "l1_stuck_refilled_hits");
  error_count_is(array, 0, 2, $sformatf("array %0d core %0d: no error after the entry left use", array, c),
                 "l1_stuck_quiet");
endtask

// In a slice and the giant array an injection only changes a word as it is filled,
// so a second injection armed while the lookup scrubs the word never makes it stuck
task automatic shared_no_stuck(int array, int inst, page_t p);
  int          codeword_bit;
  int unsigned reads_before;
  logic [31:0] previous[4];
  logic [31:0] status_before;
  retire_snapshot(array, previous, status_before);
  reg_write(REG_RAS_CLEAR, 32'h0100_0000 | (32'h101 << array));
  codeword_bit = array == ARR_GIANT ? 61 + random_range(39, 18) : 47 + random_range(39);
  reads_before = leaf_reads_of(p.slot);
  arm_injection(array, inst, 1'b0, codeword_bit, codeword_bit);
  fresh_lookup(p);
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h0, $sformatf("array %0d inst %0d: fill took the injection", array,
                                                                inst), "shared_stuck_fill");
  arm_injection(array, inst, 1'b0, codeword_bit, codeword_bit);
  fresh_lookup(p);
  fresh_lookup(p);
  fresh_lookup(p);
  tick(8);
  error_count_is(array, 1, 0, $sformatf("array %0d inst %0d: one correction, then clean", array, inst),
                 "shared_stuck_count");
  require(leaf_reads_of(p.slot) == reads_before + 1, $sformatf(
          "array %0d inst %0d: the corrected word keeps answering without a walk", array, inst),
          "shared_stuck_no_walk");
  for (int i = 0; i < 4; i++)
  reg_expect(REG_RETIRE + 16 * array + 4 * i, 32'hffff_ffff, previous[i], "retire list unchanged by an injection",
             "shared_stuck_list");
  reg_expect(REG_RETIRE_STATUS, 32'h7f, status_before, "OVERFLOW unchanged by an injection", "shared_stuck_overflow");
endtask

task automatic test_stuck_bit_retire();
  page_t           target;
  page_t           filler   [$];
  logic     [31:0] location;
  logic     [31:0] freed;
  int unsigned     hits_before;
  int unsigned     hits;
  int              first_core;
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 1, root39);
  lookup_turn.delete();
  start_block();
  reg_expect(REG_RETIRE_STATUS, 32'h7f, 32'h0, "RETIRE_STATUS after reset", "retire_status_reset");

  // DTLB entries of four cores fill the list, and a fifth only sets OVERFLOW
  first_core = random_range(NUM_CORES - 1);
  for (int k = 0; k < 5; k++) begin
    target = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    l1_stuck(ARR_DTLB, (first_core + k) % NUM_CORES, target, k < 4 ? k : -1, location);
  end
  reg_expect(REG_RETIRE_STATUS, 32'h7f, 32'h1 << ARR_DTLB, "OVERFLOW of the DTLBs set", "retire_dtlb_overflow");

  // The overflowed entry is filled again and, failing again, only dropped
  target = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  l1_stuck(ARR_DTLB, (first_core + 4) % NUM_CORES, target, -1, location);

  // A retired entry is never filled: 48 pages do not all stay in the 47 entries left
  filler.delete();
  for (int i = 0; i < 48; i++) filler.push_back(map_page(root39, 3, SZ_4K, LEAF_RWX, 0));
  foreach (filler[i]) push_req(first_core, filler[i].va, ACC_LOAD);
  drain();
  hits_before = core_stats[first_core].hits;
  foreach (filler[i]) push_req(first_core, filler[i].va + 64'h10, ACC_LOAD);
  drain();
  hits = core_stats[first_core].hits - hits_before;
  $display("48 pages over the 47 usable DTLB entries of core %0d: %0d of 48 reread as hits", first_core, hits);
  require(hits < 48, "a retired DTLB entry is never filled", "retire_entry_unused");
  error_count_is(ARR_DTLB, 0, 2, "no error reported from a retired entry", "retire_entry_quiet");

  // Software clears OVERFLOW and frees entry 0, whose fields stay readable
  reg_read(REG_RETIRE + 16 * ARR_DTLB, freed);
  reg_write(REG_RETIRE_STATUS, 32'h1 << ARR_DTLB);
  reg_expect(REG_RETIRE_STATUS, 32'h7f, 32'h0, "OVERFLOW cleared", "retire_overflow_cleared");
  reg_write(REG_RETIRE + 16 * ARR_DTLB, RETIRE_VALID);
  reg_expect(REG_RETIRE + 16 * ARR_DTLB, RETIRE_VALID | RETIRE_FIELDS, freed & RETIRE_FIELDS, "entry 0 freed",
             "retire_entry_freed");
  for (int i = 1; i < 4; i++)
  reg_expect(REG_RETIRE + 16 * ARR_DTLB + 4 * i, RETIRE_VALID, RETIRE_VALID, "other entries still listed",
             "retire_others_listed");

  // The next stuck entry takes the freed list entry, and an ITLB has a list of its own
  target = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  l1_stuck(ARR_DTLB, (first_core + 5) % NUM_CORES, target, 0, location);
  reg_expect(REG_RETIRE_STATUS, 32'h7f, 32'h0, "no OVERFLOW with a free entry", "retire_no_overflow");
  target = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  l1_stuck(ARR_ITLB, (first_core + 6) % NUM_CORES, target, 0, location);

  // Slice and giant words: injected errors are corrected and never retired. Global
  // mode lets a fresh L1 of any core reach the entry that another core filled.
  fence_all_cores();
  reg_write(REG_CTRL, 32'h1);
  tick(3000);
  for (int k = 0; k < 4; k++) begin
    int slice;
    slice = random_range(7);
    target = map_at(root39, 3, va_in_slice(slice), SZ_4K, LEAF_RWX, 0);
    shared_no_stuck(ARR_SLICE, slice, target);
  end
  target = map_page(root39, 3, SZ_1G, LEAF_RWX, 0);
  shared_no_stuck(ARR_GIANT, 0, target);
  reg_expect(REG_RETIRE + 16 * ARR_SLICE, RETIRE_VALID, 32'h0, "slice list empty", "retire_slice_empty");
  reg_expect(REG_RETIRE + 16 * ARR_GIANT, RETIRE_VALID, 32'h0, "giant list empty", "retire_giant_empty");
  drain();
endtask

// NAPOT remaps

// Every core of a group reads every 4 KiB region of the page, from both L1s
task automatic touch_regions(page_t p, int first_core);
  for (int c = first_core; c < first_core + 4; c++) begin
    for (int r = 0; r < 16; r++) begin
      push_req(c, p.va + 64'(r) * 4096 + 64'(8 * random_range(511)), r % 2 == 0 ? ACC_LOAD : ACC_FETCH);
      push_req(c, p.va + 64'(r) * 4096 + 64'(8 * random_range(511)), r % 2 == 0 ? ACC_FETCH : ACC_LOAD);
    end
  end
endtask

// Software changes a NAPOT leaf, then fences each of its sixteen regions (local
// fences on every core of the group, or broadcast commands), or fences without an
// address. Requests keep coming during the fences and may see either leaf. Once
// the fences are done every region on every core must give the new leaf.
task automatic test_napot_fence_every_region();
  page_t napot[$];
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;
  for (int i = 0; i < 6; i++) begin
    napot.push_back(map_page(root39, 3, SZ_64K, LEAF_RWX, 0));
    napot.push_back(map_page(root48, 4, SZ_64K, LEAF_RWX, 0));
  end
  start_block();
  for (int n = 0; n < napot.size(); n++) begin
    page_t           p;
    int              first_core;
    int              how;
    int              order     [$];
    longint unsigned new_base;
    int unsigned     wrong;
    int unsigned     seen;
    p = napot[n];
    first_core = p.levels == 3 ? 0 : 4;
    how = (n / 2) % 3;
    touch_regions(p, first_core);
    drain();

    p.pte = pte_of(random_ppn(SZ_64K), LEAF_RWX) | PTE_N;
    rewrite_leaf(p, p.pte);
    napot[n] = p;
    new_base = ((p.pte >> 10) & ((64'd1 << 44) - 1) & ~64'hf) << 12;
    order.delete();
    for (int r = 0; r < 16; r++) order.push_back(r);
    order.shuffle();

    case (how)
      0: begin
        for (int c = first_core; c < first_core + 4; c++) begin
          for (int k = 0; k < 16; k++) begin
            directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 1'b1, p.va + 64'(order[k]) * 4096 +
                                                   64'(8 * random_range(511)), random_range(1), p.levels == 3 ? 1 : 2));
            push_req(c, p.va + 64'(random_range(15)) * 4096, ACC_LOAD);
            push_req(c, p.va + 64'(random_range(15)) * 4096, ACC_FETCH);
          end
        end
        drain();
      end
      1: begin
        for (int c = first_core; c < first_core + 4; c++) begin
          push_req(c, p.va + 64'(random_range(15)) * 4096, ACC_LOAD);
          directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 1'b0, 0, random_range(1), p.levels == 3 ? 1 : 2));
          push_req(c, p.va + 64'(random_range(15)) * 4096, ACC_FETCH);
        end
        drain();
      end
      default: begin
        for (int k = 0; k < 16; k++) begin
          bcast_t b;
          bit     done;
          b = command(0, 1'b1, p.va + 64'(order[k]) * 4096, random_range(1), p.levels == 3 ? 1 : 2, 1'b0, 0);
          issue_command(b, 4000);
          for (int c = first_core; c < first_core + 4; c++)
          push_req(c, p.va + 64'(random_range(15)) * 4096, random_range(1) ? ACC_LOAD : ACC_FETCH);
          review_wait(b.seq, 4000, done);
          require(done, "region command completed", "napot_command_done");
        end
        drain();
      end
    endcase

    // After the fences: every region, both L1s, every core of the group
    for (int c = 0; c < NUM_CORES; c++) rsp_log[c].delete();
    touch_regions(p, first_core);
    drain();
    wrong = 0;
    seen = 0;
    for (int c = first_core; c < first_core + 4; c++) begin
      foreach (rsp_log[c][i]) begin
        rsp_log_t e;
        e = rsp_log[c][i];
        seen++;
        if (e.rsp.fault || (64'(e.rsp.pa) & ~64'hffff) != new_base || e.rsp.size != SZ_64K) begin
          wrong++;
          tb_error($sformatf("core %0d va %h after %s: pa %h size %0d fault %0d, expected the new page %h", c,
                             e.req.va, how == 0 ? "local fences of every region" :
                             how == 1 ? "a fence without address" : "commands for every region", e.rsp.pa,
                             e.rsp.size, e.rsp.fault, new_base), "napot_new_page");
        end
      end
    end
    require(seen == 128, $sformatf("NAPOT page %0d: every region answered on every core (%0d)", n, seen),
            "napot_regions_answered");
    $display("NAPOT page %0d (%s): %0d answers after the fences, %0d with the old leaf", n,
             how == 0 ? "local fence per region" : how == 1 ? "fence without address" : "command per region", seen,
             wrong);
  end
endtask

// Broadcasts against nested walks

// A covering command arrives while a nested walk waits on a G-stage read. The read
// is held, the mapping changes, and the command must complete without waiting for
// the walk. The walk then fills nothing and answers only with the new translation.
task automatic test_bcast_during_gstage_read();
  int gi;
  full_setup();
  gi = new_guest(3, 3, 5, 7);
  start_block();
  for (int n = 0; n < 18; n++) begin
    int              c;
    int              kind;
    int              page;
    guest_page_t     pg;
    guest_t          g;
    longint unsigned va;
    longint unsigned hold_slot;
    longint unsigned vs_leaf;
    longint unsigned new_gpa;
    int unsigned     hold_before;
    int unsigned     leaf_before;
    int unsigned     answered_before;
    bit              seen;
    bit              done;
    bcast_t          b;
    ist_core_req_t   req;
    full_result_t    expected;
    rsp_log_t        answer;
    c = n % NUM_CORES;
    kind = n % 3;
    g = guests[gi];

    // A page in a 2 MiB region of its own, so the walk reads a G leaf that no cache holds
    begin
      longint unsigned hint;
      bit              alone;
      do begin
        hint  = pick_va(3, SZ_4K);
        alone = 1'b1;
        foreach (guest_pages[i]) if ((guest_pages[i].va >> 21) == (hint >> 21)) alone = 1'b0;
      end while (!alone);
      page = map_guest_page(gi, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 4, hint);
    end
    pg = guest_pages[page];
    va = pg.va + 64'(8 * random_range(511));
    vs_leaf = ist_vpt_slot(g.vroot, g.vlevels, g.groot, g.glevels, pg.va, 0, cycle);
    new_gpa = alloc_gpa(gi, 4096);
    g_write(gi, new_gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));

    // Kinds 0 and 1 hold the G leaf of the final GPA, kind 2 the G leaf of the VS table page
    if (kind == 2)
      hold_slot = ist_gpt_slot(g.groot, g.glevels, ist_vpt_table_gpa(g.vroot, g.vlevels, g.groot, g.glevels, pg.va, 0), 0,
                               cycle);
    else hold_slot = ist_gpt_slot(g.groot, g.glevels, pg.gpa, 0, cycle);
    hold_before = leaf_reads_of(hold_slot);
    leaf_before = leaf_reads_of(vs_leaf);
    answered_before = directed_answered[c];
    req = make_vreq(c, gi, va, ACC_LOAD, PRIV_S, ST_GUEST);
    directed_req[c].push_back(req);
    seen = 1'b0;
    for (int k = 0; k < 4000 && !seen; k++) begin
      if (leaf_reads_of(hold_slot) > hold_before) seen = 1'b1;
      else tick(1);
    end
    u_axi.stall = 1'b1;
    require(seen, $sformatf("round %0d: nested walk for va %h read the G-stage PTE at %h", n, va, hold_slot),
            "gstage_read_seen");
    require(directed_answered[c] == answered_before, $sformatf("round %0d: walk still waiting on the read", n),
            "gstage_read_waiting");

    // New mapping and its covering command, which must complete with the read held
    if (kind == 0) begin
      g_write(gi, pg.gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
      b = command(2, random_range(1), pg.gpa, 1'b0, 0, 1'b1, g.vmid);
    end else begin
      vs_write(gi, pg.va, SZ_4K, vs_pte_of(new_gpa, SZ_4K, LEAF_RWX, 0));
      b = command(1, random_range(3) != 0, va, random_range(1), g.asid, random_range(3) != 0, g.vmid);
    end
    issue_command(b, 2000);
    review_wait(b.seq, 3000, done);
    require(done, $sformatf("round %0d: command %0d completed without waiting for the walk", n, b.seq),
            "gstage_command_done");
    require(directed_answered[c] == answered_before, $sformatf("round %0d: no answer while the read is held", n),
            "gstage_no_answer");
    expected = model_now(c, req);
    u_axi.stall = 1'b0;
    settle();

    // The answer is the new translation, from a walk that read the changed PTE again
    answer = last_answer(c, req);
    require(answer.answer > 0 && !answer.rsp.fault && expected.fault == 0 && 64'(answer.rsp.pa) == expected.pa,
            $sformatf("round %0d kind %0d: answer pa %h fault %0d, expected the new pa %h", n, kind, answer.rsp.pa,
                      answer.rsp.fault, expected.pa), "gstage_new_pa");
    if (kind == 0)
      require(leaf_reads_of(hold_slot) >= hold_before + 2, $sformatf(
              "round %0d: restarted walk read the changed G leaf again", n), "gstage_g_leaf_read");
    if (kind == 1)
      require(leaf_reads_of(vs_leaf) >= leaf_before + 2, $sformatf(
              "round %0d: restarted walk read the changed VS leaf again", n), "gstage_vs_leaf_read");

    // Nothing old was filled: the other L1 of the core and a store both see the new page
    push_vreq(c, gi, va ^ 64'h40, ACC_FETCH);
    push_vreq(c, gi, va ^ 64'h80, ACC_STORE);
    push_vreq(c, gi, va ^ 64'h100, ACC_LOAD);
    settle();
    foreach (rsp_log[c][i]) begin
      rsp_log_t e;
      e = rsp_log[c][i];
      if (e.accept <= answer.answer || (e.req.va >> 12) != (va >> 12)) continue;
      checked++;
      if (e.rsp.fault || (64'(e.rsp.pa) >> 12) != (expected.pa >> 12))
        tb_error($sformatf("round %0d: later access %0d to va %h got pa %h fault %0d, expected page %h", n,
                           e.req.access, e.req.va, e.rsp.pa, e.rsp.fault, expected.pa >> 12), "gstage_later_access");
    end
  end
endtask

// Broadcast interrupt handler and reset

// A handler clears IRQ_STATUS.BCAST and then reads BCAST_COMPLETED. Every command
// with IRQ that completes after that read must set the status again, even when it
// completes in the cycle of the clearing write. Then a reset lands while a command
// runs and others wait: they are abandoned without completion or interrupt.
task automatic test_bcast_irq_reset();
  int unsigned     handled_upto;
  int unsigned     completed;
  int unsigned     irq_seqs     [$];
  int unsigned     handler_runs;
  bcast_t          b;
  bit              refused;
  logic     [31:0] data;
  setup_random_pages(16, 0);
  start_block();
  traffic(1'b1);
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  handled_upto = 0;
  handler_runs = 0;
  for (int n = 0; n < 60; n++) begin
    int burst;
    burst = random_range(3, 1);
    for (int k = 0; k < burst && bcast_queue.size() < BCAST_DEPTH; k++) begin
      page_t p;
      p = page_list[random_range(page_list.size() - 1)];
      case (random_range(3))
        0: b = command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
        1: b = command(0, 1'b0, 0, 1'b1, p.levels == 3 ? 1 : 2, 1'b0, 0);
        default: b = command(0, 1'b1, p.va, 1'b0, 0, 1'b0, 0);
      endcase
      b.irq = random_range(2) != 0;
      bcast_issue(b, refused);
      if (!refused && b.irq) irq_seqs.push_back(b.seq);
    end
    tick(random_range(150));

    // A completion after the handler's last read must show in IRQ_STATUS
    review_poll(completed);
    reg_read(REG_IRQ_STATUS, data);
    foreach (irq_seqs[i]) begin
      if (int'(irq_seqs[i] - handled_upto) > 0 && int'(completed - irq_seqs[i]) >= 0) begin
        checked++;
        if (!data[16])
          tb_error($sformatf("command %0d with IRQ completed after the handler read %0d, IRQ_STATUS.BCAST clear",
                             irq_seqs[i], handled_upto), "irq_reset_status");
        break;
      end
    end
    if (irq_shoot === 1'b1) begin
      require(data[16], "o_irq_shoot high only with IRQ_STATUS.BCAST", "irq_reset_level");
      reg_write(REG_IRQ_STATUS, IRQ_BCAST);
      review_poll(completed);
      handled_upto = completed;
      handler_runs++;
    end
  end
  review_wait_all(20000);
  tick(2);
  begin
    bit pending;
    pending = 1'b0;
    foreach (irq_seqs[i]) if (int'(irq_seqs[i] - handled_upto) > 0) pending = 1'b1;
    if (pending) begin
      reg_expect(REG_IRQ_STATUS, IRQ_BCAST, IRQ_BCAST, "last command with IRQ left the status set",
                 "irq_reset_last_status");
      require(irq_shoot === 1'b1, "o_irq_shoot high for the last command with IRQ", "irq_reset_last_level");
    end
  end
  $display("handler ran %0d times for %0d commands with IRQ", handler_runs, irq_seqs.size());
  require(handler_runs >= 5, "interrupt handler ran", "irq_reset_handler");
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  tick(1);
  require(irq_shoot === 1'b0, "o_irq_shoot low once cleared", "irq_reset_cleared");

  // Reset while an every-ASID command runs, with more commands queued behind it
  b = command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
  b.irq = 1'b1;
  bcast_issue(b, refused);
  for (int k = 0; k < 4; k++) begin
    bcast_t more;
    more = command(0, 1'b1, page_list[k].va, 1'b0, 0, 1'b0, 0);
    more.irq = 1'b1;
    bcast_issue(more, refused);
  end
  tick(random_range(80, 10));
  reg_read(REG_BCAST_STATUS, data);
  require(data[3:0] >= 4, $sformatf("commands running and queued at the reset (%h)", data), "irq_reset_queued");
  reset_block(4);
  bcast_reset_state();
  reg_expect(REG_BCAST_ISSUED, 32'hffff_ffff, 0, "BCAST_ISSUED after reset", "irq_reset_issued");
  reg_expect(REG_BCAST_COMPLETED, 32'hffff_ffff, 0, "BCAST_COMPLETED after reset", "irq_reset_completed");
  reg_expect(REG_BCAST_STATUS, 32'h10f, 0, "BCAST_STATUS after reset", "irq_reset_bcast_status");
  reg_expect(REG_IRQ_STATUS, 32'hffff_ffff, 0, "IRQ_STATUS after reset", "irq_reset_irq_status");
  reg_expect(REG_IRQ_ENABLE, 32'hffff_ffff, 0, "IRQ_ENABLE after reset", "irq_reset_irq_enable");
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  tick(1000);
  reg_expect(REG_BCAST_COMPLETED, 32'hffff_ffff, 0, "abandoned commands never complete", "irq_reset_abandoned");
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, 0, "abandoned commands raise no interrupt", "irq_reset_abandoned_status");
  require(irq_shoot === 1'b0, "o_irq_shoot low after the reset", "irq_reset_low");
  wait_init();
  traffic(1'b1);
  b = command(0, 1'b0, 0, 1'b1, 1, 1'b0, 0);
  b.irq = 1'b1;
  bcast_issue(b, refused);
  require(!refused && b.seq == 1, $sformatf("first command after reset is number 1 (%0d)", b.seq),
          "irq_reset_first_sequence");
  review_wait_all(5000);
  tick(2);
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, IRQ_BCAST, "interrupt from the first command after reset",
             "irq_reset_first_status");
  require(irq_shoot === 1'b1, "o_irq_shoot for the first command after reset", "irq_reset_first_level");
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  tick(1000);
  drain();
endtask

endclass
