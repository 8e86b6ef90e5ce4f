// Invalidation requests from the system IOMMU

localparam int unsigned REG_IOMMU_STATUS = 'h124;
localparam int unsigned REG_IOMMU_ACCEPTED = 'h128;
localparam int unsigned REG_IOMMU_ERRORS = 'h12c;
localparam int IOMMU_DEPTH = ist_cfg_pkg::IOMMU_QUEUE;

// Start bounds of the shared sequencer: the longest operation of each kind, from its
// phase-1 start to its last port done, as the interface specification gives them
localparam int unsigned SEQ_T_LOCAL = 600;
localparam int unsigned SEQ_T_COMMAND = 600;

class ist_tb_tests_iommu extends ist_tb_tests_stream;

function automatic iommu_cmd_t iommu_send(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid,
                                          bit has_vmid, int vmid);
  iommu_cmd_t c;
  c = u_iommu.make(form, has_addr, addr, has_asid, asid, has_vmid, vmid);
  u_iommu.send(c);
  return c;
endfunction

// Wait until every command sent has completed
task automatic iommu_wait_all(int unsigned limit);
  longint unsigned start;
  start = cycle;
  while (u_iommu.in_flight() > 0 && cycle - start < limit) tick(1);
  checked++;
  if (u_iommu.in_flight() > 0)
    tb_error($sformatf("%0d IOMMU requests unsent or without completion after %0d cycles", u_iommu.in_flight(),
                       limit), "iommu_cpl_missing");
endtask

// Send one command and return its acceptance-to-completion time
task automatic iommu_run(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid, bit has_vmid, int vmid,
                         output int unsigned latency);
  iommu_cmd_t c;
  int unsigned done_before;
  done_before = u_iommu.done_log.size();
  c = iommu_send(form, has_addr, addr, has_asid, asid, has_vmid, vmid);
  iommu_wait_all(5000);
  latency = 0;
  if (u_iommu.done_log.size() > done_before) begin
    iommu_cmd_t d;
    d = u_iommu.done_log[$];
    latency = int'(d.completed - d.accepted);
  end
endtask

task automatic iommu_registers(string what);
  reg_expect(REG_IOMMU_ACCEPTED, 32'hffff_ffff, u_iommu.accepted_since_reset, {what, ": IOMMU_ACCEPTED"},
             "iommu_accepted_count");
  reg_expect(REG_IOMMU_ERRORS, 32'hffff_ffff, u_iommu.errors_since_reset, {what, ": IOMMU_ERRORS"},
             "iommu_error_count");
endtask

// Directed commands of every form

