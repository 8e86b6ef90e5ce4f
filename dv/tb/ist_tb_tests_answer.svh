// Answers of walks that a covering broadcast restarted

// Cycles of the reads of one watched leaf PTE, and the cycle and address of every PTE
// read meanwhile
longint unsigned answer_leaf_slot = 0;
longint unsigned answer_leaf_reads[$];
longint unsigned answer_all_reads[$];
longint unsigned answer_read_addrs[$];

always @(posedge clk) begin
  if (rst_n && axi_arvalid && axi_arready && answer_leaf_slot != 0) begin
    answer_all_reads.push_back(cycle);
    answer_read_addrs.push_back(64'(axi_araddr));
    if (64'(axi_araddr) == answer_leaf_slot) answer_leaf_reads.push_back(cycle);
  end
end

class ist_tb_tests_answer extends ist_tb_tests_r6;

typedef struct {
  int unsigned rounds;
  int unsigned late;
  int unsigned before_completion;
  int unsigned restarted_before_completion;
  int unsigned over_bound;
  int unsigned walks_max;
} answer_stats_t;

localparam int ANSWER_FORMS = 4;

function automatic string answer_form_name(int form);
  case (form)
    0: return "address";
    1: return "address and ASID";
    2: return "ASID";
    default: return "all";
  endcase
endfunction

function automatic bcast_t answer_command(int form, longint unsigned va, int asid);
  bcast_t b;
  case (form)
    0: b = command(0, 1'b1, va, 1'b0, 0, 1'b0, 0);
    1: b = command(0, 1'b1, va, 1'b1, asid, 1'b0, 0);
    2: b = command(0, 1'b0, 0, 1'b1, asid, 1'b0, 0);
    default: b = command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
  endcase
  b.irq = 1'b1;
  return b;
endfunction

function automatic int unsigned answers_to(int c, longint unsigned va, longint unsigned since, output rsp_log_t first);
  int unsigned n;
  n = 0;
  first.req = '0;
  first.rsp = '0;
  first.accept = 0;
  first.answer = 0;
  foreach (rsp_log[c][i]) begin
    if (rsp_log[c][i].accept < since || (rsp_log[c][i].req.va >> 12) != (va >> 12)) continue;
    if (n == 0) first = rsp_log[c][i];
    n++;
  end
  return n;
endfunction

// Walks that read the path of one page since the watch began, and how many of them
// started by the given cycle
function automatic int unsigned walk_starts(page_t p, longint unsigned va, longint unsigned by,
                                            output int unsigned started_by);
  longint unsigned path[int];
  int              depth;
  int              previous;
  int unsigned     starts;
  for (int level = p.levels - 1; level >= 0; level--)
    path[p.levels - 1 - level] = ist_pt_slot(p.root, p.levels, va, level, cycle);
  starts = 0;
  started_by = 0;
  previous = -1;
  foreach (answer_read_addrs[i]) begin
    depth = -1;
    foreach (path[d]) if (path[d] == answer_read_addrs[i]) depth = d;
    if (depth < 0) continue;
    if (previous < 0 || depth <= previous) begin
      starts++;
      if (answer_all_reads[i] <= by) started_by++;
    end
    previous = depth;
  end
  return starts;
endfunction

// One request misses and walks. `delay` cycles after it is queued, software changes the
// leaf (a new page, or unmapped) and sends a covering command with IRQ. The command
// may restart the walk once, so the request costs at most two walks, and the core gets
// one answer, which is the new translation once the command has completed.
task automatic answer_round(int c, int form, bit unmap, int unsigned delay, inout answer_stats_t stats);
  page_t           p;
  ist_core_req_t   req;
  bcast_t          b;
  longint unsigned start;
  longint unsigned completed_at;
  longint unsigned first_leaf;
  int unsigned     answered_before;
  longint unsigned marked_at;
  int unsigned     answers;
  int unsigned     leaf_reads;
  int unsigned     walks;
  int unsigned     starts_before_mark;
  int              asid;
  rsp_log_t        answer;
  string           timeline;
  p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
  asid = int'(core_cfg[c].satp[59:44]);
  req = make_req(c, p.va + 64'(8 * random_range(511)), ACC_LOAD, PRIV_S, core_cfg[c].status);
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  for (int n = 0; n < 8 && irq_shoot !== 1'b0; n++) tick(1);
  require(irq_shoot === 1'b0, "o_irq_shoot low after IRQ_STATUS.BCAST is cleared", "answer_irq_cleared");
  irq_shoot_armed = 1'b1;
  answer_leaf_reads.delete();
  answer_all_reads.delete();
  answer_read_addrs.delete();
  answer_leaf_slot = p.slot;
  answered_before = directed_answered[c];
  start = cycle;
  directed_req[c].push_back(req);
  tick(delay);

  // Change the leaf, then the command
  p.pte = unmap ? 64'h0 : pte_of(random_ppn(SZ_4K), LEAF_RWX);
  rewrite_leaf(p, p.pte);
  b = answer_command(form, req.va, asid);
  issue_command(b, 2000);

  // Completion, dated by the interrupt
  for (int n = 0; n < 3000 && irq_shoot_armed; n++) tick(1);
  require(!irq_shoot_armed, $sformatf("core %0d va %h: command %0d completed", c, req.va, b.seq),
          "answer_command_done");
  completed_at = irq_shoot_armed ? cycle : irq_shoot_cycle - 1;

  // The answer, and time for a second one or another walk
  while (directed_answered[c] == answered_before && cycle - start < answer_bound) tick(1);
  tick(400);

  // Walks, counted by their starts. Each walk reads the page's path in order from the
  // root down, so a read of the path at a level no lower than the read before it starts
  // a walk. A restart that the walk cache lets begin below the level where the abandoned
  // walk stopped is not seen, so the count is a lower bound.
  answers = answers_to(c, req.va, start, answer);
  leaf_reads = answer_leaf_reads.size();
  first_leaf = leaf_reads > 0 ? answer_leaf_reads[0] : 0;
  marked_at = b.issued + 2;
  walks = walk_starts(p, req.va, marked_at, starts_before_mark);
  timeline = $sformatf(
      "core %0d, %s command after %s, queued at %0d, command at %0d, first leaf read %0d, completed %0d, answered %0d, %0d leaf reads, %0d walks (%0d started by %0d)",
      c, answer_form_name(form), unmap ? "unmap" : "remap", start, b.issued, first_leaf, completed_at, answer.answer,
      leaf_reads, walks, starts_before_mark, marked_at);
  answer_leaf_slot = 0;

  // A round whose walk answered before the command was written tests nothing
  if (answers > 0 && answer.answer <= b.issued) begin
    stats.late++;
    $display("answer round (answered before the command): %s", timeline);
    return;
  end
  stats.rounds++;
  if (walks > stats.walks_max) stats.walks_max = walks;
  if (answers == 1 && answer.answer < completed_at) begin
    stats.before_completion++;
    if (walks >= 2) stats.restarted_before_completion++;
  end
  $display("answer round: %s", timeline);

  checked++;
  if (answers != 1) tb_error($sformatf("%s: %0d answers, expected one", timeline, answers), "answer_once");
  if (answers >= 1 && answer.answer >= completed_at) begin
    checked++;
    if (unmap && (!answer.rsp.fault || answer.rsp.cause != 13))
      tb_error($sformatf("%s: fault %0d cause %0d pa %h, expected the load page fault of the unmapped leaf", timeline,
                         answer.rsp.fault, answer.rsp.cause, answer.rsp.pa), "answer_new_translation");
    if (!unmap && (answer.rsp.fault || !same_page(64'(answer.rsp.pa), p.pte, SZ_4K)))
      tb_error($sformatf("%s: fault %0d pa %h, expected the new page of PTE %h", timeline, answer.rsp.fault,
                         answer.rsp.pa, p.pte), "answer_new_translation");
  end
  checked++;
  if (walks > 2) begin
    stats.over_bound++;
    tb_error($sformatf("%s: one covering command cost more than one walk", timeline), "answer_walks");
  end
endtask

// The command's issue cycle sweeps over the walk, for each form, after a remap and
// after an unmap, on cores of both walk depths. The memory answers in exactly 40
// cycles, so each round's timing follows from its delay.
task automatic test_bcast_answer_kept();
  answer_stats_t stats;
  int            round;
  stats = '{default: 0};
  if (ist_cfg_pkg::FULL_BUILD) full_setup();
  else setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;
  u_axi.extra_delay_max = 0;
  raise_cycle_limit(800000);
  start_block();
  bcast_reset_state();
  bcast_date_by_register(1'b1);
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);

  round = 0;
  for (int form = 0; form < ANSWER_FORMS; form++) begin
    for (int unmap = 0; unmap < 2; unmap++) begin
      for (int unsigned delay = 0; delay <= 204; delay += 12) begin
        answer_round(round % NUM_CORES, form, unmap == 1, delay, stats);
        round++;
      end
    end
  end
  drain();
  bcast_date_by_register(1'b0);

  $display("answer rounds: %0d with the walk in flight at the command, %0d answered before it", stats.rounds,
           stats.late);
  $display("answer rounds: %0d answered before completion, %0d of them by a restarted walk, %0d over the walk bound, at most %0d walks",
           stats.before_completion, stats.restarted_before_completion, stats.over_bound, stats.walks_max);
  require(stats.rounds >= round / 2, $sformatf("walk in flight at the command in %0d of %0d rounds", stats.rounds, round),
          "answer_rounds_in_flight");
  require(stats.restarted_before_completion > 0, "a restarted walk answered before its command completed",
          "answer_restart_before_completion");
endtask

// Command stream against one core

typedef struct {
  int unsigned     seq;
  int              form;
  longint unsigned va;
  longint unsigned issued;
  longint unsigned completed;
} stream_command_t;

typedef struct {
  longint unsigned va;
  longint unsigned slot;
  page_t           page;
  bit              waiting;
  longint unsigned queued;
  int unsigned     reads_at_queue;
} stream_page_t;

function automatic bit stream_covers(stream_command_t s, longint unsigned va);
  return s.form != 0 || (s.va >> 12) == (va >> 12);
endfunction

// Covering commands that were outstanding at some time while a request was
function automatic int unsigned stream_covering(stream_command_t list[$], longint unsigned va, longint unsigned accepted,
                                                longint unsigned answered);
  int unsigned n;
  n = 0;
  foreach (list[i]) begin
    if (!stream_covers(list[i], va) || list[i].issued > answered) continue;
    if (list[i].completed != 0 && list[i].completed < accepted) continue;
    n++;
  end
  return n;
endfunction

task automatic stream_poll(inout stream_command_t list[$]);
  int unsigned completed;
  review_poll(completed);
  foreach (list[i]) if (list[i].completed == 0 && int'(completed - list[i].seq) >= 0) list[i].completed = cycle;
endtask

// One core keeps a request out on most of its pages while commands that cover them
// arrive 10 to 200 cycles apart, and software maps and unmaps their leaves. A faulting
// page fills nothing, so each of its requests walks. Each request must be answered
// once, and its leaf read at most once more than the covering commands outstanding
// during its life. A command counts as outstanding up to the BCAST_COMPLETED read that
// shows it, so the count is never too small. A walk cut before its leaf read is not
// seen, so the check can miss a walk but never counts one too many.
task automatic test_bcast_answer_stream();
  stream_page_t    list[$];
  stream_command_t commands[$];
  int              c;
  int              asid;
  int unsigned     requests;
  int unsigned     answered;
  int unsigned     over;
  int unsigned     restarts;
  longint unsigned stop;
  if (ist_cfg_pkg::FULL_BUILD) full_setup();
  else setup_tables();
  // Odd seeds take an Sv39 core, even seeds an Sv48 core
  c = seed % 2 == 1 ? random_range(3) : random_range(NUM_CORES - 1, 4);
  for (int k = 0; k < NUM_CORES; k++) core_cfg[k].log_responses = 1'b1;
  asid = int'(core_cfg[c].satp[59:44]);
  for (int i = 0; i < 6; i++) begin
    stream_page_t s;
    s.page = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, i % 2 == 0 ? LEAF_RWX : 64'h0, 0);
    s.va = s.page.va;
    s.slot = s.page.slot;
    s.waiting = 1'b0;
    list.push_back(s);
  end
  u_axi.extra_delay_max = 40;
  raise_cycle_limit(600000);
  start_block();
  bcast_reset_state();

  requests = 0;
  answered = 0;
  over = 0;
  restarts = 0;
  stop = cycle + 60000;
  while (cycle < stop || answered < requests) begin
    longint unsigned gap_end;
    int              busy[$];

    // Requests answered since the last look, and new ones for idle pages
    foreach (list[i]) begin
      rsp_log_t    answer;
      int unsigned n;
      if (list[i].waiting) begin
        n = answers_to(c, list[i].va, list[i].queued, answer);
        if (n > 0) begin
          int unsigned reads;
          int unsigned covering;
          reads = leaf_reads_of(list[i].slot) - list[i].reads_at_queue;
          covering = stream_covering(commands, list[i].va, answer.accept, answer.answer);
          answered++;
          if (reads > 1) restarts += reads - 1;
          checked++;
          if (n != 1)
            tb_error($sformatf("core %0d va %h: %0d answers to one request", c, list[i].va, n), "stream_answer_once");
          checked++;
          if (reads > covering + 1) begin
            over++;
            tb_error($sformatf(
                     "core %0d va %h: accepted %0d answered %0d, %0d leaf reads with %0d covering commands outstanding",
                     c, list[i].va, answer.accept, answer.answer, reads, covering), "stream_walks");
          end
          list[i].waiting = 1'b0;
        end
      end
      if (cycle < stop && !list[i].waiting && random_range(1) == 0) begin
        list[i].waiting = 1'b1;
        list[i].queued = cycle;
        list[i].reads_at_queue = leaf_reads_of(list[i].slot);
        push_req(c, list[i].va + 64'(8 * random_range(511)), ACC_LOAD);
        requests++;
      end
      if (list[i].waiting) busy.push_back(i);
    end

    // The next covering command, mostly for a page with a request out, sometimes after
    // its leaf was mapped or unmapped
    if (cycle < stop && bcast_queue.size() < 3) begin
      stream_command_t s;
      bcast_t          b;
      int              pick;
      int              roll;
      pick = busy.size() > 0 && random_range(3) != 0 ? busy[random_range(busy.size() - 1)] :
          random_range(list.size() - 1);
      roll = random_range(9);
      s.form = roll < 7 ? 0 : roll < 9 ? 1 : 2;
      s.va = list[pick].va;
      if (random_range(2) == 0) begin
        list[pick].page.pte = list[pick].page.pte[0] ? 64'h0 : pte_of(random_ppn(SZ_4K), LEAF_RWX);
        rewrite_leaf(list[pick].page, list[pick].page.pte);
      end
      case (s.form)
        0: b = command(0, 1'b1, s.va + 64'(8 * random_range(511)), random_range(1), asid, 1'b0, 0);
        1: b = command(0, 1'b0, 0, 1'b1, asid, 1'b0, 0);
        default: b = command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
      endcase
      issue_command(b, 4000);
      s.seq = b.seq;
      s.issued = b.issued;
      s.completed = 0;
      commands.push_back(s);
    end

    gap_end = cycle + random_range(200, 10);
    while (cycle < gap_end) begin
      stream_poll(commands);
      tick(1);
    end
    if (cycle > stop + 4 * answer_bound) begin
      tb_error($sformatf("%0d of %0d requests unanswered after the stream", requests - answered, requests),
               "stream_unanswered");
      break;
    end
  end
  while (bcast_queue.size() > 0) stream_poll(commands);
  drain();
  $display("command stream: core %0d, %0d commands, %0d requests, %0d answered, %0d restarts, %0d over the walk bound",
           c, commands.size(), requests, answered, restarts, over);
  require(commands.size() > 100, "covering commands in the stream", "stream_commands");
  require(restarts > 10, "commands met walks in flight", "stream_restarts");
endtask

// Covering commands spaced wider than one walk

// Covering commands written while a request was out. A command written up to three
// cycles before the acceptance also counts, because an idle sequencer starts phase 1
// three cycles after the BCAST_CMD access phase.
function automatic int unsigned spaced_covering(stream_command_t list[$], longint unsigned va,
                                                longint unsigned accepted, longint unsigned answered);
  int unsigned n;
  n = 0;
  foreach (list[i]) begin
    if (!stream_covers(list[i], va) || list[i].issued > answered || list[i].issued + 3 < accepted) continue;
    n++;
  end
  return n;
endfunction

// The pages and requests of the command stream, with each command written only after
// the one before it has completed and more than one walk time after its write. Each
// command then starts at once, a request meets one or two of them, and the walk bound
// counts only the covering commands written while the request was out. A request that
// one command restarted sits exactly at the bound, so one walk more fails the check.
task automatic test_bcast_answer_spaced();
  stream_page_t    list[$];
  stream_command_t commands[$];
  int              c;
  int              asid;
  int              levels;
  int unsigned     walk_cycles;
  int unsigned     requests;
  int unsigned     answered;
  int unsigned     over;
  int unsigned     at_bound;
  int unsigned     met;
  longint unsigned next_command;
  longint unsigned stop;
  if (ist_cfg_pkg::FULL_BUILD) full_setup();
  else setup_tables();
  // Odd seeds take an Sv39 core, even seeds an Sv48 core
  c = seed % 2 == 1 ? random_range(3) : random_range(NUM_CORES - 1, 4);
  levels = c < 4 ? 3 : 4;
  for (int k = 0; k < NUM_CORES; k++) core_cfg[k].log_responses = 1'b1;
  asid = int'(core_cfg[c].satp[59:44]);
  for (int i = 0; i < 6; i++) begin
    stream_page_t s;
    s.page = map_page(c < 4 ? root39 : root48, levels, SZ_4K, i % 2 == 0 ? LEAF_RWX : 64'h0, 0);
    s.va = s.page.va;
    s.slot = s.page.slot;
    s.waiting = 1'b0;
    list.push_back(s);
  end
  u_axi.extra_delay_max = 40;
  walk_cycles = levels * (MEM_LATENCY + u_axi.extra_delay_max);
  raise_cycle_limit(600000);
  start_block();
  bcast_reset_state();

  requests = 0;
  answered = 0;
  over = 0;
  at_bound = 0;
  met = 0;
  stop = cycle + 80000;
  next_command = cycle + walk_cycles;
  while (cycle < stop || answered < requests) begin

    // Requests answered since the last look, and new ones for idle pages
    foreach (list[i]) begin
      rsp_log_t    answer;
      int unsigned n;
      if (list[i].waiting) begin
        n = answers_to(c, list[i].va, list[i].queued, answer);
        if (n > 0) begin
          int unsigned reads;
          int unsigned covering;
          reads = leaf_reads_of(list[i].slot) - list[i].reads_at_queue;
          covering = spaced_covering(commands, list[i].va, answer.accept, answer.answer);
          answered++;
          if (covering > 0) met++;
          if (covering > 0 && reads == covering + 1) at_bound++;
          checked++;
          if (n != 1)
            tb_error($sformatf("core %0d va %h: %0d answers to one request", c, list[i].va, n), "spaced_answer_once");
          checked++;
          if (reads > covering + 1) begin
            over++;
            tb_error($sformatf(
                     "core %0d va %h: accepted %0d answered %0d, %0d leaf reads with %0d covering commands written meanwhile",
                     c, list[i].va, answer.accept, answer.answer, reads, covering), "spaced_walks");
          end
          list[i].waiting = 1'b0;
        end
      end
      if (cycle < stop && !list[i].waiting && random_range(1) == 0) begin
        list[i].waiting = 1'b1;
        list[i].queued = cycle;
        list[i].reads_at_queue = leaf_reads_of(list[i].slot);
        push_req(c, list[i].va + 64'(8 * random_range(511)), ACC_LOAD);
        requests++;
      end
    end

    // The next command once the last one has completed and the spacing has passed,
    // mostly for a page with a request out
    if (cycle < stop && cycle >= next_command && bcast_queue.size() == 0) begin
      stream_command_t s;
      bcast_t          b;
      int              busy[$];
      int              pick;
      int              roll;
      foreach (list[i]) if (list[i].waiting) busy.push_back(i);
      pick = busy.size() > 0 && random_range(3) != 0 ? busy[random_range(busy.size() - 1)] :
          random_range(list.size() - 1);
      roll = random_range(19);
      s.form = roll < 15 ? 0 : roll < 18 ? 1 : 2;
      s.va = list[pick].va;
      if (random_range(2) == 0) begin
        list[pick].page.pte = list[pick].page.pte[0] ? 64'h0 : pte_of(random_ppn(SZ_4K), LEAF_RWX);
        rewrite_leaf(list[pick].page, list[pick].page.pte);
      end
      case (s.form)
        0: b = command(0, 1'b1, s.va + 64'(8 * random_range(511)), random_range(1), asid, 1'b0, 0);
        1: b = command(0, 1'b0, 0, 1'b1, asid, 1'b0, 0);
        default: b = command(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
      endcase
      issue_command(b, 4000);
      s.seq = b.seq;
      s.issued = b.issued;
      s.completed = 0;
      commands.push_back(s);
      next_command = b.issued + walk_cycles + 1 + random_range(walk_cycles);
    end

    stream_poll(commands);
    if (cycle > stop + 4 * answer_bound) begin
      tb_error($sformatf("%0d of %0d requests unanswered after the commands", requests - answered, requests),
               "spaced_unanswered");
      break;
    end
  end
  while (bcast_queue.size() > 0) stream_poll(commands);
  drain();
  $display("spaced commands: core %0d, walk time %0d cycles, %0d commands, %0d requests, %0d answered",
           c, walk_cycles, commands.size(), requests, answered);
  $display("spaced commands: %0d requests met a covering command, %0d of them at the walk bound, %0d over it",
           met, at_bound, over);
  require(commands.size() > 50, "covering commands written", "spaced_commands");
  require(at_bound >= 10, "requests at the walk bound", "spaced_bound_met");
endtask

endclass
