// Walker pool testbench for hardware A/D updating, directed cases with hand-built tables
module tb_walker_ad;
  import ist_pkg::*;

  localparam int NP = 2;
  localparam int NS = 2;
  localparam int MQ = 4;
  localparam int NW = 4;
  localparam int MEM_LATENCY = 6;

  // PTE bits
  localparam longint unsigned PV = 64'h01;
  localparam longint unsigned PR = 64'h02;
  localparam longint unsigned PW = 64'h04;
  localparam longint unsigned PX = 64'h08;
  localparam longint unsigned PU = 64'h10;
  localparam longint unsigned PA = 64'h40;
  localparam longint unsigned PD = 64'h80;

  // Region without atomics in the PMA table_pa
  localparam longint unsigned NOATOM_BASE = 64'h80_0000_0000;
  localparam longint unsigned NOATOM_LIMIT = 64'hC0_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;

  logic global_mode;
  logic miss_valid[NS];
  ist_probe_t miss[NS];
  logic miss_ready[NS];
  logic [MQ_W-1:0] ctx_mq;
  ist_ctx_t ctx[NP];
  logic res_valid;
  logic res_ready = 1'b1;
  ist_result_t res;
  logic fill_valid;
  ist_entry_t fill;
  logic wc_lookup_valid;
  ist_wc_lookup_t wc_lookup;
  logic wc_result_valid;
  ist_wc_result_t wc_result;
  logic wc_fill_valid;
  ist_wc_fill_t wc_fill;
  logic wcg_lookup_valid;
  ist_wcg_lookup_t wcg_lookup;
  logic wcg_result_valid;
  ist_wc_result_t wcg_result;
  logic gpa_result_valid;
  ist_gpa_result_t gpa_result;
  logic wcg_fill_valid;
  ist_wcg_fill_t wcg_fill;
  logic gpa_fill_valid;
  ist_gpa_fill_t gpa_fill;
  logic pmp_req_valid;
  ist_pmp_req_t pmp_req;
  logic pmp_rsp_valid;
  ist_pmp_rsp_t pmp_rsp;
  logic mem_rd_valid;
  ist_mem_rd_t mem_rd;
  logic mem_amo_valid;
  ist_mem_amo_t mem_amo;
  logic mem_amo_ready;
  logic mem_rsp_valid;
  ist_mem_rsp_t mem_rsp;
  logic [NW-1:0] mem_busy;
  logic fence_done;
  logic [NW-1:0] walk_active;
  logic [NW-1:0] walk_restart;

  ist_walker #(
      .NUM_PORTS(NP),
      .NUM_SLICES(NS),
      .MISSQ_ENTRIES(MQ),
      .NUM_WALKERS(NW)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_global_mode(global_mode),
      .i_miss_valid(miss_valid),
      .i_miss(miss),
      .o_miss_ready(miss_ready),
      .o_ctx_mq(ctx_mq),
      .i_ctx(ctx),
      .o_res_valid(res_valid),
      .o_res(res),
      .i_res_ready(res_ready),
      .o_fill_valid(fill_valid),
      .o_fill(fill),
      .i_fill_ready(1'b1),
      .i_fill_idle(1'b1),
      .o_wc_lookup_valid(wc_lookup_valid),
      .o_wc_lookup(wc_lookup),
      .i_wc_result_valid(wc_result_valid),
      .i_wc_result(wc_result),
      .o_wc_fill_valid(wc_fill_valid),
      .o_wc_fill(wc_fill),
      .o_wcg_lookup_valid(wcg_lookup_valid),
      .o_wcg_lookup(wcg_lookup),
      .i_wcg_result_valid(wcg_result_valid),
      .i_wcg_result(wcg_result),
      .i_gpa_result_valid(gpa_result_valid),
      .i_gpa_result(gpa_result),
      .o_wcg_fill_valid(wcg_fill_valid),
      .o_wcg_fill(wcg_fill),
      .o_gpa_fill_valid(gpa_fill_valid),
      .o_gpa_fill(gpa_fill),
      .o_pmp_req_valid(pmp_req_valid),
      .o_pmp_req(pmp_req),
      .i_pmp_rsp_valid(pmp_rsp_valid),
      .i_pmp_rsp(pmp_rsp),
      .o_mem_rd_valid(mem_rd_valid),
      .o_mem_rd(mem_rd),
      .i_mem_rd_ready(1'b1),
      .o_mem_amo_valid(mem_amo_valid),
      .o_mem_amo(mem_amo),
      .i_mem_amo_ready(mem_amo_ready),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp(mem_rsp),
      .i_mem_busy(mem_busy),
      .i_fence_start(1'b0),
      .i_fence_op('0),
      .o_fence_done(fence_done),
      .o_walk_active(walk_active),
      .o_walk_restart(walk_restart),
      .i_watchdog_expire('0)
  );

  int errors = 0;
  int checks = 0;

  function automatic void fail(input string msg, input string tag);
    $display("CHECK-FAIL %s: cycle %0d: %s", tag, cycle, msg);
    errors++;
  endfunction

  function automatic void expect_eq(input string what, input string tag, input longint unsigned got,
                                    input longint unsigned exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp), tag);
  endfunction

  // Memory image, page tables and allocation
  longint unsigned mem[longint unsigned];
  longint unsigned next_page;

  // Requests
  typedef struct {
    bit busy;
    longint unsigned va;
    longint unsigned satp;
    longint unsigned vsatp;
    longint unsigned hgatp;
    ist_req_attr_t attr;
    bit answered;
    int retries;
    ist_result_t res;
  } req_t;
  req_t slot[NP*MQ];

  // Memory model: reads and AtomicCompares answer in order after a fixed latency, one
  // response per cycle. An AtomicCompare swaps only when memory equals the compare value.
  typedef struct {
    longint due;
    int walk;
    bit amo;
    longint unsigned addr;
    longint unsigned compare;
    longint unsigned swap;
  } mem_op_t;
  mem_op_t mem_q[$];

  typedef struct {
    longint unsigned addr;
    longint unsigned compare;
    longint unsigned swap;
    bit swapped;
  } amo_log_t;
  amo_log_t amo_log[$];
  longint unsigned read_log[$];

  // AtomicCompares here answer SLVERR on the R beat, on the B response or on both. An
  // error on R leaves memory as it was, and one on B comes after the write.
  typedef enum int {
    ERR_R = 1,
    ERR_B = 2,
    ERR_BOTH = 3
  } err_kind_e;
  err_kind_e err_addr[longint unsigned];
  longint unsigned meddle[longint unsigned];  // value written by another agent just before the compare
  bit amo_open[NW];
  int pmp_writes;
  int walk_starts;  // walks started since the image was set up

  // GPA-to-HPA cache stand-in: hits only where a test puts an entry
  ist_gpa_result_t gpa_hit[longint unsigned];

  ist_wc_result_t wc_pipe[2];
  logic wc_pipe_valid[2];
  ist_wc_result_t wcg_pipe[2];
  ist_gpa_result_t gpa_pipe[2];
  logic wcg_pipe_valid[2];
  ist_pmp_rsp_t pmp_pipe[2];
  logic pmp_pipe_valid[2];

  // Misses waiting to be driven, and those taken at the coming edge
  ist_probe_t miss_q[$];
  bit miss_taken[NS];

  // First-stage cases, V=0 Sv39
  localparam longint unsigned VA = 64'h40_2000;
  localparam longint unsigned PAGE = 64'h7_0000;
  longint unsigned satp;
  longint unsigned s_root;

  // Two-stage cases: VS Sv39 over G Sv39x4, every VS table_pa page on its own G leaf
  localparam longint unsigned GVA = 64'h40_3000;
  localparam longint unsigned VS_ROOT = 64'h1_0000;  // guest physical
  localparam longint unsigned FINAL_GPA = 64'h5_0000;
  longint unsigned hgatp;
  longint unsigned vsatp;
  longint unsigned g_root;
  longint unsigned g_leaf_addr[4];  // G leaves of the VS root, L1 and L0 table_pa pages, and of the final GPA
  longint unsigned vs_host[3];
  longint unsigned vs_leaf_addr;
  longint unsigned final_host;

  localparam longint unsigned G_RW = PV | PR | PW | PU;

  // Tasks and functions are static methods of a class, so that Verilator compiles each one
  // as its own C++ function instead of inlining all of them into the process that calls them
  class bench;
  static function automatic longint unsigned rd(input longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 64'h0;
  endfunction

  static function automatic longint unsigned new_page();
    longint unsigned p;
    p = next_page;
    next_page += 64'h1000;
    return p;
  endfunction

  static function automatic longint unsigned pte_of(input longint unsigned pa, input longint unsigned flags);
    return ((pa >> 12) << 10) | flags;
  endfunction

  // Map one 4 KiB page in a three-level table_pa (Sv39 or Sv39x4). A G-stage root has an
  // 11-bit index. Returns the address of the leaf PTE.
  static function automatic longint unsigned map4k(input longint unsigned root, input longint unsigned in_addr,
                                            input longint unsigned out_pa, input longint unsigned flags,
                                            input bit g_root);
    longint unsigned table_pa;
    longint unsigned addr;
    table_pa = root;
    for (int level = 2; level > 0; level--) begin
      longint unsigned index;
      index = (in_addr >> (12 + 9 * level)) & ((level == 2 && g_root) ? 64'h7ff : 64'h1ff);
      addr = table_pa + index * 8;
      if (rd(addr) == 0) mem[addr] = pte_of(new_page(), PV);
      table_pa = (rd(addr) >> 10) << 12;
    end
    addr = table_pa + ((in_addr >> 12) & 64'h1ff) * 8;
    mem[addr] = pte_of(out_pa, flags);
    return addr;
  endfunction

  static function automatic ist_probe_t probe_of(input int s, input bit force_walk);
    ist_probe_t p;
    p = '0;
    p.port = PORT_W'(s / MQ);
    p.mq = MQ_W'(s % MQ);
    p.key.vpn = slot[s].va[49:12];
    p.key.stage = ist_stage_of(slot[s].attr.virt, slot[s].vsatp, slot[s].hgatp);
    p.key.s_mode = (slot[s].attr.virt ? slot[s].vsatp[63:60] : slot[s].satp[63:60]) == SATP_SV48;
    p.key.g_mode = slot[s].hgatp[63:60] == SATP_SV48;
    p.key.asid = slot[s].attr.virt ? slot[s].vsatp[59:44] : slot[s].satp[59:44];
    p.key.vmid = slot[s].hgatp[57:44];
    p.key.core = CORE_W'(s / MQ);
    p.force_walk = force_walk;
    p.attr = slot[s].attr;
    return p;
  endfunction

  static task automatic drive();
    mem_amo_ready <= ($urandom % 4) != 0;

    // One memory response per cycle
    mem_rsp_valid <= 1'b0;
    if (mem_q.size() > 0 && mem_q[0].due <= cycle) begin
      mem_op_t op;
      op = mem_q.pop_front();
      mem_rsp_valid <= 1'b1;
      mem_rsp.walk <= WALK_W'(op.walk);
      mem_rsp.amo <= op.amo;
      mem_rsp.err <= 1'b0;
      if (op.amo) begin
        longint unsigned old;
        amo_open[op.walk] = 0;
        if (meddle.exists(op.addr)) begin
          mem[op.addr] = meddle[op.addr];
          meddle.delete(op.addr);
        end
        old = rd(op.addr);
        if (err_addr.exists(op.addr)) begin
          bit swapped;
          swapped = (err_addr[op.addr] != ERR_R) && (old == op.compare);
          mem_rsp.err <= 1'b1;
          amo_log.push_back('{addr: op.addr, compare: op.compare, swap: op.swap, swapped: swapped});
          if (swapped) mem[op.addr] = op.swap;
          if (err_addr[op.addr] != ERR_B) old = ~old;
        end else begin
          amo_log.push_back('{addr: op.addr, compare: op.compare, swap: op.swap, swapped: old == op.compare});
          if (old == op.compare) mem[op.addr] = op.swap;
        end
        mem_rsp.data <= old;
      end else begin
        mem_rsp.data <= rd(op.addr);
      end
    end
    begin
      logic [NW-1:0] busy;
      busy = '0;
      foreach (mem_q[i]) busy[mem_q[i].walk] = 1'b1;
      mem_busy <= busy;
    end

    wc_result_valid <= wc_pipe_valid[1];
    wc_result <= wc_pipe[1];
    wcg_result_valid <= wcg_pipe_valid[1];
    wcg_result <= wcg_pipe[1];
    gpa_result_valid <= wcg_pipe_valid[1];
    gpa_result <= gpa_pipe[1];
    pmp_rsp_valid <= pmp_pipe_valid[1];
    pmp_rsp <= pmp_pipe[1];

    for (int k = 0; k < NS; k++) begin
      if (!miss_valid[k] || miss_taken[k]) begin
        if (miss_q.size() > 0) begin
          miss_valid[k] <= 1'b1;
          miss[k] <= miss_q.pop_front();
        end else begin
          miss_valid[k] <= 1'b0;
        end
      end
    end
  endtask

  // Sampled mid-cycle, so every valid and ready pair shows the transfer of the coming edge
  static task automatic sample();
    foreach (miss_taken[k]) miss_taken[k] = miss_valid[k] && miss_ready[k];
    walk_starts += $countones(walk_restart);
    if (res_valid && res_ready) begin
      int s;
      s = int'(res.port) * MQ + int'(res.mq);
      if (!slot[s].busy || slot[s].answered) fail($sformatf("answer for slot %0d that is not waiting", s), "answer_not_waiting");
      // A retry goes back to the walker as a new miss, as the port's probe would
      if (res.kind == RES_RETRY) begin
        slot[s].retries++;
        miss_q.push_back(probe_of(s, 0));
      end else begin
        slot[s].answered = 1;
        slot[s].res = res;
      end
    end

    wc_pipe[1] = wc_pipe[0];
    wc_pipe_valid[1] = wc_pipe_valid[0];
    wc_pipe_valid[0] = wc_lookup_valid;
    wc_pipe[0] = '0;
    wc_pipe[0].walk = wc_lookup.walk;

    wcg_pipe[1] = wcg_pipe[0];
    gpa_pipe[1] = gpa_pipe[0];
    wcg_pipe_valid[1] = wcg_pipe_valid[0];
    wcg_pipe_valid[0] = wcg_lookup_valid;
    wcg_pipe[0] = '0;
    wcg_pipe[0].walk = wcg_lookup.walk;
    gpa_pipe[0] = '0;
    if (wcg_lookup_valid && gpa_hit.exists(longint'(wcg_lookup.gvpn))) gpa_pipe[0] = gpa_hit[longint'(wcg_lookup.gvpn)];
    gpa_pipe[0].walk = wcg_lookup.walk;

    pmp_pipe[1] = pmp_pipe[0];
    pmp_pipe_valid[1] = pmp_pipe_valid[0];
    pmp_pipe_valid[0] = pmp_req_valid;
    if (pmp_req_valid) begin
      pmp_pipe[0].walk = pmp_req.walk;
      pmp_pipe[0].ok = !(pmp_req.write && longint'(pmp_req.addr) >= NOATOM_BASE &&
                         longint'(pmp_req.addr) < NOATOM_LIMIT);
      if (pmp_req.write) pmp_writes++;
    end

    if (mem_rd_valid) begin
      read_log.push_back(longint'(mem_rd.addr));
      mem_q.push_back('{due: cycle + MEM_LATENCY, walk: int'(mem_rd.walk), amo: 0, addr: longint'(mem_rd.addr),
                        compare: 0, swap: 0});
    end
    if (mem_amo_valid && mem_amo_ready) begin
      if (amo_open[mem_amo.walk]) fail("second AtomicCompare of one walk", "second_amo");
      amo_open[mem_amo.walk] = 1;
      mem_q.push_back('{due: cycle + MEM_LATENCY, walk: int'(mem_amo.walk), amo: 1, addr: longint'(mem_amo.addr),
                        compare: mem_amo.compare, swap: mem_amo.swap});
    end
  endtask

  // Test helpers
  static function automatic ist_req_attr_t attr_of(input ist_access_e access, input ist_priv_e priv, input bit virt,
                                            input bit m_adue, input bit h_adue);
    ist_req_attr_t a;
    a = '0;
    a.access = access;
    a.priv = priv;
    a.virt = virt;
    a.status.m_adue = m_adue;
    a.status.h_adue = h_adue;
    return a;
  endfunction

  static function automatic void post(input int s, input longint unsigned va, input longint unsigned satp,
                               input longint unsigned vsatp, input longint unsigned hgatp, input ist_req_attr_t attr,
                               input bit force_walk);
    slot[s].busy = 1;
    slot[s].answered = 0;
    slot[s].retries = 0;
    slot[s].va = va;
    slot[s].satp = satp;
    slot[s].vsatp = vsatp;
    slot[s].hgatp = hgatp;
    slot[s].attr = attr;
    miss_q.push_back(probe_of(s, force_walk));
  endfunction

  static task automatic wait_answers(input int limit);
    longint t0;
    bit all;
    t0 = cycle;
    do begin
      @(posedge clk);
      all = 1;
      foreach (slot[s]) if (slot[s].busy && !slot[s].answered) all = 0;
    end while (!all && cycle - t0 < limit);
    foreach (slot[s])
      if (slot[s].busy && !slot[s].answered)
        fail($sformatf("slot %0d not answered, in state %s", s, dut.u_req.slot_state_r[s].name()), "request_unanswered");
    repeat (20) @(posedge clk);
  endtask

  static function automatic void reset_image();
    mem.delete();
    amo_log.delete();
    read_log.delete();
    err_addr.delete();
    meddle.delete();
    gpa_hit.delete();
    pmp_writes = 0;
    walk_starts = 0;
    next_page = 64'h10_0000;
    foreach (slot[s]) begin
      slot[s].busy = 0;
      slot[s].answered = 0;
    end
  endfunction

  static function automatic void expect_amos(input int n);
    expect_eq("AtomicCompare count", "amo_count", amo_log.size(), n);
  endfunction

  static function automatic void expect_amo(input int i, input longint unsigned addr, input longint unsigned set_bits,
                                     input bit swapped);
    if (i >= amo_log.size()) begin
      fail($sformatf("AtomicCompare %0d missing", i), "amo_missing");
      return;
    end
    expect_eq($sformatf("AtomicCompare %0d address", i), "amo_address", amo_log[i].addr, addr);
    expect_eq($sformatf("AtomicCompare %0d swap bits", i), "amo_swap_bits", amo_log[i].swap ^ amo_log[i].compare, set_bits);
    expect_eq($sformatf("AtomicCompare %0d swapped", i), "amo_swapped", amo_log[i].swapped, swapped);
  endfunction

  static function automatic void expect_entry(input int s, input longint unsigned pa, input bit d);
    checks++;
    if (!slot[s].answered) return;
    if (slot[s].res.kind != RES_ENTRY) begin
      fail($sformatf("slot %0d: kind %s cause %0d, expected an entry", s, slot[s].res.kind.name(),
                     slot[s].res.cause), "entry_expected");
      return;
    end
    expect_eq($sformatf("slot %0d PA", s), "entry_pa", ist_entry_pa(slot[s].res.entry, slot[s].va), pa);
    expect_eq($sformatf("slot %0d D", s), "entry_d", slot[s].res.entry.perm.d, d);
  endfunction

  static function automatic void expect_fault(input int s, input logic [4:0] cause);
    checks++;
    if (!slot[s].answered) return;
    if (slot[s].res.kind != RES_FAULT) fail($sformatf("slot %0d: kind %s, expected a fault", s,
                                                      slot[s].res.kind.name()), "fault_expected");
    else expect_eq($sformatf("slot %0d cause", s), "fault_cause", slot[s].res.cause, cause);
  endfunction

  static function automatic longint unsigned s_setup(input longint unsigned flags);
    longint unsigned leaf;
    s_root = new_page();
    satp = {4'd8, 16'd1, 44'(s_root >> 12)};
    leaf = map4k(s_root, VA, PAGE, flags, 0);
    return leaf;
  endfunction

  static task automatic t_s_load_a();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW);
    post(0, VA | 64'h18, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PA, 1);
    expect_eq("leaf", "leaf_a_set", rd(leaf), pte_of(PAGE, PV | PR | PW | PA));
    expect_entry(0, PAGE | 64'h18, 0);
  endtask

  static task automatic t_s_store_ad();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW);
    post(0, VA, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PA | PD, 1);
    expect_entry(0, PAGE, 1);
  endtask

  static task automatic t_s_store_d();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW | PA | PU);
    post(0, VA, satp, 0, 0, attr_of(ACC_AMO, PRIV_U, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PD, 1);
    expect_entry(0, PAGE, 1);
  endtask

  // A store the leaf refuses sets A only, because D must be exact
  static task automatic t_s_store_denied();
    longint unsigned leaf;
    leaf = s_setup(PV | PR);
    post(0, VA, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PA, 1);
    expect_fault(0, CAUSE_STORE_PAGE);
  endtask

  // Svade with ADUE clear: faults and writes nothing
  static task automatic t_svade();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW);
    post(0, VA, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 0, 1), 0);
    wait_answers(2000);
    expect_fault(0, CAUSE_LOAD_PAGE);
    mem[leaf] = pte_of(PAGE, PV | PR | PW | PA);
    post(1, VA, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 0, 1), 0);
    wait_answers(2000);
    expect_fault(1, CAUSE_STORE_PAGE);
    post(2, VA, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 0, 1), 0);
    wait_answers(2000);
    expect_entry(2, PAGE, 0);
    expect_amos(0);
    expect_eq("PMP write checks", "pmp_write_checks_none", pmp_writes, 0);
    expect_eq("leaf", "leaf_unchanged_svade", rd(leaf), pte_of(PAGE, PV | PR | PW | PA));
  endtask

  // Another agent changes the PTE between the read and the compare: the walk restarts
  static task automatic t_compare_fail();
    longint unsigned leaf;
    int reads_before;
    leaf = s_setup(PV | PR | PW);
    meddle[leaf] = pte_of(PAGE, PV | PR | PW | 64'h100);
    post(0, VA, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(2);
    expect_amo(0, leaf, PA | PD, 0);
    expect_amo(1, leaf, PA | PD, 1);
    if (amo_log.size() == 2) expect_eq("second compare", "second_compare", amo_log[1].compare, pte_of(PAGE, PV | PR | PW | 64'h100));
    expect_eq("reads", "restart_reads", read_log.size(), 6);
    if (read_log.size() == 6) expect_eq("restart read", "restart_read_address", read_log[3], read_log[0]);
    expect_eq("leaf", "leaf_after_restart", rd(leaf), pte_of(PAGE, PV | PR | PW | 64'h100 | PA | PD));
    expect_entry(0, PAGE, 1);
  endtask

  static task automatic t_amo_error();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW | PX);
    err_addr[leaf] = ERR_R;
    post(0, VA, satp, 0, 0, attr_of(ACC_FETCH, PRIV_S, 0, 1, 0), 0);
    post(1, VA, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_fault(0, CAUSE_FETCH_ACCESS);
    expect_fault(1, CAUSE_STORE_ACCESS);
    expect_eq("leaf", "leaf_denied_store", rd(leaf), pte_of(PAGE, PV | PR | PW | PX));
  endtask

  // Tables in the region without atomics are read, but an update is an access fault
  static task automatic t_no_atomics();
    longint unsigned leaf;
    next_page = NOATOM_BASE;
    leaf = s_setup(PV | PR | PW);
    post(0, VA, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(0);
    expect_eq("PMP write checks", "pmp_write_check_one", pmp_writes, 1);
    expect_fault(0, CAUSE_LOAD_ACCESS);
    mem[leaf] = pte_of(PAGE, PV | PR | PW | PA);
    post(1, VA, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_entry(1, PAGE, 0);
  endtask

  // A load starts the walk and a store merges: the walk sets A only, and the store gets
  // the clean entry back so that its port walks it again
  // A store never joins a load's walk. It walks beside it and sets D itself, and the
  // second of the two compares on the leaf may fail once.
  static task automatic t_merge_load_store();
    longint unsigned leaf;
    longint unsigned set_bits;
    int failed;
    leaf = s_setup(PV | PR | PW);
    post(0, VA, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 1, 0), 0);
    post(1, VA | 64'h8, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_entry(1, PAGE | 64'h8, 1);
    if (slot[1].answered) begin
      ist_pc_t pc;
      pc = ist_check_perm(slot[1].res.entry, slot[1].attr, 1'b1);
      expect_eq("store verdict at the port", "port_store_verdict", pc.verdict, PC_OK);
    end
    if (slot[0].answered) expect_entry(0, PAGE, slot[0].res.entry.perm.d);
    set_bits = 0;
    failed = 0;
    foreach (amo_log[i]) begin
      expect_eq($sformatf("AtomicCompare %0d address", i), "amo_address", amo_log[i].addr, leaf);
      if (amo_log[i].swapped) set_bits |= amo_log[i].swap ^ amo_log[i].compare;
      else failed++;
    end
    expect_eq("failed compares, at most one", "amo_failed_once", failed <= 1, 1);
    expect_eq("bits set by the compares", "amo_bits_set", set_bits, PA | PD);
    expect_eq("leaf", "leaf_ad_set", rd(leaf), pte_of(PAGE, PV | PR | PW | PA | PD));
  endtask

  // A load of the page misses just ahead of the store every time the store is sent to
  // the walker, as loads that keep missing on the page do. The store must be answered
  // with D set at its first walk, and never be sent back for D again and again.
  static task automatic t_store_among_loads();
    longint unsigned leaf;
    int sent;
    bit done;
    leaf = s_setup(PV | PR | PW | PA);
    sent = 0;
    done = 0;
    for (int round = 0; round < 6 && !done; round++) begin
      slot[2].busy = 0;
      post(2, VA | 64'h10, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 1, 0), 0);
      post(1, VA | 64'h8, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), round != 0);
      sent++;
      wait_answers(2000);
      if (slot[1].answered && slot[1].res.kind == RES_ENTRY) begin
        ist_pc_t pc;
        pc = ist_check_perm(slot[1].res.entry, slot[1].attr, 1'b1);
        done = pc.verdict != PC_WALK;
      end
      slot[1].busy = 0;
    end
    expect_eq("store answered with D set at its first walk", "store_held_off", sent, 1);
    expect_entry(1, PAGE | 64'h8, 1);
    expect_eq("leaf", "leaf_d_set", rd(leaf), pte_of(PAGE, PV | PR | PW | PA | PD));
  endtask

  static task automatic t_merge_store_load();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW);
    post(0, VA, satp, 0, 0, attr_of(ACC_STORE, PRIV_S, 0, 1, 0), 0);
    post(1, VA, satp, 0, 0, attr_of(ACC_LOAD, PRIV_S, 0, 1, 0), 0);
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PA | PD, 1);
    expect_entry(0, PAGE, 1);
    expect_entry(1, PAGE, 1);
  endtask

  static function automatic void nested_setup(input longint unsigned vs_leaf_flags, input longint unsigned g_table_flags,
                                       input longint unsigned g_l0_flags, input longint unsigned g_final_flags);
    longint unsigned gpa;
    longint unsigned host;
    longint unsigned table_pa;
    next_page = 64'h10_0000;
    g_root = 64'h20_0000;  // 16 KiB aligned, four pages
    next_page = 64'h30_0000;
    hgatp = {4'd8, 2'b00, 14'd3, 44'(g_root >> 12)};
    vsatp = {4'd8, 16'd5, 44'(VS_ROOT >> 12)};
    for (int i = 0; i < 3; i++) begin
      gpa = VS_ROOT + 64'h1000 * i;
      vs_host[i] = 64'h40_0000 + 64'h1000 * i;
      g_leaf_addr[i] = map4k(g_root, gpa, vs_host[i], (i == 2) ? g_l0_flags : g_table_flags, 1);
    end
    final_host = 64'h60_0000;
    g_leaf_addr[3] = map4k(g_root, FINAL_GPA, final_host, g_final_flags, 1);
    mem[vs_host[0] + ((GVA >> 30) & 9'h1ff) * 8] = pte_of(VS_ROOT + 64'h1000, PV);
    mem[vs_host[1] + ((GVA >> 21) & 9'h1ff) * 8] = pte_of(VS_ROOT + 64'h2000, PV);
    vs_leaf_addr = vs_host[2] + ((GVA >> 12) & 9'h1ff) * 8;
    mem[vs_leaf_addr] = pte_of(FINAL_GPA, vs_leaf_flags);
  endfunction

  // Every A and D clear: six AtomicCompares in walk order
  static task automatic t_nested_store();
    nested_setup(PV | PR | PW, G_RW, G_RW, G_RW);
    post(0, GVA | 64'h20, 0, vsatp, hgatp, attr_of(ACC_STORE, PRIV_S, 1, 1, 1), 0);
    wait_answers(4000);
    expect_amos(6);
    expect_amo(0, g_leaf_addr[0], PA, 1);
    expect_amo(1, g_leaf_addr[1], PA, 1);
    expect_amo(2, g_leaf_addr[2], PA, 1);
    expect_amo(3, g_leaf_addr[2], PD, 1);
    expect_amo(4, vs_leaf_addr, PA | PD, 1);
    expect_amo(5, g_leaf_addr[3], PA | PD, 1);
    expect_entry(0, final_host | 64'h20, 1);
    if (slot[0].answered) expect_eq("G D", "g_d_set", slot[0].res.entry.gperm.d, 1);
    begin
      int vs_reads;
      vs_reads = 0;
      foreach (read_log[i]) if (read_log[i] == vs_leaf_addr) vs_reads++;
      expect_eq("reads of the VS leaf", "vs_leaf_reads", vs_reads, 2);
    end
  endtask

  // A load needs no D anywhere but still makes the VS table_pa page dirty before the VS
  // leaf gets A
  static task automatic t_nested_load();
    nested_setup(PV | PR | PW | PU, G_RW, G_RW, G_RW);
    post(0, GVA, 0, vsatp, hgatp, attr_of(ACC_LOAD, PRIV_U, 1, 1, 1), 0);
    wait_answers(4000);
    expect_amos(6);
    expect_amo(3, g_leaf_addr[2], PD, 1);
    expect_amo(4, vs_leaf_addr, PA, 1);
    expect_amo(5, g_leaf_addr[3], PA, 1);
    expect_entry(0, final_host, 0);
  endtask

  // The VS leaf's table_pa page is read-only in the G stage: the implicit store faults and
  // the VS leaf is never written
  static task automatic t_nested_write_protected();
    nested_setup(PV | PR | PW, G_RW, PV | PR | PU | PA | PD, G_RW);
    post(0, GVA | 64'h30, 0, vsatp, hgatp, attr_of(ACC_STORE, PRIV_S, 1, 1, 1), 0);
    wait_answers(4000);
    expect_amos(2);
    expect_amo(0, g_leaf_addr[0], PA, 1);
    expect_amo(1, g_leaf_addr[1], PA, 1);
    expect_fault(0, CAUSE_STORE_GUEST);
    if (slot[0].answered) begin
      expect_eq("GPA", "fault_gpa", slot[0].res.gpa, VS_ROOT + 64'h2000 + ((GVA >> 12) & 9'h1ff) * 8);
      expect_eq("implicit access", "implicit_access", slot[0].res.implicit_access, 1);
      expect_eq("implicit write", "implicit_write", slot[0].res.implicit_write, 1);
    end
    expect_eq("VS leaf", "vs_leaf_unchanged", rd(vs_leaf_addr), pte_of(FINAL_GPA, PV | PR | PW));
  endtask

  // henvcfg.ADUE clear: the VS stage follows Svade while the G stage still updates A
  static task automatic t_nested_vs_svade();
    nested_setup(PV | PR | PW, G_RW, G_RW, G_RW);
    post(0, GVA, 0, vsatp, hgatp, attr_of(ACC_LOAD, PRIV_S, 1, 1, 0), 0);
    wait_answers(4000);
    expect_amos(3);
    expect_fault(0, CAUSE_LOAD_PAGE);
    expect_eq("VS leaf", "vs_leaf_still_unchanged", rd(vs_leaf_addr), pte_of(FINAL_GPA, PV | PR | PW));
  endtask

  // G-only store, and a cached final G leaf without D that must be read again
  static task automatic t_g_only();
    longint unsigned leaf;
    ist_gpa_result_t hit;
    nested_setup(PV | PR | PW, G_RW, G_RW, G_RW | PA);
    leaf = g_leaf_addr[3];
    hit = '0;
    hit.hit = 1;
    hit.ppn = 44'(final_host >> 12);
    hit.size = SZ_4K;
    hit.gperm = '{r: 1, w: 1, x: 0, d: 0};
    gpa_hit[FINAL_GPA >> 12] = hit;
    post(0, FINAL_GPA, 0, 0, hgatp, attr_of(ACC_LOAD, PRIV_S, 1, 1, 0), 0);
    wait_answers(4000);
    expect_amos(0);
    expect_eq("reads with a cache hit", "cache_hit_reads", read_log.size(), 0);
    expect_entry(0, final_host, 0);
    post(1, FINAL_GPA | 64'h40, 0, 0, hgatp, attr_of(ACC_STORE, PRIV_U, 1, 1, 0), 0);
    wait_answers(4000);
    expect_amos(1);
    expect_amo(0, leaf, PD, 1);
    expect_entry(1, final_host | 64'h40, 0);
    if (slot[1].answered) expect_eq("G D", "g_d_set_second", slot[1].res.entry.gperm.d, 1);
  endtask
  // Merged requesters of a walk whose A/D update fails. A requester that needs no bit of
  // the failed update gets the answer that its own walk would give.
  static function automatic void expect_guest(input int s, input logic [4:0] cause, input longint unsigned gpa,
                                              input bit implicit_write);
    expect_fault(s, cause);
    if (!slot[s].answered || slot[s].res.kind != RES_FAULT) return;
    expect_eq($sformatf("slot %0d GPA", s), "guest_gpa", slot[s].res.gpa, gpa);
    expect_eq($sformatf("slot %0d implicit access", s), "guest_implicit_access", slot[s].res.implicit_access, 1);
    expect_eq($sformatf("slot %0d implicit write", s), "guest_implicit_write", slot[s].res.implicit_write,
              implicit_write);
  endfunction

  // A requester that needs no bit of a failed update of a two-stage walk walks alone
  // inside the pool, without a retry to its port
  static function automatic void expect_retried(input int s, input bit retried);
    expect_eq($sformatf("slot %0d retries", s), "no_port_retry", slot[s].retries, 0);
  endfunction

  static function automatic void expect_walks(input int n);
    expect_eq("walks started", "walk_count", walk_starts, n);
  endfunction

  // Each request one cycle after the one before, so that each merges into the first walk
  static task automatic post_train(input int first, input int count, input longint unsigned va[],
                                   input longint unsigned satp, input longint unsigned vsatp,
                                   input longint unsigned hgatp, input ist_req_attr_t attr[]);
    for (int i = 0; i < count; i++) begin
      post(first + i, va[i], satp, vsatp, hgatp, attr[i], 0);
      @(posedge clk);
    end
  endtask

  // V=0 store sets D and memory answers its AtomicCompare with an error. The load and the
  // fetch behind it need no update and take the leaf from the walk.
  static task automatic t_merge_fail(input err_kind_e kind);
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW | PX | PA);
    err_addr[leaf] = kind;
    post_train(0, 3, '{VA, VA | 64'h18, VA | 64'h20}, satp, 0, 0,
               '{attr_of(ACC_STORE, PRIV_S, 0, 1, 0), attr_of(ACC_LOAD, PRIV_S, 0, 1, 0),
                 attr_of(ACC_FETCH, PRIV_S, 0, 1, 0)});
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PD, kind != ERR_R);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_entry(1, PAGE | 64'h18, 0);
    expect_entry(2, PAGE | 64'h20, 0);
    expect_retried(1, 0);
    expect_retried(2, 0);
    expect_walks(1);
    expect_eq("reads of one walk", "one_walk_reads", read_log.size(), 3);
    expect_eq("leaf", "leaf_after_error", rd(leaf), pte_of(PAGE, PV | PR | PW | PX | PA | ((kind != ERR_R) ? PD : 0)));
  endtask

  // The write check of the leaf fails in the region without atomics
  static task automatic t_merge_fail_pmp();
    longint unsigned leaf;
    next_page = NOATOM_BASE;
    leaf = s_setup(PV | PR | PW | PA);
    post_train(0, 2, '{VA, VA | 64'h30}, satp, 0, 0,
               '{attr_of(ACC_STORE, PRIV_S, 0, 1, 0), attr_of(ACC_LOAD, PRIV_S, 0, 1, 0)});
    wait_answers(2000);
    expect_amos(0);
    expect_eq("PMP write checks", "pmp_write_check_merged", pmp_writes, 1);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_entry(1, PAGE | 64'h30, 0);
    expect_retried(1, 0);
    expect_walks(1);
    expect_eq("leaf", "leaf_unchanged_pmp", rd(leaf), pte_of(PAGE, PV | PR | PW | PA));
  endtask

  // With A clear every access needs the update, so every merged requester keeps the
  // walk's fault, and so does a store of the same kind that needs D
  static task automatic t_merge_fail_needed();
    longint unsigned leaf;
    leaf = s_setup(PV | PR | PW | PX);
    err_addr[leaf] = ERR_R;
    post_train(0, 4, '{VA, VA | 64'h8, VA | 64'h10, VA | 64'h18}, satp, 0, 0,
               '{attr_of(ACC_STORE, PRIV_S, 0, 1, 0), attr_of(ACC_LOAD, PRIV_S, 0, 1, 0),
                 attr_of(ACC_FETCH, PRIV_S, 0, 1, 0), attr_of(ACC_AMO, PRIV_S, 0, 1, 0)});
    wait_answers(2000);
    expect_amos(1);
    expect_amo(0, leaf, PA | PD, 0);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_fault(1, CAUSE_LOAD_ACCESS);
    expect_fault(2, CAUSE_FETCH_ACCESS);
    expect_fault(3, CAUSE_STORE_ACCESS);
    expect_eq("reads of one walk", "one_walk_reads_needed", read_log.size(), 3);

    // A set: the AMO merged behind the store needs D as the store does
    reset_image();
    leaf = s_setup(PV | PR | PW | PA);
    err_addr[leaf] = ERR_BOTH;
    post_train(0, 2, '{VA, VA | 64'h8}, satp, 0, 0,
               '{attr_of(ACC_STORE, PRIV_S, 0, 1, 0), attr_of(ACC_AMO, PRIV_S, 0, 1, 0)});
    wait_answers(2000);
    expect_amos(1);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_fault(1, CAUSE_STORE_ACCESS);
    expect_retried(1, 0);
    expect_walks(1);
  endtask

  static function automatic longint unsigned vs_leaf_gpa();
    return VS_ROOT + 64'h2000 + ((GVA >> 12) & 9'h1ff) * 8;
  endfunction

  // The G-stage leaf of the page that holds the VS leaf has no W, so the implicit store
  // that sets the VS leaf's D faults. The U-mode load behind the store needs no D and
  // walks again on its own.
  static task automatic t_nested_merge_wp();
    nested_setup(PV | PR | PW | PX | PU | PA, G_RW, PV | PR | PU | PA | PD, G_RW | PA);
    post_train(0, 2, '{GVA | 64'h20, GVA | 64'h28}, 0, vsatp, hgatp,
               '{attr_of(ACC_STORE, PRIV_U, 1, 1, 1), attr_of(ACC_LOAD, PRIV_U, 1, 1, 1)});
    wait_answers(4000);
    expect_amos(2);
    expect_amo(0, g_leaf_addr[0], PA, 1);
    expect_amo(1, g_leaf_addr[1], PA, 1);
    expect_guest(0, CAUSE_STORE_GUEST, vs_leaf_gpa(), 1);
    expect_entry(1, final_host | 64'h28, 0);
    expect_retried(1, 1);
    expect_walks(2);
    expect_eq("VS leaf", "vs_leaf_unchanged_merged", rd(vs_leaf_addr), pte_of(FINAL_GPA, PV | PR | PW | PX | PU | PA));
  endtask

  // A load parked behind the store's decided walk: answers are held so that the walk
  // cannot end, four bad addresses filling the answer queue first. Behind the failing
  // walk of t_nested_merge_wp the load walks alone; behind a walk that sets D it is told
  // to probe again, as after any walk that answers.
  static task automatic park_behind_store(input bit fails);
    longint t0;
    if (fails) nested_setup(PV | PR | PW | PX | PU | PA, G_RW, PV | PR | PU | PA | PD, G_RW | PA);
    else nested_setup(PV | PR | PW | PU | PA, G_RW | PA | PD, G_RW | PA | PD, G_RW | PA | PD);
    @(posedge clk);
    #1 res_ready = 1'b0;
    for (int i = 0; i < 4; i++) post(4 + i, 64'h8000_0000_0000_0000 | 64'(i) << 12, 0, vsatp, hgatp,
                                     attr_of(ACC_LOAD, PRIV_U, 1, 1, 1), 0);
    post(0, GVA | 64'h20, 0, vsatp, hgatp, attr_of(ACC_STORE, PRIV_U, 1, 1, 1), 0);
    t0 = cycle;
    while (dut.u_req.i_walk_decided == '0 && cycle - t0 < 4000) @(posedge clk);
    expect_eq("store's walk decided", "park_decided", dut.u_req.i_walk_decided != '0, 1);
    post(1, GVA | 64'h28, 0, vsatp, hgatp, attr_of(ACC_LOAD, PRIV_U, 1, 1, 1), 0);
    t0 = cycle;
    while (dut.u_req.slot_state_r[1] != ist_walker_pkg::SLOT_PARKED && cycle - t0 < 100) @(posedge clk);
    expect_eq("load parked", "park_parked", dut.u_req.slot_state_r[1] == ist_walker_pkg::SLOT_PARKED, 1);
    @(posedge clk);
    #1 res_ready = 1'b1;
    wait_answers(4000);
    for (int i = 0; i < 4; i++) expect_fault(4 + i, CAUSE_LOAD_PAGE);
    if (fails) begin
      expect_guest(0, CAUSE_STORE_GUEST, vs_leaf_gpa(), 1);
      expect_entry(1, final_host | 64'h28, 0);
      expect_retried(1, 1);
    end else begin
      expect_entry(0, final_host | 64'h20, 1);
      expect_entry(1, final_host | 64'h28, 1);
      expect_eq("slot 1 retries", "park_probe_again", slot[1].retries, 1);
    end
    // The bench answers a retry with a new miss, which walks again here
    expect_walks(2);
  endtask

  static task automatic t_nested_park_wp();
    park_behind_store(1);
    reset_image();
    park_behind_store(0);
  endtask

  // The VS leaf's own AtomicCompare gets SLVERR after the implicit store passed
  static task automatic t_nested_merge_vs_error();
    nested_setup(PV | PR | PW | PU | PA, G_RW | PA | PD, G_RW | PA | PD, G_RW | PA | PD);
    err_addr[vs_leaf_addr] = ERR_R;
    post_train(0, 2, '{GVA | 64'h20, GVA | 64'h28}, 0, vsatp, hgatp,
               '{attr_of(ACC_STORE, PRIV_U, 1, 1, 1), attr_of(ACC_LOAD, PRIV_U, 1, 1, 1)});
    wait_answers(4000);
    expect_amos(1);
    expect_amo(0, vs_leaf_addr, PD, 0);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_entry(1, final_host | 64'h28, 0);
    expect_retried(1, 1);
    expect_walks(2);
  endtask

  // The final G-stage leaf's D update fails, in a nested and in a G-only walk
  static task automatic t_nested_merge_g_error();
    nested_setup(PV | PR | PW | PU | PA | PD, G_RW | PA | PD, G_RW | PA | PD, G_RW | PA);
    err_addr[g_leaf_addr[3]] = ERR_B;
    post_train(0, 2, '{GVA | 64'h20, GVA | 64'h28}, 0, vsatp, hgatp,
               '{attr_of(ACC_STORE, PRIV_U, 1, 1, 1), attr_of(ACC_LOAD, PRIV_U, 1, 1, 1)});
    wait_answers(4000);
    expect_amos(1);
    expect_amo(0, g_leaf_addr[3], PD, 1);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_entry(1, final_host | 64'h28, 1);
    expect_retried(1, 1);
    expect_walks(2);

    reset_image();
    nested_setup(PV | PR | PW | PU | PA | PD, G_RW | PA | PD, G_RW | PA | PD, G_RW | PA);
    err_addr[g_leaf_addr[3]] = ERR_R;
    post_train(0, 3, '{FINAL_GPA | 64'h40, FINAL_GPA | 64'h48, FINAL_GPA | 64'h50}, 0, 0, hgatp,
               '{attr_of(ACC_STORE, PRIV_S, 1, 1, 0), attr_of(ACC_FETCH, PRIV_U, 1, 1, 0),
                 attr_of(ACC_LOAD, PRIV_S, 1, 1, 0)});
    wait_answers(4000);
    expect_amos(1);
    expect_amo(0, g_leaf_addr[3], PD, 0);
    expect_fault(0, CAUSE_STORE_ACCESS);
    expect_fault(1, CAUSE_FETCH_GUEST);
    expect_entry(2, final_host | 64'h50, 0);
    expect_retried(1, 1);
    expect_retried(2, 1);
    // The fetch needs no D either: it walks alone for its own fault, beside the load
    expect_walks(3);
  endtask

  // The VS leaf has A clear, so the load needs the implicit store as well and keeps the
  // guest-page fault, as its own walk would report it
  static task automatic t_nested_merge_needed();
    nested_setup(PV | PR | PW | PU, G_RW | PA | PD, PV | PR | PU | PA | PD, G_RW | PA | PD);
    post_train(0, 2, '{GVA | 64'h20, GVA | 64'h28}, 0, vsatp, hgatp,
               '{attr_of(ACC_STORE, PRIV_U, 1, 1, 1), attr_of(ACC_LOAD, PRIV_U, 1, 1, 1)});
    wait_answers(4000);
    expect_amos(0);
    expect_guest(0, CAUSE_STORE_GUEST, vs_leaf_gpa(), 1);
    expect_guest(1, CAUSE_LOAD_GUEST, vs_leaf_gpa(), 1);
    expect_retried(1, 0);
    expect_walks(1);
  endtask
  endclass
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      ctx[p] = '0;
      ctx[p].va = slot[p*MQ+int'(ctx_mq)].va;
      ctx[p].satp = slot[p*MQ+int'(ctx_mq)].satp;
      ctx[p].vsatp = slot[p*MQ+int'(ctx_mq)].vsatp;
      ctx[p].hgatp = slot[p*MQ+int'(ctx_mq)].hgatp;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    string test_name;
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "s_load_a";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    global_mode = 0;
    foreach (miss_valid[k]) miss_valid[k] = 0;
    mem_rsp_valid = 0;
    wc_result_valid = 0;
    wcg_result_valid = 0;
    gpa_result_valid = 0;
    pmp_rsp_valid = 0;
    wc_pipe_valid = '{0, 0};
    wcg_pipe_valid = '{0, 0};
    pmp_pipe_valid = '{0, 0};
    mem_busy = '0;
    mem_amo_ready = 1;
    foreach (amo_open[w]) amo_open[w] = 0;
    foreach (miss_taken[k]) miss_taken[k] = 0;
    bench::reset_image();
    repeat (4) @(posedge clk);
    rst_n = 1;

    fork
      forever begin
        @(negedge clk);
        bench::sample();
      end
      forever begin
        @(posedge clk);
        #1 bench::drive();
      end
    join_none

    if (!ist_cfg_pkg::FULL_BUILD) begin
      // The native build runs the Svade case only, and must issue nothing
      void'(bench::s_setup(PV | PR | PW));
      bench::post(0, VA, satp, 0, 0, bench::attr_of(ACC_STORE, PRIV_S, 0, 1, 1), 0);
      bench::wait_answers(2000);
      bench::expect_fault(0, CAUSE_STORE_PAGE);
      bench::expect_amos(0);
      expect_eq("PMP write checks", "pmp_write_checks_native", pmp_writes, 0);
    end else begin
      case (test_name)
        "s_load_a": bench::t_s_load_a();
        "s_store_ad": bench::t_s_store_ad();
        "s_store_d": bench::t_s_store_d();
        "s_store_denied": bench::t_s_store_denied();
        "svade": bench::t_svade();
        "compare_fail": bench::t_compare_fail();
        "amo_error": bench::t_amo_error();
        "no_atomics": bench::t_no_atomics();
        "merge_load_store": bench::t_merge_load_store();
        "merge_store_load": bench::t_merge_store_load();
        "store_among_loads": bench::t_store_among_loads();
        "nested_store": bench::t_nested_store();
        "nested_load": bench::t_nested_load();
        "nested_write_protected": bench::t_nested_write_protected();
        "nested_vs_svade": bench::t_nested_vs_svade();
        "g_only": bench::t_g_only();
        "merge_fail_r": bench::t_merge_fail(ERR_R);
        "merge_fail_b": bench::t_merge_fail(ERR_B);
        "merge_fail_both": bench::t_merge_fail(ERR_BOTH);
        "merge_fail_pmp": bench::t_merge_fail_pmp();
        "merge_fail_needed": bench::t_merge_fail_needed();
        "nested_merge_wp": bench::t_nested_merge_wp();
        "nested_park_wp": bench::t_nested_park_wp();
        "nested_merge_vs_error": bench::t_nested_merge_vs_error();
        "nested_merge_g_error": bench::t_nested_merge_g_error();
        "nested_merge_needed": bench::t_nested_merge_needed();
        default: fail({"unknown test ", test_name}, "unknown_test");
      endcase
    end

    if (errors == 0 && checks > 0) $display("PASS %s seed %0d (%0d checks)", test_name, seed, checks);
    else $display("FAIL %s seed %0d (%0d errors, %0d checks)", test_name, seed, errors, checks);
    $finish;
  end

endmodule