// Host pages: every operand set of FORM 0, a command that misses the changed page, and
// the guest and reserved forms, each after a leaf change, with every page asked again
task automatic iommu_host_forms();
  for (int form = 0; form < 10; form++) begin
    page_t p;
    int    index;
    int    asid;
    int unsigned latency;
    index = random_range(page_list.size() - 1);
    p = page_list[index];
    asid = p.levels == 3 ? 1 : 2;
    for (int c = 0; c < NUM_CORES; c++) foreach (pages[c][i]) push_req(c, pages[c][i], i % 3 == 0 ? ACC_FETCH : ACC_LOAD);
    drain();
    p.pte = pte_of(random_ppn(p.size), random_flags(1'b1)) | (p.size == SZ_64K ? PTE_N : 0);
    rewrite_leaf(p, p.pte);
    page_list[index] = p;
    case (form)
      0: iommu_run(0, 1'b1, p.va, 1'b0, 0, 1'b0, 0, latency);
      1: iommu_run(0, 1'b1, p.va + (rand64() & (p.span - 1)), 1'b1, asid, 1'b0, 0, latency);
      2: iommu_run(0, 1'b0, 0, 1'b1, asid, 1'b0, 0, latency);
      3: iommu_run(0, 1'b0, 0, 1'b0, 0, 1'b0, 0, latency);
      4: iommu_run(0, 1'b1, p.va, 1'b1, 7, 1'b0, 0, latency);
      5: iommu_run(1, 1'b1, p.va, 1'b1, asid, 1'b1, 3, latency);
      6: iommu_run(1, 1'b0, 0, 1'b0, 0, 1'b0, 0, latency);
      7: iommu_run(2, 1'b1, p.va, 1'b0, 0, 1'b1, 3, latency);
      8: iommu_run(2, 1'b0, 0, 1'b0, 0, 1'b0, 0, latency);
      default: iommu_run(3, 1'b1, p.va, 1'b1, asid, 1'b0, 0, latency);
    endcase
    $display("IOMMU host form %0d completed in %0d cycles", form, latency);
    for (int c = 0; c < NUM_CORES; c++)
      foreach (pages[c][i]) push_req(c, pages[c][i] + 64'h80, i % 3 == 0 ? ACC_LOAD : ACC_FETCH);
    drain();
  end
endtask

// Guest pages of two VMIDs: VS leaf changes against FORM 1 and G leaf changes against
// FORM 2, with every operand set
task automatic iommu_guest_forms();
  int guest_of[2];
  int page_of[2][$];
  guest_of[0] = new_guest(3, 3, 5, 7);
  guest_of[1] = new_guest(4, 4, 6, 7);
  for (int g = 0; g < 2; g++) for (int k = 0; k < 4; k++) page_of[g].push_back(map_guest_page(guest_of[g], SZ_4K, SZ_4K,
                                                                                              LEAF_RWX, G_LEAF));
  for (int form = 0; form < 9; form++) begin
    int              g;
    int              gi;
    int              page;
    guest_page_t     pg;
    longint unsigned new_gpa;
    int unsigned     latency;
    g = form % 2;
    gi = guest_of[g];
    page = page_of[g][random_range(3)];
    pg = guest_pages[page];

    // Every page on every core, so that each L1 and slice holds them
    for (int c = 0; c < NUM_CORES; c++)
      for (int h = 0; h < 2; h++) foreach (page_of[h][k]) push_vreq(c, guest_of[h], guest_pages[page_of[h][k]].va, ACC_LOAD);
    settle();
    if (form < 5) begin
      new_gpa = alloc_gpa(gi, 4096);
      g_write(gi, new_gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
      vs_write(gi, pg.va, SZ_4K, vs_pte_of(new_gpa, SZ_4K, LEAF_RWX, 0));
      guest_pages[page].gpa = new_gpa;
    end else begin
      g_write(gi, pg.gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
    end
    case (form)
      0: iommu_run(1, 1'b1, pg.va, 1'b0, 0, 1'b1, guests[gi].vmid, latency);
      1: iommu_run(1, 1'b1, pg.va, 1'b1, guests[gi].asid, 1'b0, 0, latency);
      2: iommu_run(1, 1'b0, 0, 1'b0, 0, 1'b1, guests[gi].vmid, latency);
      3: iommu_run(1, 1'b0, 0, 1'b1, guests[gi].asid, 1'b1, guests[gi].vmid, latency);
      4: iommu_run(2, 1'b0, 0, 1'b0, 0, 1'b1, guests[gi].vmid, latency);
      5: iommu_run(2, 1'b1, pg.gpa, 1'b0, 0, 1'b1, guests[gi].vmid, latency);
      6: iommu_run(2, 1'b1, pg.gpa, 1'b0, 0, 1'b0, 0, latency);
      7: iommu_run(2, 1'b0, 0, 1'b0, 0, 1'b1, guests[gi].vmid, latency);
      default: iommu_run(2, 1'b0, 0, 1'b0, 0, 1'b0, 0, latency);
    endcase
    $display("IOMMU guest form %0d completed in %0d cycles", form, latency);
    for (int c = 0; c < NUM_CORES; c++)
      for (int h = 0; h < 2; h++)
        foreach (page_of[h][k]) push_vreq(c, guest_of[h], guest_pages[page_of[h][k]].va + 64'h40, ACC_FETCH);
    settle();
  end
endtask

task automatic test_iommu_forms();
  if (ist_cfg_pkg::FULL_BUILD) full_setup();
  setup_random_pages(6, 0);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].status = ist_cfg_pkg::FULL_BUILD ? ST_GUEST : ST_PBMTE;
    core_cfg[c].status_random = 8'h0;
  end
  start_block();
  iommu_host_forms();
  if (ist_cfg_pkg::FULL_BUILD) iommu_guest_forms();
  tick(10);
  iommu_registers("after the forms");
  for (int f = 0; f < 4; f++)
    require(u_iommu.forms_done[f] > 0, $sformatf("FORM %0d completed", f), "iommu_forms_each");
endtask

// Queue, backpressure, reserved forms and the native build's guest forms

// Every page of cores 0 and 4 once, then again: the second round must be all L1 hits
task automatic iommu_expect_hits(string what);
  int unsigned hits_before;
  int unsigned answers_before;
  int unsigned asked;
  foreach (pages[0][i]) push_req(0, pages[0][i], ACC_LOAD);
  foreach (pages[4][i]) push_req(4, pages[4][i], ACC_LOAD);
  drain();
  hits_before = core_stats[0].hits + core_stats[4].hits;
  answers_before = core_stats[0].responses + core_stats[4].responses;
  asked = pages[0].size() + pages[4].size();
  u_iommu.send(u_iommu.make(3, 1'b0, 0, 1'b0, 0, 1'b0, 0));
  if (!ist_cfg_pkg::FULL_BUILD) begin
    u_iommu.send(u_iommu.make(1, 1'b0, 0, 1'b0, 0, 1'b0, 0));
    u_iommu.send(u_iommu.make(2, 1'b0, 0, 1'b0, 0, 1'b0, 0));
  end
  iommu_wait_all(5000);
  foreach (pages[0][i]) push_req(0, pages[0][i] + 64'h10, ACC_LOAD);
  foreach (pages[4][i]) push_req(4, pages[4][i] + 64'h10, ACC_LOAD);
  drain();
  require(core_stats[0].hits + core_stats[4].hits - hits_before == asked &&
          core_stats[0].responses + core_stats[4].responses - answers_before == asked, $sformatf(
          "%s: %0d of %0d pages still hit in the L1", what, core_stats[0].hits + core_stats[4].hits - hits_before,
          asked), "iommu_nothing_removed");
endtask

task automatic test_iommu_queue();
  int unsigned refused_before;
  logic [31:0] data;
  setup_tables();
  for (int r = 0; r < 2; r++) begin
    for (int i = 0; i < 8; i++) begin
      page_t p;
      p = map_page(r == 0 ? root39 : root48, r == 0 ? 3 : 4, i % 4 == 3 ? SZ_2M : SZ_4K, LEAF_RWX, 0);
      for (int c = r * 4; c < r * 4 + 4; c++) give_page(c, p);
    end
  end
  start_block();
  reg_expect(REG_IOMMU_STATUS, 32'hff, 0, "IOMMU_STATUS empty after reset", "iommu_status_reset");
  iommu_registers("after reset");

  // Reserved forms, and in the native build the guest forms, remove nothing
  iommu_expect_hits("reserved and guest forms");
  require(u_iommu.error_total == 1, "one error completion", "iommu_error_one");

  // A blind sweep holds the sequencer, and the commands behind it fill the queue
  u_iommu.gap_min = 0;
  u_iommu.gap_max = 0;
  traffic(1'b1);
  for (int round = 0; round < 4; round++) begin
    refused_before = u_iommu.refused_full;
    void'(iommu_send(0, 1'b0, 0, 1'b0, 0, 1'b0, 0));
    for (int k = 0; k < IOMMU_DEPTH + 3; k++) begin
      page_t p;
      p = page_list[random_range(page_list.size() - 1)];
      case (random_range(3))
        0: void'(iommu_send(0, 1'b1, p.va, 1'b0, 0, 1'b0, 0));
        1: void'(iommu_send(3, 1'b1, p.va, 1'b1, 1, 1'b0, 0));
        2: void'(iommu_send(random_range(2, 1), 1'b1, p.va, 1'b0, 0, 1'b1, 4));
        default: void'(iommu_send(0, 1'b1, p.va, 1'b1, p.levels == 3 ? 1 : 2, 1'b0, 0));
      endcase
    end
    for (int n = 0; n < 100 && u_iommu.open.size() < IOMMU_DEPTH; n++) tick(1);
    require(u_iommu.open.size() == IOMMU_DEPTH, $sformatf("round %0d: queue filled (%0d open)", round,
                                                          u_iommu.open.size()), "iommu_queue_filled");
    reg_read(REG_IOMMU_STATUS, data);
    checked++;
    if (data[7:0] != u_iommu.open.size() && data[7:0] != u_iommu.open.size() + 1)
      tb_error($sformatf("round %0d: IOMMU_STATUS reads %0d with %0d requests open", round, data[7:0],
                         u_iommu.open.size()), "iommu_status_occupancy");
    iommu_wait_all(10000);
    require(u_iommu.refused_full > refused_before, $sformatf("round %0d: requests refused while full", round),
            "iommu_queue_refused");
  end
  traffic(1'b0);
  drain();
  tick(4);
  reg_expect(REG_IOMMU_STATUS, 32'hff, 0, "IOMMU_STATUS empty after the queue ran", "iommu_status_empty");
  iommu_registers("after the full queue");
  $display("IOMMU requests accepted %0d, error completions %0d, refused while full %0d cycles", u_iommu.accepted_total,
           u_iommu.error_total, u_iommu.refused_full);
endtask

// Resets

// A block reset with requests open, a request held through it that must be taken in
// the first cycle after initialization, then IOMMU resets alone with requests open and
// one request offered in the first cycle after each
task automatic test_iommu_reset();
  setup_random_pages(16, 0);
  u_axi.extra_delay_max = 40;
  start_block();
  traffic(1'b1);

  for (int round = 0; round < 3; round++) begin
    int unsigned first_before;
    first_before = u_iommu.first_cycle_after_block_reset;
    void'(iommu_send(0, 1'b0, 0, 1'b1, 1, 1'b0, 0));
    for (int k = 0; k < 3; k++) void'(iommu_send(0, 1'b1, page_list[k].va, 1'b0, 0, 1'b0, 0));
    tick(random_range(60, 10));
    require(u_iommu.open.size() > 0, $sformatf("round %0d: requests open at the block reset", round),
            "iommu_open_at_block_reset");
    void'(iommu_send(0, 1'b1, page_list[$].va, 1'b0, 0, 1'b0, 0));
    $display("block reset round %0d at cycle %0d with %0d requests open", round, cycle, u_iommu.open.size());
    reset_block(random_range(6, 1));
    wait_init();
    tick(2);
    require(u_iommu.first_cycle_after_block_reset > first_before, $sformatf(
            "round %0d: request taken in the first cycle after initialization (init end %0d, last accept %0d)", round,
            u_iommu.init_end, u_iommu.last_accept_cycle), "iommu_first_cycle_block");
    iommu_wait_all(10000);
    tick(4);
    iommu_registers($sformatf("round %0d after the block reset", round));
    tick(random_range(1500, 500));
  end

  // IOMMU reset alone, with the same IDs used again afterwards
  u_iommu.offer_in_reset = 1'b1;
  for (int round = 0; round < 4; round++) begin
    int unsigned first_before;
    int unsigned suppressed_before;
    int          reused_id;
    iommu_cmd_t  c;
    first_before = u_iommu.first_cycle_after_iommu_reset;
    suppressed_before = u_iommu.suppressed_total;
    c = iommu_send(0, 1'b0, 0, 1'b1, 2, 1'b0, 0);
    reused_id = c.id;
    void'(iommu_send(0, 1'b1, page_list[0].va, 1'b0, 0, 1'b0, 0));
    for (int n = 0; n < 200 && u_iommu.send_queue.size() > 0; n++) tick(1);
    tick(random_range(round == 0 ? 3 : 40, 1));

    // The request in flight at the reset is offered through it and after it, with the ID
    // of a suppressed request
    c = u_iommu.make(0, 1'b1, page_list[1].va, 1'b0, 0, 1'b0, 0);
    c.id = reused_id;
    $display("IOMMU reset round %0d at cycle %0d with %0d requests open", round, cycle, u_iommu.open.size());
    u_iommu.iommu_reset(random_range(5, 1), '{c});
    tick(2);
    require(u_iommu.suppressed_total > suppressed_before, $sformatf("round %0d: requests open at the IOMMU reset",
                                                                   round), "iommu_open_at_iommu_reset");
    require(u_iommu.first_cycle_after_iommu_reset > first_before, $sformatf(
            "round %0d: request taken in the first cycle after the IOMMU reset (reset end %0d, last accept %0d)", round,
            u_iommu.iommu_reset_end, u_iommu.last_accept_cycle), "iommu_first_cycle_iommu");
    iommu_wait_all(10000);
    tick(random_range(600, 100));
  end
  u_iommu.offer_in_reset = 1'b0;
  require(u_iommu.refused_in_reset > 0, "requests offered during an IOMMU reset", "iommu_offered_in_reset");
  traffic(1'b0);
  drain();
  $display("IOMMU completions %0d, suppressed %0d, abandoned %0d", u_iommu.completed_total, u_iommu.suppressed_total,
           u_iommu.abandoned_total);
endtask

// Latency with sixteen walks in flight

task automatic iommu_latency_sample(int form, bit all, output int unsigned latency);
  page_t           walked[$];
  int unsigned     reads_before;
  int unsigned     answered_before;
  int unsigned     in_flight;
  page_t           p;
  reads_before = u_axi.reads;
  answered_before = total_responses();
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < 2; i++) begin
      p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
      walked.push_back(p);
      push_req(c, p.va, ACC_LOAD);
    end
  end
  for (int n = 0; n < 400 && (u_axi.reads - reads_before < 16 || total_outstanding() < 16); n++) tick(1);
  in_flight = total_responses() == answered_before ? total_outstanding() : 0;
  require(in_flight >= 16 && u_axi.reads - reads_before >= 16, $sformatf(
          "sixteen walks in flight at the command (%0d misses out, %0d reads made)", in_flight,
          u_axi.reads - reads_before), "iommu_latency_walks");
  p = walked[random_range(walked.size() - 1)];
  iommu_run(form, !all, p.va, 1'b0, 0, 1'b0, 0, latency);
  drain();
endtask

task automatic test_iommu_latency();
  int unsigned worst[3][2];
  string       names[3];
  names = '{"vma", "vvma", "gvma"};
  setup_tables();
  u_axi.extra_delay_max = 0;
  start_block();
  for (int f = 0; f < 3; f++) begin
    for (int all = 0; all < 2; all++) begin
      worst[f][all] = 0;
      for (int n = 0; n < 4; n++) begin
        int unsigned latency;
        iommu_latency_sample(f, all, latency);
        $display("IOMMU FORM %0d %s latency %0d cycles", f, all ? "all" : "address", latency);
        if (latency > worst[f][all]) worst[f][all] = latency;
      end
    end
  end
  for (int f = 0; f < 3; f++) begin
    report_figure($sformatf("iommu_%s_address_latency", names[f]), real'(worst[f][0]), "cycles");
    report_figure($sformatf("iommu_%s_all_latency", names[f]), real'(worst[f][1]), "cycles");
  end
  figure("iommu_address_latency", real'(worst[0][0] > worst[1][0] ? (worst[0][0] > worst[2][0] ? worst[0][0] :
                                                                      worst[2][0]) : (worst[1][0] > worst[2][0] ?
                                                                      worst[1][0] : worst[2][0])), 60.0, 1'b0,
         "cycles");
  figure("iommu_all_latency", real'(worst[0][1] > worst[1][1] ? (worst[0][1] > worst[2][1] ? worst[0][1] :
                                                                  worst[2][1]) : (worst[1][1] > worst[2][1] ?
                                                                  worst[1][1] : worst[2][1])), 400.0, 1'b0, "cycles");
endtask

// A back-to-back command stream under eight-core traffic

typedef struct {
  page_t           page;
  bit              waiting;
  longint unsigned queued;
  int unsigned     reads_at_queue;
} iommu_watch_t;

function automatic bit iommu_covers(iommu_cmd_t cmd, longint unsigned va, int asid);
  if (cmd.form != 0) return 1'b0;
  if (cmd.has_addr && (cmd.addr >> 12) != (va >> 12)) return 1'b0;
  if (cmd.has_asid && cmd.asid != asid) return 1'b0;
  return 1'b1;
endfunction

// Covering commands accepted before the answer and not completed before the acceptance
function automatic int unsigned iommu_covering(longint unsigned va, int asid, longint unsigned accepted,
                                               longint unsigned answered);
  int unsigned n;
  n = 0;
  foreach (u_iommu.done_log[i]) begin
    iommu_cmd_t d;
    d = u_iommu.done_log[i];
    if (d.accepted > answered || d.completed < accepted) continue;
    if (iommu_covers(d, va, asid)) n++;
  end
  foreach (u_iommu.open[i]) if (u_iommu.open[i].accepted <= answered && iommu_covers(u_iommu.open[i], va, asid)) n++;
  return n;
endfunction

// One core keeps requests out on pages of its own, half of them unmapped, while the
// IOMMU queue is kept full and the seven other cores run random traffic. A request may
// read its leaf once more than the covering commands outstanding during its life.
task automatic test_iommu_stream();
  iommu_watch_t list[$];
  int           c;
  int           asid;
  int unsigned  requests;
  int unsigned  answered;
  int unsigned  over;
  int unsigned  restarts;
  int unsigned  covering_sent;
  longint unsigned stop;
  setup_random_pages(24, 0);
  c = seed % 2 == 1 ? random_range(3) : random_range(NUM_CORES - 1, 4);
  asid = int'(core_cfg[c].satp[59:44]);
  pages[c].delete();
  page_span[c].delete();
  for (int k = 0; k < NUM_CORES; k++) core_cfg[k].log_responses = 1'b1;
  for (int i = 0; i < 6; i++) begin
    iommu_watch_t w;
    w.page = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, i % 2 == 0 ? LEAF_RWX : 64'h0, 0);
    void'(page_list.pop_back());
    w.waiting = 1'b0;
    list.push_back(w);
  end
  u_axi.extra_delay_max = 20;
  u_iommu.gap_min = 0;
  u_iommu.gap_max = 0;
  raise_cycle_limit(300000);
  start_block();
  traffic(1'b1);

  requests = 0;
  answered = 0;
  over = 0;
  restarts = 0;
  covering_sent = 0;
  stop = cycle + 20000;
  while (cycle < stop || answered < requests) begin
    int busy[$];
    foreach (list[i]) begin
      rsp_log_t    answer;
      int unsigned n;
      if (list[i].waiting) begin
        n = answers_to(c, list[i].page.va, list[i].queued, answer);
        if (n > 0) begin
          int unsigned reads;
          int unsigned covering;
          reads = leaf_reads_of(list[i].page.slot) - list[i].reads_at_queue;
          covering = iommu_covering(list[i].page.va, asid, answer.accept, answer.answer);
          answered++;
          if (reads > 1) restarts += reads - 1;
          checked++;
          if (n != 1)
            tb_error($sformatf("core %0d va %h: %0d answers to one request", c, list[i].page.va, n),
                     "iommu_stream_answer_once");
          checked++;
          if (reads > covering + 1) begin
            over++;
            tb_error($sformatf("core %0d va %h: accepted %0d answered %0d, %0d leaf reads with %0d covering commands",
                               c, list[i].page.va, answer.accept, answer.answer, reads, covering), "iommu_stream_walks");
          end
          list[i].waiting = 1'b0;
        end
      end
      if (cycle < stop && !list[i].waiting && random_range(3) == 0) begin
        list[i].waiting = 1'b1;
        list[i].queued = cycle;
        list[i].reads_at_queue = leaf_reads_of(list[i].page.slot);
        push_req(c, list[i].page.va + 64'(8 * random_range(511)), ACC_LOAD);
        requests++;
      end
      if (list[i].waiting) busy.push_back(i);
    end

    // Keep one request waiting behind a full queue. One command in four covers a page
    // of the watched core, sometimes after its leaf was mapped or unmapped.
    while (cycle < stop && u_iommu.send_queue.size() < 2) begin
      if (random_range(3) == 0) begin
        int pick;
        pick = busy.size() > 0 ? busy[random_range(busy.size() - 1)] : random_range(list.size() - 1);
        if (random_range(2) == 0) begin
          list[pick].page.pte = list[pick].page.pte[0] ? 64'h0 : pte_of(random_ppn(SZ_4K), LEAF_RWX);
          rewrite_leaf(list[pick].page, list[pick].page.pte);
        end
        case (random_range(11))
          0: void'(iommu_send(0, 1'b0, 0, 1'b1, asid, 1'b0, 0));
          1: void'(iommu_send(0, 1'b1, list[pick].page.va, 1'b1, asid, 1'b0, 0));
          default: void'(iommu_send(0, 1'b1, list[pick].page.va + 64'h18, 1'b0, 0, 1'b0, 0));
        endcase
        covering_sent++;
      end else begin
        page_t p;
        p = page_list[random_range(page_list.size() - 1)];
        case (random_range(19))
          0: void'(iommu_send(0, 1'b0, 0, 1'b1, asid == 1 ? 2 : 1, 1'b0, 0));
          1, 2: void'(iommu_send(random_range(3, 1), 1'b1, list[0].page.va, 1'b0, 0, 1'b1, 2));
          default: void'(iommu_send(0, 1'b1, p.va, 1'b0, 0, 1'b0, 0));
        endcase
      end
    end
    tick(random_range(20, 1));
    if (cycle > stop + 2 * answer_bound) begin
      tb_error($sformatf("%0d of %0d requests unanswered after the stream", requests - answered, requests),
               "iommu_stream_unanswered");
      break;
    end
  end
  iommu_wait_all(20000);
  drain();
  $display("IOMMU stream: core %0d, %0d commands (%0d covering), %0d requests, %0d answered, %0d restarts, %0d over",
           c, u_iommu.completed_total, covering_sent, requests, answered, restarts, over);
  require(u_iommu.completed_total > 200, "commands in the stream", "iommu_stream_commands");
  require(u_iommu.refused_full > 0, "queue full during the stream", "iommu_stream_full");
  require(restarts > 5, "commands met walks in flight", "iommu_stream_restarts");
endtask

// IOMMU commands, broadcast commands and local fences racing

task automatic test_iommu_race();
  int unsigned apb_commands;
  int unsigned worst_iommu;
  int unsigned worst_apb;
  int unsigned worst_local;
  int unsigned local_checked;
  setup_random_pages(32, 0);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].fence_rate = 20;
    core_cfg[c].fence_mix = 8'hff;
  end
  u_axi.extra_delay_max = 40;
  raise_cycle_limit(200000);
  start_block();
  bcast_date_by_register(1'b1);
  u_iommu.gap_min = 0;
  u_iommu.gap_max = 20;
  traffic(1'b1);
  apb_commands = 0;
  worst_apb = 0;
  fork
    // APB commands, each dated by its write and the poll that shows it complete
    begin
      for (int n = 0; n < 30; n++) begin
        bcast_t          b;
        int unsigned     ahead;
        int unsigned     refusals;
        longint unsigned seen_at;
        page_t           p;
        tick(random_range(300, 20));
        change_random_leaf(1'b0);
        p = page_list[random_range(page_list.size() - 1)];
        b = make_bcast(random_range(3) == 0 ? random_range(2, 1) : 0, random_range(3) != 0, p.va,
                       random_range(1), p.levels == 3 ? 1 : 2, 1'b0);
        ahead = bcast_queue.size();
        bcast_issue_retry(b, 20000, refusals);
        if (refusals > 0) continue;
        while (bcast_queue.size() > 0 && int'(bcast_queue[0].seq - b.seq) <= 0 && cycle - b.issued < 20000) tick(1);
        seen_at = cycle;
        apb_commands++;
        begin
          longint unsigned bound;
          bound = 3 + (ahead + 1) * (SEQ_T_LOCAL + 2) + (ahead + 1) * (SEQ_T_COMMAND + 2) +
              ahead * (SEQ_T_COMMAND + 2) + SEQ_T_COMMAND + 1 + 20;
          checked++;
          if (seen_at - b.issued > worst_apb) worst_apb = seen_at - b.issued;
          if (seen_at - b.issued > bound)
            tb_error($sformatf("broadcast %0d with %0d ahead complete %0d cycles after its write, bound %0d", b.seq,
                               ahead, seen_at - b.issued, bound), "iommu_race_apb_bound");
        end
      end
    end
    // IOMMU commands in bursts
    begin
      for (int n = 0; n < 40; n++) begin
        tick(draw_range(STREAM_TEST + 1, 250, 10));
        for (int k = draw_range(STREAM_TEST + 1, IOMMU_DEPTH + 1, 1); k > 0; k--)
          u_iommu.send(u_iommu.random_command(STREAM_TEST + 1));
      end
    end
  join
  iommu_wait_all(40000);
  while (bcast_queue.size() > 0) begin
    longint unsigned seen_at;
    bcast_wait(bcast_queue[$].seq, 20000, seen_at);
  end
  drain(80000);
  bcast_date_by_register(1'b0);

  // Every IOMMU command against its start bound, from the commands open at its acceptance
  worst_iommu = 0;
  foreach (u_iommu.done_log[i]) begin
    iommu_cmd_t      d;
    int unsigned     ahead;
    longint unsigned bound;
    d = u_iommu.done_log[i];
    ahead = 0;
    for (int j = 0; j < i; j++) if (u_iommu.done_log[j].completed > d.accepted) ahead++;
    bound = 2 + (ahead + 1) * (SEQ_T_LOCAL + 2) + (ahead + 1) * (SEQ_T_COMMAND + 2) + ahead * (SEQ_T_COMMAND + 2) +
        SEQ_T_COMMAND + 1;
    if (d.completed - d.accepted > worst_iommu) worst_iommu = d.completed - d.accepted;
    checked++;
    if (d.completed - d.accepted > bound)
      tb_error($sformatf("IOMMU ID %0d with %0d ahead completed %0d cycles after acceptance, bound %0d", d.id, ahead,
                         d.completed - d.accepted, bound), "iommu_race_iommu_bound");
  end
  // Blocking local fences that had no fence of their own core ahead, with up to seven
  // fences of other cores waiting
  worst_local = 0;
  local_checked = 0;
  foreach (fence_records[i]) begin
    fence_record_t   f;
    bit              alone;
    longint unsigned bound;
    f = fence_records[i];
    if (f.done == 0 || !(f.fence.insn inside {FI_SFENCE_VMA, FI_HFENCE_VVMA, FI_HFENCE_GVMA})) continue;
    alone = 1'b1;
    for (int j = 0; j < i; j++)
      if (fence_records[j].core == f.core && (fence_records[j].done == 0 || fence_records[j].done > f.accepted))
        alone = 1'b0;
    if (!alone) continue;
    bound = 2 + NUM_CORES * (SEQ_T_LOCAL + 2) + NUM_CORES * (SEQ_T_COMMAND + 2) + NUM_CORES * (SEQ_T_COMMAND + 2) +
        SEQ_T_LOCAL + 1;
    if (f.done - f.accepted > worst_local) worst_local = f.done - f.accepted;
    local_checked++;
    checked++;
    if (f.done - f.accepted > bound)
      tb_error($sformatf("core %0d fence accepted %0d done %0d cycles later, bound %0d", f.core, f.accepted,
                         f.done - f.accepted, bound), "iommu_race_local_bound");
  end
  print_core_stats();
  print_sequencer_stats();
  $display("race: local fences checked %0d (worst %0d cycles)", local_checked, worst_local);
  $display("race: IOMMU commands %0d (worst %0d cycles), APB commands %0d (worst %0d cycles)",
           u_iommu.completed_total, worst_iommu, apb_commands, worst_apb);
  require(u_iommu.completed_total > 60, "IOMMU commands in the race", "iommu_race_commands");
  require(apb_commands > 20, "APB commands in the race", "iommu_race_apb_commands");
endtask

// A covering IOMMU command while a nested walk waits on a G-stage read, and while
// misses of the same page are in flight at every port
task automatic test_iommu_nested();
  int gi;
  full_setup();
  gi = new_guest(3, 3, 5, 7);
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b1;
  start_block();
  reg_write(REG_CTRL, 32'h1);
  tick(600);
  for (int n = 0; n < 12; n++) begin
    int              kind;
    int              page;
    guest_page_t     pg;
    guest_t          g;
    longint unsigned va;
    longint unsigned hold_slot;
    longint unsigned new_gpa;
    int unsigned     hold_before;
    int unsigned     answered_before[NUM_CORES];
    bit              seen;
    int unsigned     done_before;
    ist_core_req_t   req[NUM_CORES];
    full_result_t    expected;
    kind = n % 2;
    g = guests[gi];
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
    new_gpa = alloc_gpa(gi, 4096);
    g_write(gi, new_gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
    hold_slot = ist_gpt_slot(g.groot, g.glevels, pg.gpa, 0, cycle);
    hold_before = leaf_reads_of(hold_slot);

    // The same page from every core, in global mode, so the misses share one walk
    for (int c = 0; c < NUM_CORES; c++) begin
      answered_before[c] = directed_answered[c];
      req[c] = make_vreq(c, gi, va, ACC_LOAD, PRIV_S, ST_GUEST);
      directed_req[c].push_back(req[c]);
    end
    seen = 1'b0;
    for (int k = 0; k < 4000 && !seen; k++) begin
      if (leaf_reads_of(hold_slot) > hold_before) seen = 1'b1;
      else tick(1);
    end
    u_axi.stall = 1'b1;
    require(seen, $sformatf("round %0d: nested walk read the G leaf of the final GPA", n), "iommu_nested_g_read");
    for (int c = 0; c < NUM_CORES; c++)
      require(directed_answered[c] == answered_before[c], $sformatf("round %0d core %0d: miss in flight", n, c),
              "iommu_nested_waiting");

    // New mapping and the covering command, which must complete with the read held
    done_before = u_iommu.completed_total;
    if (kind == 0) begin
      g_write(gi, pg.gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
      void'(iommu_send(2, random_range(1), pg.gpa, 1'b0, 0, 1'b1, g.vmid));
    end else begin
      vs_write(gi, pg.va, SZ_4K, vs_pte_of(new_gpa, SZ_4K, LEAF_RWX, 0));
      void'(iommu_send(1, random_range(3) != 0, va, random_range(1), g.asid, random_range(3) != 0, g.vmid));
    end
    for (int k = 0; k < 3000 && u_iommu.completed_total == done_before; k++) tick(1);
    require(u_iommu.completed_total > done_before, $sformatf("round %0d: command completed with the read held", n),
            "iommu_nested_done");
    for (int c = 0; c < NUM_CORES; c++)
      require(directed_answered[c] == answered_before[c], $sformatf("round %0d core %0d: no answer with the read held",
                                                                    n, c), "iommu_nested_no_answer");
    expected = model_now(0, req[0]);
    u_axi.stall = 1'b0;
    settle();

    // Every core gets the new translation
    for (int c = 0; c < NUM_CORES; c++) begin
      rsp_log_t answer;
      answer = last_answer(c, req[c]);
      require(answer.answer > 0 && !answer.rsp.fault && expected.fault == 0 && 64'(answer.rsp.pa) == expected.pa,
              $sformatf("round %0d kind %0d core %0d: answer pa %h fault %0d, expected the new pa %h", n, kind, c,
                        answer.rsp.pa, answer.rsp.fault, expected.pa), "iommu_nested_new_pa");
    end
  end
endtask

endclass
