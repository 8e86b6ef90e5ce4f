// Broadcast invalidation through the APB command queue

localparam int unsigned REG_BCAST_ADDR_LO = 'h100;
localparam int unsigned REG_BCAST_ADDR_HI = 'h104;
localparam int unsigned REG_BCAST_ID = 'h108;
localparam int unsigned REG_BCAST_CMD = 'h10c;
localparam int unsigned REG_BCAST_ISSUED = 'h110;
localparam int unsigned REG_BCAST_COMPLETED = 'h114;
localparam int unsigned REG_BCAST_STATUS = 'h118;
localparam int unsigned REG_BCAST_REFUSED = 'h11c;
localparam int unsigned REG_BCAST_CTRL = 'h120;
localparam logic [31:0] IRQ_BCAST = 32'h1_0000;
localparam int BCAST_DEPTH = 8;

typedef struct {
  int              form;
  bit              has_addr;
  longint unsigned addr;
  bit              has_asid;
  int              asid;
  bit              has_vmid;
  int              vmid;
  bit              irq;
  int unsigned     seq;
  longint unsigned issued;
} bcast_t;

bcast_t          bcast_queue[$];
int unsigned     bcast_completed_seen;
int unsigned     bcast_irq_expected;
bit              irq_shoot_armed;
longint unsigned irq_shoot_cycle;

