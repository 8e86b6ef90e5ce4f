// Unit testbench of ist_core_port: drives the core side and plays the router
module tb_core_port;
  import ist_pkg::*;
  import core_port_model_pkg::*;

  localparam int PORT_ID = 3;
  localparam int NUM_SLICES = 8;
  localparam int ITLB_ENTRIES = 32;
  localparam int DTLB_ENTRIES = 48;
  localparam int L1_TEST_BIT = 70;
  localparam int MISSQ_ENTRIES = 16;
  localparam int CTX_ENTRIES = 4;
  localparam int SLICE_W = $clog2(NUM_SLICES);
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int REQ_BOUND = 5000;
  // A result reaches the buffer a cycle after the handover, its head may wait two cycles
  // before the port refuses a request, and the freed slot comes two cycles after that
  localparam int ANSWER_BOUND = 5;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic global_mode = 1'b0;
  logic slices_ready = 1'b0;
  logic fence_busy = 1'b0;
  logic req_valid = 1'b0;
  logic req_ready;
  ist_core_req_t req = '0;
  logic rsp_valid;
  ist_core_rsp_t rsp;
  logic init;
  logic pmp_resync;
  logic pmp_done = 1'b0;
  logic [NUM_SLICES-1:0] probe_req;
  ist_probe_t [NUM_SLICES-1:0] probe;
  logic [NUM_SLICES-1:0] probe_accept = '0;
  logic res_valid = 1'b0;
  ist_result_t res = '0;
  logic res_ready;
  logic [MQ_W-1:0] ctx_mq = '0;
  ist_ctx_t ctx;
  logic fence_start = 1'b0;
  ist_fence_op_t fence_op = '0;
  logic fence_done;
  ist_slot_view_t slot_view = '0;

  // Broadcasts that the port has counted. The router model reads its translation when
  // it accepts a probe, so a result carries the count of that cycle.
  int bcasts_counted = 0;

  always @(posedge clk) begin
    if (!rst_n) bcasts_counted <= 0;
    else if (fence_start && fence_op.broadcast) bcasts_counted <= bcasts_counted + 1;
  end
  ist_err_t itlb_err;
  ist_err_t dtlb_err;
  ist_retire_list_t itlb_retire = '0;
  ist_retire_list_t dtlb_retire = '0;
  ist_inj_t itlb_inj = '0;
  ist_inj_t dtlb_inj = '0;
  logic itlb_inj_taken;
  logic dtlb_inj_taken;

  ist_core_port #(
      .NUM_SLICES(NUM_SLICES),
      .ITLB_ENTRIES(ITLB_ENTRIES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .MISSQ_ENTRIES(MISSQ_ENTRIES),
      .CTX_ENTRIES(CTX_ENTRIES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_port_id(PORT_W'(PORT_ID)),
      .i_global_mode(global_mode),
      .i_slices_ready(slices_ready),
      .i_fence_busy(fence_busy),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .o_init(init),
      .o_pmp_resync(pmp_resync),
      .i_pmp_done(pmp_done),
      .o_probe_req(probe_req),
      .o_probe(probe),
      .i_probe_accept(probe_accept),
      .i_res_valid(res_valid),
      .i_res(res),
      .o_res_ready(res_ready),
      .i_ctx_mq(ctx_mq),
      .o_ctx(ctx),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .o_itlb_err(itlb_err),
      .o_dtlb_err(dtlb_err),
      .i_itlb_retire(itlb_retire),
      .i_dtlb_retire(dtlb_retire),
      .i_itlb_inj(itlb_inj),
      .i_dtlb_inj(dtlb_inj),
      .o_itlb_inj_taken(itlb_inj_taken),
      .o_dtlb_inj_taken(dtlb_inj_taken),
      .i_slot_view(slot_view),
      .o_slot_req_valid(),
      .o_slot_req_vmid(),
      .o_slot_held(),
      .o_slot_running()
  );

  always #5 clk = ~clk;

  // Test state
  string test_name;
  int cycle = 0;
  int errors = 0;
  int max_cycles = 400000;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s", cycle, msg);
  endtask

  // Request items and scoreboard
  typedef struct {
    ist_core_req_t req;
    bit expect_hit;
    bit expect_miss;
    bit strict;
  } item_t;

  typedef struct {
    bit open;
    item_t item;
    int accept_cycle;
    ist_core_rsp_t exp_old;
  } score_t;

  item_t items[$];
  score_t score[NUM_TAGS];
  int free_tags[$];
  bit cur_valid = 0;
  item_t cur_item;
  int gap_pct = 0;
  int accepted = 0;
  int answered = 0;
  int hits = 0;
  int misses = 0;
  int direct = 0;
  int miss_answers = 0;
  int refused = 0;
  bit check_direct_hits = 1;

  // Router model state
  typedef struct {
    ist_result_t res;
    int due;
    bit answers;
  } pending_t;

  pending_t pending[$];
  bit probe_out[MISSQ_ENTRIES];
  int probe_count[MISSQ_ENTRIES];
  int total_probes = 0;
  int accept_pct = 70;
  int retry_pct = 10;
  int delay_min = 1;
  int delay_max = 12;
  int deliver_pct = 85;
  bit router_hold = 0;
  bit res_taken = 0;
  bit res_answers_cur = 0;
  int owed[$];
  bit bound_check = 1;
  ist_entry_t delivered[$];

  // Fence, injection and error monitors
  int fence_done_count = 0;
  int last_fence_start = -100;
  int itlb_taken = 0;
  int dtlb_taken = 0;
  ist_err_t err_log[$];
  bit inj_drop_i = 0;
  bit inj_drop_d = 0;

  // Status used by every request unless a test changes it
  ist_status_t base_status;

  function automatic ist_core_req_t make_req(input logic [63:0] va, input ist_access_e access, input ist_priv_e priv,
                                             input logic [63:0] satp);
    ist_core_req_t r = '0;
    r.va = va;
    r.access = access;
    r.priv = priv;
    r.satp = satp;
    r.status = base_status;
    return r;
  endfunction

  task automatic push(input ist_core_req_t r, input bit expect_hit = 0, input bit expect_miss = 0,
                      input bit strict = 0);
    item_t it;
    it.req = r;
    it.expect_hit = expect_hit;
    it.expect_miss = expect_miss;
    it.strict = strict;
    items.push_back(it);
  endtask

  function automatic int open_count();
    int n = 0;
    for (int t = 0; t < NUM_TAGS; t++) if (score[t].open) n++;
    return n;
  endfunction

  // Contexts held by open requests, which are exactly the live entries of the context
  // table. The native build compares satp alone, and its requests leave vsatp and hgatp zero.
  function automatic logic [191:0] ctx_of(input ist_core_req_t r);
    return {r.satp, r.vsatp, r.hgatp};
  endfunction

  function automatic bit ctx_open(input ist_core_req_t r);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (score[t].open && translated(score[t].item.req) && (ctx_of(score[t].item.req) == ctx_of(r))) return 1;
    end
    return 0;
  endfunction

  function automatic int open_ctx_count();
    logic [191:0] seen[$];
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (score[t].open && translated(score[t].item.req)) begin
        bit known = 0;
        foreach (seen[k]) if (seen[k] == ctx_of(score[t].item.req)) known = 1;
        if (!known) seen.push_back(ctx_of(score[t].item.req));
      end
    end
    return seen.size();
  endfunction

  // Core driver, changes inputs on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (!cur_valid && items.size() != 0 && free_tags.size() != 0 && ($urandom_range(99) >= gap_pct)) begin
      int idx;
      cur_item = items.pop_front();
      idx = $urandom_range(free_tags.size() - 1);
      cur_item.req.tag = TAG_W'(free_tags[idx]);
      free_tags.delete(idx);
      cur_valid = 1;
      req_valid <= 1'b1;
      req <= cur_item.req;
    end else if (!cur_valid) begin
      req_valid <= 1'b0;
    end
  end

  // Request and response monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !init && req_valid && !req_ready) refused++;
    // Only a new context with the table full is refused for its context
    if (rst_n && !init && req_valid && translated(req)) begin
      bit known;
      int count;
      known = ctx_open(req);
      count = open_ctx_count();
      if (req_ready && !known && count >= CTX_ENTRIES)
        fail($sformatf("request with satp %h accepted while %0d other contexts are open", req.satp, count));
      if (!req_ready && !fence_busy && dut.mq_room && !dut.hold_slot && (known || count < CTX_ENTRIES))
        fail($sformatf("request with satp %h refused with %0d contexts open", req.satp, count));
    end
    if (rst_n && req_valid && req_ready) begin
      int t;
      t = int'(req.tag);
      if (score[t].open) fail($sformatf("tag %0d accepted while open", t));
      score[t].open = 1;
      score[t].item = cur_item;
      score[t].accept_cycle = cycle;
      score[t].exp_old = expect_rsp(req);
      cur_valid = 0;
      accepted++;
    end
    if (rsp_valid) begin
      int t;
      ist_core_rsp_t exp_new;
      int latency;
      t = int'(rsp.tag);
      if (!rst_n) fail("response during reset");
      else if (!score[t].open) begin
        fail($sformatf("response for tag %0d that is not open", t));
      end else begin
        latency = cycle - score[t].accept_cycle;
        exp_new = expect_rsp(score[t].item.req);
        if (!rsp_equal(rsp, exp_new) && (score[t].item.strict || !rsp_equal(rsp, score[t].exp_old))) begin
          fail($sformatf(
               "tag %0d va %h acc %0d priv %0d: got fault %0d cause %0d pa %h size %0d pbmt %0d gpa %h implicit %0d%0d, want fault %0d cause %0d pa %h size %0d pbmt %0d gpa %h implicit %0d%0d",
               t,
               score[t].item.req.va,
               score[t].item.req.access,
               score[t].item.req.priv,
               rsp.fault,
               rsp.cause,
               rsp.pa,
               rsp.size,
               rsp.pbmt,
               rsp.gpa,
               rsp.implicit_access,
               rsp.implicit_write,
               exp_new.fault,
               exp_new.cause,
               exp_new.pa,
               exp_new.size,
               exp_new.pbmt,
               exp_new.gpa,
               exp_new.implicit_access,
               exp_new.implicit_write
               ));
        end
        if (latency < 2) fail($sformatf("tag %0d answered after %0d cycles", t, latency));
        if (score[t].item.expect_hit && latency != 2)
          fail($sformatf("tag %0d va %h expected an L1 hit, answered after %0d cycles", t, score[t].item.req.va, latency
               ));
        if (score[t].item.expect_miss && latency == 2)
          fail($sformatf("tag %0d va %h expected a miss, answered after 2 cycles", t, score[t].item.req.va));
        if (!translated(score[t].item.req) || !canonical(score[t].item.req)) begin
          direct++;
          if (latency != 2) fail($sformatf("untranslated tag %0d answered after %0d cycles", t, latency));
        end else if (latency == 2) begin
          hits++;
          if (check_direct_hits && !was_delivered(score[t].item.req))
            fail($sformatf("tag %0d va %h hit without any delivered entry", t, score[t].item.req.va));
        end else begin
          misses++;
        end
        if (latency > 2) miss_answers++;
        score[t].open = 0;
        free_tags.push_back(t);
        answered++;
      end
    end
    // Answer slot bound for results that must answer; a reset abandons them
    if (!rst_n) begin
      owed.delete();
      miss_answers = 0;
    end
    if (bound_check) begin
      while (owed.size() != 0 && owed[0] + ANSWER_BOUND < cycle) begin
        if (miss_answers <= 0) begin
          fail($sformatf("result handed over in cycle %0d not answered within %0d cycles", owed[0], ANSWER_BOUND));
        end else begin
          miss_answers--;
        end
        void'(owed.pop_front());
      end
    end
    // Hang check
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (score[t].open && cycle - score[t].accept_cycle > REQ_BOUND) begin
        fail($sformatf("tag %0d va %h unanswered after %0d cycles", t, score[t].item.req.va, REQ_BOUND));
        score[t].open = 0;
      end
    end
    if (cycle > max_cycles) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  // A hit must come from a translation the router handed over
  function automatic bit was_delivered(input ist_core_req_t r);
    foreach (delivered[i]) begin
      ist_entry_t e = delivered[i];
      if ((((e.vpn ^ r.va[49:12]) & ist_size_mask(
              e.size
          )) == '0) && (e.glob || (e.asid == r.satp[59:44])) && (e.s_mode == (r.satp[63:60] == SATP_SV48)))
        return 1;
    end
    return 0;
  endfunction

  // Router model: accept probes and return results after random delays
  function automatic ist_result_t make_result(input ist_probe_t p, input ist_ctx_t c, output bit answers);
    ist_result_t r = '0;
    walk_t w;
    r.port = PORT_W'(PORT_ID);
    r.mq = p.mq;
    r.seen.count = SEEN_W'(bcasts_counted);
    answers = 1;
    if ($urandom_range(99) < retry_pct) begin
      r.kind  = RES_RETRY;
      answers = 0;
      return r;
    end
    // The walker's answer to a guest request, with the requester's own page offset
    if (p.attr.virt) begin
      ist_core_req_t q;
      ist_core_rsp_t g;
      q = '0;
      q.va = c.va;
      q.access = p.attr.access;
      q.priv = p.attr.priv;
      q.virt = 1'b1;
      q.satp = c.satp;
      q.vsatp = c.vsatp;
      q.hgatp = c.hgatp;
      g = expect_guest_rsp(q);
      r.kind = RES_FAULT;
      r.cause = g.cause;
      r.gpa = g.gpa;
      r.implicit_access = g.implicit_access;
      r.entry.leaf_size = SZ_512G;
      return r;
    end
    w = walk(c.satp, c.va, p.attr.status.m_pbmte);
    if (w.kind != WALK_OK) begin
      r.kind  = RES_FAULT;
      r.cause = cause_of(p.attr.access, w.kind == WALK_ACCESS_FAULT);
      r.entry.leaf_size = w.kind == WALK_ACCESS_FAULT ? SZ_512G : level_size(w.level);
      return r;
    end
    // A walker may answer a permission fault itself, a slice always returns the entry
    if (!leaf_allows(
            w.pte, p.attr.access, p.attr.priv, p.attr.status.sum, p.attr.status.mxr
        ) && $urandom_range(
            1
        )) begin
      r.kind  = RES_FAULT;
      r.cause = cause_of(p.attr.access, 1'b0);
      r.entry.leaf_size = leaf_size(w);
      return r;
    end
    r.kind  = RES_ENTRY;
    r.entry = make_entry(c.satp, c.va, w, PORT_ID);
    return r;
  endfunction

  always @(negedge clk) begin
    probe_accept <= '0;
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      if (probe_req != '0 && $urandom_range(99) < accept_pct) begin
        int choices[$];
        int s;
        ist_probe_t p;
        ist_ctx_t c;
        pending_t pend;
        bit answers;
        choices.delete();
        for (int i = 0; i < NUM_SLICES; i++) if (probe_req[i]) choices.push_back(i);
        s = choices[$urandom_range(choices.size()-1)];
        p = probe[s];
        ctx_mq = p.mq;
        #1;
        c = ctx;
        if (p.port != PORT_W'(PORT_ID)) fail("probe names another port");
        if (int'(p.mq) >= MISSQ_ENTRIES) fail("probe names a missing entry");
        else if (probe_out[p.mq]) fail($sformatf("entry %0d probed twice", p.mq));
        if (p.key.core != CORE_W'(PORT_ID)) fail("probe key core is not the port");
        if (int'(ist_slice_hash(p.key.vpn) & 3'(NUM_SLICES - 1)) != s) fail("probe offered to the wrong slice");
        if (c.va[49:12] != p.key.vpn) fail("context va does not match the probe");
        if (p.attr.virt) begin
          if (!ist_cfg_pkg::FULL_BUILD) fail("native probe with V set");
          if (p.key.stage != (mode_on(c.vsatp) ? STG_VSG : STG_G)) fail("guest probe with the wrong stage");
          if (p.key.vmid != c.hgatp[57:44]) fail("context hgatp does not match the probe VMID");
          if (!slot_view.live[p.key.slot] || (slot_view.vmid[p.key.slot] != p.key.vmid))
            fail("guest probe without the live slot of its VMID");
        end else begin
          if (p.key.stage != STG_S) fail("probe with V clear and a stage other than S");
          if (c.satp[59:44] != p.key.asid) fail("context satp does not match the probe ASID");
          if (p.key.s_mode != (c.satp[63:60] == SATP_SV48)) fail("probe mode does not match satp");
        end
        probe_accept[s] <= 1'b1;
        pend.res = make_result(p, c, answers);
        pend.answers = answers;
        pend.due = cycle + $urandom_range(delay_max, delay_min);
        pending.push_back(pend);
        if (int'(p.mq) < MISSQ_ENTRIES) begin
          probe_out[p.mq] = 1;
          probe_count[p.mq]++;
        end
        total_probes++;
      end
      if (res_taken || !res_valid) begin
        res_taken = 0;
        res_valid <= 1'b0;
        if (!router_hold) begin
          int due[$];
          due.delete();
          foreach (pending[i]) if (pending[i].due <= cycle) due.push_back(i);
          if (due.size() != 0 && $urandom_range(99) < deliver_pct) begin
            int pick;
            pick = due[$urandom_range(due.size()-1)];
            res <= pending[pick].res;
            res_answers_cur = pending[pick].answers;
            res_valid <= 1'b1;
            pending.delete(pick);
          end
        end
      end
    end
  end

  bit trace = 0;
  bit handed = 0;
  int handed_cycle = 0;
  always @(posedge clk) begin
    if (trace)
      $display(
          "T %0d rv %0d rr %0d kind %0d mq %0d | qv %0d qr %0d | sv %0d tag %0d | bufcnt %0d wait %0d",
          cycle,
          res_valid,
          res_ready,
          res.kind,
          res.mq,
          req_valid,
          req_ready,
          rsp_valid,
          rsp.tag,
          dut.buf_count,
          dut.wait_r[0]
      );
    if (rst_n && res_valid && res_ready) begin
      res_taken = 1;
      handed = 1;
      handed_cycle = cycle;
      probe_out[res.mq] = 0;
      if (res_answers_cur) owed.push_back(cycle);
      if (res.kind == RES_ENTRY) delivered.push_back(res.entry);
    end
  end

  // Fence, injection and error monitors
  always @(posedge clk) begin
    if (rst_n && fence_done) begin
      fence_done_count++;
      if (cycle - last_fence_start < 1) fail("fence done in its start cycle");
    end
    if (rst_n && itlb_inj_taken) begin
      itlb_taken++;
      inj_drop_i = 1;
    end
    if (rst_n && dtlb_inj_taken) begin
      dtlb_taken++;
      inj_drop_d = 1;
    end
    if (rst_n && itlb_err.valid) err_log.push_back(itlb_err);
    if (rst_n && dtlb_err.valid) err_log.push_back(dtlb_err);
  end

  // Injection controller: disarm once the array took it
  always @(negedge clk) begin
    if (inj_drop_i) begin
      itlb_inj.armed <= 1'b0;
      inj_drop_i = 0;
    end
    if (inj_drop_d) begin
      dtlb_inj.armed <= 1'b0;
      inj_drop_d = 0;
    end
  end

  // Use of one watched L1 entry, seen inside the arrays
  bit watch_itlb = 0;
  int watch_index = -1;
  int watch_fills = 0;
  int watch_hits = 0;
  int watch_victim = 0;

  always @(posedge clk) begin
    if (rst_n && watch_index >= 0) begin
      if (watch_itlb) begin
        if (dut.u_itlb.fill_go && int'(dut.u_itlb.write_slot_r) == watch_index) watch_fills++;
        if (dut.u_itlb.o_hit && int'(dut.u_itlb.chosen_idx) == watch_index) watch_hits++;
        if (dut.u_itlb.fill_valid_r && dut.u_itlb.avail == '0 && int'(dut.u_itlb.victim) == watch_index) watch_victim++;
      end else begin
        if (dut.u_dtlb.fill_go && int'(dut.u_dtlb.write_slot_r) == watch_index) watch_fills++;
        if (dut.u_dtlb.o_hit && int'(dut.u_dtlb.chosen_idx) == watch_index) watch_hits++;
        if (dut.u_dtlb.fill_valid_r && dut.u_dtlb.avail == '0 && int'(dut.u_dtlb.victim) == watch_index) watch_victim++;
      end
    end
  end

  // Common steps
  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic clear_state();
    items.delete();
    pending.delete();
    owed.delete();
    free_tags.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      score[t].open = 0;
      free_tags.push_back(t);
    end
    for (int m = 0; m < MISSQ_ENTRIES; m++) probe_out[m] = 0;
    cur_valid = 0;
    res_taken = 0;
    miss_answers = 0;
    delivered.delete();
  endtask

  // Reset, then bring the port out of initialization
  task automatic reset_port(input int hold = 5);
    @(negedge clk);
    rst_n <= 1'b0;
    slices_ready <= 1'b0;
    pmp_done <= 1'b0;
    repeat (hold) begin
      @(posedge clk);
      #1;
      if (!init || req_ready || !pmp_resync || rsp_valid) fail("port not held in initialization during reset");
    end
    clear_state();
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic finish_init(input int slice_delay = 20, input int pmp_delay = 8);
    int t0 = cycle;
    fork
      begin
        repeat (slice_delay) @(negedge clk);
        slices_ready <= 1'b1;
      end
      begin
        repeat (pmp_delay) @(negedge clk);
        if (!pmp_resync) fail("PMP resynchronization not requested after reset");
        pmp_done <= 1'b1;
        @(negedge clk);
        pmp_done <= 1'b0;
      end
    join
    while (init) begin
      @(posedge clk);
      #1;
      if (init && req_ready) fail("ready while initializing");
      if (cycle - t0 > 1000) begin
        fail("initialization never ends");
        break;
      end
    end
    if (pmp_resync) fail("PMP resynchronization still requested after done");
  endtask

  task automatic drain(input int limit = 20000);
    int t0 = cycle;
    while (items.size() != 0 || cur_valid || open_count() != 0 || pending.size() != 0 || res_valid) begin
      step();
      if (cycle - t0 > limit) begin
        fail($sformatf("drain timed out: %0d items, %0d open, %0d pending", items.size(), open_count(), pending.size()
             ));
        break;
      end
    end
    step(4);
  endtask

  task automatic fence(input ist_fence_op_t op);
    int done_before = fence_done_count;
    @(negedge clk);
    fence_start <= 1'b1;
    fence_op <= op;
    last_fence_start = cycle;
    @(negedge clk);
    fence_start <= 1'b0;
    repeat (4) @(negedge clk);
    if (fence_done_count != done_before + 1)
      fail($sformatf("fence answered %0d times", fence_done_count - done_before));
  endtask

  task automatic fence_all();
    ist_fence_op_t op = '0;
    op.kind = FK_VMA;
    op.core = CORE_W'(PORT_ID);
    fence(op);
  endtask

  // Address map used by the tests
  logic [63:0] satp_a;
  logic [63:0] satp_b;
  logic [63:0] satp_c;
  logic [63:0] satp_far;

  function automatic logic [63:0] va39(input int l2, input int l1, input int l0);
    logic [63:0] va = {25'b0, 9'(l2), 9'(l1), 9'(l0), 12'b0};
    if (va[38]) va[63:39] = '1;
    return va;
  endfunction

  function automatic logic [63:0] va48(input int l3, input int l2, input int l1, input int l0);
    logic [63:0] va = {16'b0, 9'(l3), 9'(l2), 9'(l1), 9'(l0), 12'b0};
    if (va[47]) va[63:48] = '1;
    return va;
  endfunction

  function automatic logic [43:0] rand_ppn(input int level);
    logic [43:0] ppn = {12'h0, $urandom()};
    ppn[43:40] = 4'h0;
    if (level > 0) ppn = ppn & ~((44'd1 << (9 * level)) - 1);
    return ppn;
  endfunction

  function automatic logic [63:0] rw_leaf(input logic [43:0] ppn, input logic u = 0);
    return leaf_pte(ppn, 1, 1, 1, u, 0, 1, 1, 2'd0, 0);
  endfunction

  task automatic setup_tables();
    mem_reset();
    satp_a   = make_satp(0, 16'h0011, new_table());
    satp_b   = make_satp(1, 16'h0022, new_table());
    satp_c   = make_satp(0, 16'h0033, new_table());
    satp_far = make_satp(0, 16'h0044, 44'h00C_0000_0001);
  endtask

  // Tests
  task automatic test_hit_latency();
    logic [63:0] va = va39(1, 2, 3);
    map(satp_a, va, 0, rw_leaf(rand_ppn(0)));
    push(make_req(va + 64'h10, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    for (int i = 0; i < 30; i++) push(make_req(va + 64'(i * 8), ACC_LOAD, PRIV_S, satp_a), 1);
    for (int i = 0; i < 5; i++) push(make_req(va + 64'(i * 8), ACC_STORE, PRIV_S, satp_a), 1);
    drain();
    // Fetch uses its own L1
    push(make_req(va, ACC_FETCH, PRIV_S, satp_a), 0, 1);
    drain();
    for (int i = 0; i < 10; i++) push(make_req(va + 64'(i * 4), ACC_FETCH, PRIV_S, satp_a), 1);
    drain();
    if (hits < 45) fail($sformatf("only %0d hits", hits));
  endtask

  task automatic test_hits_under_miss();
    logic [63:0] hot = va39(1, 3, 1);
    map(satp_a, hot, 0, rw_leaf(rand_ppn(0)));
    for (int i = 0; i < 8; i++) map(satp_a, va39(1, 4, i), 0, rw_leaf(rand_ppn(0)));
    push(make_req(hot, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    delay_min = 60;
    delay_max = 80;
    for (int i = 0; i < 8; i++) push(make_req(va39(1, 4, i), ACC_LOAD, PRIV_S, satp_a), 0, 1);
    for (int i = 0; i < 40; i++) push(make_req(hot + 64'(i * 8), ACC_LOAD, PRIV_S, satp_a), 1);
    drain();
  endtask

  task automatic test_answer_slot();
    logic [63:0] hot = va39(1, 5, 1);
    gap_pct = 0;
    map(satp_a, hot, 0, rw_leaf(rand_ppn(0)));
    for (int i = 0; i < 12; i++) map(satp_a, va39(1, 6, i), 0, rw_leaf(rand_ppn(0)));
    push(make_req(hot, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    retry_pct  = 0;
    accept_pct = 100;
    delay_min  = 5;
    delay_max  = 30;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 3; i++) push(make_req(va39(1, 6, round * 3 + i), ACC_LOAD, PRIV_S, satp_a), 0, 1);
      for (int i = 0; i < 60; i++) push(make_req(hot + 64'(i * 8), ACC_LOAD, PRIV_S, satp_a), 1);
    end
    drain();
    if (owed.size() != 0) fail("results left owing an answer");
  endtask

  // Results released together meet a stream of back-to-back hits
  task automatic test_answer_wait();
    logic [63:0] hot = va39(1, 5, 2);
    int wanted;
    gap_pct = 0;
    map(satp_a, hot, 0, rw_leaf(rand_ppn(0)));
    for (int i = 0; i < 48; i++) map(satp_a, va39(1, 11, i), 0, rw_leaf(rand_ppn(0)));
    push(make_req(hot, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    retry_pct = 0;
    accept_pct = 100;
    delay_min = 1;
    delay_max = 1;
    for (int round = 0; round < 6; round++) begin
      router_hold = 1;
      for (int i = 0; i < 8; i++) push(make_req(va39(1, 11, round * 8 + i), ACC_LOAD, PRIV_S, satp_a), 0, 1);
      while (items.size() != 0 || cur_valid) step();
      step(12);
      if (pending.size() == 0) fail("no result held before the hit stream");
      wanted = answered + 200;
      refused = 0;
      for (int i = 0; i < 200; i++) push(make_req(hot + 64'((i % 500) * 8), ACC_LOAD, PRIV_S, satp_a), 1);
      step($urandom_range(3, 0));
      router_hold = 0;
      drain();
      if (answered < wanted) fail("hit stream not answered");
      // Each result may cost at most one refused request, and only a held one
      if (refused > 8) fail($sformatf("%0d requests refused for 8 results", refused));
    end
    if (owed.size() != 0) fail("results left owing an answer");
  endtask

  // Misses leave their answer slots free, so they stream at one per cycle
  task automatic test_miss_stream();
    int first_cycle;
    int first_accepted;
    gap_pct = 0;
    retry_pct = 0;
    accept_pct = 100;
    deliver_pct = 100;
    delay_min = 1;
    delay_max = 3;
    for (int i = 0; i < 300; i++) map(satp_a, va39(3, 1 + i / 100, i % 100), 0, rw_leaf(rand_ppn(0)));
    for (int i = 0; i < 300; i++) push(make_req(va39(3, 1 + i / 100, i % 100), ACC_LOAD, PRIV_S, satp_a), 0, 1);
    refused = 0;
    while (accepted == 0) step();
    first_cycle = cycle;
    first_accepted = accepted;
    while (items.size() != 0 || cur_valid) step();
    if (refused != 0) fail($sformatf("%0d misses refused in a stream of 300", refused));
    if (accepted - first_accepted + 1 < cycle - first_cycle)
      fail($sformatf("%0d misses accepted in %0d cycles", accepted - first_accepted, cycle - first_cycle));
    drain();
  endtask

  task automatic test_full_missq();
    int first;
    retry_pct = 0;
    for (int i = 0; i < MISSQ_ENTRIES + 6; i++) map(satp_a, va39(1, 7, i), 0, rw_leaf(rand_ppn(0)));
    accept_pct = 0;
    for (int i = 0; i < MISSQ_ENTRIES + 6; i++) push(make_req(va39(1, 7, i), ACC_LOAD, PRIV_S, satp_a), 0, 1);
    step(100);
    if (accepted != MISSQ_ENTRIES) fail($sformatf("%0d misses accepted with no probe taken", accepted));
    if (req_ready) fail("ready with a full miss queue");
    accept_pct = 60;
    drain();
    if (answered != MISSQ_ENTRIES + 6) fail("not every miss answered");

    // Misses from twelve address spaces: four fill the context table and the fifth waits
    accept_pct = 0;
    first = accepted;
    for (int i = 0; i < 12; i++) begin
      logic [63:0] satp = satp_a;
      satp[59:44] = 16'h100 + 16'(i);
      push(make_req(va39(1, 7, i) + 8, ACC_LOAD, PRIV_S, satp), 0, 1);
    end
    step(100);
    if (accepted - first != CTX_ENTRIES)
      fail($sformatf("%0d of 12 misses with their own contexts accepted", accepted - first));
    if (req_ready) fail("ready for a fifth context");
    accept_pct = 60;
    drain();
    if (answered != MISSQ_ENTRIES + 18) fail("not every miss answered");
  endtask

  task automatic test_evict();
    for (int i = 0; i < 70; i++) map(satp_a, va39(1, 8, i), 0, rw_leaf(rand_ppn(0), i % 2));
    for (int pass = 0; pass < 3; pass++) begin
      for (int i = 0; i < 70; i++) push(make_req(va39(1, 8, i) + 64'(pass), ACC_LOAD, PRIV_S, satp_a));
      for (int i = 0; i < 40; i++) push(make_req(va39(1, 8, i), ACC_FETCH, i % 2 ? PRIV_U : PRIV_S, satp_a));
      drain();
    end
    // Within capacity every page hits, starting from an empty L1
    fence_all();
    for (int i = 0; i < 20; i++) push(make_req(va39(1, 8, 2 * i), ACC_LOAD, PRIV_S, satp_a));
    drain();
    for (int i = 0; i < 20; i++) push(make_req(va39(1, 8, 2 * i) + 8, ACC_LOAD, PRIV_S, satp_a), 1);
    drain();
    if (misses < 150) fail($sformatf("only %0d misses, evictions not exercised", misses));
  endtask

  task automatic test_overlap();
    logic [63:0] base = va39(2, 9, 0);
    logic [63:0] page4k[3];
    logic [43:0] big_ppn = rand_ppn(1);
    logic [63:0] inner;
    int probes;
    for (int i = 0; i < 3; i++) begin
      page4k[i] = base + 64'((5 + 7 * i) * 'h1000);
      map(satp_a, page4k[i], 0, rw_leaf(rand_ppn(0)));
      push(make_req(page4k[i], ACC_LOAD, PRIV_S, satp_a), 0, 1);
    end
    drain();
    for (int i = 0; i < 3; i++) push(make_req(page4k[i] + 8, ACC_LOAD, PRIV_S, satp_a), 1);
    drain();

    // The 4 KiB pages become part of a 2 MiB leaf
    remap_2m(base, big_ppn);
    push(make_req(base + 64'h10_0000, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    probes = total_probes;
    for (int i = 0; i < 3; i++) begin
      push(make_req(page4k[i] + 64'h18, ACC_LOAD, PRIV_S, satp_a), 1, 0, 1);
      push(make_req(page4k[i] + 64'h20, ACC_STORE, PRIV_S, satp_a), 1, 0, 1);
    end
    drain();
    if (total_probes != probes) fail("overlapped page missed after the 2 MiB fill");

    // And back: a late 4 KiB result inside the cached 2 MiB page removes the 2 MiB entry
    fence_all();
    inner = base + 64'h3_3000;
    remap_4k(base);
    map(satp_a, inner, 0, rw_leaf(rand_ppn(0)));
    retry_pct  = 0;
    accept_pct = 100;
    delay_min  = 150;
    delay_max  = 150;
    push(make_req(inner, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    while (pending.size() == 0) step();
    delay_min = 1;
    delay_max = 2;
    remap_2m(base, big_ppn);
    push(make_req(base + 64'h11_0000, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    push(make_req(page4k[1], ACC_LOAD, PRIV_S, satp_a), 0, 1, 1);
    drain();
  endtask

  // Twelve misses of one context share one table entry, and three other contexts fit beside it
  task automatic test_ctx_one();
    int used;
    logic [63:0] others[3];
    retry_pct = 0;
    accept_pct = 0;
    others[0] = satp_b;
    others[1] = satp_c;
    others[2] = make_satp(1, 16'h0066, new_table());
    for (int i = 0; i < 12; i++) begin
      map(satp_a, va39(4, 1, i), 0, rw_leaf(rand_ppn(0)));
      push(make_req(va39(4, 1, i), i % 3 == 0 ? ACC_FETCH : ACC_LOAD, PRIV_S, satp_a), 0, 1);
    end
    for (int k = 0; k < 3; k++) begin
      map(others[k], va39(4, 1, 0), 0, rw_leaf(rand_ppn(0)));
      push(make_req(va39(4, 1, 0), ACC_LOAD, PRIV_S, others[k]), 0, 1);
    end
    step(60);
    if (accepted != 15) fail($sformatf("%0d of 15 misses accepted", accepted));
    used = 0;
    for (int c = 0; c < CTX_ENTRIES; c++) if (dut.u_missq.ref_r[c] != 0) used++;
    if (used != 4) fail($sformatf("four contexts hold %0d table entries", used));
    accept_pct = 60;
    drain();

    for (int i = 0; i < 12; i++) push(make_req(va39(4, 1, i) + 8, i % 3 == 0 ? ACC_FETCH : ACC_LOAD, PRIV_S, satp_a), 1);
    for (int k = 0; k < 3; k++) push(make_req(va39(4, 1, 0) + 8, ACC_LOAD, PRIV_S, others[k]), 1);
    drain();
  endtask

  // The core switches address spaces while misses of the old ones are still open. One VA
  // maps to another page in each space, so a miss that walked the wrong root would show.
  task automatic test_ctx_switch();
    logic [63:0] spaces_here[6];
    logic [63:0] shared_va = va39(5, 2, 7);
    retry_pct = 0;
    gap_pct = 0;
    spaces_here[0] = satp_a;
    spaces_here[1] = satp_b;
    spaces_here[2] = satp_c;
    for (int k = 3; k < 6; k++) spaces_here[k] = make_satp(k % 2, 16'h0070 + 16'(k), new_table());
    for (int k = 0; k < 6; k++) begin
      map(spaces_here[k], shared_va, 0, rw_leaf(rand_ppn(0)));
      for (int i = 0; i < 6; i++) map(spaces_here[k], va39(5, 3, i), 0, rw_leaf(rand_ppn(0)));
    end
    for (int round = 0; round < 12; round++) begin
      delay_min = $urandom_range(40, 5);
      delay_max = delay_min + $urandom_range(60);
      for (int k = 0; k < 6; k++) begin
        logic [63:0] satp = spaces_here[(k + round) % 6];
        push(make_req(shared_va + 64'(8 * round), ACC_LOAD, PRIV_S, satp), 0, 0, 1);
        for (int i = 0; i < 3; i++) push(make_req(va39(5, 3, (i + round) % 6), ACC_LOAD, PRIV_S, satp), 0, 0, 1);
        if (round % 3 == 2) push(make_req(shared_va, ACC_FETCH, PRIV_U, satp), 0, 0, 1);
      end
      while (items.size() > 4) step();
    end
    drain();
    if (misses < 42) fail($sformatf("only %0d misses across the switches", misses));
  endtask

  // A full table refuses only a request with a new context, and takes it once a context drains
  task automatic test_ctx_full();
    logic [63:0] spaces_here[5];
    logic [63:0] va = va39(6, 1, 0);
    int first;
    int drained_cycle;
    int new_accepted;
    retry_pct = 0;
    gap_pct = 0;
    for (int k = 0; k < 5; k++) begin
      spaces_here[k] = make_satp(0, 16'h0080 + 16'(k), new_table());
      for (int i = 0; i < 4; i++) map(spaces_here[k], va39(6, 1, i), 0, rw_leaf(rand_ppn(0)));
    end

    // One page per context in the L1 first
    for (int k = 0; k < 4; k++) push(make_req(va, ACC_LOAD, PRIV_S, spaces_here[k]), 0, 1);
    drain();

    // Four contexts with misses out, then hits and M-mode requests beside them
    accept_pct = 0;
    first = accepted;
    for (int k = 0; k < 4; k++) push(make_req(va39(6, 1, 1 + k % 3), ACC_LOAD, PRIV_S, spaces_here[k]), 0, 1);
    for (int k = 0; k < 4; k++) push(make_req(va + 64'(8 * k), ACC_STORE, PRIV_S, spaces_here[k]), 1);
    push(make_req(va39(6, 1, 3), ACC_LOAD, PRIV_U, spaces_here[2]), 0, 1);
    push(make_req(va, ACC_LOAD, PRIV_M, spaces_here[4]), 1);
    push(make_req(va39(6, 1, 2), ACC_LOAD, PRIV_S, spaces_here[4]), 0, 1);
    push(make_req(va, ACC_LOAD, PRIV_S, spaces_here[0]), 1);
    step(80);
    #1;
    if (accepted - first != 10) fail($sformatf("%0d of 10 requests accepted beside a full table", accepted - first));
    if (!cur_valid || cur_item.req.satp != spaces_here[4] || req_ready)
      fail("request with a fifth context not held at the port");

    // Release the router, and the fifth context is taken once another one drains
    drained_cycle = -1;
    new_accepted = -1;
    accept_pct = 100;
    delay_min = 1;
    delay_max = 3;
    first = cycle;
    while (new_accepted < 0 && cycle < first + 2000) begin
      @(posedge clk);
      #1;
      if (drained_cycle < 0 && open_ctx_count() < CTX_ENTRIES) drained_cycle = cycle;
      if (!cur_valid) new_accepted = cycle;
    end
    if (new_accepted < 0) fail("fifth context never accepted");
    else if (drained_cycle < 0 || new_accepted > drained_cycle + 4)
      fail($sformatf("fifth context accepted in cycle %0d, a context drained in cycle %0d", new_accepted, drained_cycle));
    drain();
  endtask

  // A reset abandons every live context, and the first request after it takes a new one
  task automatic test_ctx_reset();
    logic [63:0] spaces_here[9];
    for (int k = 0; k < 9; k++) begin
      spaces_here[k] = make_satp(k % 2, 16'h0090 + 16'(k), new_table());
      for (int i = 0; i < 4; i++) map(spaces_here[k], va39(7, 1, i), 0, rw_leaf(rand_ppn(0)));
    end
    for (int round = 0; round < 3; round++) begin
      int probes;
      accept_pct = round == 0 ? 0 : 50;
      delay_min = 150;
      delay_max = 300;
      for (int k = 0; k < 5; k++) begin
        for (int i = 0; i < 3; i++) push(make_req(va39(7, 1, i), ACC_LOAD, PRIV_S, spaces_here[(k + round) % 9]));
      end
      step($urandom_range(120, 30));
      if (open_ctx_count() == 0) fail("no context live at the reset");
      reset_port($urandom_range(6, 2));
      accept_pct = 70;
      delay_min = 1;
      delay_max = 12;
      push(make_req(va39(7, 1, 3), ACC_LOAD, PRIV_S, spaces_here[5 + round]), 0, 1, 1);
      fork
        finish_init($urandom_range(30, 3), $urandom_range(20, 1));
        begin
          while (!req_valid) @(posedge clk);
          while (init) @(posedge clk);
          if (!req_valid || !req_ready) fail("request not accepted in the first cycle after initialization");
        end
      join
      probes = total_probes;
      for (int k = 0; k < 4; k++) push(make_req(va39(7, 1, k), ACC_STORE, PRIV_S, spaces_here[(k + 2 * round) % 9]), 0, 0, 1);
      drain();
      if (total_probes == probes) fail("first request after reset did not miss");
      for (int c = 0; c < CTX_ENTRIES; c++) if (dut.u_missq.ref_r[c] != 0) fail("context still in use after drain");
    end
  endtask

  // Entries of two first-stage modes under one ASID never answer each other's lookups, and
  // a fill in one mode leaves the other mode's entry for the same address in place
  task automatic test_mode_switch();
    logic [63:0] satp39 = make_satp(0, 16'h00A5, new_table());
    logic [63:0] satp48 = make_satp(1, 16'h00A5, new_table());
    logic [63:0] va = va39(9, 4, 2);
    ist_access_e kinds[2] = '{ACC_LOAD, ACC_FETCH};
    map(satp39, va, 0, rw_leaf(rand_ppn(0)));
    map(satp48, va, 0, rw_leaf(rand_ppn(0)));
    foreach (kinds[k]) begin
      push(make_req(va, kinds[k], PRIV_S, satp39), 0, 1, 1);
      drain();
      push(make_req(va + 8, kinds[k], PRIV_S, satp39), 1, 0, 1);
      drain();
      push(make_req(va + 16, kinds[k], PRIV_S, satp48), 0, 1, 1);
      drain();
      push(make_req(va + 24, kinds[k], PRIV_S, satp48), 1, 0, 1);
      push(make_req(va + 32, kinds[k], PRIV_S, satp39), 1, 0, 1);
      drain();
    end
  endtask

  // Replace a 2 MiB leaf with a new, empty table of 4 KiB pages
  task automatic remap_4k(input logic [63:0] va);
    logic [63:0] top = mem_read({8'b0, satp_a[43:0], 12'b0} + 64'(vpn_part(va, 2)) * 8);
    mem_write({8'b0, top[53:10], 12'b0} + 64'(vpn_part(va, 1)) * 8, table_pte(new_table()));
  endtask

  // Replace the level-1 pointer of a region with a 2 MiB leaf
  task automatic remap_2m(input logic [63:0] va, input logic [43:0] ppn);
    logic [63:0] top = mem_read({8'b0, satp_a[43:0], 12'b0} + 64'(vpn_part(va, 2)) * 8);
    mem_write({8'b0, top[53:10], 12'b0} + 64'(vpn_part(va, 1)) * 8, rw_leaf(ppn));
  endtask

  task automatic test_napot();
    logic [63:0] va = va39(1, 10, 32);
    logic [43:0] ppn = rand_ppn(0);
    ppn[3:0] = 4'b1000;
    map(satp_a, va, 0, leaf_pte(ppn, 1, 1, 0, 0, 0, 1, 1, 2'd1, 1));
    push(make_req(va + 64'h3123, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    for (int i = 0; i < 16; i++) push(make_req(va + 64'(i * 'h1000 + 'h48), ACC_LOAD, PRIV_S, satp_a), 1);
    drain();
    // A neighbouring 64 KiB page is a separate entry
    map(satp_a, va + 64'h1_0000, 0, rw_leaf(rand_ppn(0)));
    push(make_req(va + 64'h1_0000, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
    push(make_req(va + 64'hF000, ACC_STORE, PRIV_S, satp_a), 1);
    // Bad NAPOT encoding and N above level 0 fault
    map(satp_a, va39(1, 11, 16), 0, leaf_pte(rand_ppn(0) | 44'h4, 1, 1, 0, 0, 0, 1, 1, 2'd0, 1));
    push(make_req(va39(1, 11, 16), ACC_LOAD, PRIV_S, satp_a), 0, 1);
    drain();
  endtask

  task automatic test_perm();
    int n = 0;
    for (int i = 0; i < 64; i++) begin
      logic r = i[0];
      logic w = i[1];
      logic x = i[2];
      logic u = i[3];
      logic a = i[4] | i[5];
      logic d = i[5];
      if (!r && !w && !x) x = 1;
      if (w && !r) r = 1;
      map(satp_a, va39(1, 12, i), 0, leaf_pte(rand_ppn(0), r, w, x, u, i[1], a, d, 2'(i % 3), 0));
    end
    for (int rep = 0; rep < 3; rep++) begin
      for (int i = 0; i < 64; i++) begin
        for (int acc = 0; acc < 5; acc++) begin
          ist_core_req_t q = make_req(
              va39(1, 12, i) + 64'(acc * 8), ist_access_e'(acc), $urandom_range(1) ? PRIV_U : PRIV_S, satp_a
          );
          q.status.sum = $urandom_range(1);
          q.status.mxr = $urandom_range(1);
          push(q);
          n++;
        end
      end
      drain();
    end
    // Walk faults: invalid, W without R, reserved bits, misaligned superpage, table outside memory
    map(satp_a, va39(1, 13, 1), 0, leaf_pte(rand_ppn(0), 0, 1, 0, 0, 0, 1, 1, 2'd0, 0));
    map(satp_a, va39(1, 13, 2), 0, rw_leaf(rand_ppn(0)) | (64'd1 << 55));
    map(satp_a, va39(3, 13, 0), 1, rw_leaf(rand_ppn(0) | 44'h1));
    map(satp_a, va39(1, 13, 3), 0, rw_leaf(rand_ppn(0)) | (64'd3 << 61));
    for (int k = 0; k < 4; k++) begin
      push(make_req(va39(1, 13, k), ACC_LOAD, PRIV_S, satp_a), 0, 1);
      push(make_req(va39(1, 13, k), ACC_FETCH, PRIV_S, satp_a), 0, 1);
    end
    push(make_req(va39(3, 13, 0) + 64'h1234, ACC_STORE, PRIV_S, satp_a), 0, 1);
    push(make_req(va39(1, 1, 1), ACC_LOAD, PRIV_S, satp_far), 0, 1);
    push(make_req(va39(1, 1, 1), ACC_STORE, PRIV_S, satp_far), 0, 1);
    drain();
  endtask

  task automatic test_bare();
    int probes = total_probes;
    for (int i = 0; i < 300; i++) begin
      logic [63:0] va = {$urandom(), $urandom()};
      logic [63:0] satp;
      ist_priv_e priv;
      if ($urandom_range(1)) va[63:56] = 8'h00;
      case ($urandom_range(
          2
      ))
        0: begin
          satp = satp_a;
          priv = PRIV_M;
        end
        1: begin
          satp = {4'(0), 60'($urandom())};
          priv = $urandom_range(1) ? PRIV_U : PRIV_S;
        end
        default: begin
          satp = {$urandom_range(1) ? 4'($urandom_range(1, 7)) : 4'($urandom_range(10, 15)), 60'($urandom())};
          priv = $urandom_range(1) ? PRIV_U : PRIV_S;
        end
      endcase
      push(make_req(va, ist_access_e'($urandom_range(4)), priv, satp), 1);
    end
    drain();
    if (total_probes != probes) fail("untranslated requests sent probes");
  endtask

  task automatic test_noncanonical();
    int probes = total_probes;
    for (int i = 0; i < 200; i++) begin
      logic [63:0] va = {$urandom(), $urandom()};
      logic [63:0] satp = $urandom_range(1) ? satp_a : satp_b;
      ist_core_req_t q;
      q = make_req(va, ist_access_e'($urandom_range(4)), $urandom_range(1) ? PRIV_U : PRIV_S, satp);
      if (canonical(q)) q.va[62] = ~q.va[62];
      push(q, 1);
    end
    drain();
    if (total_probes != probes) fail("non-canonical requests sent probes");
  endtask

  // G-only and VS and G requests of the full build against G-stage roots that hold no
  // valid PTE. A G-only VA that does not fit the G stage and a VS VA that is not canonical
  // are answered by the port in two cycles, the G-only one with gpa zero. The others
  // miss, and the walker's guest-page fault reaches the core unchanged.
  task automatic test_guest_range();
    logic [63:0] hgatp[2];
    logic [63:0] vsatp[2];
    logic [63:0] va;
    logic [63:0] atp;
    int fits;
    int probes = total_probes;
    int direct_before = direct;
    if (!ist_cfg_pkg::FULL_BUILD) begin
      fail("test needs the full build");
      return;
    end
    hgatp[0] = {SATP_SV39, 2'b0, 14'd5, new_table() << 2};
    hgatp[1] = {SATP_SV48, 2'b0, 14'd9, new_table() << 2};
    vsatp[0] = make_satp(0, 16'h0055, new_table());
    vsatp[1] = make_satp(1, 16'h0066, new_table());
    slot_view.live[4] = 1'b1;
    slot_view.vmid[4] = 14'd5;
    slot_view.live[6] = 1'b1;
    slot_view.vmid[6] = 14'd9;

    // Addresses that fit or just miss each G-stage mode
    foreach (hgatp[g]) begin
      fits = (g == 0) ? 41 : 50;
      push(guest_req(64'hFF00_0000_0000_1000, ACC_LOAD, PRIV_U, 64'h0, hgatp[g]), 1, 0, 1);
      push(guest_req(64'h1 << fits, ACC_LOAD, PRIV_U, 64'h0, hgatp[g]), 1, 0, 1);
      push(guest_req((64'h1 << 56) | 64'h2345, ACC_STORE, PRIV_S, 64'h0, hgatp[g]), 1, 0, 1);
      push(guest_req((64'h1 << (fits - 1)) | 64'h678, ACC_FETCH, PRIV_U, 64'h0, hgatp[g]), 0, 1, 1);
      push(guest_req(64'h0000_0200_0000_0000, ACC_LOAD, PRIV_U, 64'h0, hgatp[g]), g == 0, g != 0, 1);
    end

    for (int i = 0; i < 400; i++) begin
      int g = $urandom_range(1);
      int v = $urandom_range(2);
      va = {$urandom(), $urandom()};
      atp = (v == 2) ? 64'h0 : vsatp[v];
      case ($urandom_range(3))
        0: va = va >> $urandom_range(63, 14);
        1: va[63:36] = '0;
        2: va[63:47] = va[47] ? '1 : '0;
        default: ;
      endcase
      push(guest_req(va, ist_access_e'($urandom_range(4)), $urandom_range(1) ? PRIV_U : PRIV_S, atp, hgatp[g]), 0, 0, 1);
    end
    drain();
    if (direct - direct_before < 8) fail("too few guest requests answered by the port");
    if (total_probes == probes) fail("no guest request missed");
  endtask

  function automatic ist_core_req_t guest_req(input logic [63:0] va, input ist_access_e access, input ist_priv_e priv,
                                              input logic [63:0] vsatp, input logic [63:0] hgatp);
    ist_core_req_t r = make_req(va, access, priv, 64'h0);
    r.virt = 1'b1;
    r.vsatp = vsatp;
    r.hgatp = hgatp;
    return r;
  endfunction

  task automatic test_fence();
    ist_fence_op_t op;
    logic [63:0] hot[4];
    logic [63:0] cold[6];
    int in_flight;
    int probes;
    retry_pct   = 0;
    bound_check = 0;
    for (int i = 0; i < 4; i++) begin
      hot[i] = va39(1, 14, i);
      map(satp_a, hot[i], 0, rw_leaf(rand_ppn(0)));
      push(make_req(hot[i], ACC_LOAD, PRIV_S, satp_a), 0, 1);
    end
    for (int i = 0; i < 6; i++) begin
      cold[i] = va39(1, 15, i);
      map(satp_a, cold[i], 0, rw_leaf(rand_ppn(0)));
    end
    drain();

    // Misses in flight with their results held in the router
    router_hold = 1;
    accept_pct  = 100;
    for (int i = 0; i < 6; i++) push(make_req(cold[i], ACC_LOAD, PRIV_S, satp_a), 0, 1, 0);
    step(40);
    in_flight = 0;
    for (int m = 0; m < MISSQ_ENTRIES; m++) in_flight += int'(probe_out[m]);
    if (in_flight != 6) fail($sformatf("%0d misses issued before the fence", in_flight));

    // A local fence of another core leaves this port alone
    op = '0;
    op.kind = FK_VMA;
    op.has_asid = 1;
    op.asid = satp_a[59:44];
    op.core = CORE_W'(PORT_ID + 1);
    fence(op);
    for (int i = 0; i < 4; i++) push(make_req(hot[i] + 8, ACC_LOAD, PRIV_S, satp_a), 1);
    step(20);

    // New mappings, then this core's fence. The L1 entries go, and the held results still
    // answer, because the old translation is allowed for requests accepted before the
    // fence, but they fill nothing and nothing is reissued.
    for (int i = 0; i < 4; i++) map(satp_a, hot[i], 0, rw_leaf(rand_ppn(0)));
    for (int i = 0; i < 6; i++) map(satp_a, cold[i], 0, rw_leaf(rand_ppn(0)));
    probes = total_probes;
    fence_busy <= 1'b1;
    op.core = CORE_W'(PORT_ID);
    fence(op);
    fence_busy <= 1'b0;
    router_hold = 0;
    for (int i = 0; i < 4; i++) push(make_req(hot[i], ACC_LOAD, PRIV_S, satp_a), 0, 1, 1);
    drain();
    if (total_probes != probes + 4)
      fail($sformatf("%0d probes after a local fence, want 4 new and none reissued", total_probes - probes));
    for (int i = 0; i < 6; i++) push(make_req(cold[i] + 8, ACC_LOAD, PRIV_S, satp_a), 0, 1, 1);
    drain();

    // The same with a broadcast from another core: held results are dropped and reissued
    for (int i = 0; i < 6; i++) begin
      op = '0;
      op.kind = FK_VMA;
      op.has_addr = 1;
      op.vpn = cold[i][49:12];
      op.core = CORE_W'(PORT_ID);
      fence(op);
    end
    router_hold = 1;
    for (int i = 0; i < 6; i++) push(make_req(cold[i] + 16, ACC_LOAD, PRIV_S, satp_a), 0, 1, 1);
    step(40);
    for (int i = 0; i < 6; i++) map(satp_a, cold[i], 0, rw_leaf(rand_ppn(0)));
    probes = total_probes;
    // One broadcast for each page
    for (int i = 0; i < 6; i++) begin
      op = '0;
      op.kind = FK_VMA;
      op.has_addr = 1;
      op.vpn = cold[i][49:12];
      op.broadcast = 1;
      op.core = CORE_W'(PORT_ID + 1);
      fence(op);
    end
    router_hold = 0;
    drain();
    if (total_probes != probes + 6)
      fail($sformatf("%0d probes after a broadcast, want 6 reissued", total_probes - probes));
    for (int i = 0; i < 6; i++) push(make_req(cold[i] + 24, ACC_LOAD, PRIV_S, satp_a), 1, 0, 1);
    drain();

    // Address fence of one page, broadcast from another core, and a fence of another ASID
    for (int i = 0; i < 4; i++) push(make_req(hot[i] + 8, ACC_LOAD, PRIV_S, satp_a), 1);
    drain();
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = 1;
    op.vpn = hot[1][49:12];
    op.broadcast = 1;
    op.core = CORE_W'(PORT_ID + 2);
    fence(op);
    op = '0;
    op.kind = FK_VMA;
    op.has_asid = 1;
    op.asid = satp_b[59:44];
    op.core = CORE_W'(PORT_ID);
    fence(op);
    op = '0;
    op.kind = FK_GVMA;
    op.core = CORE_W'(PORT_ID);
    fence(op);
    push(make_req(hot[0] + 16, ACC_LOAD, PRIV_S, satp_a), 1);
    push(make_req(hot[1] + 16, ACC_LOAD, PRIV_S, satp_a), 0, 1);
    push(make_req(hot[2] + 16, ACC_LOAD, PRIV_S, satp_a), 1);
    drain();

    // Fences at random points of the result traffic
    for (int round = 0; round < 30; round++) begin
      delay_min = 1;
      delay_max = 8;
      for (int i = 0; i < 6; i++) push(make_req(cold[i] + 64'(round), ACC_LOAD, PRIV_S, satp_a));
      while (items.size() != 0 || cur_valid) step();
      step($urandom_range(12, 0));
      for (int i = 0; i < 6; i++) map(satp_a, cold[i], 0, rw_leaf(rand_ppn(0)));
      op = '0;
      op.kind = FK_VMA;
      op.core = CORE_W'(PORT_ID);
      fence(op);
      for (int i = 0; i < 6; i++) push(make_req(cold[i] + 64'(round), ACC_LOAD, PRIV_S, satp_a), 0, 0, 1);
      drain();
    end
  endtask

  // A stale result meets a fence in the cycles around its consumption and fill
  task automatic test_fence_race();
    retry_pct   = 0;
    accept_pct  = 100;
    bound_check = 0;
    delay_min   = 1;
    delay_max   = 1;
    for (int round = 0; round < 32; round++) begin
      int k = round % 4;
      int done_before;
      logic [63:0] va = va39(1, 18, round);
      ist_fence_op_t op = '0;
      op.kind = FK_VMA;
      op.broadcast = round >= 16;
      op.core = CORE_W'(op.broadcast ? PORT_ID + 1 : PORT_ID);
      op.has_addr = round % 16 >= 8;
      op.vpn = va[49:12];
      map(satp_a, va, 0, rw_leaf(rand_ppn(0)));
      router_hold = 1;
      push(make_req(va, ACC_LOAD, PRIV_S, satp_a), 0, 1);
      while (pending.size() == 0) step();
      map(satp_a, va, 0, rw_leaf(rand_ppn(0)));
      @(negedge clk);
      handed = 0;
      router_hold = 0;
      while (!handed) @(negedge clk);
      if (cycle > handed_cycle + 1 + k) fail("fence race missed its cycle");
      while (cycle < handed_cycle + 1 + k) @(negedge clk);
      done_before = fence_done_count;
      fence_start <= 1'b1;
      fence_op <= op;
      last_fence_start = cycle;
      @(negedge clk);
      fence_start <= 1'b0;
      repeat (4) @(negedge clk);
      if (fence_done_count != done_before + 1) fail("fence not answered once");
      drain();
      push(make_req(va + 8, ACC_LOAD, PRIV_S, satp_a), 0, 0, 1);
      drain();
    end
  endtask

  // One core fences back to back with sixteen misses out. Local fences never reissue, so
  // every miss is answered from its first probe and nothing that was marked fills the L1.
  task automatic test_fence_storm();
    ist_fence_op_t op;
    logic [63:0] pages[24];
    int probes_before;
    int accepted_before;
    retry_pct   = 0;
    bound_check = 0;
    accept_pct  = 100;
    delay_min   = 40;
    delay_max   = 90;
    for (int i = 0; i < 24; i++) begin
      pages[i] = va39(5, 2, i);
      map(satp_a, pages[i], 0, rw_leaf(rand_ppn(0)));
    end
    probes_before = total_probes;
    accepted_before = accepted;
    for (int i = 0; i < 24; i++) push(make_req(pages[i], ACC_LOAD, PRIV_S, satp_a), 0, 1);
    while (items.size() != 0 || cur_valid || pending.size() != 0 || open_count() != 0) begin
      op = '0;
      op.kind = FK_VMA;
      op.core = CORE_W'(PORT_ID);
      if ($urandom_range(1)) begin
        op.has_addr = 1;
        op.vpn = pages[$urandom_range(23)][49:12];
      end
      map(satp_a, pages[$urandom_range(23)], 0, rw_leaf(rand_ppn(0)));
      fence(op);
      if (cycle > 20000) begin
        fail("fence storm never drained");
        break;
      end
    end
    if (accepted - accepted_before != 24) fail($sformatf("%0d of 24 misses accepted", accepted - accepted_before));
    if (total_probes != probes_before + 24)
      fail($sformatf("%0d probes for 24 misses under local fences", total_probes - probes_before));

    // Every page was fenced after its last change, so only the new mappings may answer
    delay_min = 1;
    delay_max = 8;
    fence_all();
    for (int i = 0; i < 24; i++) push(make_req(pages[i] + 8, ACC_LOAD, PRIV_S, satp_a), 0, 1, 1);
    drain();
  endtask

  // Held results of one core meet a fence that covers them all. After a local fence each
  // answers, with either mapping, and fills nothing. After a broadcast each is dropped and
  // reissued, so every answer is the new mapping.
  task automatic fence_marks(input bit broadcast, input int region);
    ist_fence_op_t op;
    logic [63:0] pages[8];
    int probes_before;
    retry_pct   = 0;
    bound_check = 0;
    for (int i = 0; i < 8; i++) begin
      pages[i] = va48(0, 2, region, i);
      map(satp_b, pages[i], 0, rw_leaf(rand_ppn(0)));
    end
    router_hold = 1;
    accept_pct  = 100;
    for (int i = 0; i < 8; i++) push(make_req(pages[i], ACC_STORE, PRIV_S, satp_b), 0, 1, broadcast);
    step(30);
    for (int i = 0; i < 8; i++) map(satp_b, pages[i], 0, rw_leaf(rand_ppn(0)));
    probes_before = total_probes;
    // A local fence marks every page of the region that one address names. A broadcast
    // drops only what it covers, so it names the ASID of all eight.
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = !broadcast;
    op.vpn = pages[0][49:12];
    op.has_asid = broadcast;
    op.asid = satp_b[59:44];
    op.broadcast = broadcast;
    op.core = CORE_W'(broadcast ? PORT_ID + 1 : PORT_ID);
    fence(op);
    router_hold = 0;
    drain();
    if (total_probes != probes_before + (broadcast ? 8 : 0))
      fail($sformatf("%0d probes after the fence, want %0d", total_probes - probes_before, broadcast ? 8 : 0));

    // A marked result never fills; a reissued one does
    probes_before = total_probes;
    for (int i = 0; i < 8; i++) push(make_req(pages[i] + 8, ACC_STORE, PRIV_S, satp_b), broadcast, !broadcast, 1);
    drain();
    if (total_probes != probes_before + (broadcast ? 0 : 8))
      fail($sformatf("%0d probes after the marked results, want %0d", total_probes - probes_before, broadcast ? 0 : 8));
  endtask

  // Broadcasts that name another page of the same 1 GiB region, in the misses' own ASID,
  // cover none of the 4 KiB leaves or level-0 faults held in the router, so none of them
  // may be reissued. A broadcast naming one of the pages reissues that miss alone.
  task automatic fence_near_page(input int region, input bit named);
    ist_fence_op_t op;
    logic [63:0] pages[12];
    logic [63:0] named_va;
    int probes_before;
    int want;
    string what;
    retry_pct   = 0;
    bound_check = 0;
    for (int i = 0; i < 12; i++) pages[i] = va48(0, 2, region, i);
    for (int i = 0; i < 8; i++) map(satp_b, pages[i], 0, rw_leaf(rand_ppn(0)));

    // Leaves and faults held
    router_hold = 1;
    accept_pct  = 100;
    for (int i = 0; i < 12; i++) push(make_req(pages[i], ACC_LOAD, PRIV_S, satp_b), 0, 1, 1);
    step(30);
    probes_before = total_probes;
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = 1;
    named_va = named ? pages[3] : va48(0, 2, region + 1, 3);
    op.vpn = named_va[49:12];
    op.has_asid = 1;
    op.asid = satp_b[59:44];
    op.broadcast = 1;
    op.core = CORE_W'(PORT_ID + 1);
    fence(op);
    router_hold = 0;
    drain();
    want = named ? 1 : 0;
    what = named ? "one of the pages" : "a page in another 2 MiB block";
    if (total_probes != probes_before + want)
      fail($sformatf("%0d misses reissued after a broadcast for %s, want %0d", total_probes - probes_before, what,
                     want));
  endtask

  task automatic test_fence_near_page();
    fence_near_page(8, 0);
    fence_near_page(10, 1);
    fence_near_page(12, 0);
  endtask

  task automatic test_fence_marks();
    fence_marks(0, 3);
    fence_marks(1, 4);
    fence_marks(0, 5);
    fence_marks(1, 6);
  endtask

  // A miss that a 512 GiB Sv48 leaf answers, fenced at an address in another GiB of the
  // same leaf while the old result is still on its way. The port cannot know the leaf
  // size before the result comes, so it must treat the miss as covered. After the fence,
  // neither address may be answered with the old leaf.
  task automatic fence_giant(input bit broadcast, input int region);
    ist_fence_op_t op;
    logic [63:0] va;
    logic [63:0] fenced;
    retry_pct   = 0;
    bound_check = 0;
    va = va48(region, 1, 5, 7);
    fenced = va48(region, 9, 2, 3);
    map(satp_b, va, 3, rw_leaf(44'(region) << 27));
    router_hold = 1;
    accept_pct  = 100;
    push(make_req(va, ACC_LOAD, PRIV_S, satp_b), 0, 1, broadcast);
    step(30);
    map(satp_b, va, 3, rw_leaf(44'(region + 1) << 27));
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = 1;
    op.vpn = fenced[49:12];
    op.broadcast = broadcast;
    op.core = CORE_W'(broadcast ? PORT_ID + 1 : PORT_ID);
    fence(op);
    router_hold = 0;
    drain();

    push(make_req(fenced + 8, ACC_LOAD, PRIV_S, satp_b), 0, 0, 1);
    push(make_req(va + 8, ACC_LOAD, PRIV_S, satp_b), 0, 0, 1);
    drain();
  endtask

  task automatic test_fence_giant();
    fence_giant(0, 5);
    fence_giant(1, 7);
  endtask

  task automatic inject_one(input bit itlb, input int bit0, input bit two, input int bit1);
    logic [63:0] va = va39(1, 16, itlb ? 40 + bit0 % 8 : bit0 % 8);
    ist_access_e acc = itlb ? ACC_FETCH : ACC_LOAD;
    int taken_before = itlb ? itlb_taken : dtlb_taken;
    int errs = err_log.size();
    ist_inj_t inj = '0;
    map(satp_a, va, 0, rw_leaf(rand_ppn(0)));
    inj.armed = 1;
    inj.inst  = 4'(PORT_ID);
    inj.two   = two;
    inj.bit0  = INJ_BIT_W'(bit0);
    inj.bit1  = INJ_BIT_W'(bit1);
    @(negedge clk);
    if (itlb) itlb_inj <= inj;
    else dtlb_inj <= inj;
    push(make_req(va, acc, PRIV_S, satp_a), 0, 1);
    drain();
    if ((itlb ? itlb_taken : dtlb_taken) != taken_before + 1) fail("injection not taken exactly once");
    push(make_req(va + 8, acc, PRIV_S, satp_a), 0, 1);
    drain();
    if (err_log.size() != errs + 1) begin
      fail($sformatf("%0d error reports for one injected word", err_log.size() - errs));
    end else begin
      ist_err_t e = err_log[errs];
      if (e.array != (itlb ? ARR_ITLB : ARR_DTLB) || e.inst != 4'(PORT_ID) || e.corrected ||
          int'(e.index) >= (itlb ? ITLB_ENTRIES : DTLB_ENTRIES) || e.syndrome == '0 || e.stuck)
        fail("error report fields");
    end
    push(make_req(va + 16, acc, PRIV_S, satp_a), 1);
    drain();
  endtask

  // Codeword bit of entry bit vpn[0]
  function automatic int vpn_lsb();
    ist_entry_t e;
    e = '0;
    e.vpn = VPN_W'(1);
    for (int b = 0; b < ENTRY_W; b++) if (e[b]) return b;
    return -1;
  endfunction

  // A flipped tag bit makes a second entry match a clean one; the lookup must drop both,
  // report the error and miss, and never answer from either word
  task automatic inject_match(input bit itlb, input int vpn_bit);
    logic [63:0] clean_va = va39(1, 19, itlb ? 64 : 0);
    logic [63:0] bent_va = clean_va ^ (64'd1 << (12 + vpn_bit));
    ist_access_e acc = itlb ? ACC_FETCH : ACC_LOAD;
    int taken_before = itlb ? itlb_taken : dtlb_taken;
    int errs;
    int probes;
    ist_inj_t inj = '0;
    map(satp_a, clean_va, 0, rw_leaf(rand_ppn(0)));
    map(satp_a, bent_va, 0, rw_leaf(rand_ppn(0)));
    push(make_req(clean_va, acc, PRIV_S, satp_a), 0, 1);
    drain();
    push(make_req(clean_va + 8, acc, PRIV_S, satp_a), 1, 0, 1);
    drain();
    inj.armed = 1;
    inj.inst  = 4'(PORT_ID);
    inj.bit0  = INJ_BIT_W'(vpn_lsb() + vpn_bit);
    @(negedge clk);
    if (itlb) itlb_inj <= inj;
    else dtlb_inj <= inj;
    push(make_req(bent_va, acc, PRIV_S, satp_a), 0, 1, 1);
    drain();
    if ((itlb ? itlb_taken : dtlb_taken) != taken_before + 1) fail("injection not taken exactly once");

    // The clean page now matches twice and costs one walk
    errs = err_log.size();
    probes = total_probes;
    push(make_req(clean_va + 16, acc, PRIV_S, satp_a), 0, 1, 1);
    drain();
    if (err_log.size() != errs + 1) begin
      fail($sformatf("%0d error reports for a double match", err_log.size() - errs));
    end else begin
      ist_err_t e = err_log[errs];
      if (e.array != (itlb ? ARR_ITLB : ARR_DTLB) || e.inst != 4'(PORT_ID) || e.corrected ||
          int'(e.index) >= (itlb ? ITLB_ENTRIES : DTLB_ENTRIES))
        fail("error report fields");
    end
    if (total_probes != probes + 1) fail($sformatf("%0d probes for a double match, want 1", total_probes - probes));

    // Both words are gone: the clean page hits after its refill and the bent page misses once
    push(make_req(clean_va + 24, acc, PRIV_S, satp_a), 1, 0, 1);
    push(make_req(bent_va + 8, acc, PRIV_S, satp_a), 0, 1, 1);
    drain();
    push(make_req(bent_va + 16, acc, PRIV_S, satp_a), 1, 0, 1);
    drain();
    if (err_log.size() != errs + 1) fail("error reported after the double match was dropped");
  endtask

  task automatic test_inject_match();
    retry_pct = 0;
    inject_match(0, 0);
    inject_match(1, 3);
    fence_all();
    inject_match(0, 9);
  endtask

  // Two injected words in a row in one entry make a stuck bit. Once the entry is on the
  // retire list it never answers and is never filled, and it comes back when freed.
  task automatic retire_case(input bit itlb);
    ist_access_e acc = itlb ? ACC_FETCH : ACC_LOAD;
    int entries = itlb ? ITLB_ENTRIES : DTLB_ENTRIES;
    logic [63:0] va = va39(1, 24, itlb ? 8 : 0);
    int errs = err_log.size();
    int taken_before = itlb ? itlb_taken : dtlb_taken;
    int index;
    ist_inj_t inj = '0;
    ist_retire_list_t list = '0;
    fence_all();
    map(satp_a, va, 0, rw_leaf(rand_ppn(0)));
    for (int i = 0; i < entries + 16; i++) map(satp_a, va39(1, 25, i), 0, rw_leaf(rand_ppn(0)));
    inj.armed = 1;
    inj.inst  = 4'(PORT_ID);
    inj.bit0  = INJ_BIT_W'(L1_TEST_BIT);

    // First error, then the refill of the same entry is corrupted as well
    @(negedge clk);
    if (itlb) itlb_inj <= inj;
    else dtlb_inj <= inj;
    push(make_req(va, acc, PRIV_S, satp_a), 0, 1);
    drain();
    @(negedge clk);
    if (itlb) itlb_inj <= inj;
    else dtlb_inj <= inj;
    push(make_req(va + 8, acc, PRIV_S, satp_a), 0, 1);
    drain();
    push(make_req(va + 16, acc, PRIV_S, satp_a), 0, 1);
    drain();
    if ((itlb ? itlb_taken : dtlb_taken) != taken_before + 2) fail("two injections not taken");
    if (err_log.size() != errs + 2) begin
      fail($sformatf("%0d error reports for two corrupted words in one entry", err_log.size() - errs));
      return;
    end
    index = int'(err_log[errs].index);
    if (err_log[errs].stuck) fail("first error reported stuck");
    if (int'(err_log[errs+1].index) != index) fail("refill after the error went to another entry");
    if (!err_log[errs+1].stuck || err_log[errs+1].corrected) fail("second error in one entry not reported stuck");
    if (err_log[errs+1].array != (itlb ? ARR_ITLB : ARR_DTLB) || err_log[errs+1].inst != 4'(PORT_ID) ||
        err_log[errs+1].way != '0)
      fail("stuck report fields");

    // A clean refill lands in the same entry and hits
    watch_itlb = itlb;
    watch_index = index;
    watch_hits = 0;
    push(make_req(va + 24, acc, PRIV_S, satp_a), 1);
    drain();
    if (watch_hits != 1) fail($sformatf("clean refill answered %0d times from its entry", watch_hits));

    // Retired while it holds a valid entry
    list[2].valid = 1;
    list[2].inst = 4'(PORT_ID);
    list[2].index = SET_W'(index);
    @(negedge clk);
    if (itlb) itlb_retire <= list;
    else dtlb_retire <= list;
    step(2);
    errs = err_log.size();
    watch_fills = 0;
    watch_hits = 0;
    watch_victim = 0;
    push(make_req(va + 32, acc, PRIV_S, satp_a), 0, 1);
    drain();
    push(make_req(va + 40, acc, PRIV_S, satp_a), 1);
    drain();
    for (int pass = 0; pass < 3; pass++) begin
      for (int i = 0; i < entries + 16; i++) push(make_req(va39(1, 25, i) + 64'(pass), acc, PRIV_S, satp_a));
      drain();
    end
    if (watch_fills != 0 || watch_hits != 0) fail($sformatf("retired entry used: %0d fills, %0d hits", watch_fills,
                                                            watch_hits));
    if (watch_victim == 0) fail("replacement never pointed at the retired entry");
    if (err_log.size() != errs) fail("error reported while the entry was retired");

    // Freed, the entry is filled and answers again
    @(negedge clk);
    itlb_retire <= '0;
    dtlb_retire <= '0;
    step(2);
    fence_all();
    watch_fills = 0;
    watch_hits = 0;
    for (int i = 0; i < entries; i++) push(make_req(va39(1, 25, i), acc, PRIV_S, satp_a));
    drain();
    for (int i = 0; i < entries; i++) push(make_req(va39(1, 25, i) + 8, acc, PRIV_S, satp_a), 1);
    drain();
    if (watch_fills == 0 || watch_hits == 0) fail($sformatf("freed entry unused: %0d fills, %0d hits", watch_fills,
                                                            watch_hits));
    $display("retire %s: entry %0d, victim pointed at it %0d times while retired", itlb ? "ITLB" : "DTLB", index,
             watch_victim);
    watch_index = -1;
  endtask

  task automatic test_retire();
    retry_pct = 0;
    retire_case(0);
    retire_case(1);
  endtask

  task automatic test_inject();
    ist_inj_t other = '0;
    int errs;
    // Data bits in the PPN and permissions, check bits, and double errors
    inject_one(0, 70, 0, 0);
    inject_one(0, 7, 0, 0);
    inject_one(0, ENTRY_W + 3, 0, 0);
    inject_one(0, 80, 1, ENTRY_W + 1);
    inject_one(1, 90, 0, 0);
    inject_one(1, ENTRY_W, 0, 0);
    inject_one(1, 62, 1, 63);
    // Another port's injection is not taken
    other.armed = 1;
    other.inst = 4'(PORT_ID + 1);
    other.bit0 = 70;
    errs = err_log.size();
    @(negedge clk);
    dtlb_inj <= other;
    itlb_inj <= other;
    map(satp_a, va39(1, 17, 1), 0, rw_leaf(rand_ppn(0)));
    push(make_req(va39(1, 17, 1), ACC_LOAD, PRIV_S, satp_a), 0, 1);
    push(make_req(va39(1, 17, 1), ACC_FETCH, PRIV_S, satp_a), 0, 1);
    drain();
    push(make_req(va39(1, 17, 1) + 8, ACC_LOAD, PRIV_S, satp_a), 1);
    push(make_req(va39(1, 17, 1) + 8, ACC_FETCH, PRIV_S, satp_a), 1);
    drain();
    if (err_log.size() != errs) fail("error reported without injection");
    @(negedge clk);
    dtlb_inj <= '0;
    itlb_inj <= '0;
  endtask

  // Random traffic over several address spaces
  logic [63:0] spaces[5];
  logic [63:0] pages_va[$];
  int pages_space[$];

  task automatic build_random_space();
    spaces[0] = satp_a;
    spaces[1] = satp_b;
    spaces[2] = satp_c;
    spaces[3] = make_satp(1, 16'h0055, new_table());
    spaces[4] = satp_far;
    pages_va.delete();
    pages_space.delete();
    for (int s = 0; s < 4; s++) begin
      bit sv48 = spaces[s][63:60] == SATP_SV48;
      for (int i = 0; i < 24; i++) begin
        int kind = $urandom_range(5);
        logic [63:0] va;
        int level = 0;
        logic [63:0] pte;
        logic [43:0] ppn;
        logic r = $urandom_range(3) != 0;
        logic w = r && $urandom_range(1);
        logic x = !r || $urandom_range(1);
        case (kind)
          0, 1: va = sv48 ? va48(1, 1, 20, i) : va39(20, 1, i);
          2: begin
            va = sv48 ? va48(1, 1, 21, 16 * (i % 16)) : va39(21, 1, 16 * (i % 16));
          end
          3: begin
            va = sv48 ? va48(1, 1, 22 + i, 0) : va39(22 + i, 0, 0);
            level = sv48 ? 1 : 2;
          end
          4: begin
            va = sv48 ? va48(1, 2, i, 0) : va39(60 + i, 0, 0);
            level = 1;
          end
          default: begin
            va = sv48 ? va48(300 + i, 0, 0, 0) : va39(400 + i % 100, 3, i);
            level = sv48 ? 3 : 0;
          end
        endcase
        ppn = rand_ppn(level);
        if (kind == 2) ppn[3:0] = 4'b1000;
        pte = leaf_pte(
            ppn,
            r,
            w,
            x,
            $urandom_range(
                1
            ),
            0,
            $urandom_range(
                7
            ) != 0,
            $urandom_range(
                1
            ),
            2'($urandom_range(
                2
            )),
            kind == 2
        );
        map(spaces[s], va, level, pte);
        pages_va.push_back(va);
        pages_space.push_back(s);
      end
    end
  endtask

  function automatic ist_core_req_t random_req();
    ist_core_req_t q;
    int pick = $urandom_range(pages_va.size() - 1);
    int kind = $urandom_range(99);
    logic [63:0] satp = spaces[pages_space[pick]];
    logic [63:0] va = pages_va[pick] + 64'($urandom_range(16'hFFFF));
    ist_priv_e priv = $urandom_range(1) ? PRIV_U : PRIV_S;
    if (kind < 4) satp = spaces[4];
    else if (kind < 8) priv = PRIV_M;
    else if (kind < 12) va = {$urandom(), $urandom()};
    else if (kind < 16) satp = spaces[$urandom_range(3)];
    q = make_req(va, ist_access_e'($urandom_range(4)), priv, satp);
    q.status.sum = $urandom_range(1);
    q.status.mxr = $urandom_range(1);
    return q;
  endfunction

  task automatic test_random(input int count);
    build_random_space();
    gap_pct = 20;
    for (int i = 0; i < count; i++) begin
      push(random_req());
      if (i % 200 == 199) begin
        accept_pct = $urandom_range(100, 30);
        delay_max  = $urandom_range(40, 2);
        while (items.size() > 50) step();
      end
    end
    drain(100000);
  endtask

  task automatic test_reset();
    build_random_space();
    for (int round = 0; round < 4; round++) begin
      int probes;
      ist_core_req_t first;
      for (int i = 0; i < 300; i++) push(random_req());
      step($urandom_range(600, 50));
      reset_port($urandom_range(8, 2));
      // A request waits through initialization and must be taken in the first cycle after it
      first = make_req(pages_va[0] + 8, ACC_LOAD, PRIV_S, spaces[pages_space[0]]);
      push(first, 0, 1);
      fork
        finish_init($urandom_range(40, 3), $urandom_range(30, 1));
        begin
          while (!req_valid) @(posedge clk);
          while (init) @(posedge clk);
          if (!req_valid || !req_ready) fail("request not accepted in the first cycle after initialization");
        end
      join
      probes = total_probes;
      drain();
      if (total_probes == probes) fail("first request after reset did not miss");
    end
    for (int i = 0; i < 500; i++) push(random_req());
    drain();
  endtask

  initial begin
    int seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($test$plusargs("trace")) trace = 1;
    base_status = '0;
    base_status.m_pbmte = 1'b1;
    clear_state();
    setup_tables();
    reset_port();
    finish_init();
    case (test_name)
      "hit_latency": test_hit_latency();
      "hits_under_miss": test_hits_under_miss();
      "answer_slot": test_answer_slot();
      "answer_wait": test_answer_wait();
      "miss_stream": test_miss_stream();
      "full_missq": test_full_missq();
      "evict": test_evict();
      "overlap": test_overlap();
      "napot": test_napot();
      "perm": test_perm();
      "bare": test_bare();
      "noncanonical": test_noncanonical();
      "fence": test_fence();
      "fence_marks": test_fence_marks();
      "fence_giant": test_fence_giant();
      "fence_near_page": test_fence_near_page();
      "fence_storm": test_fence_storm();
      "fence_race": test_fence_race();
      "inject": test_inject();
      "inject_match": test_inject_match();
      "retire": test_retire();
      "reset": test_reset();
      "random": test_random(6000);
      "ctx_one": test_ctx_one();
      "ctx_switch": test_ctx_switch();
      "ctx_full": test_ctx_full();
      "ctx_reset": test_ctx_reset();
      "mode_switch": test_mode_switch();
      "guest_range": test_guest_range();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (accepted == 0) fail("no request was accepted");
    $display("%s: %0d accepted, %0d answered, %0d hits, %0d misses, %0d untranslated, %0d probes", test_name, accepted,
             answered, hits, misses, direct, total_probes);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