// First cycle of o_irq_shoot high since the test armed the monitor
always @(posedge clk) begin
  if (irq_shoot_armed && irq_shoot === 1'b1) begin
    irq_shoot_cycle = cycle;
    irq_shoot_armed = 1'b0;
  end
end

// Broadcast completions as software sees them

// While bcast_polled is set, a reader polls BCAST_COMPLETED over APB whenever commands
// are outstanding, and each command goes to the model in the cycle in which a read
// shows it complete. That read comes a few cycles after the completion, which only
// loosens the check of the answers given in between.
bit bcast_polled = 1'b0;

function automatic void bcast_hand_over(logic [31:0] data);
  checked++;
  if (int'(data - bcast_completed_seen) < 0)
    tb_error($sformatf("BCAST_COMPLETED went back from %0d to %0d", bcast_completed_seen, data),
             "bcast_completed_backward");
  while (bcast_queue.size() > 0 && int'(data - bcast_queue[0].seq) >= 0) begin
    bcast_t b;
    b = bcast_queue.pop_front();
    ist_model_broadcast_vmid(b.form, b.has_addr, b.addr, b.has_asid, b.asid, b.has_vmid, b.vmid, b.issued, cycle);
  end
  bcast_completed_seen = data;
endfunction

always @(posedge clk) begin
  if (bcast_polled && rst_n && bcast_queue.size() > 0) begin
    logic [31:0] data;
    bit          err;
    u_apb.read(REG_BCAST_COMPLETED, data, err);
    if (err) tb_error("BCAST_COMPLETED read raised pslverr", "bcast_completed_error");
    else if (bcast_polled) bcast_hand_over(data);
  end
end

class ist_tb_tests_bcast extends ist_tb_tests_fence;

function automatic void bcast_date_by_register(bit on);
  bcast_polled = on;
endfunction

// Queue a command, trying again while the queue refuses it
task automatic bcast_issue_retry(inout bcast_t b, input int unsigned limit, output int unsigned refusals);
  bit              refused;
  longint unsigned start;
  start = cycle;
  refusals = 0;
  forever begin
    bcast_issue(b, refused);
    if (!refused) return;
    refusals++;
    checked++;
    if (bcast_queue.size() < BCAST_DEPTH)
      tb_error($sformatf("command refused with %0d commands outstanding", bcast_queue.size()), "bcast_refused_not_full");
    if (cycle - start > limit) begin
      tb_error($sformatf("command refused for %0d cycles", limit), "bcast_refused_long");
      return;
    end
    tick(random_range(40, 10));
  end
endtask

task automatic bcast_wait_dated(int unsigned seq, int unsigned limit);
  longint unsigned start;
  start = cycle;
  while (bcast_queue.size() > 0 && int'(bcast_queue[0].seq - seq) <= 0 && cycle - start < limit) tick(1);
  if (bcast_queue.size() > 0 && int'(bcast_queue[0].seq - seq) <= 0)
    tb_error($sformatf("broadcast %0d not complete after %0d cycles", seq, limit), "bcast_dated_late");
endtask


function automatic bcast_t make_bcast(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid, bit irq);
  bcast_t b;
  b = '{default: 0};
  b.form = form;
  b.has_addr = has_addr;
  b.addr = addr;
  b.has_asid = has_asid;
  b.asid = asid;
  b.has_vmid = form != 0 && random_range(1) == 1;
  b.vmid = random_range(16383);
  b.irq = irq;
  return b;
endfunction

// Operands, then the command. A refused write leaves the queue as it was.
task automatic bcast_issue(inout bcast_t b, output bit refused);
  bit          err;
  logic [31:0] data;
  u_apb.write(REG_BCAST_ADDR_LO, 32'(b.addr) & 32'hffff_f000, err);
  if (err) tb_error("BCAST_ADDR_LO write raised pslverr", "bcast_addr_lo_error");
  u_apb.write(REG_BCAST_ADDR_HI, 32'(b.addr >> 32) & 32'h3_ffff, err);
  if (err) tb_error("BCAST_ADDR_HI write raised pslverr", "bcast_addr_hi_error");
  u_apb.write(REG_BCAST_ID, {2'b00, 14'(b.vmid), 16'(b.asid)}, err);
  if (err) tb_error("BCAST_ID write raised pslverr", "bcast_id_error");
  u_apb.write(REG_BCAST_CMD, {23'h0, b.irq, 1'b0, b.has_vmid, b.has_asid, b.has_addr, 2'b00, 2'(b.form)}, refused);
  b.issued = cycle;
  if (refused) return;
  reg_read(REG_BCAST_ISSUED, data);
  b.seq = data;
  checked++;
  if (bcast_queue.size() > 0 && data != bcast_queue[$].seq + 1)
    tb_error($sformatf("BCAST_ISSUED reads %0d after command %0d", data, bcast_queue[$].seq), "bcast_issued_count");
  bcast_queue.push_back(b);
  if (b.irq) bcast_irq_expected++;
endtask

// Read BCAST_COMPLETED once and hand every command it shows complete to the model
task automatic bcast_poll(output int unsigned completed);
  logic [31:0] data;
  reg_read(REG_BCAST_COMPLETED, data);
  completed = data;
  if (bcast_polled) begin
    bcast_hand_over(data);
    return;
  end
  checked++;
  if (int'(data - bcast_completed_seen) < 0)
    tb_error($sformatf("BCAST_COMPLETED went back from %0d to %0d", bcast_completed_seen, data),
             "bcast_completed_backward");
  while (bcast_queue.size() > 0 && int'(data - bcast_queue[0].seq) >= 0) begin
    bcast_t b;
    b = bcast_queue.pop_front();
    ist_model_broadcast(b.form, b.has_addr, b.addr, b.has_asid, b.asid, b.issued, cycle);
  end
  if (bcast_queue.size() > 0 && int'(data - bcast_queue[0].seq) < -1)
    tb_error($sformatf("BCAST_COMPLETED reads %0d with command %0d still queued", data, bcast_queue[0].seq),
             "bcast_completed_early");
  bcast_completed_seen = data;
endtask

task automatic bcast_wait(int unsigned seq, int unsigned limit, output longint unsigned seen_at);
  int unsigned     completed;
  longint unsigned start;
  start = cycle;
  do begin
    bcast_poll(completed);
  end while (int'(completed - seq) < 0 && cycle - start < limit);
  seen_at = cycle;
  if (int'(completed - seq) < 0) tb_error($sformatf("broadcast %0d not complete after %0d cycles", seq, limit),
                                          "bcast_timeout");
endtask

task automatic bcast_run(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid);
  bcast_t          b;
  bit              refused;
  longint unsigned seen_at;
  b = make_bcast(form, has_addr, addr, has_asid, asid, 1'b0);
  bcast_issue(b, refused);
  if (refused) tb_error("broadcast refused with an empty queue", "bcast_refused_empty");
  else bcast_wait(b.seq, 5000, seen_at);
endtask

function automatic void bcast_reset_state();
  bcast_queue.delete();
  bcast_completed_seen = 0;
  bcast_irq_expected = 0;
endfunction

// Latency with sixteen walks in flight, from the BCAST_CMD access phase to the first
// cycle in which BCAST_COMPLETED reads the command's number. IRQ_STATUS.BCAST follows
// one cycle after, so the interrupt pin dates the completion exactly and the polled
// reads bound it from above.
task automatic bcast_latency_sample(bit all, bit with_fences, output int unsigned latency);
  bcast_t          b;
  bit              refused;
  longint unsigned seen_at;
  int unsigned     in_flight;
  page_t           walked[$];
  int unsigned     reads_before;
  int unsigned     answered_before;
  reads_before = u_axi.reads;
  answered_before = total_responses();
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int i = 0; i < 2; i++) begin
      page_t p;
      p = map_page(c < 4 ? root39 : root48, c < 4 ? 3 : 4, SZ_4K, LEAF_RWX, 0);
      walked.push_back(p);
      push_req(c, p.va, ACC_LOAD);
    end
  end
  // Sixteen misses accepted and each walk has made its first read, none answered
  for (int n = 0; n < 400 && (u_axi.reads - reads_before < 16 || total_outstanding() < 16); n++) tick(1);
  in_flight = total_responses() == answered_before ? total_outstanding() : 0;
  require(in_flight >= 16 && u_axi.reads - reads_before >= 16, $sformatf(
          "sixteen walks in flight at the command (%0d misses out, %0d reads made)", in_flight,
          u_axi.reads - reads_before), "latency_walks_in_flight");
  if (with_fences)
    for (int c = 0; c < NUM_CORES; c++) directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));

  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  irq_shoot_armed = 1'b1;
  b = make_bcast(0, !all, walked[random_range(walked.size() - 1)].va, 1'b0, 0, 1'b1);
  bcast_issue(b, refused);
  if (refused) begin
    tb_error("latency command refused", "latency_command_refused");
    latency = 0;
    return;
  end
  bcast_wait(b.seq, 5000, seen_at);
  for (int n = 0; n < 10 && irq_shoot_armed; n++) tick(1);
  require(!irq_shoot_armed, "o_irq_shoot raised by a command with IRQ", "latency_irq_raised");
  latency = int'(irq_shoot_cycle - 1 - b.issued);
  require(seen_at >= irq_shoot_cycle - 1, $sformatf(
          "BCAST_COMPLETED read %0d before the interrupt at %0d", seen_at, irq_shoot_cycle), "latency_irq_order");
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  bcast_irq_expected--;
  drain();
  bcast_run(0, 1'b0, 0, 1'b0, 0);
endtask

task automatic test_bcast_latency(bit all);
  int unsigned latency;
  int unsigned worst;
  int unsigned worst_fenced;
  string       name;
  setup_tables();
  u_axi.extra_delay_max = 0;
  start_block();
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  worst = 0;
  worst_fenced = 0;
  for (int n = 0; n < 8; n++) begin
    bcast_latency_sample(all, 1'b0, latency);
    $display("broadcast %s latency %0d cycles", all ? "all" : "address", latency);
    if (latency > worst) worst = latency;
  end
  for (int n = 0; n < 8; n++) begin
    bcast_latency_sample(all, 1'b1, latency);
    $display("broadcast %s latency with local fences %0d cycles", all ? "all" : "address", latency);
    if (latency > worst_fenced) worst_fenced = latency;
  end
  name = all ? "bcast_all_asid_latency" : "bcast_address_latency";
  figure(name, real'(worst), all ? 400.0 : 60.0, 1'b0, "cycles");
  report_figure({name, "_with_local_fences"}, real'(worst_fenced), "cycles");
endtask

// Queue full, the FORM 3 refusal, the interrupt and its clearing, and a reset with
// commands queued
task automatic test_bcast_queue_full();
  bcast_t          b;
  bit              refused;
  logic     [31:0] data;
  longint unsigned seen_at;
  page_t           p;
  setup_random_pages(16, 0);
  start_block();
  traffic(1'b1);
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);

  reg_write(REG_BCAST_CTRL, 32'h1);
  for (int n = 0; n < BCAST_DEPTH; n++) begin
    p = page_list[random_range(page_list.size() - 1)];
    b = make_bcast(0, 1'b1, p.va, 1'b0, 0, n == BCAST_DEPTH - 1);
    bcast_issue(b, refused);
    require(!refused, $sformatf("command %0d of %0d accepted", n + 1, BCAST_DEPTH), "queue_command_accepted");
  end
  reg_expect(REG_BCAST_STATUS, 32'h10f, 32'h108, "BCAST_STATUS full with eight commands", "queue_status_full");
  reg_expect(REG_BCAST_ISSUED, 32'hffff_ffff, BCAST_DEPTH, "BCAST_ISSUED after eight commands", "queue_issued_eight");
  reg_expect(REG_BCAST_COMPLETED, 32'hffff_ffff, 0, "nothing completes while HOLD is set", "queue_hold_first");
  tick(600);
  reg_expect(REG_BCAST_COMPLETED, 32'hffff_ffff, 0, "still nothing completes while HOLD is set", "queue_hold_later");

  // A ninth command and a FORM 3 command are refused and change nothing
  b = make_bcast(0, 1'b0, 0, 1'b0, 0, 1'b0);
  bcast_issue(b, refused);
  require(refused, "ninth command refused with PSLVERR", "queue_ninth_refused");
  reg_expect(REG_BCAST_REFUSED, 32'hffff, 1, "BCAST_REFUSED counts the refusal", "queue_refusal_counted");
  reg_expect(REG_BCAST_ISSUED, 32'hffff_ffff, BCAST_DEPTH, "BCAST_ISSUED unchanged by the refusal",
             "queue_issued_after_refusal");
  b = make_bcast(3, 1'b0, 0, 1'b0, 0, 1'b0);
  bcast_issue(b, refused);
  require(refused, "FORM 3 refused with PSLVERR", "queue_form3_refused");
  reg_expect(REG_BCAST_REFUSED, 32'hffff, 1, "FORM 3 not counted in BCAST_REFUSED", "queue_form3_not_counted");
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, 0, "no interrupt before completion", "queue_no_early_irq_status");
  require(irq_shoot === 1'b0, "o_irq_shoot low before completion", "queue_no_early_irq");

  // Release the queue: commands complete in order and the last raises the interrupt
  reg_write(REG_BCAST_CTRL, 32'h0);
  bcast_wait(BCAST_DEPTH, 5000, seen_at);
  tick(2);
  reg_expect(REG_BCAST_STATUS, 32'h10f, 32'h0, "BCAST_STATUS empty after the queue ran", "queue_status_empty");
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, IRQ_BCAST, "IRQ_STATUS.BCAST set", "queue_irq_status_set");
  require(irq_shoot === 1'b1, "o_irq_shoot raised", "queue_irq_raised");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  tick(1);
  require(irq_shoot === 1'b0, "o_irq_shoot follows IRQ_ENABLE", "queue_irq_enable");
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  reg_write(REG_IRQ_STATUS, IRQ_BCAST);
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, 0, "IRQ_STATUS.BCAST cleared", "queue_irq_status_cleared");
  tick(1);
  require(irq_shoot === 1'b0, "o_irq_shoot lowered", "queue_irq_lowered");

  // A command without IRQ leaves the interrupt alone
  bcast_run(0, 1'b0, 0, 1'b1, 1);
  tick(2);
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, 0, "no interrupt for a command without IRQ", "queue_no_irq_without_flag");

  // Reset with commands queued and traffic running
  reg_write(REG_BCAST_CTRL, 32'h1);
  for (int n = 0; n < 5; n++) begin
    b = make_bcast(n % 3, n % 2 == 0, page_list[n].va, 1'b0, 0, 1'b1);
    bcast_issue(b, refused);
  end
  reset_block(4);
  bcast_reset_state();
  reg_expect(REG_BCAST_ISSUED, 32'hffff_ffff, 0, "BCAST_ISSUED after reset", "queue_issued_reset");
  reg_expect(REG_BCAST_COMPLETED, 32'hffff_ffff, 0, "BCAST_COMPLETED after reset", "queue_completed_reset");
  reg_expect(REG_BCAST_STATUS, 32'h10f, 0, "BCAST_STATUS after reset", "queue_status_reset");
  reg_expect(REG_BCAST_CTRL, 32'h1, 0, "BCAST_CTRL.HOLD after reset", "queue_hold_reset");
  reg_expect(REG_IRQ_STATUS, IRQ_BCAST, 0, "no interrupt from abandoned commands", "queue_abandoned_irq_status");
  require(irq_shoot === 1'b0, "o_irq_shoot low after reset", "queue_irq_low_reset");
  wait_init();
  traffic(1'b1);
  b = make_bcast(0, 1'b0, 0, 1'b0, 0, 1'b0);
  bcast_issue(b, refused);
  require(!refused && b.seq == 1, $sformatf("first command after reset is number 1 (%0d)", b.seq),
          "queue_first_sequence");
  bcast_wait(1, 5000, seen_at);
  tick(1000);
  drain();
endtask

// Every form and scope against pages of two ASIDs, global and not, cached in every L1
task automatic bcast_forms();
  page_t p;
  for (int form = 0; form < 7; form++) begin
    int index;
    index = random_range(page_list.size() - 1);
    p = page_list[index];
    for (int c = 0; c < NUM_CORES; c++) begin
      foreach (pages[c][i]) push_req(c, pages[c][i], i % 3 == 0 ? ACC_FETCH : ACC_LOAD);
    end
    drain();
    p.pte = pte_of(random_ppn(p.size), random_flags(1'b1));
    if (p.size == SZ_64K) p.pte |= PTE_N;
    rewrite_leaf(p, p.pte);
    page_list[index] = p;
    case (form)
      0: bcast_run(0, 1'b1, p.va, 1'b0, 0);
      1: bcast_run(0, 1'b1, p.va + (rand64() & (p.span - 1)), 1'b1, p.levels == 3 ? 1 : 2);
      2: bcast_run(0, 1'b0, 0, 1'b1, p.levels == 3 ? 1 : 2);
      3: bcast_run(0, 1'b0, 0, 1'b0, 0);
      4: bcast_run(1, 1'b1, p.va, 1'b1, 1);
      5: bcast_run(2, 1'b0, 0, 1'b0, 0);
      default: bcast_run(0, 1'b1, p.va, 1'b1, 7);
    endcase
    for (int c = 0; c < NUM_CORES; c++) begin
      foreach (pages[c][i]) push_req(c, pages[c][i] + 64'h80, i % 3 == 0 ? ACC_LOAD : ACC_FETCH);
    end
    drain();
  end
endtask

// Commands back to back that cover no translation of the random tests: first-stage
// addresses in a 512 GiB region that no table maps, an ASID that no core runs, and GPAs
// far from every guest's own
task automatic foreign_burst(int count, int vmid, output int unsigned refusals);
  refusals = 0;
  for (int k = 0; k < count; k++) begin
    bcast_t          b;
    int unsigned     tries;
    longint unsigned distant;
    distant = (64'(random_range(191, 128)) << 39) | (64'(random_range(32'h7ff_ffff)) << 12);
    case (random_range(2))
      0: b = make_bcast(0, 1'b1, distant, 1'b0, 0, 1'b0);
      1: b = make_bcast(0, 1'b1, distant, 1'b1, 7, 1'b0);
      default: begin
        b = make_bcast(2, 1'b1, 64'hc0_0000_0000 | (64'(random_range(32'h3_ffff)) << 12), 1'b0, 0, 1'b0);
        b.has_vmid = 1'b1;
        b.vmid = vmid;
      end
    endcase
    bcast_issue_retry(b, 20000, tries);
    refusals += tries;
  end
endtask

// Random traffic and local fences as in the random test, with leaf changes that
// broadcasts cover, bursts that fill the queue, and interrupts
task automatic test_bcast_random();
  int unsigned     refusals;
  int unsigned     commands;
  int unsigned     foreign;
  int unsigned     irq_checks;
  int unsigned     completed;
  int unsigned     tries;
  setup_random_pages(48, 3);
  u_axi.ready_pct = 70;
  u_axi.extra_delay_max = 120;
  start_block();
  bcast_date_by_register(1'b1);
  reg_write(REG_IRQ_ENABLE, IRQ_BCAST);
  bcast_forms();

  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].fence_rate = 2;
    core_cfg[c].fence_mix  = 8'hff;
  end
  traffic(1'b1);
  iommu_random(1'b1);
  refusals = 0;
  commands = 0;
  foreign = 0;
  irq_checks = 0;
  for (int n = 0; n < 60; n++) begin
    int burst;
    tick(random_range(300, 50));
    if (random_range(3) == 0) change_random_leaf(1'b0);

    // A leaf change that a burst of commands covers, or not
    burst = random_range(4) == 0 ? random_range(10, 6) : random_range(2, 1);
    for (int k = 0; k < burst; k++) begin
      page_t  p;
      int     index;
      int     roll;
      int     asid;
      bcast_t b;
      index = random_range(page_list.size() - 1);
      p = page_list[index];
      asid = p.levels == 3 ? 1 : 2;
      if (k == 0) begin
        p.pte = pte_of(random_ppn(p.size), random_flags(random_range(3) != 0)) |
            (longint'(random_range(2)) << 61) | (p.size == SZ_64K ? PTE_N : 0);
        rewrite_leaf(p, p.pte);
        page_list[index] = p;
      end
      roll = random_range(19);
      if (roll < 8) b = make_bcast(0, 1'b1, p.va + (rand64() & (p.span - 1)), 1'b0, 0, random_range(3) == 0);
      else if (roll < 11) b = make_bcast(0, 1'b1, p.va, 1'b1, random_range(4) == 0 ? 3 : asid, random_range(1));
      else if (roll < 14) b = make_bcast(0, 1'b0, 0, 1'b1, asid, random_range(1));
      else if (roll < 16) b = make_bcast(0, 1'b0, 0, 1'b0, 0, random_range(1));
      else b = make_bcast(random_range(2, 1), random_range(1), p.va, random_range(1), asid, random_range(1));
      bcast_issue_retry(b, 20000, tries);
      refusals += tries;
      commands++;
    end

    // Now and then a stream that covers nothing
    if (n % 3 == 1) begin
      int count;
      count = random_range(24, 12);
      foreign_burst(count, 13, tries);
      refusals += tries;
      foreign += count;
    end

    // Completion and the interrupt
    bcast_poll(completed);
    if (random_range(1) == 0 && bcast_irq_expected > 0) begin
      int unsigned outstanding_irq;
      outstanding_irq = 0;
      foreach (bcast_queue[i]) if (bcast_queue[i].irq) outstanding_irq++;
      if (outstanding_irq < bcast_irq_expected) begin
        reg_expect(REG_IRQ_STATUS, IRQ_BCAST, IRQ_BCAST, "IRQ_STATUS.BCAST after a command with IRQ",
                   "bcast_random_irq_status");
        require(irq_shoot === 1'b1, "o_irq_shoot after a command with IRQ", "bcast_random_irq");
        irq_checks++;

        // Clear, then count again, so a completion during the clear is never expected
        reg_write(REG_IRQ_STATUS, IRQ_BCAST);
        bcast_poll(completed);
        bcast_irq_expected = 0;
        foreach (bcast_queue[i]) if (bcast_queue[i].irq) bcast_irq_expected++;
      end
    end
  end
  while (bcast_queue.size() > 0) begin
    longint unsigned seen_at;
    bcast_wait(bcast_queue[$].seq, 20000, seen_at);
  end
  iommu_random(1'b0);
  drain(80000);
  $display("broadcast commands %0d, %0d more that cover nothing, refused %0d, interrupts checked %0d", commands, foreign,
           refusals, irq_checks);
  print_sequencer_stats();
  require(commands > 60, "broadcast commands carried out", "bcast_random_commands");
  require(refusals > 0, "full queue met under traffic", "bcast_random_queue_full");
  require(total_responses() > 5000, "random traffic answered", "bcast_random_answers");
  bcast_date_by_register(1'b0);
endtask

endclass
