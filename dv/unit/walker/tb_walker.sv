// Walker pool unit testbench
module tb_walker #(
    parameter int NP = 8
);
  import ist_pkg::*;

  localparam int NS = 8;
  localparam int MQ = 16;
  localparam int NW = 16;
  localparam int SLOTS = NP * MQ;
  localparam int NCTX = 6;
  localparam longint TABLE_BASE = 64'h80000;  // table PPNs start at PA 0x8000_0000

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;

  // DUT signals
  logic global_mode;
  logic miss_valid[NS];
  ist_probe_t miss[NS];
  logic miss_ready[NS];
  logic [MQ_W-1:0] ctx_mq;
  ist_ctx_t ctx[NP];
  logic res_valid;
  ist_result_t res;
  logic res_ready;
  logic fill_valid;
  ist_entry_t fill;
  logic fill_ready;
  logic fill_idle;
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
  logic mem_rd_ready;
  logic mem_amo_valid;
  ist_mem_amo_t mem_amo;
  logic mem_rsp_valid;
  ist_mem_rsp_t mem_rsp;
  logic [NW-1:0] mem_busy;
  logic fence_start;
  ist_fence_op_t fence_op;
  logic fence_done;
  logic [NW-1:0] walk_active;
  logic [NW-1:0] walk_restart;
  logic [NW-1:0] watchdog_expire;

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
      .i_fill_ready(fill_ready),
      .i_fill_idle(fill_idle),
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
      .i_mem_rd_ready(mem_rd_ready),
      .o_mem_amo_valid(mem_amo_valid),
      .o_mem_amo(mem_amo),
      .i_mem_amo_ready(1'b1),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp(mem_rsp),
      .i_mem_busy(mem_busy),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .o_walk_active(walk_active),
      .o_walk_restart(walk_restart),
      .i_watchdog_expire(watchdog_expire)
  );

  // Test knobs
  string test_name;
  int    seed;
  int    n_requests;
  int    p_issue;  // percent per slice per cycle
  int    p_res_ready;
  int    p_rd_ready;
  int    p_fill_ready;
  int    p_hot;
  int    p_bad;
  int    sv48_pct;
  bit    wc_on;
  bit    errors_on;
  bit    fences_on;
  bit    nested;
  int    p_broadcast;  // percent of fences that are broadcasts
  int    fence_gap;
  bit    stall_on;
  bit    full_check;
  int    wd_limit;
  int    mem_lat_min;
  int    mem_lat_span;
  bit    mem_in_order;
  int    decide_limit;  // cycles from a walk's start to its leaf or fault, 0 for none
  bit    region_bcast;  // broadcasts name the neighbour page of hot page 0
  int    answer_limit;  // cycles from acceptance to the answer of a request no broadcast covered
  bit    late_port;     // the port phase of a broadcast comes later, and answers wait before the port
  int    directed;      // directed broadcast stream: 0 none, 1 count, 2 rotate, 3 G-stage address,
                        // 4 G-stage fault decided, 5 G-stage lookup in flight,
                        // 6 VS root table page moved
  bit    pbmte_mix;     // each request draws its own PBMT enables, and more leaves carry PBMT
  int    stream_gap;    // least cycles between the starts of two stream broadcasts
  longint stream_end;   // no stream broadcast starts after this cycle
  longint cover_t;      // start of the one covering broadcast of the count test
  int    cover_limit;   // cycles from a port mark to the answer of the marked request
  bit    bound_all;     // answer_limit also holds for requests that ports marked
  bit    sticky_marks;  // a port mark stays after it drops an answer, as in the port
  bit    hold_answers;  // the answer port takes nothing until a fence is done
  bit    debug;
  int    stale_picks = 0;

  // Failure accounting
  int    errors = 0;
  int    checks = 0;

  function automatic void fail(input string msg, input string tag);
    errors++;
    if (errors < 20) $display("CHECK-FAIL %s: cycle %0d: %s", tag, cycle, msg);
    else $display("CHECK-FAIL %s: cycle %0d", tag, cycle);
  endfunction

  // Memory image and its change log
  longint unsigned mem[longint unsigned];
  typedef struct {
    longint t;
    longint unsigned addr;
    longint unsigned old_value;
  } change_t;
  change_t changes[$];
  bit denied_page[longint unsigned];  // PMP denies these 4 KiB pages
  bit slverr_addr[longint unsigned];
  bit stall_page[longint unsigned];
  longint unsigned next_table;

  // Contexts
  // A V=1 context keeps vsatp in satp
  typedef struct {
    longint unsigned satp;
    bit pbmte;
    bit virt;
    longint unsigned hgatp;
    bit h_pbmte;
    bit mxr;
  } context_t;
  context_t ctxs[NCTX];
  longint unsigned mapped_va[$];
  int mapped_ctx[$];
  longint unsigned leaf_addr[$];  // non-NAPOT leaf PTE addresses that fences may change
  int leaf_ctx[$];
  longint unsigned leaf_va[$];

  // Walk model, written from the Sv39 and Sv48 translation process
  typedef struct {
    bit fault;
    bit [4:0] cause;
    bit walk_fault;  // fault found before the permission check
    ist_entry_t entry;
    longint unsigned final_pte;
    bit touches_stall;
    longint unsigned gpa;
    bit implicit;
    bit path_glob;  // G bit of a table read, kept when the walk faults below it
    longint unsigned leaf_gpa;  // final GPA of a nested walk that reached its G stage
    bit g_probe_used;  // a G-stage translation that the walk used holds the probe page
  } model_t;

  // Two-stage walk model, written from the hypervisor chapter (two-stage address
  // translation, guest-page faults) with ADUE taken as clear
  typedef struct {
    bit fault;
    bit access;
    longint unsigned hpa;
    bit [43:0] ppn;  // leaf base
    ist_size_e size;
    bit napot;
    ist_gperm_t gperm;
    bit [1:0] pbmt;
    bit touches_stall;
    ist_size_e span;  // page size at the level where the walk stopped, leaf or fault
  } gres_t;

  // Two-stage tables. VS tables live in guest pages that the G stage maps to fresh host
  // pages, and VS leaves point into a 1 GiB guest data region at GPA 1 GiB.
  longint unsigned next_gpage[NCTX];
  longint unsigned guest_host[longint unsigned];

  // G-stage caches: the GPA-to-HPA cache answers two cycles after a lookup and the
  // non-leaf cache three, so results come back in either order
  ist_wcg_fill_t wcg_store[$];
  ist_gpa_fill_t gpa_store[$];
  ist_wc_result_t wcg_pipe[3];
  logic wcg_pipe_valid[3];
  ist_gpa_result_t gpa_pipe[3];
  logic gpa_pipe_valid[3];
  int gpa_hits = 0;
  int wcg_hits = 0;
  int guest_faults = 0;
  int implicit_faults = 0;

  // Requesters, one per slot
  typedef struct {
    bit              busy;       // holds a request that is not yet answered
    bit              in_walker;  // accepted and not yet answered
    bit              reissue;    // answered RETRY, to be sent again
    longint unsigned va;
    int              ctx_id;
    ist_req_attr_t   attr;
    longint          t_first;
    longint          t_req;      // acceptance that bounds the answer from below
    longint          t_accept;   // latest acceptance
    bit              dropped;    // a broadcast covered it in flight: drop an older answer
    bit              ever_covered;
    int              drop_fence;
    logic [SEEN_W-1:0] drop_count;  // the marking broadcast's number
    longint          t_ready;    // earliest reissue
    int              retries;
    int              covers;     // port marks while outstanding
    int              drops;      // answers dropped by a mark
    longint          t_cover;    // latest port mark
    int              mark_bcast; // broadcasts counted when the mark was set
  } requester_t;
  requester_t slot[SLOTS];
  int issued = 0;
  int answered = 0;
  int retries = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  int access_faults = 0;
  int page_faults = 0;
  int entries = 0;
  int fills = 0;
  int starts = 0;
  int expiries = 0;
  int fences = 0;
  int broadcasts = 0;
  int stale_answers[int];
  int stale_total = 0;
  int answers_chosen[int];  // answers already chosen when each broadcast started
  int old_answers[int];  // answers older than the broadcast that marked their slot
  int drops = 0;
  int late_kept = 0;
  int bcast_marks = 0;  // misses in flight that a broadcast covered  // answers of a restarted walk that waited for the port phase and were kept
  int bcasts_counted = 0;  // broadcasts since reset, the pool's own count

  // Answers held on their way to the port, and the port phase of the running broadcast
  typedef struct {
    ist_result_t r;
    longint      t_rx;
    longint      due;
  } held_answer_t;
  held_answer_t held[$];

  // Directed requests
  typedef struct {
    longint          t;
    int              slot;
    int              ctx;
    longint unsigned va;
    ist_access_e     access;
  } plan_t;
  plan_t plan[$];
  int stream_ctx = 0;   // context whose walks the stream covers or passes by
  bit cover_sent = 0;
  bit g_change_made = 0;  // the G-stage leaf of VMID 3's VS root table page was just changed
  int g_covers = 0;
  longint answer_rx_t;
  longint port_mark_t = -1;
  longint unsigned g_target_va;   // request of the FORM 2 tests, its final GPA and the
  longint unsigned g_target_gpa;  // G-stage leaf PTE that maps it
  longint unsigned g_target_pte;
  int g_step = 0;
  longint unsigned g_table_read;   // read past the root table in the table test, held back
  longint unsigned g_table_leaf;   // G-stage leaf PTE of VMID 3's VS root table page
  longint unsigned g_table_moved;  // that leaf pointing to the changed copy of the table
  int g_table_answers = 0;
  longint port_mark_done_t = -1;
  int drv_slot[NS];
  bit miss_taken[NS];
  longint unsigned hot_va[4];
  int hot_ctx[4];
  int hot_leaf[4];

  // Fences
  typedef struct {
    longint t;
    ist_fence_op_t op;
    longint unsigned va;
  } fence_rec_t;
  fence_rec_t fence_log[$];
  bit fence_active = 0;
  int fill_shown_t = -1;
  longint fence_t_start;
  longint fence_t_next = 200;
  int fence_pending_change = -1;
  longint fill_written[$];  // cycle at which each transferred fill is written
  ist_entry_t fill_written_entry[$];
  longint walk_fill_due[NW];  // cycle at which each walk's last fill is written
  longint retry_fill_due[SLOTS];  // the same for the walk a replayed slot waited for
  bit slot_overdue[SLOTS];  // reported unanswered, kept busy so that it is never reused

  // Walk-cache model: the deepest cached table for a key
  typedef struct {ist_wc_fill_t f;} wc_entry_t;
  wc_entry_t wc_store[$];
  ist_wc_result_t wc_pipe[3];
  logic wc_pipe_valid[3];
  ist_pmp_rsp_t pmp_pipe[3];
  logic pmp_pipe_valid[3];

  // Memory model
  typedef struct {
    int walk;
    longint unsigned addr;
    longint due;
  } mem_req_t;
  mem_req_t mem_pend[$];
  bit stall_released = 0;
  int wd_count[NW];
  longint walk_t_start[NW];
  int suspects = 0;
  int hot0_answers = 0;
  bit walk_late[NW];

  // Walk runs. Each walk-cache lookup starts a run at the table that the walk-cache model
  // answered, and the run ends at its walk's next start or when the walk goes idle.
  typedef struct {
    int walk;
    logic [VPN_W-1:0] vpn;
    ist_stage_e stage;
    bit s_mode;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
    int start_level;  // level of the walk-cache table, -1 for the root
    longint unsigned start_ppn;
    longint t_start;
    longint t_end;
    bit may_stop;  // a broadcast may have covered it
  } run_t;
  run_t runs[$];  // ended runs, the latest 512
  run_t walk_run[NW];
  bit walk_run_open[NW];
  longint walk_pulse_t[NW];

  // G-stage translations that each walk has used since its start, as its G-stage lookups,
  // the GPA-to-HPA hits and the reads of G-stage leaves show them
  bit g_pending[NW];  // looked up and not yet arrived
  longint unsigned g_pending_gpa[NW];
  longint unsigned g_used_gpa[NW][$];
  ist_size_e g_used_span[NW][$];
  int walk_gctx[NW];
  longint unsigned mem_rsp_addr;

  // Runs that a FORM 2 command with an address passed over. Each must go on until its
  // request is answered.
  typedef struct {
    run_t run;
    int fence;
  } kept_run_t;
  kept_run_t kept_runs[$];
  int g_passed = 0;
  int g_passed_cached = 0;  // runs from a walk-cache table that a walk from the root would not have kept

  // Tasks and functions are static methods of a class, so that Verilator compiles each one
  // as its own C++ function instead of inlining all of them into the process that calls them
  class bench;
  static function automatic longint unsigned mem_now(input longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 64'd0;
  endfunction

  static function automatic longint unsigned mem_at(input longint unsigned addr, input longint t);
    longint unsigned v;
    v = mem_now(addr);
    for (int i = changes.size() - 1; i >= 0; i--) begin
      if (changes[i].addr == addr && changes[i].t > t) v = changes[i].old_value;
    end
    return v;
  endfunction

  static function automatic int ctx_of_port(input int port, input int which);
    return (port + 3 * which) % NCTX;
  endfunction

  static function automatic bit ctx_used_by(input int c, input int port);
    return global_mode || ctx_of_port(port, 0) == c || ctx_of_port(port, 1) == c;
  endfunction

  static function automatic int levels_of(input longint unsigned satp);
    return satp[63:60] == 4'd9 ? 4 : 3;
  endfunction

  static function automatic longint unsigned sext_va(input longint unsigned va, input int levels);
    int top;
    top = 12 + 9 * levels - 1;
    for (int b = top + 1; b < 64; b++) va[b] = va[top];
    return va;
  endfunction

  static function automatic bit [4:0] page_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return 5'd12;
      ACC_STORE, ACC_AMO: return 5'd15;
      default: return 5'd13;
    endcase
  endfunction

  static function automatic bit [4:0] access_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return 5'd1;
      ACC_STORE, ACC_AMO: return 5'd7;
      default: return 5'd5;
    endcase
  endfunction

  static function automatic model_t model_walk(input longint unsigned va, input longint unsigned satp, input bit pbmte,
                                        input ist_req_attr_t attr, input bit check_perm, input longint t);
    model_t m;
    int levels;
    int i;
    longint unsigned a;
    longint unsigned pte;
    longint unsigned pa;
    bit glob;
    bit leaf;
    bit [43:0] ppn;
    m = '{default: 0};
    m.walk_fault = 1'b1;
    m.fault = 1'b1;
    m.cause = page_cause(attr.access);
    if (satp[63:60] != 4'd8 && satp[63:60] != 4'd9) return m;
    levels = levels_of(satp);
    if (sext_va(va, levels) != va) return m;
    a = satp[43:0];
    i = levels - 1;
    glob = 0;
    forever begin
      pa = (a << 12) + ((va >> (12 + 9 * i)) & 64'h1ff) * 8;
      m.final_pte = pa;
      if (stall_page.exists(pa >> 12)) m.touches_stall = 1;
      if (denied_page.exists(pa >> 12) || slverr_addr.exists(pa)) begin
        m.cause = access_cause(attr.access);
        return m;
      end
      pte = mem_at(pa, t);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[60:54] != 0 || pte[62:61] == 2'd3) return m;
      if (pte[62:61] != 0 && !pbmte) return m;
      leaf = pte[1] || pte[3];
      if (leaf) break;
      if (pte[7] || pte[6] || pte[4] || pte[63] || pte[62:61] != 0) return m;
      glob |= pte[5];
      m.path_glob = glob;
      i = i - 1;
      if (i < 0) return m;
      a = pte[53:10];
    end
    ppn = pte[53:10];
    glob |= pte[5];
    if (i > 0 && (ppn & ((44'd1 << (9 * i)) - 1)) != 0) return m;
    if (pte[63] && (i != 0 || ppn[3:0] != 4'b1000)) return m;
    if (!pte[6]) return m;
    m.walk_fault = 0;
    m.entry = '0;
    m.entry.vpn = va[49:12];
    if (pte[63]) begin
      m.entry.size = SZ_64K;
      ppn[3:0] = 0;
    end else begin
      m.entry.size = i == 0 ? SZ_4K : i == 1 ? SZ_2M : i == 2 ? SZ_1G : SZ_512G;
      if (i > 0) ppn = ppn & ~((44'd1 << (9 * i)) - 1);
    end
    m.entry.ppn = ppn;
    m.entry.leaf_size = m.entry.size;
    m.entry.napot = pte[63];
    m.entry.stage = STG_S;
    m.entry.s_mode = levels == 4;
    m.entry.asid = satp[59:44];
    m.entry.glob = glob;
    m.entry.perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
    m.entry.pbmt = pte[62:61];
    m.entry.pbmt_first = pte[62:61] != 0;
    if (check_perm) begin
      bit ok;
      bit is_store;
      is_store = attr.access == ACC_STORE || attr.access == ACC_AMO;
      if (attr.priv == PRIV_U) ok = pte[4];
      else if (pte[4]) ok = attr.access != ACC_FETCH && attr.status.sum;
      else ok = 1;
      case (attr.access)
        ACC_FETCH, ACC_HLVX: ok &= pte[3];
        ACC_LOAD: ok &= pte[1] || (pte[3] && attr.status.mxr);
        default: ok &= pte[2];
      endcase
      if (is_store && !pte[7]) ok = 0;
      if (!ok) return m;
    end
    m.fault = 0;
    m.cause = 0;
    return m;
  endfunction

  static function automatic bit [4:0] guest_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return 5'd20;
      ACC_STORE, ACC_AMO: return 5'd23;
      default: return 5'd21;
    endcase
  endfunction

  static function automatic int g_levels(input longint unsigned hgatp);
    return hgatp[63:60] == 4'd9 ? 4 : 3;
  endfunction

  static function automatic gres_t g_walk(input longint unsigned gpa, input int c, input longint t, input bit implicit,
                                   input bit mxr, input bit pbmte);
    gres_t g;
    int levels;
    int i;
    longint unsigned a;
    longint unsigned pte;
    longint unsigned pa;
    longint unsigned idx;
    bit [43:0] ppn;
    g = '{default: 0, size: SZ_4K, gperm: '0, span: SZ_512G};
    g.fault = 1;
    if (ctxs[c].hgatp[63:60] == 4'd0) begin
      g.fault = 0;
      g.hpa = gpa;
      return g;
    end
    levels = g_levels(ctxs[c].hgatp);
    if ((gpa >> (12 + 9 * levels + 2)) != 0) return g;
    a = ctxs[c].hgatp[43:0] & ~64'h3;
    i = levels - 1;
    forever begin
      idx = (gpa >> (12 + 9 * i)) & (i == levels - 1 ? 64'h7ff : 64'h1ff);
      pa  = (a << 12) + idx * 8;
      g.span = level_size(i);
      if (stall_page.exists(pa >> 12)) g.touches_stall = 1;
      if (denied_page.exists(pa >> 12) || slverr_addr.exists(pa)) begin
        g.access = 1;
        return g;
      end
      pte = mem_at(pa, t);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[60:54] != 0 || pte[62:61] == 2'd3) return g;
      if (pte[62:61] != 0 && !pbmte) return g;
      if (pte[1] || pte[3]) break;
      if (pte[7] || pte[6] || pte[4] || pte[63] || pte[62:61] != 0) return g;
      i = i - 1;
      if (i < 0) return g;
      a = pte[53:10];
    end
    ppn = pte[53:10];
    if (i > 0 && (ppn & ((44'd1 << (9 * i)) - 1)) != 0) return g;
    if (pte[63] && (i != 0 || ppn[3:0] != 4'b1000)) return g;
    if (!pte[6] || !pte[4]) return g;
    if (implicit && !pte[1]) return g;
    g.fault = 0;
    if (pte[63]) begin
      g.size = SZ_64K;
      ppn[3:0] = 0;
    end else begin
      g.size = i == 0 ? SZ_4K : i == 1 ? SZ_2M : i == 2 ? SZ_1G : SZ_512G;
      if (i > 0) ppn = ppn & ~((44'd1 << (9 * i)) - 1);
    end
    g.ppn = ppn;
    g.span = g.size;
    g.napot = pte[63];
    g.gperm = '{r: pte[1], w: pte[2], x: pte[3], d: pte[7]};
    g.pbmt = pte[62:61];
    g.hpa = (longint'(ppn) << 12) | (gpa & ((64'd1 << (12 + size_bits(g.size))) - 1));
    return g;
  endfunction

  static function automatic ist_size_e level_size(input int i);
    return i == 0 ? SZ_4K : i == 1 ? SZ_2M : i == 2 ? SZ_1G : SZ_512G;
  endfunction

  // Does a G-stage translation, or the fault at the level where its walk stopped, hold the
  // probe page
  static function automatic bit g_holds(input gres_t g, input longint unsigned gpa, input longint probe);
    int shift;
    if (probe < 0) return 0;
    shift = 12 + size_bits(g.span);
    return (gpa >> shift) == (longint'(probe) >> shift);
  endfunction

  static function automatic int size_bits(input ist_size_e s);
    case (s)
      SZ_64K: return 4;
      SZ_2M: return 9;
      SZ_1G: return 18;
      SZ_512G: return 27;
      default: return 0;
    endcase
  endfunction

  static function automatic ist_stage_e ctx_stage(input int c);
    if (!ctxs[c].virt) return STG_S;
    return ist_stage_of(1'b1, ctxs[c].satp, ctxs[c].hgatp);
  endfunction

  static function automatic model_t model_walk2(input longint unsigned va, input int c, input ist_req_attr_t attr,
                                         input bit check_perm, input longint t, input bit m_pbmte, input bit h_pbmte,
                                         input int start_level, input longint unsigned start_ppn,
                                         input longint probe);
    model_t m;
    gres_t g;
    ist_stage_e stage;
    int levels;
    int i;
    longint unsigned a;
    longint unsigned pte;
    longint unsigned gpa;
    bit glob;
    bit [43:0] ppn;
    bit is_store;
    stage = ctx_stage(c);
    m = '{default: 0};
    m.walk_fault = 1;
    m.fault = 1;
    m.cause = page_cause(attr.access);
    is_store = attr.access == ACC_STORE || attr.access == ACC_AMO;
    m.entry = '0;
    m.entry.vpn = va[49:12];
    m.entry.stage = stage;
    m.entry.vmid = ctxs[c].hgatp[57:44];
    m.entry.g_mode = stage != STG_VS && ctxs[c].hgatp[63:60] == 4'd9;
    if (stage == STG_G) begin
      // The guest VA is the GPA, and one too wide for the G stage reports no GPA
      if ((va >> (12 + 9 * g_levels(ctxs[c].hgatp) + 2)) != 0) begin
        m.cause = guest_cause(attr.access);
        return m;
      end
      gpa = va;
      m.entry.leaf_size = SZ_4K;
      m.entry.size = SZ_4K;
    end else begin
      if (ctxs[c].satp[63:60] != 4'd8 && ctxs[c].satp[63:60] != 4'd9) return m;
      levels = levels_of(ctxs[c].satp);
      if (sext_va(va, levels) != va) return m;
      m.entry.s_mode = levels == 4;
      m.entry.asid = ctxs[c].satp[59:44];
      a = ctxs[c].satp[43:0];
      i = levels - 1;
      glob = 0;
      // A walk from a walk-cache entry reads from that table on. It takes the G bits of the
      // tables above from the host pages that they were built on, and uses no G-stage
      // translation of those pages.
      if (start_level >= 0 && start_level < levels - 1) begin
        for (int j = levels - 1; j > start_level; j--) begin
          pte = mem_at(vs_host(c, (a << 12) + ((va >> (12 + 9 * j)) & 64'h1ff) * 8), t);
          glob |= pte[5];
          a = pte[53:10];
        end
        m.path_glob = glob;
        a = start_ppn;
        i = start_level;
      end
      forever begin
        longint unsigned pa;
        pa = (a << 12) + ((va >> (12 + 9 * i)) & 64'h1ff) * 8;
        g  = g_walk(pa, c, t, 1, attr.status.mxr, m_pbmte);
        if (ctxs[c].hgatp[63:60] != 4'd0 && g_holds(g, pa, probe)) m.g_probe_used = 1;
        if (g.touches_stall) m.touches_stall = 1;
        if (g.access) begin
          m.cause = access_cause(attr.access);
          return m;
        end
        if (g.fault) begin
          m.cause = guest_cause(attr.access);
          m.gpa = pa;
          m.implicit = 1;
          return m;
        end
        m.final_pte = g.hpa;
        if (g.pbmt != 0) m.entry.pbmt_g = 1;
        if (stall_page.exists(g.hpa >> 12)) m.touches_stall = 1;
        if (denied_page.exists(g.hpa >> 12) || slverr_addr.exists(g.hpa)) begin
          m.cause = access_cause(attr.access);
          return m;
        end
        pte = mem_at(g.hpa, t);
        if (!pte[0] || (!pte[1] && pte[2]) || pte[60:54] != 0 || pte[62:61] == 2'd3) return m;
        if (pte[62:61] != 0 && !h_pbmte) return m;
        if (pte[1] || pte[3]) break;
        if (pte[7] || pte[6] || pte[4] || pte[63] || pte[62:61] != 0) return m;
        glob |= pte[5];
        m.path_glob = glob;
        i = i - 1;
        if (i < 0) return m;
        a = pte[53:10];
      end
      ppn = pte[53:10];
      glob |= pte[5];
      if (i > 0 && (ppn & ((44'd1 << (9 * i)) - 1)) != 0) return m;
      if (pte[63] && (i != 0 || ppn[3:0] != 4'b1000)) return m;
      if (!pte[6]) return m;
      if (pte[63]) begin
        m.entry.leaf_size = SZ_64K;
        ppn[3:0] = 0;
      end else begin
        m.entry.leaf_size = i == 0 ? SZ_4K : i == 1 ? SZ_2M : i == 2 ? SZ_1G : SZ_512G;
        if (i > 0) ppn = ppn & ~((44'd1 << (9 * i)) - 1);
      end
      m.entry.glob = glob;
      m.entry.perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
      m.entry.pbmt = pte[62:61];
      m.entry.pbmt_first = pte[62:61] != 0;
      m.entry.size = m.entry.leaf_size;
      m.entry.napot = pte[63];
      m.entry.ppn = ppn;
      // VS-stage permission comes before the G-stage translation of the final GPA
      if (check_perm) begin
        bit ok;
        bit mxr;
        mxr = attr.status.mxr || attr.status.vmxr;
        if (attr.priv == PRIV_U) ok = pte[4];
        else if (pte[4]) ok = attr.access != ACC_FETCH && attr.status.vsum;
        else ok = 1;
        case (attr.access)
          ACC_FETCH, ACC_HLVX: ok &= pte[3];
          ACC_LOAD: ok &= pte[1] || (pte[3] && mxr);
          default: ok &= pte[2];
        endcase
        if (is_store && !pte[7]) ok = 0;
        if (!ok) begin
          m.walk_fault = 0;
          return m;
        end
      end
      gpa = ((longint'(ppn) << 12) & ~((64'd1 << (12 + size_bits(m.entry.leaf_size))) - 1)) |
          (va & ((64'd1 << (12 + size_bits(m.entry.leaf_size))) - 1));
      if (stage == STG_VS) begin
        m.walk_fault = 0;
        m.fault = 0;
        m.cause = 0;
        return m;
      end
    end

    // G stage of the final GPA
    m.cause = guest_cause(attr.access);
    m.gpa = gpa;
    m.leaf_gpa = gpa;
    g = g_walk(gpa, c, t, 0, 0, m_pbmte);
    if (ctxs[c].hgatp[63:60] != 4'd0 && g_holds(g, gpa, probe)) m.g_probe_used = 1;
    if (g.touches_stall) m.touches_stall = 1;
    if (g.access) begin
      m.cause = access_cause(attr.access);
      m.gpa = 0;
      return m;
    end
    if (g.fault) return m;
    m.walk_fault = 0;
    m.entry.gperm = g.gperm;
    if (g.pbmt != 0) m.entry.pbmt_g = 1;
    if (stage == STG_G) begin
      m.entry.leaf_size = g.size;
      m.entry.size = g.size;
      m.entry.napot = g.napot;
      m.entry.ppn = g.ppn;
      m.entry.pbmt = g.pbmt;
    end else begin
      ist_size_e eff;
      eff = g.size < m.entry.leaf_size ? g.size : m.entry.leaf_size;
      m.entry.size = eff;
      m.entry.napot = eff == SZ_64K;
      m.entry.ppn = (g.hpa >> 12) & ~((64'd1 << size_bits(eff)) - 1);
      if (m.entry.pbmt == 0) m.entry.pbmt = g.pbmt;
    end
    if (check_perm) begin
      bit ok;
      case (attr.access)
        ACC_FETCH, ACC_HLVX: ok = g.gperm.x;
        ACC_LOAD: ok = g.gperm.r || (g.gperm.x && attr.status.mxr);
        default: ok = g.gperm.w && g.gperm.d;
      endcase
      if (!ok) return m;
    end
    m.fault = 0;
    m.cause = 0;
    m.gpa = 0;
    return m;
  endfunction

  // A two-stage walk may start at a walk-cache table (start_level, start_ppn), and probe
  // names a guest physical address whose G-stage use the model reports
  static function automatic model_t model_ctx(input longint unsigned va, input int c, input ist_req_attr_t attr,
                                       input bit check_perm, input longint t, input int start_level = -1,
                                       input longint unsigned start_ppn = 0, input longint probe = -1);
    bit m_pbmte;
    bit h_pbmte;
    // An answer follows the request's own enables. A fill or a fence may come from a walk
    // of any request of the context.
    m_pbmte = check_perm ? attr.status.m_pbmte : ctxs[c].pbmte || pbmte_mix;
    h_pbmte = check_perm ? attr.status.h_pbmte : ctxs[c].h_pbmte || pbmte_mix;
    if (ctxs[c].virt) return model_walk2(va, c, attr, check_perm, t, m_pbmte, h_pbmte, start_level, start_ppn, probe);
    return model_walk(va, ctxs[c].satp, m_pbmte, attr, check_perm, t);
  endfunction

  // Page tables
  static function automatic longint unsigned alloc_table();
    return next_table++;
  endfunction

  static function automatic longint unsigned rand_leaf(input int level, input bit napot);
    longint unsigned pte;
    longint unsigned ppn;
    int perm;
    ppn = {$urandom, $urandom} & 64'h0000_0fff_ffff_ffff;
    if (level > 0) ppn = ppn & ~((64'd1 << (9 * level)) - 1);
    if (napot) ppn = (ppn & ~64'hf) | 64'h8;
    perm = $urandom % 5;
    pte  = 64'h1;
    case (perm)
      0: pte |= 64'h2;
      1: pte |= 64'h6;
      2: pte |= 64'h8;
      3: pte |= 64'ha;
      default: pte |= 64'he;
    endcase
    if ($urandom % 2) pte |= 64'h10;  // U
    if ($urandom % 16 == 0) pte |= 64'h20;  // G
    if ($urandom % 10 != 0) pte |= 64'h40;  // A
    if ($urandom % 10 < 7) pte |= 64'h80;  // D
    if ($urandom % 8 == 0) pte |= (64'd1 + $urandom % 2) << 61;
    if (pbmte_mix) begin
      if ($urandom % 3 == 0) pte |= 64'd1 << 61;
    end
    if (napot) pte |= 64'd1 << 63;
    pte |= ppn << 10;
    // Broken leaves
    if ($urandom % 100 < p_bad) begin
      case ($urandom % 7)
        0:       pte = pte & ~64'h2 | 64'h4;  // W without R
        1:       pte |= 64'd1 << (54 + $urandom % 7);  // reserved bit
        2:       pte |= 64'd3 << 61;  // PBMT 3
        3:       if (level > 0) pte |= 64'd1 << 10;  // misaligned superpage
        4:       pte |= 64'd1 << 63;  // N at a bad level or PPN
        5:       pte = pte & ~(64'hf << 10) | (64'd3 << 10) | (64'd1 << 63);
        default: pte &= ~64'h1;  // V clear
      endcase
    end
    return pte;
  endfunction

  static function automatic void map_page(input int c, input longint unsigned va, input int level, input bit napot);
    longint unsigned table_ppn;
    longint unsigned pa;
    longint unsigned pte;
    int levels;
    levels = levels_of(ctxs[c].satp);
    table_ppn = ctxs[c].satp[43:0];
    for (int i = levels - 1; i > level; i--) begin
      pa  = (table_ppn << 12) + ((va >> (12 + 9 * i)) & 64'h1ff) * 8;
      pte = mem_now(pa);
      if (!pte[0]) begin
        pte = (alloc_table() << 10) | 64'h1;
        if ($urandom % 32 == 0) pte |= 64'h20;
        if ($urandom % 100 < p_bad / 2) begin
          case ($urandom % 4)
            0: pte |= 64'h40;
            1: pte |= 64'h10;
            2: pte |= 64'd1 << 63;
            default: pte |= 64'd1 << 61;
          endcase
        end
        mem[pa] = pte;
      end else if (pte[1] || pte[3]) begin
        return;
      end
      table_ppn = pte[53:10];
    end
    pa = (table_ppn << 12) + ((va >> (12 + 9 * level)) & 64'h1ff) * 8;
    if (mem_now(pa) != 0) return;
    if (level == 0 && $urandom % 100 < p_bad / 2) begin
      mem[pa] = (alloc_table() << 10) | 64'h1;  // pointer at the last level
    end else if (napot) begin
      pte = rand_leaf(0, 1);
      for (int j = 0; j < 16; j++) begin
        mem[(pa&~64'h7f)+j*8] = pte;
      end
    end else begin
      pte = rand_leaf(level, 0);
      mem[pa] = pte;
      if (pte[0] && !pte[63]) begin
        leaf_addr.push_back(pa);
        leaf_ctx.push_back(c);
        leaf_va.push_back(va);
      end
    end
    mapped_va.push_back(va);
    mapped_ctx.push_back(c);
  endfunction

  static function automatic longint unsigned pick_index(input int i);
    int pool;
    pool = $urandom % 6;
    case (pool)
      0: return 0;
      1: return 1;
      2: return 64'h1ff;
      3: return 64'h100;
      default: return $urandom % 512;
    endcase
  endfunction

  static function automatic void build_tables();
    next_table = TABLE_BASE;
    for (int c = 0; c < NCTX; c++) begin
      bit sv48;
      longint unsigned asid;
      sv48 = ($urandom % 100) < sv48_pct;
      asid = (c == 1 && !global_mode) ? 5 : 5 + 2 * c;
      if (c == 1 && global_mode) asid = 6;
      ctxs[c].satp  = ({60'd0, sv48 ? 4'd9 : 4'd8} << 60) | (asid << 44) | alloc_table();
      ctxs[c].pbmte = (c % 3) != 2;
    end
    for (int c = 0; c < NCTX; c++) begin
      int levels;
      levels = levels_of(ctxs[c].satp);
      for (int n = 0; n < 48; n++) begin
        longint unsigned va;
        int level;
        bit napot;
        va = 0;
        for (int i = 0; i < levels; i++) va |= pick_index(i) << (12 + 9 * i);
        va = sext_va(va, levels);
        level = $urandom % 10 < 6 ? 0 : ($urandom % 10 < 6 ? 1 : ($urandom % levels == 0 ? levels - 1 : 2));
        if (level >= levels) level = levels - 1;
        napot = level == 0 && $urandom % 5 == 0;
        map_page(c, va, level, napot);
      end
    end
    // Error pages and addresses
    if (errors_on) begin
      for (int n = 0; n < 4; n++) begin
        longint unsigned t;
        t = TABLE_BASE + 1 + $urandom % (next_table - TABLE_BASE - 1);
        denied_page[t] = 1;
      end
      foreach (mem[a]) begin
        if ($urandom % 25 == 0) slverr_addr[a] = 1;
      end
    end
    if (stall_on) begin
      for (int n = 0; n < 3; n++) begin
        longint unsigned t;
        t = TABLE_BASE + NCTX + $urandom % (next_table - TABLE_BASE - NCTX);
        stall_page[t] = 1;
      end
    end
  endfunction

  static function automatic longint unsigned g_index(input longint unsigned gpa, input int i, input int levels);
    return (gpa >> (12 + 9 * i)) & (i == levels - 1 ? 64'h7ff : 64'h1ff);
  endfunction

  static function automatic void map_g(input int c, input longint unsigned gpa, input int level, input longint unsigned leaf);
    longint unsigned a;
    longint unsigned pa;
    longint unsigned pte;
    int levels;
    levels = g_levels(ctxs[c].hgatp);
    a = ctxs[c].hgatp[43:0] & ~64'h3;
    for (int i = levels - 1; i > level; i--) begin
      pa  = (a << 12) + g_index(gpa, i, levels) * 8;
      pte = mem_now(pa);
      if (!pte[0]) begin
        pte = (alloc_table() << 10) | 64'h1;
        mem[pa] = pte;
      end else if (pte[1] || pte[3]) begin
        return;
      end
      a = pte[53:10];
    end
    pa = (a << 12) + g_index(gpa, level, levels) * 8;
    if (mem_now(pa) != 0) return;
    if (leaf[63]) begin
      for (int j = 0; j < 16; j++) begin
        if (mem_now((pa & ~64'h7f) + j * 8) == 0) mem[(pa&~64'h7f)+j*8] = leaf;
      end
    end else begin
      mem[pa] = leaf;
    end
  endfunction

  static function automatic longint unsigned g_leaf_pte(input int c, input int level, input bit napot,
                                                 input longint unsigned host_ppn, input bit table_page);
    longint unsigned pte;
    longint unsigned ppn;
    ppn = host_ppn;
    if (level > 0) ppn = ppn & ~((64'd1 << (9 * level)) - 1);
    if (napot) ppn = (ppn & ~64'hf) | 64'h8;
    pte = 64'h51;  // V U A
    if (table_page) begin
      pte |= 64'h86;
      case ($urandom % 60)
        0: pte = pte & ~64'h6 | 64'h8;  // execute only
        1: pte &= ~64'h10;  // U clear
        2: pte &= ~64'h40;  // A clear
        default: ;
      endcase
      if (pbmte_mix) begin
        if ($urandom % 4 == 0) pte |= 64'd2 << 61;
      end
    end else begin
      case ($urandom % 5)
        0: pte |= 64'h2;
        1: pte |= 64'h6;
        2: pte |= 64'h8;
        3: pte |= 64'ha;
        default: pte |= 64'he;
      endcase
      if ($urandom % 10 < 7) pte |= 64'h80;
      if ($urandom % 25 == 0) pte &= ~64'h10;
      if ($urandom % 25 == 0) pte &= ~64'h40;
      if ($urandom % 8 == 0) pte |= (64'd1 + $urandom % 2) << 61;
      if (pbmte_mix) begin
        if ($urandom % 3 == 0) pte |= 64'd1 << 61;
      end
      if ($urandom % 100 < p_bad / 2) pte |= 64'd1 << (54 + $urandom % 7);
    end
    if (napot) pte |= 64'd1 << 63;
    return pte | (ppn << 10);
  endfunction

  // A new VS table: a guest page mapped by the G stage onto a new host page
  static function automatic longint unsigned new_vs_table(input int c);
    longint unsigned gpage;
    longint unsigned hpage;
    hpage = alloc_table();
    if (ctxs[c].hgatp[63:60] == 4'd0) return hpage;
    gpage = next_gpage[c]++;
    guest_host[(longint'(c) << 40)|gpage] = hpage;
    map_g(c, gpage << 12, 0, g_leaf_pte(c, 0, 0, hpage, 1));
    return gpage;
  endfunction

  static function automatic longint unsigned vs_host(input int c, input longint unsigned gpa);
    if (ctxs[c].hgatp[63:60] == 4'd0) return gpa;
    return (guest_host[(longint'(c)<<40)|(gpa>>12)] << 12) | (gpa & 64'hfff);
  endfunction

  static function automatic void map_page2(input int c, input longint unsigned va, input int level, input bit napot);
    longint unsigned table_page;
    longint unsigned ha;
    longint unsigned pte;
    longint unsigned gppn;
    int levels;
    int glevel;
    ist_stage_e stage;
    stage = ctx_stage(c);
    glevel = $urandom % 10 < 5 ? 0 : ($urandom % 3 == 0 ? 2 : 1);
    if (stage == STG_G) begin
      map_g(c, va, glevel, g_leaf_pte(c, glevel, glevel == 0 && $urandom % 5 == 0, {$urandom, $urandom} & 64'hff_ffff_ffff,
                                      0));
      mapped_va.push_back(va);
      mapped_ctx.push_back(c);
      return;
    end
    levels = levels_of(ctxs[c].satp);
    table_page = ctxs[c].satp[43:0];
    for (int i = levels - 1; i > level; i--) begin
      ha  = vs_host(c, (table_page << 12) + ((va >> (12 + 9 * i)) & 64'h1ff) * 8);
      pte = mem_now(ha);
      if (!pte[0]) begin
        pte = (new_vs_table(c) << 10) | 64'h1;
        if ($urandom % 32 == 0) pte |= 64'h20;
        mem[ha] = pte;
      end else if (pte[1] || pte[3]) begin
        return;
      end
      table_page = pte[53:10];
    end
    ha = vs_host(c, (table_page << 12) + ((va >> (12 + 9 * level)) & 64'h1ff) * 8);
    if (mem_now(ha) != 0) return;
    if (stage == STG_VS) begin
      pte = rand_leaf(level, napot);
    end else begin
      gppn = 64'h40000 + $urandom % 64'h40000;
      pte  = rand_leaf(level, napot) & ~(64'hfff_ffff_ffff << 10);
      if (level > 0) gppn = gppn & ~((64'd1 << (9 * level)) - 1);
      if (napot) gppn = (gppn & ~64'hf) | 64'h8;
      pte |= gppn << 10;
      if ($urandom % 12 != 0)
        map_g(c, gppn << 12, glevel, g_leaf_pte(c, glevel, glevel == 0 && $urandom % 5 == 0,
                                                {$urandom, $urandom} & 64'hff_ffff_ffff, 0));
    end
    if (napot) begin
      for (int j = 0; j < 16; j++) mem[(ha&~64'h7f)+j*8] = pte;
    end else begin
      mem[ha] = pte;
      if (pte[0]) begin
        leaf_addr.push_back(ha);
        leaf_ctx.push_back(c);
        leaf_va.push_back(va);
      end
    end
    mapped_va.push_back(va);
    mapped_ctx.push_back(c);
  endfunction

  static function automatic void build_nested();
    next_table = TABLE_BASE;
    for (int c = 0; c < NCTX; c++) begin
      int kind;
      bit sv48;
      bit gx48;
      longint unsigned root;
      kind = c % 6;
      sv48 = kind == 1 || (kind == 2 && $urandom % 2) || (kind == 4);
      gx48 = kind == 1 || (kind == 2 && !sv48) || (kind == 3 && $urandom % 2);
      ctxs[c].virt = kind != 5;
      ctxs[c].pbmte = $urandom % 4 != 0;
      ctxs[c].h_pbmte = $urandom % 4 != 0;
      ctxs[c].mxr = $urandom % 2;
      ctxs[c].hgatp = 0;
      next_gpage[c] = 64'h100;
      if (kind != 4 && kind != 5) begin
        next_table = (next_table + 3) & ~64'h3;
        root = next_table;
        next_table += 4;
        ctxs[c].hgatp = ({60'd0, gx48 ? 4'd9 : 4'd8} << 60) | (longint'(3 + c) << 44) | root | ($urandom % 4);
      end else if (kind == 4) begin
        ctxs[c].hgatp = longint'(3 + c) << 44;
      end
      if (kind == 3) ctxs[c].satp = 0;
      else begin
        root = new_vs_table(c);
        ctxs[c].satp = ({60'd0, sv48 ? 4'd9 : 4'd8} << 60) | (longint'(5 + 2 * c) << 44) | root;
      end
    end
    for (int c = 0; c < NCTX; c++) begin
      ist_stage_e stage;
      stage = ctx_stage(c);
      for (int n = 0; n < 48; n++) begin
        longint unsigned va;
        int level;
        int levels;
        bit napot;
        va = 0;
        if (stage == STG_G) begin
          levels = g_levels(ctxs[c].hgatp);
          for (int i = 0; i < levels - 1; i++) va |= pick_index(i) << (12 + 9 * i);
          va |= longint'($urandom % 2048) << (12 + 9 * (levels - 1));
          map_page2(c, va, 0, 0);
        end else begin
          levels = levels_of(ctxs[c].satp);
          for (int i = 0; i < levels; i++) va |= pick_index(i) << (12 + 9 * i);
          va = sext_va(va, levels);
          level = $urandom % 10 < 6 ? 0 : ($urandom % 10 < 7 ? 1 : 2);
          napot = level == 0 && $urandom % 5 == 0;
          if (stage == STG_S) map_page(c, va, level, napot);
          else map_page2(c, va, level, napot);
        end
      end
    end
    if (errors_on) begin
      for (int n = 0; n < 4; n++) denied_page[TABLE_BASE+1+$urandom%(next_table-TABLE_BASE-1)] = 1;
      foreach (mem[a]) if ($urandom % 40 == 0) slverr_addr[a] = 1;
    end
  endfunction

  // Is an entry one that a context could have produced
  static function automatic bit ctx_fits_entry(input int c, input ist_entry_t e);
    ist_stage_e st;
    st = ctx_stage(c);
    if (st != e.stage) return 0;
    if (st != STG_G && (ctxs[c].satp[59:44] != e.asid || (ctxs[c].satp[63:60] == 4'd9) != e.s_mode)) return 0;
    if (st != STG_S && ctxs[c].hgatp[57:44] != e.vmid) return 0;
    if ((st == STG_G || st == STG_VSG) && (ctxs[c].hgatp[63:60] == 4'd9) != e.g_mode) return 0;
    return 1;
  endfunction

  static function automatic longint unsigned ctx_va(input int c, input logic [VPN_W-1:0] vpn);
    if (ctx_stage(c) == STG_G) return {26'd0, vpn, 12'd0};
    return sext_va({26'd0, vpn, 12'd0}, levels_of(ctxs[c].satp));
  endfunction

  static function automatic ist_gpa_result_t gpa_lookup_model(input ist_wcg_lookup_t l);
    ist_gpa_result_t r;
    r = '0;
    r.walk = l.walk;
    if (!wc_on) return r;
    foreach (gpa_store[i]) begin
      ist_gpa_fill_t f;
      f = gpa_store[i];
      if (f.vmid != l.vmid || f.g_mode != l.g_mode || (!global_mode && f.core != l.core)) continue;
      if (((f.gvpn ^ l.gvpn) & ist_size_mask(f.size)) != 0) continue;
      r.hit = 1;
      r.ppn = f.ppn;
      r.size = f.size;
      r.napot = f.napot;
      r.gperm = f.gperm;
      r.pbmt = f.pbmt;
      gpa_hits++;
    end
    return r;
  endfunction

  static function automatic ist_wc_result_t wcg_lookup_model(input ist_wcg_lookup_t l);
    ist_wc_result_t r;
    r = '0;
    r.walk  = l.walk;
    r.level = 2'd3;
    if (!wc_on) return r;
    foreach (wcg_store[i]) begin
      ist_wcg_fill_t f;
      int shift;
      f = wcg_store[i];
      shift = 9 * (int'(f.level) + 1);
      if (f.vmid != l.vmid || f.g_mode != l.g_mode || (!global_mode && f.core != l.core)) continue;
      if ((l.gvpn >> shift) != (f.gvpn >> shift)) continue;
      if (!r.hit || f.level < r.level) begin
        r.hit   = 1;
        r.level = f.level;
        r.ppn   = f.ppn;
      end
    end
    if (r.hit) wcg_hits++;
    return r;
  endfunction

  // A leaf read before a change of memory may still be filled until the fence that follows
  // the change starts, so the G stage is taken as it stands and as it stood before each
  // change since the latest fence start
  static function automatic void check_gpa_fill(input ist_gpa_fill_t f);
    bit ok;
    longint times[$];
    ok = 0;
    times.push_back(cycle);
    foreach (changes[i])
      if (fence_log.size() == 0 || changes[i].t > fence_log[$].t) times.push_back(changes[i].t - 1);
    for (int c = 0; c < NCTX; c++) begin
      if (!ctxs[c].virt || ctxs[c].hgatp[63:60] == 0 || ctxs[c].hgatp[57:44] != f.vmid) continue;
      if ((ctxs[c].hgatp[63:60] == 4'd9) != f.g_mode || !ctx_used_by(c, int'(f.core))) continue;
      foreach (times[i]) begin
        gres_t g;
        g = g_walk({6'd0, f.gvpn, 12'd0}, c, times[i], 0, 0, ctxs[c].pbmte || pbmte_mix);
        if (!g.fault && !g.access && g.ppn == f.ppn && g.size == f.size && g.napot == f.napot &&
            g.gperm == f.gperm && g.pbmt == f.pbmt)
          ok = 1;
      end
    end
    if (!ok) fail($sformatf("GPA cache fill gvpn %h ppn %h size %0d does not match the G stage", f.gvpn, f.ppn, f.size), "gpa_fill_mismatch");
    checks++;
  endfunction

  static function automatic void check_wcg_fill(input ist_wcg_fill_t f);
    bit ok;
    ok = 0;
    for (int c = 0; c < NCTX; c++) begin
      longint unsigned a;
      longint unsigned gpa;
      int levels;
      if (!ctxs[c].virt || ctxs[c].hgatp[63:60] == 0 || ctxs[c].hgatp[57:44] != f.vmid) continue;
      if ((ctxs[c].hgatp[63:60] == 4'd9) != f.g_mode || !ctx_used_by(c, int'(f.core))) continue;
      levels = g_levels(ctxs[c].hgatp);
      gpa = {6'd0, f.gvpn, 12'd0};
      a = ctxs[c].hgatp[43:0] & ~64'h3;
      for (int i = levels - 1; i > int'(f.level); i--) a = mem_now((a << 12) + g_index(gpa, i, levels) * 8) >> 10 & 64'hfff_ffff_ffff;
      if (a == f.ppn) ok = 1;
    end
    if (!ok) fail($sformatf("G-stage cache fill gvpn %h level %0d ppn %h is not a G-stage table", f.gvpn, f.level, f.ppn), "g_fill_not_table");
    checks++;
  endfunction

  // Every port answers the context read in the same cycle
  static function automatic void drive_ctx();
    for (int p = 0; p < NP; p++) begin
      ctx[p] = '0;
      ctx[p].va = slot[p*MQ+int'(ctx_mq)].va;
      ctx[p].satp = ctxs[slot[p*MQ+int'(ctx_mq)].ctx_id].satp;
      ctx[p].vsatp = ctxs[slot[p*MQ+int'(ctx_mq)].ctx_id].virt ? ctxs[slot[p*MQ+int'(ctx_mq)].ctx_id].satp : 64'h0;
      ctx[p].hgatp = ctxs[slot[p*MQ+int'(ctx_mq)].ctx_id].hgatp;
    end
  endfunction

  static function automatic ist_probe_t make_probe(input int s);
    ist_probe_t p;
    longint unsigned satp;
    p = '0;
    satp = ctxs[slot[s].ctx_id].satp;
    p.port = PORT_W'(s / MQ);
    p.mq = MQ_W'(s % MQ);
    p.key.vpn = slot[s].va[49:12];
    p.key.stage = ctx_stage(slot[s].ctx_id);
    p.key.s_mode = satp[63:60] == 4'd9;
    p.key.g_mode = ctxs[slot[s].ctx_id].hgatp[63:60] == 4'd9;
    p.key.asid = satp[59:44];
    p.key.vmid = ctxs[slot[s].ctx_id].hgatp[57:44];
    p.key.core = CORE_W'(s / MQ);
    p.attr = slot[s].attr;
    return p;
  endfunction

  static function automatic void new_request(input int s);
    int port;
    int which;
    int pick;
    port = s / MQ;
    which = $urandom % 2;
    slot[s].ctx_id = ctx_of_port(port, which);
    pick = $urandom % 100;
    if (pick < p_hot) begin
      int h;
      h = $urandom % 4;
      if (ctx_used_by(hot_ctx[h], port)) begin
        slot[s].ctx_id = hot_ctx[h];
        slot[s].va = hot_va[h] | ($urandom % 4096);
      end else begin
        pick = 100;
      end
    end
    if (pick >= p_hot) begin
      int k;
      int tries;
      tries = 0;
      do begin
        k = $urandom % mapped_va.size();
        tries++;
      end while (!ctx_used_by(
          mapped_ctx[k], port
      ) && tries < 50);
      if (ctx_used_by(mapped_ctx[k], port)) begin
        slot[s].ctx_id = mapped_ctx[k];
        slot[s].va = mapped_va[k];
      end
      // Another page of a superpage, a neighbour, or a non-canonical address
      case ($urandom % 10)
        0: slot[s].va = slot[s].va + (longint'($urandom % 512) << 12);
        1: slot[s].va = slot[s].va + (longint'($urandom % 4) << 21);
        2: slot[s].va = slot[s].va ^ (64'd1 << (40 + $urandom % 20));
        default: ;
      endcase
      slot[s].va = slot[s].va | ($urandom % 4096);
    end
    slot[s].attr = '0;
    case ($urandom % 9)
      0, 1: slot[s].attr.access = ACC_FETCH;
      2, 3, 4: slot[s].attr.access = ACC_LOAD;
      5, 6: slot[s].attr.access = ACC_STORE;
      7: slot[s].attr.access = ACC_AMO;
      default: slot[s].attr.access = ACC_HLVX;
    endcase
    slot[s].attr.priv = $urandom % 2 ? PRIV_U : PRIV_S;
    slot[s].attr.status.sum = $urandom % 2;
    slot[s].attr.status.mxr = $urandom % 2;
    slot[s].attr.status.m_pbmte = ctxs[slot[s].ctx_id].pbmte;
    if (ctxs[slot[s].ctx_id].virt) begin
      slot[s].attr.virt = 1;
      slot[s].attr.status.mxr = ctxs[slot[s].ctx_id].mxr;
      slot[s].attr.status.vsum = $urandom % 2;
      slot[s].attr.status.vmxr = $urandom % 2;
      slot[s].attr.status.h_pbmte = ctxs[slot[s].ctx_id].h_pbmte;
    end
    // henvcfg.PBMTE reads as zero while menvcfg.PBMTE is clear
    if (pbmte_mix) begin
      slot[s].attr.status.m_pbmte = $urandom % 2;
      slot[s].attr.status.h_pbmte = slot[s].attr.virt && slot[s].attr.status.m_pbmte && ($urandom % 2);
    end
    slot[s].busy = 1;
    slot_overdue[s] = 0;
    slot[s].in_walker = 0;
    slot[s].reissue = 1;
    slot[s].t_first = -1;
    slot[s].t_req = -1;
    slot[s].dropped = 0;
    slot[s].ever_covered = 0;
    slot[s].t_ready = cycle;
    slot[s].retries = 0;
    slot[s].covers = 0;
    slot[s].drops = 0;
    slot[s].t_cover = -1;
    issued++;
  endfunction

  // A request of a directed test, as a supervisor access with SUM set
  static function automatic ist_req_attr_t plan_attr(input int c, input ist_access_e access);
    ist_req_attr_t attr;
    attr = '0;
    attr.access = access;
    attr.priv = PRIV_S;
    attr.status.sum = 1;
    attr.status.m_pbmte = ctxs[c].pbmte;
    if (ctxs[c].virt) begin
      attr.virt = 1;
      attr.status.mxr = ctxs[c].mxr;
      attr.status.vsum = 1;
      attr.status.h_pbmte = ctxs[c].h_pbmte;
    end
    return attr;
  endfunction

  static function automatic void plan_request(input plan_t p);
    int s;
    s = p.slot;
    slot[s] = '{default: 0};
    slot[s].ctx_id = p.ctx;
    slot[s].va = p.va;
    slot[s].attr = plan_attr(p.ctx, p.access);
    slot[s].busy = 1;
    slot_overdue[s] = 0;
    slot[s].reissue = 1;
    slot[s].t_first = -1;
    slot[s].t_req = -1;
    slot[s].t_ready = cycle;
    slot[s].t_cover = -1;
    issued++;
  endfunction

  // A load of context 0 (VMID 3) that translates, whose final GPA has a G-stage leaf of its
  // own with U and A set. Clearing U there must give a guest-page fault on that GPA.
  static function automatic bit pick_g_target();
    ist_req_attr_t attr;
    attr = '0;
    attr.access = ACC_LOAD;
    attr.priv = PRIV_S;
    attr.status.sum = 1;
    attr.status.vsum = 1;
    attr.status.mxr = ctxs[0].mxr;
    foreach (mapped_va[k]) begin
      model_t m;
      model_t cleared;
      longint unsigned a;
      longint unsigned pte;
      if (mapped_ctx[k] != 0) continue;
      m = model_ctx(mapped_va[k], 0, attr, 1, 0);
      if (m.fault) continue;
      a = g_leaf_addr(0, m.leaf_gpa);
      pte = mem_now(a);
      if (!pte[4] || !pte[6] || pte[63]) continue;
      mem[a] = pte & ~64'h10;
      cleared = model_ctx(mapped_va[k], 0, attr, 1, 0);
      mem[a] = pte;
      if (!cleared.fault || cleared.cause != guest_cause(ACC_LOAD) || cleared.implicit ||
          (cleared.gpa >> 12) != (m.leaf_gpa >> 12))
        continue;
      g_target_va = mapped_va[k];
      g_target_gpa = m.leaf_gpa;
      g_target_pte = a;
      return 1;
    end
    return 0;
  endfunction

  // A load of context 0 (VMID 3) that translates through a pointer in its VS root table,
  // and a copy of that table on a new host page in which the pointer is invalid. Moving the
  // root page's G-stage leaf to the copy must turn the load into a page fault at the root.
  static function automatic bit pick_g_table();
    ist_req_attr_t attr;
    gres_t g;
    longint unsigned root_gpa;
    longint unsigned root_host;
    longint unsigned copy;
    longint unsigned saved;
    int levels;
    attr = plan_attr(0, ACC_LOAD);
    levels = levels_of(ctxs[0].satp);
    root_gpa = {ctxs[0].satp[43:0], 12'h000};
    root_host = vs_host(0, root_gpa);
    g = g_walk(root_gpa, 0, 0, 1, 0, ctxs[0].pbmte);
    if (g.fault || g.access || g.size != SZ_4K) return 0;
    g_table_leaf = g_leaf_addr(0, root_gpa);
    saved = mem_now(g_table_leaf);

    // Copy of the root table
    copy = alloc_table();
    for (int i = 0; i < 512; i++) begin
      if (mem.exists(root_host + i * 8)) mem[(copy<<12)+i*8] = mem[root_host+i*8];
    end
    g_table_moved = (saved & ~(64'hfff_ffff_ffff << 10)) | (copy << 10);

    foreach (mapped_va[k]) begin
      model_t m;
      model_t moved;
      longint unsigned index;
      longint unsigned pte;
      if (mapped_ctx[k] != 0) continue;
      m = model_ctx(mapped_va[k], 0, attr, 1, 0);
      if (m.fault) continue;
      index = (mapped_va[k] >> (12 + 9 * (levels - 1))) & 64'h1ff;
      pte = mem_now(root_host + index * 8);
      if (!pte[0] || pte[1] || pte[3]) continue;

      mem[(copy<<12)+index*8] = pte & ~64'h1;
      mem[g_table_leaf] = g_table_moved;
      moved = model_ctx(mapped_va[k], 0, attr, 1, 0);
      mem[g_table_leaf] = saved;
      if (!moved.fault || moved.cause != page_cause(ACC_LOAD) || moved.implicit) begin
        mem[(copy<<12)+index*8] = pte;
        continue;
      end
      g_target_va = mapped_va[k];
      g_table_read = vs_host(0, (longint'(pte[53:10]) << 12) + ((mapped_va[k] >> (12 + 9 * (levels - 2))) & 64'h1ff) * 8);
      return 1;
    end
    return 0;
  endfunction

  // HFENCE.GVMA broadcast of VMID 3 for one guest physical page
  static task automatic g_target_fence(input longint unsigned gpa);
    fence_rec_t f;
    f.t = cycle;
    f.op = '0;
    f.op.kind = FK_GVMA;
    f.op.broadcast = 1;
    f.op.has_vmid = 1;
    f.op.vmid = ctxs[0].hgatp[57:44];
    f.op.has_addr = 1;
    f.va = gpa & ~64'hfff;
    f.op.vpn = f.va[49:12];
    broadcasts++;
    fence_log.push_back(f);
    fence_start <= 1'b1;
    fence_op <= f.op;
    fence_active = 1;
    fence_t_start = cycle;
    fences++;
  endtask

  // A walk that has decided a fault on a G-stage PTE and waits to answer
  static function automatic bit g_fault_waiting();
    for (int w = 0; w < NW; w++) begin
      if (dut.u_step.walk_r[w].decided && dut.u_step.walk_r[w].gphase && !dut.u_step.walk_r[w].g_known &&
          (dut.u_step.walk_r[w].state == ist_walker_pkg::WS_ANSWER))
        return 1;
    end
    return 0;
  endfunction

  // Directed requests: count and rotate tests use first-stage contexts, the G-stage test
  // nested ones. Each request takes its own slot and page.
  static function automatic void plan_scenario();
    int n;
    int next_slot;
    longint unsigned used_page[$];
    next_slot = 0;
    n = 0;
    if (directed == 1) begin
      // Six pages with a leaf and six with none, all of one context
      stream_ctx = 0;
      for (int tries = 0; tries < 20000 && n < 12; tries++) begin
        longint unsigned va;
        model_t m;
        ist_req_attr_t attr;
        bit dup;
        attr = '0;
        if (n < 6) begin
          int k;
          k = $urandom % mapped_va.size();
          if (mapped_ctx[k] != stream_ctx) continue;
          va = mapped_va[k];
        end else begin
          va = 0;
          for (int i = 0; i < levels_of(ctxs[stream_ctx].satp); i++) va |= longint'($urandom % 512) << (12 + 9 * i);
          va = sext_va(va, levels_of(ctxs[stream_ctx].satp));
        end
        m = model_ctx(va, stream_ctx, attr, 0, 0);
        if ((n < 6) == m.walk_fault) continue;
        dup = 0;
        foreach (used_page[i]) if (used_page[i] == (va >> 12)) dup = 1;
        if (dup) continue;
        used_page.push_back(va >> 12);
        plan.push_back('{t: 100 + n, slot: next_slot, ctx: stream_ctx, va: va, access: ACC_LOAD});
        next_slot += MQ + 1;
        n++;
      end
    end else if (directed == 2) begin
      // Twenty requests of context 0 on pages of their own, then four of context 1
      for (int c = 0; c < 2; c++) begin
        int want;
        want = c == 0 ? 20 : 4;
        for (int k = 0; k < mapped_va.size() && want > 0; k++) begin
          bit dup;
          if (mapped_ctx[k] != c) continue;
          dup = 0;
          foreach (used_page[i]) if (used_page[i] == (mapped_va[k] >> 12)) dup = 1;
          if (dup) continue;
          used_page.push_back(mapped_va[k] >> 12);
          plan.push_back('{t: c == 0 ? 100 + n : 160 + n, slot: next_slot % SLOTS, ctx: c, va: mapped_va[k],
                           access: ACC_LOAD});
          next_slot += 5;
          n++;
          want--;
        end
      end
    end else if (directed == 6) begin
      if (!pick_g_table()) begin
        $display("no target page for %s", test_name);
        $finish;
      end
      plan.push_back('{t: 100, slot: 0, ctx: 0, va: g_target_va, access: ACC_LOAD});
    end else if (directed >= 4) begin
      // The fault test sends four misses of context 1 (VMID 4), and the target once their
      // answers fill the answer queue. The lookup test sends the target twice, the second
      // time after the first answer and the change of its G-stage leaf.
      if (!pick_g_target()) begin
        $display("no target page for %s", test_name);
        $finish;
      end
      if (directed == 4) begin
        mem[g_target_pte] = mem_now(g_target_pte) & ~64'h10;
        for (int k = 0; k < mapped_va.size() && n < 4; k++) begin
          if (mapped_ctx[k] != 1) continue;
          plan.push_back('{t: 100 + n, slot: n * (MQ + 1), ctx: 1, va: mapped_va[k], access: ACC_LOAD});
          n++;
        end
      end else begin
        plan.push_back('{t: 100, slot: 0, ctx: 0, va: g_target_va, access: ACC_LOAD});
      end
      plan.push_back('{t: 64'h7fff_ffff, slot: SLOTS - 1, ctx: 0, va: g_target_va, access: ACC_LOAD});
    end else begin
      // Misses of nested contexts 0 and 1 (VMIDs 3 and 4), one every 150 cycles. Every other
      // one is a load that translates in the tables as built, so that some answers carry
      // entries even when most pages of a context fault.
      for (int c = 0; c < 2; c++) begin
        int want;
        longint unsigned good[$];
        longint unsigned other[$];
        want = c == 0 ? 24 : 8;
        for (int k = 0; k < mapped_va.size(); k++) begin
          bit dup;
          model_t m;
          if (mapped_ctx[k] != c) continue;
          dup = 0;
          foreach (used_page[i]) if (used_page[i] == (mapped_va[k] >> 12)) dup = 1;
          if (dup) continue;
          used_page.push_back(mapped_va[k] >> 12);
          m = model_ctx(mapped_va[k], c, plan_attr(c, ACC_LOAD), 1, 0);
          if (m.fault) other.push_back(mapped_va[k]);
          else good.push_back(mapped_va[k]);
        end
        for (int j = 0; j < want && good.size() + other.size() > 0; j++) begin
          longint unsigned va;
          if (other.size() == 0 || (j % 2 == 0 && good.size() > 0)) va = good.pop_front();
          else va = other.pop_front();
          plan.push_back('{t: 100 + 150 * n, slot: next_slot % SLOTS, ctx: c, va: va, access: ACC_LOAD});
          next_slot += 3;
          n++;
        end
      end
    end
    n_requests = plan.size();
  endfunction

  // Next broadcast of a directed stream. The count test first sends one broadcast that
  // covers every walk and then broadcasts of pages that no request uses. The rotate test
  // covers every walk of context 0 with each broadcast. The G-stage test unmaps guest
  // pages of VMID 3 far above every GPA that its tables and leaves use.
  static function automatic fence_rec_t stream_fence();
    fence_rec_t f;
    f.t = cycle;
    f.op = '0;
    f.op.broadcast = 1;
    f.op.core = CORE_W'($urandom % NP);
    f.va = 0;
    if (directed == 1 && !cover_sent) begin
      f.op.kind = FK_VMA;
      cover_sent = 1;
    end else if (directed == 1) begin
      bit clash;
      do begin
        f.va = sext_va(64'h5a_0000_0000 ^ (longint'($urandom % 64'h800000) << 12), levels_of(ctxs[stream_ctx].satp));
        f.op.kind = FK_VMA;
        f.op.has_addr = 1;
        f.op.vpn = f.va[49:12];
        f.op.has_asid = $urandom % 2;
        f.op.asid = ctxs[stream_ctx].satp[59:44];
        clash = 0;
        for (int q = 0; q < SLOTS; q++) if (slot[q].busy && fence_covers(f, slot[q].va, slot[q].ctx_id)) clash = 1;
      end while (clash);
    end else if (directed == 2) begin
      f.op.kind = FK_VMA;
      f.op.has_asid = 1;
      f.op.asid = ctxs[0].satp[59:44];
    end else begin
      f.op.kind = FK_GVMA;
      f.op.has_vmid = 1;
      f.op.vmid = ctxs[0].hgatp[57:44];
      f.op.has_addr = 1;
      f.va = 64'h10_0000_0000 | (longint'($urandom % 64'h40000) << 12);
      // After a change of the G-stage leaf that maps the VS root table, the command
      // names the root table page, which every walk of VMID 3 has used
      if (g_change_made) begin
        f.va = {ctxs[0].satp[43:0], 12'h000};
        g_change_made = 0;
        g_covers++;
      end
      f.op.vpn = f.va[49:12];
    end
    return f;
  endfunction

  // Address of the G-stage leaf PTE that maps a GPA
  static function automatic longint unsigned g_leaf_addr(input int c, input longint unsigned gpa);
    longint unsigned a;
    longint unsigned pa;
    longint unsigned pte;
    int levels;
    levels = g_levels(ctxs[c].hgatp);
    a = ctxs[c].hgatp[43:0] & ~64'h3;
    pa = 0;
    for (int i = levels - 1; i >= 0; i--) begin
      pa  = (a << 12) + g_index(gpa, i, levels) * 8;
      pte = mem_now(pa);
      if (!pte[0] || pte[1] || pte[3]) break;
      a = pte[53:10];
    end
    return pa;
  endfunction

  // Does a fence cover the translation of va by a walk from the root or from a walk-cache
  // table (start_level, start_ppn)
  static function automatic bit fence_covers(input fence_rec_t f, input longint unsigned va, input int c,
                                      input int start_level = -1, input longint unsigned start_ppn = 0);
    model_t m;
    model_t mf;
    ist_req_attr_t attr;
    ist_stage_e st;
    attr = '0;
    if (ctxs[c].virt) attr.status.mxr = ctxs[c].mxr;
    st = ctx_stage(c);
    case (f.op.kind)
      FK_VVMA: if (!(st == STG_VS || st == STG_VSG) || (f.op.has_vmid && f.op.vmid != ctxs[c].hgatp[57:44])) return 0;
      FK_GVMA: begin
        if (!(st == STG_G || st == STG_VSG) || (f.op.has_vmid && f.op.vmid != ctxs[c].hgatp[57:44])) return 0;
        if (!f.op.has_addr) return 1;
        // With an address, only through the G-stage translations that the walk uses from
        // its start, as memory stood at the command
        m = model_ctx(va, c, attr, 0, f.t, start_level, start_ppn, longint'(f.va));
        return m.g_probe_used;
      end
      default: if (st != STG_S) return 0;
    endcase
    m = model_ctx(va, c, attr, 0, cycle);
    // A walk that has read a global table is global even if its leaf now faults, as in the
    // walker, which passes over it on an ASID fence. So is a global VS leaf whose final GPA
    // has no G-stage translation.
    if (f.op.has_asid && (f.op.asid != ctxs[c].satp[59:44] || m.entry.glob || m.path_glob)) return 0;

    // Nor does an ASID fence cover a global leaf that the change ahead of it made invalid,
    // because the old translation is global and may still be answered
    if (f.op.has_asid) begin
      model_t earlier;
      longint t_change;
      t_change = f.t;
      for (int i = changes.size() - 1; i >= 0; i--) begin
        if (changes[i].t <= f.t) begin
          t_change = changes[i].t - 1;
          break;
        end
      end
      earlier = model_ctx(va, c, attr, 0, t_change);
      if (earlier.entry.glob || earlier.path_glob) return 0;
    end

    // An address that is not canonical in the context's mode names no page of it, and
    // the fence compares address bits 49:12, so it removes none of its translations
    if (f.op.has_addr && st == STG_S && sext_va(f.va, levels_of(ctxs[c].satp)) != f.va) return 0;
    if (f.op.has_addr) begin
      mf = model_ctx(sext_va(f.va, levels_of(ctxs[c].satp)), c, attr, 0, cycle);
      return mf.final_pte == m.final_pte;
    end
    return 1;
  endfunction

  // The ports hold no GPA, so a FORM 2 command marks every two-stage miss of its VMID
  static function automatic bit port_marks(input fence_rec_t f, input longint unsigned va, input int c);
    ist_stage_e st;
    st = ctx_stage(c);
    if (f.op.kind == FK_GVMA)
      return (st == STG_G || st == STG_VSG) && !(f.op.has_vmid && f.op.vmid != ctxs[c].hgatp[57:44]);
    return fence_covers(f, va, c);
  endfunction

  // Candidate times: the last covering fence start before t_req, then every later change
  static function automatic void candidate_times(input longint unsigned va, input int c, input longint t_req,
                                          input longint t_now, ref longint times[$], input int start_level = -1,
                                          input longint unsigned start_ppn = 0);
    longint lower;
    lower = 0;
    for (int i = fence_log.size() - 1; i >= 0; i--) begin
      if (fence_log[i].t <= t_req && fence_covers(fence_log[i], va, c, start_level, start_ppn)) begin
        lower = fence_log[i].t;
        break;
      end
    end
    times.delete();
    times.push_back(lower);
    foreach (changes[i]) begin
      if (changes[i].t > lower && changes[i].t <= t_now) times.push_back(changes[i].t);
    end
  endfunction

  static function automatic bit entry_equal(input ist_entry_t got, input ist_entry_t exp, input int port,
                                     input bit exact_glob);
    if (got.vpn != exp.vpn || got.ppn != exp.ppn || got.size != exp.size ||
        got.leaf_size != exp.leaf_size || got.napot != exp.napot || got.stage != exp.stage ||
        got.s_mode != exp.s_mode || got.g_mode != exp.g_mode || got.asid != exp.asid || got.vmid != exp.vmid ||
        got.slot != 0 || got.perm != exp.perm || got.gperm != exp.gperm || got.pbmt != exp.pbmt ||
        got.pbmt_first != exp.pbmt_first || got.pbmt_g != exp.pbmt_g)
      return 0;
    if (got.glob && !exp.glob) return 0;
    if (exact_glob && got.glob != exp.glob) return 0;
    if (!global_mode && port >= 0 && int'(got.core) != port) return 0;
    return 1;
  endfunction

  // Checks of one answer
  static function automatic void check_answer(input ist_result_t r);
    int s;
    longint times[$];
    bit ok;
    int start_levels[$];
    longint unsigned start_ppns[$];
    s = int'(r.port) * MQ + int'(r.mq);
    checks++;
    if (!slot[s].busy || !slot[s].in_walker) begin
      fail($sformatf("answer for slot %0d that holds no accepted miss", s), "answer_without_miss");
      return;
    end
    slot[s].in_walker = 0;
    for (int i = kept_runs.size() - 1; i >= 0; i--)
      if (run_of_key(kept_runs[i].run, slot[s].ctx_id, slot[s].va[49:12], s / MQ)) kept_runs.delete(i);
    run_starts(slot[s].ctx_id, slot[s].va[49:12], s / MQ, slot[s].t_accept, start_levels, start_ppns);
    if (r.kind == RES_RETRY) begin
      retries++;
      slot[s].retries++;
      if (slot[s].retries > 16) fail($sformatf("slot %0d retried %0d times", s, slot[s].retries), "slot_retries");
      // A replay ahead of the fill of the walk it waited for would miss in the slice and
      // walk again. A watchdog expiry or a fence since the acceptance may replay at once,
      // because the walk then fills nothing or another walk of the page fills, so we leave
      // those cases out. This testbench sends every miss on, so a later walk of a hot page
      // may be filling it too, and we follow the walk that the slot was parked on.
      if (!stall_on && (fences == 0 || fence_t_start < slot[s].t_accept) && retry_fill_due[s] > cycle)
        fail($sformatf("slot %0d replayed before the fill of its page was written", s), "replay_before_fill");
      slot[s].reissue = 1;
      slot[s].t_ready = cycle + 1 + $urandom % 8;
      if (slot[s].dropped) begin
        slot[s].dropped = 0;
        slot[s].t_req = -1;
      end
      return;
    end
    // Like the port, drop the answer of a miss that a broadcast covered when the answer is
    // older than that broadcast, and send the miss again. Only the answers already chosen
    // when the broadcast started (in the answer FIFO, the selected-answer stage or on
    // their way to the port) may be older. A newer answer is checked against memory as it
    // stood after the broadcast.
    // The port stops comparing counts once SEEN_MARK_LIMIT broadcasts have followed
    // its mark, and then drops only too_old answers
    if (slot[s].dropped && !r.seen.too_old &&
        ((sticky_marks && (bcasts_counted - slot[s].mark_bcast >= SEEN_MARK_LIMIT)) ||
         !ist_seen_older(r.seen.count, slot[s].drop_count))) begin
      if (answer_rx_t > fence_log[slot[s].drop_fence].t && answer_rx_t <= port_mark_done_t) late_kept++;
      slot[s].t_req = fence_log[slot[s].drop_fence].t;
      slot[s].dropped = 0;
    end
    if (slot[s].dropped) begin
      bit fresh;
      old_answers[slot[s].drop_fence]++;
      if (old_answers[slot[s].drop_fence] > answers_chosen[slot[s].drop_fence])
        fail($sformatf(
             "slot %0d va %h ctx %0d accepted %0d answered at %0d (kind %0d cause %0d size %0d) with count %0d, older than broadcast %0d at %0d (%p va %h) that marked it",
             s, slot[s].va, slot[s].ctx_id, slot[s].t_accept, answer_rx_t, r.kind, r.cause, r.entry.leaf_size,
             r.seen.count, slot[s].drop_count, fence_log[slot[s].drop_fence].t, fence_log[slot[s].drop_fence].op,
             fence_log[slot[s].drop_fence].va), "answer_count_old");
      // A later local fence may still let the restarted walk answer from memory as it
      // stood after the broadcast, so the broadcast itself is the lower bound
      times.delete();
      times.push_back(fence_log[slot[s].drop_fence].t);
      foreach (changes[i]) if (changes[i].t > fence_log[slot[s].drop_fence].t) times.push_back(changes[i].t);
      fresh = 0;
      foreach (start_levels[k]) begin
        foreach (times[i]) begin
          model_t m;
          m = model_ctx(slot[s].va, slot[s].ctx_id, slot[s].attr, 1, times[i], start_levels[k], start_ppns[k]);
          if (m.touches_stall && r.kind == RES_FAULT && r.cause == access_cause(slot[s].attr.access)) fresh = 1;
          if (m.fault && r.kind == RES_FAULT && r.cause == m.cause) fresh = 1;
          if (!m.fault && r.kind == RES_ENTRY && entry_equal(r.entry, m.entry, s / MQ, !wc_on)) fresh = 1;
        end
      end
      if (!fresh) begin
        stale_answers[slot[s].drop_fence]++;
        stale_total++;
        if (stale_answers[slot[s].drop_fence] > answers_chosen[slot[s].drop_fence])
          fail($sformatf("slot %0d answered from a walk that a broadcast marked", s), "answer_from_marked_walk");
      end
      if (!sticky_marks) slot[s].dropped = 0;
      slot[s].t_req = -1;
      slot[s].reissue = 1;
      slot[s].t_ready = cycle + 1 + $urandom % 8;
      drops++;
      // Each covering broadcast may cost a request one walk, and no more
      slot[s].drops++;
      if (sticky_marks && slot[s].drops > slot[s].covers)
        fail($sformatf("slot %0d va %h dropped %0d answers with %0d covering broadcasts", s, slot[s].va,
                       slot[s].drops, slot[s].covers), "drops_over_covers");
      return;
    end
    // After the table test's command the target must be answered from the moved table
    if (directed == 6 && s == 0 && g_step == 3) begin
      model_t m;
      m = model_ctx(slot[s].va, slot[s].ctx_id, slot[s].attr, 1, cycle);
      g_table_answers++;
      if (m.fault ? !(r.kind == RES_FAULT && r.cause == m.cause && r.implicit_access == m.implicit) :
                    !(r.kind == RES_ENTRY && entry_equal(r.entry, m.entry, s / MQ, !wc_on)))
        fail($sformatf("va %h answered kind %0d cause %0d ppn %h after the command, model fault %0d cause %0d ppn %h",
                       slot[s].va, r.kind, r.cause, r.entry.ppn, m.fault, m.cause, m.entry.ppn), "g_table_answer");
    end
    ok = 0;
    foreach (start_levels[k]) begin
      candidate_times(slot[s].va, slot[s].ctx_id, slot[s].t_req, cycle, times, start_levels[k], start_ppns[k]);
      foreach (times[i]) begin
        model_t m;
        m = model_ctx(slot[s].va, slot[s].ctx_id, slot[s].attr, 1, times[i], start_levels[k], start_ppns[k]);
        if (m.touches_stall && r.kind == RES_FAULT && r.cause == access_cause(slot[s].attr.access)) ok = 1;
        if (m.fault && r.kind == RES_FAULT && r.cause == m.cause && r.gpa == m.gpa[PA_W-1:0] &&
            r.implicit_access == m.implicit)
          ok = 1;
        if (!m.fault && r.kind == RES_ENTRY && entry_equal(r.entry, m.entry, s / MQ, !wc_on)) ok = 1;
      end
    end
    if (r.implicit_write) ok = 0;
    if (!ok) begin
      model_t m;
      m = model_ctx(slot[s].va, slot[s].ctx_id, slot[s].attr, 1, cycle);
      fail($sformatf(
           "slot %0d va %h satp %h acc %0d priv %0d: got kind %0d cause %0d ppn %h size %0d perm %b glob %0d, model fault %0d cause %0d ppn %h size %0d perm %b glob %0d",
           s,
           slot[s].va,
           ctxs[slot[s].ctx_id].satp,
           slot[s].attr.access,
           slot[s].attr.priv,
           r.kind,
           r.cause,
           r.entry.ppn,
           r.entry.size,
           r.entry.perm,
           r.entry.glob,
           m.fault,
           m.cause,
           m.entry.ppn,
           m.entry.size,
           m.entry.perm,
           m.entry.glob
           ), "scoreboard");
    end
    if (r.kind == RES_FAULT && r.cause == guest_cause(slot[s].attr.access)) begin
      guest_faults++;
      if (r.implicit_access) implicit_faults++;
    end
    if ((slot[s].va & ~64'hfff) == hot_va[0] && slot[s].ctx_id == hot_ctx[0]) hot0_answers++;
    if (r.kind == RES_ENTRY) entries++;
    else if (r.cause == access_cause(slot[s].attr.access)) access_faults++;
    else page_faults++;
    slot[s].busy = 0;
    answered++;
    outstanding--;
  endfunction

  static function automatic void check_fill(input ist_entry_t e);
    bit ok;
    bit any_ctx;
    ok = 0;
    any_ctx = 0;
    fills++;
    // Only a fill shown before the fence started may still transfer during it
    if ((fence_active || fence_start) && !(fill_shown_t >= 0 && fill_shown_t <= fence_t_start))
      fail("fill during a fence", "fill_during_fence");
    for (int c = 0; c < NCTX; c++) begin
      longint unsigned satp;
      longint unsigned va;
      longint times[$];
      longint t_fill;
      ist_req_attr_t attr;
      int start_levels[$];
      longint unsigned start_ppns[$];
      satp = ctxs[c].satp;
      if (!ctx_fits_entry(c, e)) continue;
      if (!ctx_used_by(c, int'(e.core))) continue;
      any_ctx = 1;
      va = ctx_va(c, e.vpn);
      attr = '0;
      if (ctxs[c].virt) attr.status.mxr = ctxs[c].mxr;
      // A fill held across a fence start was produced when it was first shown
      t_fill = fill_shown_t >= 0 ? longint'(fill_shown_t) : cycle;
      run_starts(c, e.vpn, global_mode ? -1 : int'(e.core), t_fill, start_levels, start_ppns);
      foreach (start_levels[k]) begin
        candidate_times(va, c, t_fill, t_fill, times, start_levels[k], start_ppns[k]);
        foreach (times[i]) begin
          model_t m;
          m = model_ctx(va, c, attr, 0, times[i], start_levels[k], start_ppns[k]);
          if (!m.walk_fault && entry_equal(e, m.entry, -1, !wc_on)) ok = 1;
          if (debug && !ok)
            $display("fill model ctx %0d va %h fault %0d ppn %h size %0d leaf %0d napot %0d perm %b gperm %b pbmt %0d glob %0d; got leaf %0d napot %0d perm %b gperm %b pbmt %0d glob %0d",
                     c, va, m.walk_fault, m.entry.ppn, m.entry.size, m.entry.leaf_size, m.entry.napot, m.entry.perm,
                     m.entry.gperm, m.entry.pbmt, m.entry.glob, e.leaf_size, e.napot, e.perm, e.gperm, e.pbmt, e.glob);
        end
      end
    end
    if (!any_ctx || !ok)
      fail($sformatf(
           "fill vpn %h asid %h core %0d ppn %h size %0d does not match the model", e.vpn, e.asid, e.core, e.ppn, e.size
           ), "fill_mismatch");
    checks++;
  endfunction

  static function automatic ist_wc_result_t wc_lookup_model(input ist_wc_lookup_t l);
    ist_wc_result_t r;
    r = '0;
    r.walk = l.walk;
    r.level = 2'd3;
    if (!wc_on) return r;
    foreach (wc_store[i]) begin
      ist_wc_fill_t f;
      int shift;
      f = wc_store[i].f;
      shift = 9 * (int'(f.level) + 1);
      if ((l.vpn >> shift) != (f.vpn >> shift)) continue;
      if (f.s_mode != l.s_mode || f.stage != l.stage) continue;
      // Random tables do not keep global mappings alike in every address space, so the
      // model never shares a table across ASIDs
      if (f.asid != l.asid || f.vmid != l.vmid) continue;
      if (!global_mode && f.core != l.core) continue;
      if (!r.hit || f.level < r.level) begin
        r.hit   = 1;
        r.level = f.level;
        r.ppn   = f.ppn;
      end
    end
    return r;
  endfunction

  static function automatic void check_wc_fill(input ist_wc_fill_t f);
    bit ok;
    ok = 0;
    for (int c = 0; c < NCTX; c++) begin
      longint unsigned satp;
      longint unsigned va;
      longint unsigned a;
      longint unsigned pte;
      int levels;
      satp = ctxs[c].satp;
      if (ctx_stage(c) != f.stage || ctx_stage(c) == STG_G) continue;
      if (satp[59:44] != f.asid || (satp[63:60] == 4'd9) != f.s_mode) continue;
      if (ctx_stage(c) != STG_S && ctxs[c].hgatp[57:44] != f.vmid) continue;
      if (!ctx_used_by(c, int'(f.core))) continue;
      levels = levels_of(satp);
      va = sext_va({26'd0, f.vpn, 12'd0}, levels);
      a = satp[43:0];
      for (int i = levels - 1; i > int'(f.level); i--) begin
        longint unsigned addr;
        addr = (a << 12) + ((va >> (12 + 9 * i)) & 64'h1ff) * 8;
        // The fill holds a guest physical table address, which stays valid when the G stage
        // of a table page changes, so we find each VS table at the host page it was built on
        if (ctx_stage(c) == STG_VSG) addr = vs_host(c, addr);
        pte = mem_now(addr);
        a   = pte[53:10];
      end
      if (a == f.ppn) ok = 1;
    end
    if (!ok)
      fail($sformatf("walk-cache fill vpn %h level %0d ppn %h is not a table of the walk", f.vpn, f.level, f.ppn), "wc_fill_not_table");
    checks++;
  endfunction

  // Walk runs
  static function automatic bit run_of_key(input run_t r, input int c, input logic [VPN_W-1:0] vpn, input int core);
    longint unsigned satp;
    satp = ctxs[c].satp;
    if (r.vpn != vpn || r.stage != ctx_stage(c) || r.vmid != ctxs[c].hgatp[57:44]) return 0;
    if (r.asid != satp[59:44] || r.s_mode != (satp[63:60] == 4'd9)) return 0;
    return global_mode || core < 0 || int'(r.core) == core;
  endfunction

  static function automatic bit same_run_key(input run_t a, input run_t b);
    return a.vpn == b.vpn && a.stage == b.stage && a.vmid == b.vmid && a.asid == b.asid && a.s_mode == b.s_mode &&
        (global_mode || a.core == b.core);
  endfunction

  // Starts that the walk answering a request, or presenting a fill, may have taken: the root,
  // and the walk-cache table of every two-stage run of its key since t_from
  static function automatic void run_starts(input int c, input logic [VPN_W-1:0] vpn, input int core,
                                     input longint t_from, ref int levels[$], ref longint unsigned ppns[$]);
    run_t found[$];
    levels.delete();
    ppns.delete();
    levels.push_back(-1);
    ppns.push_back(0);
    if (ctx_stage(c) != STG_VSG) return;
    for (int w = 0; w < NW; w++) if (walk_run_open[w]) found.push_back(walk_run[w]);
    foreach (runs[i]) if (runs[i].t_end >= t_from) found.push_back(runs[i]);
    foreach (found[i]) begin
      bit dup;
      if (found[i].start_level < 0 || !run_of_key(found[i], c, vpn, core)) continue;
      dup = 0;
      foreach (levels[k]) if (levels[k] == found[i].start_level && ppns[k] == found[i].start_ppn) dup = 1;
      if (dup) continue;
      levels.push_back(found[i].start_level);
      ppns.push_back(found[i].start_ppn);
    end
  endfunction

  static function automatic void end_run(input int w);
    if (!walk_run_open[w]) return;
    walk_run[w].t_end = cycle;
    runs.push_back(walk_run[w]);
    if (runs.size() > 512) void'(runs.pop_front());
    walk_run_open[w] = 0;
  endfunction

  static function automatic int ctx_of_vmid(input logic [VMID_W-1:0] vmid);
    for (int c = 0; c < NCTX; c++) if (ctxs[c].virt && ctxs[c].hgatp[63:60] != 0 && ctxs[c].hgatp[57:44] == vmid) return c;
    return -1;
  endfunction

  // A walk-cache lookup starts a run. A walk of the key of a run that a FORM 2 command passed
  // over must not start while that run's request waits, because the command did not cover it.
  // A second lookup of one walk without a start pulse goes on with the same run.
  static function automatic void start_run(input ist_wc_lookup_t l, input ist_wc_result_t r);
    run_t n;
    int w;
    w = int'(l.walk);
    n.walk = w;
    n.vpn = l.vpn;
    n.stage = l.stage;
    n.s_mode = l.s_mode;
    n.asid = l.asid;
    n.vmid = l.vmid;
    n.core = l.core;
    n.start_level = r.hit ? int'(r.level) : -1;
    n.start_ppn = r.hit ? longint'(r.ppn) : 0;
    n.t_start = cycle;
    n.t_end = -1;
    n.may_stop = 0;
    for (int i = kept_runs.size() - 1; i >= 0; i--) begin
      if (!same_run_key(kept_runs[i].run, n)) continue;
      if (kept_runs[i].run.walk == w && walk_pulse_t[w] <= kept_runs[i].run.t_start) continue;
      fail($sformatf("walk of vpn %h vmid %0d started again at %0d after FORM 2 command %0d for %h at %0d passed over walk %0d, started %0d",
                     n.vpn, n.vmid, cycle, kept_runs[i].fence, fence_log[kept_runs[i].fence].va,
                     fence_log[kept_runs[i].fence].t, kept_runs[i].run.walk, kept_runs[i].run.t_start),
           "g_uncovered_restart");
      kept_runs.delete(i);
    end
    end_run(w);
    walk_run[w] = n;
    walk_run_open[w] = 1;
  endfunction

  static function automatic void note_g_used(input int w, input longint unsigned gpa, input ist_size_e span);
    g_used_gpa[w].push_back(gpa);
    g_used_span[w].push_back(span);
    g_pending[w] = 0;
  endfunction

  static function automatic ist_size_e g_span_now(input int c, input longint unsigned gpa);
    gres_t g;
    g = g_walk(gpa, c, cycle, 0, 0, 1'b1);
    return g.span;
  endfunction

  // A FORM 2 command with an address covers a running two-stage walk of its VMID that has
  // used a G-stage translation holding the page. One whose translation of such a page is
  // looked up or read may go either way. Every other run is passed over and must go on,
  // unless an earlier broadcast may have covered it.
  static function automatic void form2_runs(input fence_rec_t f);
    longint probe;
    probe = longint'(f.va);
    for (int w = 0; w < NW; w++) begin
      bit used;
      bit maybe;
      int c;
      if (!walk_active[w] || !walk_run_open[w]) continue;
      if (walk_run[w].stage != STG_VSG && walk_run[w].stage != STG_G) continue;
      if (f.op.has_vmid && walk_run[w].vmid != f.op.vmid) continue;
      c = ctx_of_vmid(walk_run[w].vmid);
      if (c < 0) continue;
      used = 0;
      foreach (g_used_gpa[w][i]) begin
        gres_t g;
        g.span = g_used_span[w][i];
        if (g_holds(g, g_used_gpa[w][i], probe)) used = 1;
      end
      maybe = 0;
      if (g_pending[w]) begin
        gres_t g;
        g.span = g_span_now(c, g_pending_gpa[w]);
        maybe = g_holds(g, g_pending_gpa[w], probe);
      end
      if (used || maybe) begin
        walk_run[w].may_stop = 1;
        for (int i = kept_runs.size() - 1; i >= 0; i--)
          if (kept_runs[i].run.walk == w && kept_runs[i].run.t_start == walk_run[w].t_start) kept_runs.delete(i);
        continue;
      end
      if (walk_run[w].may_stop) continue;
      kept_runs.push_back('{run: walk_run[w], fence: fence_log.size() - 1});
      g_passed++;
      if (walk_run[w].start_level >= 0 && fence_covers(f, ctx_va(c, walk_run[w].vpn), c)) g_passed_cached++;
    end
  endfunction

  // Per-cycle input drive
  static task automatic drive();
    // Answers, fills and reads take backpressure
    res_ready <= (($urandom % 100) < p_res_ready) && !hold_answers;
    fill_ready <= ($urandom % 100) < p_fill_ready;
    mem_rd_ready <= ($urandom % 100) < p_rd_ready;

    // Fill writes in the slices
    begin
      bit idle;
      idle = 1;
      foreach (fill_written[i]) if (fill_written[i] > cycle) idle = 0;
      fill_idle <= idle;
    end

    // Memory responses, out of order
    begin
      int due[$];
      logic [NW-1:0] busy;
      busy = '0;
      foreach (mem_pend[i]) begin
        busy[mem_pend[i].walk] = 1'b1;
        if (mem_pend[i].due <= cycle && (!stall_page.exists(mem_pend[i].addr >> 12) || stall_released))
          due.push_back(i);
      end
      mem_busy <= busy;
      mem_rsp_valid <= 1'b0;
      if (due.size() > 0) begin
        int k;
        k = mem_in_order ? due[0] : due[$urandom%due.size()];
        mem_rsp_valid <= 1'b1;
        mem_rsp.walk  <= WALK_W'(mem_pend[k].walk);
        mem_rsp.amo   <= 1'b0;
        mem_rsp.err   <= slverr_addr.exists(mem_pend[k].addr);
        mem_rsp.data  <= slverr_addr.exists(mem_pend[k].addr) ? 64'hdead : mem_now(mem_pend[k].addr);
        mem_rsp_addr  <= mem_pend[k].addr;
        mem_pend.delete(k);
      end
    end

    // Walk cache and PMP answer two cycles after the request
    wc_result_valid <= wc_pipe_valid[1];
    gpa_result_valid <= gpa_pipe_valid[1];
    gpa_result <= gpa_pipe[1];
    wcg_result_valid <= wcg_pipe_valid[2];
    wcg_result <= wcg_pipe[2];
    wc_result <= wc_pipe[1];
    pmp_rsp_valid <= pmp_pipe_valid[1];
    pmp_rsp <= pmp_pipe[1];

    // Watchdog
    for (int w = 0; w < NW; w++) begin
      watchdog_expire[w] <= wd_count[w] == wd_limit;
    end

    // Broadcasts for the page next to hot page 0, in the region that its walk reads above
    // the leaf. They cover no requested page, so they must never hold that walk back.
    fence_start <= 1'b0;
    if (region_bcast && !fence_active && port_mark_t < 0 && cycle >= fence_t_next) begin
      fence_rec_t f;
      f.t = cycle;
      f.va = hot_va[0] ^ 64'h1000;
      f.op = '0;
      f.op.kind = FK_VMA;
      f.op.has_addr = 1;
      f.op.has_asid = $urandom % 2;
      f.op.vpn = f.va[49:12];
      f.op.asid = ctxs[hot_ctx[0]].satp[59:44];
      f.op.core = CORE_W'($urandom % NP);
      f.op.broadcast = 1;
      broadcasts++;
      fence_log.push_back(f);
      fence_start <= 1'b1;
      fence_op <= f.op;
      fence_active = 1;
      fence_t_start = cycle;
      fence_t_next = cycle + fence_gap + $urandom % fence_gap;
      fences++;
    end

    // FORM 2 tests. The fault test restores U in the target's G-stage leaf and sends the
    // command while the walk waits with its fault. The lookup test clears U after the first
    // answer, and sends the command once the second walk's GPA-to-HPA lookup has read the
    // cache and before its result is back.
    if (directed == 4 && g_step == 0) begin
      if (plan.size() == 1 && int'(dut.u_req.out_count) == 4) plan[0].t = cycle;
      if (plan.size() == 0 && g_fault_waiting()) begin
        changes.push_back('{t: cycle, addr: g_target_pte, old_value: mem_now(g_target_pte)});
        mem[g_target_pte] = mem_now(g_target_pte) | 64'h10;
        g_target_fence(g_target_gpa);
        g_step = 1;
      end
    end
    if (directed == 5 && g_step == 0 && answered == 1) begin
      changes.push_back('{t: cycle, addr: g_target_pte, old_value: mem_now(g_target_pte)});
      mem[g_target_pte] = mem_now(g_target_pte) & ~64'h10;
      plan[0].t = cycle + 1;
      g_step = 1;
    end else if (directed == 5 && g_step == 1 && gpa_pipe_valid[0] && gpa_pipe[0].hit &&
                 dut.u_step.walk_r[gpa_pipe[0].walk].gfinal &&
                 (dut.u_step.walk_r[gpa_pipe[0].walk].state == ist_walker_pkg::WS_GPA_WAIT)) begin
      g_target_fence(g_target_gpa);
      g_step = 2;
    end

    // The table test moves the VS root table page of VMID 3 and sends the command for it
    // once the target's walk has sent its read past the root
    if (directed == 6 && g_step == 1) begin
      changes.push_back('{t: cycle, addr: g_table_leaf, old_value: mem_now(g_table_leaf)});
      mem[g_table_leaf] = g_table_moved;
      g_target_fence({ctxs[0].satp[43:0], 12'h000});
      g_step = 2;
    end

    // Directed broadcast stream. In the G-stage test every twentieth command follows a
    // change of U in the G-stage leaf of VMID 3's VS root table page.
    if (directed == 3 && !fence_active && port_mark_t < 0 && cycle >= fence_t_next && cycle <= stream_end &&
        !g_change_made && broadcasts % 20 == 19) begin
      longint unsigned a;
      a = g_leaf_addr(0, {ctxs[0].satp[43:0], 12'h000});
      changes.push_back('{t: cycle, addr: a, old_value: mem_now(a)});
      mem[a] = mem_now(a) ^ 64'h10;
      g_change_made = 1;
      fence_t_next = cycle + 1 + $urandom % 3;
    end else if (directed != 0 && !fence_active && port_mark_t < 0 && cycle >= fence_t_next && cycle <= stream_end &&
        (directed != 1 || cycle >= cover_t)) begin
      fence_rec_t f;
      f = stream_fence();
      broadcasts++;
      fence_log.push_back(f);
      fence_start <= 1'b1;
      fence_op <= f.op;
      fence_active = 1;
      fence_t_start = cycle;
      fence_t_next = cycle + stream_gap + $urandom % (stream_gap / 2 + 1);
      fences++;
    end

    // Fences, each after a change of one leaf PTE
    if (fences_on && !region_bcast && directed == 0 && !fence_active && port_mark_t < 0 && cycle >= fence_t_next &&
        leaf_addr.size() > 0) begin
      if (fence_pending_change < 0) begin
        int k;
        longint unsigned v;
        k = hot_leaf[$urandom%4];
        v = mem_now(leaf_addr[k]);
        changes.push_back('{t: cycle, addr: leaf_addr[k], old_value: v});
        case ($urandom % 4)
          0:       v ^= 64'h4;  // W
          1:       v ^= 64'h1;  // V
          2:       v ^= 64'd1 << (10 + 9 * 3 + $urandom % 8);  // PPN
          default: v ^= 64'h10;  // U
        endcase
        mem[leaf_addr[k]] = v;
        fence_pending_change = k;
        fence_t_next = cycle + $urandom % 4;
      end else begin
        fence_rec_t f;
        int k;
        k = fence_pending_change;
        f.t = cycle;
        f.va = leaf_va[k];
        f.op = '0;
        f.op.kind = FK_VMA;
        if (ctx_stage(leaf_ctx[k]) != STG_S) begin
          f.op.kind = FK_VVMA;
          f.op.has_vmid = 1;
          f.op.vmid = ctxs[leaf_ctx[k]].hgatp[57:44];
        end
        case ($urandom % 4)
          0: begin
            f.op.has_addr = 1;
            f.op.has_asid = 1;
          end
          1: f.op.has_addr = 1;
          2: f.op.has_asid = 1;
          default: ;
        endcase
        f.op.vpn  = leaf_va[k][49:12];
        f.op.asid = ctxs[leaf_ctx[k]].satp[59:44];
        // Some guest fences are HFENCE.GVMA of the whole VMID
        if (ctx_stage(leaf_ctx[k]) == STG_VSG && $urandom % 4 == 0) begin
          f.op.kind = FK_GVMA;
          f.op.has_addr = 0;
          f.op.has_asid = 0;
        end
        f.op.core = CORE_W'($urandom % NP);
        f.op.broadcast = ($urandom % 100) < p_broadcast;
        if (f.op.broadcast) broadcasts++;
        fence_log.push_back(f);
        fence_start <= 1'b1;
        fence_op <= f.op;
        fence_active = 1;
        fence_t_start = cycle;
        fence_pending_change = -1;
        fence_t_next = cycle + fence_gap + $urandom % (5 * fence_gap);
        fences++;
      end
    end

    // Misses, new and reissued
    for (int k = 0; k < NS; k++) begin
      bit idle;
      idle = !miss_valid[k] || miss_taken[k];
      if (miss_taken[k]) miss_valid[k] <= 1'b0;
      miss_taken[k] = 0;
      if (idle && plan.size() > 0 && plan[0].t <= cycle && !slot[plan[0].slot].busy) begin
        int s;
        s = plan[0].slot;
        plan_request(plan.pop_front());
        slot[s].reissue = 0;
        drv_slot[k] = s;
        miss_valid[k] <= 1'b1;
        miss[k] <= make_probe(s);
      end else if (idle && ($urandom % 100) < p_issue) begin
        int s;
        int found;
        found = -1;
        for (int tries = 0; tries < 8 && found < 0; tries++) begin
          s = $urandom % SLOTS;
          if (slot[s].busy && slot[s].reissue && slot[s].t_ready <= cycle) found = s;
          else if (!slot[s].busy && issued < n_requests && directed == 0) begin
            new_request(s);
            found = s;
          end
        end
        if (found >= 0) begin
          bit taken;
          taken = 0;
          for (int j = 0; j < k; j++) if (miss_valid[j] && drv_slot[j] == found) taken = 1;
          if (!taken) begin
            slot[found].reissue = 0;
            drv_slot[k] = found;
            miss_valid[k] <= 1'b1;
            miss[k] <= make_probe(found);
          end
        end
      end
    end
  endtask

  // Transfers of this cycle
  static task automatic sample ();
    drive_ctx();
    #1;
    // Slice misses
    for (int k = 0; k < NS; k++) begin
      if (miss_valid[k] && miss_ready[k]) begin
        int s;
        s = drv_slot[k];
        if (slot[s].in_walker) fail("slot sent twice", "slot_sent_twice");
        slot[s].in_walker = 1;
        if (slot[s].t_req < 0) slot[s].t_req = cycle;
        slot[s].t_accept = cycle;
        if (slot[s].t_first < 0) begin
          slot[s].t_first = cycle;
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
        end
        miss_taken[k] = 1;
      end
    end

    // Answers and fills. A held answer pick whose walk stopped answering in between
    // must be dropped rather than taken, and we count how often that happens.
    if (dut.u_req.pick_valid_r && !dut.u_req.pick_ok &&
        (dut.u_req.slot_state_r[dut.u_req.pick_slot_r] == ist_walker_pkg::SLOT_MERGED))
      stale_picks++;
    if (res_valid && res_ready) begin
      if (late_port) held.push_back('{r: res, t_rx: cycle, due: cycle + $urandom % 48});
      else begin
        answer_rx_t = cycle;
        check_answer(res);
      end
    end
    while (held.size() > 0 && held[0].due <= cycle) begin
      held_answer_t h;
      h = held.pop_front();
      answer_rx_t = h.t_rx;
      check_answer(h.r);
    end
    if (fence_start && fence_op.broadcast) begin
      bcasts_counted++;
      answers_chosen[fence_log.size()-1] = int'(dut.u_req.out_count) + int'(dut.u_req.sel_valid_r) -
          int'(res_valid && res_ready) + held.size();
      old_answers[fence_log.size()-1] = 0;
      // The port phase follows the slices' phase, which can take hundreds of cycles
      if (late_port) port_mark_t = cycle + 20 + $urandom % 300;
      else port_mark_t = cycle;
    end
    if (port_mark_t >= 0 && cycle >= port_mark_t) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot[s].busy && slot[s].in_walker && port_marks(fence_log[$], slot[s].va, slot[s].ctx_id))
        begin
          slot[s].dropped = 1;
          slot[s].ever_covered = 1;
          slot[s].drop_fence = fence_log.size() - 1;
          slot[s].drop_count = SEEN_W'(bcasts_counted);
          slot[s].mark_bcast = bcasts_counted;
          slot[s].covers++;
          slot[s].t_cover = cycle;
          bcast_marks++;
        end
      end
      port_mark_done_t = cycle;
      port_mark_t = -1;
    end
    if (fill_valid && !fill_ready && fill_shown_t < 0) fill_shown_t = cycle;
    if (fill_valid && fill_ready) begin
      check_fill(fill);
      fill_shown_t = -1;
      fill_written.push_back(cycle + 1 + $urandom % 6);
      fill_written_entry.push_back(fill);
      walk_fill_due[dut.u_step.fill_walk_r] = fill_written[$];
    end
    while (fill_written.size() > 0 && fill_written[0] < cycle - 10) begin
      void'(fill_written.pop_front());
      void'(fill_written_entry.pop_front());
    end

    // Walks that parked slots wait for, followed inside the requester table
    if (dut.u_req.o_start_valid) walk_fill_due[dut.u_req.o_start_walk] = 0;
    for (int q = 0; q < SLOTS; q++) begin
      if ((dut.u_req.slot_state_r[q] != ist_walker_pkg::SLOT_RETRY) &&
          (dut.u_req.slot_state_nxt[q] == ist_walker_pkg::SLOT_RETRY))
        retry_fill_due[q] = walk_fill_due[dut.u_req.slot_walk_nxt[q]];
    end

    // Walk cache
    if (fence_start) begin
      // The G-stage test keeps first-stage entries across its commands, as the walk cache
      // does, so that walks start below the VS root table page that some commands name
      if (!(directed == 3 && fence_op.kind == FK_GVMA)) wc_store.delete();
      wcg_store.delete();
      gpa_store.delete();
    end
    if (wcg_fill_valid) begin
      check_wcg_fill(wcg_fill);
      if (wc_on) begin
        wcg_store.push_back(wcg_fill);
        if (wcg_store.size() > 32) wcg_store.delete($urandom % wcg_store.size());
      end
    end
    if (gpa_fill_valid) begin
      check_gpa_fill(gpa_fill);
      if (wc_on) begin
        gpa_store.push_back(gpa_fill);
        if (gpa_store.size() > 64) gpa_store.delete($urandom % gpa_store.size());
      end
    end
    wcg_pipe[2] = wcg_pipe[1];
    wcg_pipe_valid[2] = wcg_pipe_valid[1];
    wcg_pipe[1] = wcg_pipe[0];
    wcg_pipe_valid[1] = wcg_pipe_valid[0];
    wcg_pipe_valid[0] = wcg_lookup_valid;
    if (wcg_lookup_valid) wcg_pipe[0] = wcg_lookup_model(wcg_lookup);
    gpa_pipe[1] = gpa_pipe[0];
    gpa_pipe_valid[1] = gpa_pipe_valid[0];
    gpa_pipe_valid[0] = wcg_lookup_valid;
    if (wcg_lookup_valid) gpa_pipe[0] = gpa_lookup_model(wcg_lookup);
    if (wcg_lookup_valid && !nested) fail("G-stage lookup without a V=1 request", "g_lookup_native");
    if (wc_fill_valid) begin
      check_wc_fill(wc_fill);
      if (wc_on) begin
        wc_store.push_back('{f: wc_fill});
        if (wc_store.size() > 32) wc_store.delete($urandom % wc_store.size());
      end
    end
    wc_pipe[1] = wc_pipe[0];
    wc_pipe_valid[1] = wc_pipe_valid[0];
    wc_pipe_valid[0] = wc_lookup_valid;
    if (wc_lookup_valid) wc_pipe[0] = wc_lookup_model(wc_lookup);

    // Walk runs and the G-stage translations that they use. A translation that arrives in
    // the cycle of a command start still counts as looked up.
    for (int w = 0; w < NW; w++) begin
      if (walk_restart[w]) begin
        end_run(w);
        walk_pulse_t[w] = cycle;
        g_pending[w] = 0;
        g_used_gpa[w].delete();
        g_used_span[w].delete();
        walk_gctx[w] = -1;
      end else if (!walk_active[w]) begin
        end_run(w);
      end
    end
    if (wc_lookup_valid) start_run(wc_lookup, wc_pipe[0]);
    if (wcg_lookup_valid) begin
      int w;
      w = int'(wcg_lookup.walk);
      if (g_pending[w] && walk_gctx[w] >= 0) note_g_used(w, g_pending_gpa[w], g_span_now(walk_gctx[w], g_pending_gpa[w]));
      walk_gctx[w] = ctx_of_vmid(wcg_lookup.vmid);
      g_pending[w] = walk_gctx[w] >= 0;
      g_pending_gpa[w] = {14'd0, wcg_lookup.gvpn, 12'd0};
    end
    if (fence_start && fence_op.broadcast) begin
      if (fence_op.kind == FK_GVMA && fence_op.has_addr) begin
        form2_runs(fence_log[$]);
      end else begin
        kept_runs.delete();
        for (int w = 0; w < NW; w++) walk_run[w].may_stop = 1;
      end
    end
    if (gpa_result_valid && gpa_result.hit && gpa_result.pbmt == 0 && g_pending[gpa_result.walk])
      note_g_used(int'(gpa_result.walk), g_pending_gpa[gpa_result.walk], gpa_result.size);
    if (mem_rsp_valid && g_pending[mem_rsp.walk] && walk_gctx[mem_rsp.walk] >= 0 &&
        mem_rsp_addr == g_leaf_addr(walk_gctx[mem_rsp.walk], g_pending_gpa[mem_rsp.walk]))
      note_g_used(int'(mem_rsp.walk), g_pending_gpa[mem_rsp.walk],
                  g_span_now(walk_gctx[mem_rsp.walk], g_pending_gpa[mem_rsp.walk]));

    // PMP
    pmp_pipe[1] = pmp_pipe[0];
    pmp_pipe_valid[1] = pmp_pipe_valid[0];
    pmp_pipe_valid[0] = pmp_req_valid;
    if (pmp_req_valid) begin
      pmp_pipe[0].walk = pmp_req.walk;
      pmp_pipe[0].ok   = !denied_page.exists(pmp_req.addr >> 12);
      if (pmp_req.write) fail("PMP check of a write", "pmp_write_check");
      if (pmp_req.addr[2:0] != 0) fail("PTE address not aligned", "pte_unaligned");
    end

    // Memory
    if (mem_rd_valid && mem_rd_ready) begin
      int lat;
      lat = mem_lat_min + $urandom % mem_lat_span;
      // Hold the table test's read past the root, so that the command completes while
      // the walk waits for it
      if (directed == 6 && g_step == 0 && longint'(mem_rd.addr) == g_table_read) begin
        lat = 120;
        g_step = 1;
      end
      foreach (mem_pend[i]) if (mem_pend[i].walk == int'(mem_rd.walk)) fail("second read of one walk", "second_read");
      mem_pend.push_back('{walk: int'(mem_rd.walk), addr: longint'(mem_rd.addr), due: cycle + lat});
    end
    if (mem_amo_valid) fail("AtomicCompare in the native build", "amo_native");

    // Walks left running by a broadcast that may cover them
    for (int w = 0; w < NW; w++) begin
      if (dut.u_step.walk_nxt[w].suspect && !dut.u_step.walk_r[w].suspect) suspects++;
    end

    // Time to decide, for the arbiter fairness test
    for (int w = 0; w < NW; w++) begin
      if (walk_restart[w]) begin
        walk_t_start[w] = cycle;
        walk_late[w] = 0;
      end else if (decide_limit > 0 && walk_active[w] && !dut.u_step.walk_r[w].decided && !walk_late[w] &&
                   cycle - walk_t_start[w] > decide_limit) begin
        fail($sformatf("walk %0d undecided %0d cycles after its start", w, decide_limit), "walk_undecided");
        walk_late[w] = 1;
      end
    end

    // Watchdog
    for (int w = 0; w < NW; w++) begin
      if (walk_restart[w]) begin
        wd_count[w] = 0;
        starts++;
      end else if (walk_active[w] && wd_count[w] <= wd_limit) begin
        wd_count[w]++;
      end
      if (watchdog_expire[w] && walk_active[w]) expiries++;
    end

    // Fence handshake
    if (fence_done) begin
      if (!fence_active) fail("fence done without a fence", "fence_done_unexpected");
      hold_answers = 0;
      foreach (fill_written[i]) if (fill_written[i] >= cycle) fail("fence done before a fill was written", "fence_done_early");
      if (cycle - fence_t_start > 40) fail($sformatf("fence took %0d cycles", cycle - fence_t_start), "fence_slow");
      if (directed == 6 && g_step == 2) begin
        bit pending;
        pending = 0;
        foreach (mem_pend[i]) if (mem_pend[i].addr == g_table_read) pending = 1;
        if (pending) g_step = 3;
        else fail("the held read returned before the command completed", "g_table_read_held");
      end
      fence_active = 0;
    end
    if (fence_active && cycle - fence_t_start > 200) begin
      fail("fence never done", "fence_timeout");
      fence_active = 0;
    end

    // Requests that wait too long
    for (int s = 0; s < SLOTS; s++) begin
      if (cover_limit > 0 && slot[s].busy && slot[s].t_cover >= 0 && cycle - slot[s].t_cover == cover_limit)
        fail($sformatf("slot %0d va %h unanswered %0d cycles after its latest covering broadcast", s, slot[s].va,
                       cover_limit), "answer_after_cover");
      if (answer_limit > 0 && slot[s].busy && slot[s].t_first >= 0 && (!slot[s].ever_covered || bound_all) &&
          cycle - slot[s].t_first == answer_limit)
        fail($sformatf("slot %0d va %h unanswered %0d cycles after acceptance", s, slot[s].va, answer_limit), "answer_limit");
      if (slot[s].busy && !slot_overdue[s] && slot[s].t_first >= 0 && cycle - slot[s].t_first > 40000) begin
        // The run ends here, because the bench would have to reuse the slot or leave it out
        fail($sformatf("slot %0d unanswered for %0d cycles", s, cycle - slot[s].t_first), "slot_unanswered");
        slot_overdue[s] = 1;
        $display("requests %0d answers %0d fences %0d broadcasts %0d drops %0d checks %0d", issued, answered, fences,
                 broadcasts, drops, checks);
        $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
        $finish;
      end
    end
  endtask
  endclass
  // Main
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_sv39";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    n_requests = 3000;
    p_issue = 30;
    p_res_ready = 85;
    p_rd_ready = 85;
    p_fill_ready = 80;
    p_hot = 10;
    p_bad = 10;
    sv48_pct = 50;
    wc_on = 1;
    errors_on = 0;
    fences_on = 0;
    nested = 0;
    p_broadcast = 0;
    fence_gap = 40;
    stall_on = 0;
    full_check = 0;
    wd_limit = 1 << 30;
    mem_lat_min = 20;
    mem_lat_span = 41;
    mem_in_order = 0;
    decide_limit = 0;
    region_bcast = 0;
    late_port = 0;
    answer_limit = 0;
    directed = 0;
    pbmte_mix = 0;
    stream_gap = 0;
    stream_end = 0;
    cover_t = 0;
    cover_limit = 0;
    bound_all = 0;
    sticky_marks = 0;
    hold_answers = 0;
    global_mode = 1'b0;
    case (test_name)
      "random_sv39": sv48_pct = 0;
      "random_sv48": sv48_pct = 100;
      "nocache": wc_on = 0;
      "global": global_mode = 1'b1;
      "merge": begin
        global_mode = 1'b1;
        p_hot = 80;
        p_issue = 60;
      end
      "errors": begin
        errors_on = 1;
        p_bad = 25;
      end
      "fence": begin
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 60;
        p_fill_ready = 25;
        p_res_ready = 50;
        n_requests = 8000;
      end
      "fence_bcast", "fence_mix": begin
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 60;
        p_fill_ready = 25;
        p_res_ready = 50;
        n_requests = 3000;
        fence_gap = 100;
        p_broadcast = test_name == "fence_bcast" ? 100 : 50;
      end
      "answer_race": begin
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 60;
        p_fill_ready = 25;
        p_res_ready = 50;
        n_requests = 3000;
        fence_gap = 50;
        p_broadcast = 100;
      end
      // Broadcasts whose port phase comes 20 to 320 cycles after the walk phase, and
      // answers that take up to 48 cycles to reach the port, so a walk restarted by a
      // broadcast often answers before its port phase
      "bcast_late_port": begin
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 60;
        p_fill_ready = 25;
        p_res_ready = 50;
        n_requests = 3000;
        fence_gap = 50;
        p_broadcast = 100;
        late_port = 1;
      end
      "fence_storm": begin
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 80;
        p_issue = 60;
        n_requests = 2000;
        fence_gap = 2;
      end
      "nested_fence": begin
        nested = 1;
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 60;
        p_fill_ready = 25;
        p_res_ready = 50;
        n_requests = 3000;
        fence_gap = 100;
        p_broadcast = 50;
      end
      // Requests of one context with other PBMT enables meet on pages whose leaves carry
      // PBMT, in merged walks, parked requests and GPA-to-HPA cache hits
      "merge_pbmte": begin
        global_mode = 1'b1;
        pbmte_mix = 1;
        p_hot = 80;
        p_issue = 60;
      end
      "nested_pbmte": begin
        nested = 1;
        global_mode = 1'b1;
        pbmte_mix = 1;
        p_hot = 50;
        p_issue = 60;
        n_requests = 4000;
      end
      "nested", "nested_nocache", "nested_errors", "nested_global": begin
        nested = 1;
        wc_on = test_name != "nested_nocache";
        global_mode = test_name == "nested_global";
        errors_on = test_name == "nested_errors";
        p_hot = 30;
        n_requests = 4000;
      end
      // Sixteen Sv48 walks on a fast memory keep the PMP check busy in nearly every cycle.
      // Each step waits at most one turn of the sixteen walks in its round robin, so
      // four reads at 16 + 3 (PMP) + 16 + 2 (issue) + 16 + 3 (memory) cycles each and
      // the walk-cache step fit in 300 cycles.
      "pmp_fair": begin
        wc_on = 0;
        sv48_pct = 100;
        p_hot = 0;
        p_bad = 0;
        p_issue = 100;
        p_rd_ready = 100;
        p_fill_ready = 100;
        p_res_ready = 100;
        mem_lat_min = 1;
        mem_lat_span = 3;
        mem_in_order = 1;
        decide_limit = 300;
        n_requests = 4000;
      end
      // A walk is 3 or 4 reads of at most 60 cycles, and at 30% issue the start queue stays
      // short, so 3,000 cycles is far above the answer bound of an uncovered request
      "bcast_region": begin
        fences_on = 1;
        region_bcast = 1;
        global_mode = 1'b1;
        wc_on = 0;
        sv48_pct = 100;
        p_bad = 0;
        p_hot = 80;
        n_requests = 1500;
        fence_gap = 30;
        answer_limit = 3000;
      end
      // One broadcast covers twelve Sv48 walks in flight, half of them to pages with no
      // leaf, and broadcasts of other pages then follow every 12 to 18 cycles for 3,000
      // cycles. Each request must lose at most one answer, and a walk of four reads of at
      // most 60 cycles each is far inside 1,500 cycles.
      "bcast_stream_count": begin
        directed = 1;
        global_mode = 1'b1;
        wc_on = 0;
        sv48_pct = 100;
        p_bad = 0;
        mem_lat_min = 40;
        mem_lat_span = 21;
        stream_gap = 12;
        cover_t = 160;
        stream_end = 3200;
        cover_limit = 1500;
        sticky_marks = 1;
      end
      // Twenty walks of context 0 under broadcasts that cover all of them every 20 to 30
      // cycles for 4,000 cycles, and four misses of context 1 that none covers. Those four
      // must get a walker and their answer within 1,500 cycles.
      "bcast_rotate": begin
        directed = 2;
        global_mode = 1'b1;
        wc_on = 0;
        sv48_pct = 100;
        p_bad = 0;
        mem_lat_min = 40;
        mem_lat_span = 21;
        stream_gap = 20;
        stream_end = 4000;
        answer_limit = 1500;
        cover_limit = 1500;
        sticky_marks = 1;
      end
      // FORM 2 commands of VMID 3 with an address above 64 GiB every 20 to 30 cycles for
      // 8,000 cycles while nested walks of VMIDs 3 and 4 run. No walk uses those pages, so
      // every request is answered within 4,000 cycles although the ports mark it. Every
      // twentieth command names the VS root table page after a change of its G-stage leaf,
      // and walks that start below that table must go on through it.
      "bcast_gvma_stream": begin
        directed = 3;
        nested = 1;
        global_mode = 1'b1;
        mem_lat_min = 20;
        mem_lat_span = 21;
        stream_gap = 20;
        stream_end = 8000;
        answer_limit = 4000;
        bound_all = 1;
        sticky_marks = 1;
      end
      // A FORM 2 command with an address over a walk that has decided a guest-page fault on
      // the G-stage leaf of that page, while four answers of VMID 4 fill the answer queue.
      // U was set again before the command, so the request must walk again and translate.
      "bcast_gvma_fault": begin
        directed = 4;
        nested = 1;
        global_mode = 1'b1;
        hold_answers = 1;
      end
      // A FORM 2 command with an address over a walk whose GPA-to-HPA lookup of that page is
      // in flight and hits a leaf whose U bit memory has since cleared. The walk must not
      // answer or fill from that leaf, and its request must walk again and fault.
      "bcast_gvma_flight": begin
        directed = 5;
        nested = 1;
        global_mode = 1'b1;
      end
      // A FORM 2 command for the VS root table page of VMID 3 while a walk that has read
      // its root PTE waits 120 cycles for the next read. Just before the command the root
      // page's G-stage leaf moves to a copy in which that PTE is invalid, so the request
      // must walk again and fault at the root. The walk-cache models empty at the command,
      // so the new walk reads the copy.
      "bcast_gvma_table": begin
        directed = 6;
        nested = 1;
        global_mode = 1'b1;
      end
      "watchdog": begin
        stall_on = 1;
        wc_on = 0;
        wd_limit = 1500;
        n_requests = 1500;
      end
      "full": begin
        p_issue = 100;
        p_res_ready = 30;
        full_check = 1;
      end
      default: begin
        $display("unknown test %s", test_name);
        $finish;
      end
    endcase
    $display("test %s seed %0d", test_name, seed);

    for (int s = 0; s < SLOTS; s++) slot[s] = '{default: 0};
    for (int k = 0; k < NS; k++) begin
      miss_valid[k] = 1'b0;
      miss[k] = '0;
      drv_slot[k] = 0;
      miss_taken[k] = 0;
    end
    for (int w = 0; w < NW; w++) begin
      wd_count[w] = 0;
      walk_fill_due[w] = 0;
      walk_t_start[w] = 0;
      walk_late[w] = 0;
      walk_run_open[w] = 0;
      walk_pulse_t[w] = 0;
      g_pending[w] = 0;
      walk_gctx[w] = -1;
    end
    for (int q = 0; q < SLOTS; q++) retry_fill_due[q] = 0;
    for (int i = 0; i < 3; i++) begin
      wc_pipe_valid[i] = 0;
      wcg_pipe_valid[i] = 0;
      gpa_pipe_valid[i] = 0;
      wcg_pipe[i] = '0;
      gpa_pipe[i] = '0;
      pmp_pipe_valid[i] = 0;
      wc_pipe[i] = '0;
      pmp_pipe[i] = '0;
    end
    res_ready = 0;
    fill_ready = 0;
    fill_idle = 1;
    mem_rd_ready = 0;
    mem_rsp_valid = 0;
    mem_rsp = '0;
    mem_busy = '0;
    wc_result_valid = 0;
    wcg_result_valid = 0;
    gpa_result_valid = 0;
    wcg_result = '0;
    gpa_result = '0;
    wc_result = '0;
    pmp_rsp_valid = 0;
    pmp_rsp = '0;
    fence_start = 0;
    fence_op = '0;
    watchdog_expire = '0;

    if (nested && !ist_cfg_pkg::FULL_BUILD) begin
      $display("test %s needs the full build", test_name);
      $finish;
    end
    for (int c = 0; c < NCTX; c++) ctxs[c] = '{default: 0};
    if (nested) bench::build_nested();
    else bench::build_tables();
    if (directed != 0) begin
      bench::plan_scenario();
      fence_t_next = 150;
    end
    for (int h = 0; h < 4; h++) begin
      int k;
      if (fences_on) begin
        hot_leaf[h] = $urandom % leaf_addr.size();
        // Hot page 0 of the region test is a good 4 KiB leaf whose neighbour is no hot page
        if (region_bcast && h == 0) begin
          for (int tries = 0; tries < 1000; tries++) begin
            model_t m;
            ist_req_attr_t attr;
            attr = '0;
            m = bench::model_ctx(leaf_va[hot_leaf[h]], leaf_ctx[hot_leaf[h]], attr, 0, 0);
            if (!m.walk_fault && m.entry.size == SZ_4K) break;
            hot_leaf[h] = $urandom % leaf_addr.size();
          end
        end
        hot_va[h]   = leaf_va[hot_leaf[h]];
        hot_ctx[h]  = leaf_ctx[hot_leaf[h]];
        if (region_bcast && h > 0 && (hot_va[h] & ~64'hfff) == ((hot_va[0] ^ 64'h1000) & ~64'hfff)) h--;
      end else begin
        k = $urandom % mapped_va.size();
        hot_va[h] = mapped_va[k] & ~64'hfff;
        hot_ctx[h] = mapped_ctx[k];
      end
    end

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      @(posedge clk);
      #1;
      cycle++;
      bench::drive();
      #3;
      bench::sample ();
      if (debug && cycle < 60)
        $display(
            "c%0d mv0 %0d mr0 %0d arr0 %0d cnt %0d fetch %0d start %0d live %h free %h res %0d wc %0d pmp %0d rd %0d",
            cycle,
            miss_valid[0],
            miss_ready[0],
            dut.u_req.arrive_valid_r[0],
            dut.u_req.count_r,
            dut.u_req.fetch_valid_r,
            dut.u_req.start_valid_r,
            dut.u_step.live,
            dut.u_step.o_walk_free,
            res_valid,
            wc_lookup_valid,
            pmp_req_valid,
            mem_rd_valid
        );
      if (debug && cycle % 20000 == 0) begin
        $display("c%0d issued %0d answered %0d fences %0d drops %0d walks %0d", cycle, issued, answered, fences,
                 drops, starts);
        $fflush();
      end
      if (stall_on && !stall_released && cycle > 20000) stall_released = 1;
      if (issued >= n_requests && answered == issued && !fence_active && port_mark_t < 0 && cycle > 100 &&
          (directed == 0 || cycle > stream_end))
        break;
      if (cycle > 400000) begin
        fail($sformatf("cycle limit reached with %0d of %0d answered", answered, issued), "cycle_limit");
        break;
      end
    end

    // Let every context drain, then check the pool is quiet. Inputs are no longer driven,
    // so we show the slices idle once the last fill has been written.
    repeat (8) @(posedge clk);
    #1 fill_idle = 1'b1;
    repeat (192) @(posedge clk);
    if (walk_active != '0) fail("walks still active at the end", "walks_active_end");
    if (full_check && max_outstanding != SLOTS) fail($sformatf("only %0d misses outstanding at most", max_outstanding), "outstanding_max");
    if (test_name == "merge" && (retries == 0 || 2 * starts >= issued)) fail("no merge or park seen", "merge_seen");
    if (test_name == "answer_race" && stale_picks == 0) fail("no held answer pick lost its walk", "stale_pick_seen");
    if (late_port && late_kept == 0) fail("no answer of a restarted walk was kept at a later port phase", "late_kept_seen");
    if (test_name == "errors" && access_faults == 0) fail("no access fault seen", "access_fault_seen");
    if (test_name == "watchdog" && (expiries == 0 || access_faults == 0)) fail("no watchdog expiry seen", "expiry_seen");
    if (fences_on && fences == 0) fail("no fence ran", "fence_seen");
    if (p_broadcast > 0 && (broadcasts == 0 || bcast_marks == 0)) fail("no broadcast covered a miss in flight", "bcast_drop_seen");
    if (region_bcast && (suspects == 0 || hot0_answers == 0)) fail("no walk kept running under a neighbour broadcast", "region_bcast_seen");
    if (directed == 0) begin
      if (entries == 0 || page_faults == 0) fail("no entries or no page faults", "entries_faults_seen");
      if (nested && (guest_faults == 0 || implicit_faults == 0)) fail("no guest-page fault or none from an implicit access", "guest_fault_seen");
      if (nested && wc_on && (gpa_hits == 0 || wcg_hits == 0)) fail("no G-stage cache hit", "g_cache_hit_seen");
    end else if (directed >= 4) begin
      if (g_step < directed - 3 || bcast_marks == 0)
        fail("the FORM 2 command met no walk of its page", "g_form2_seen");
      if (directed == 6 && g_table_answers != 1)
        fail($sformatf("%0d answers of the target after the command", g_table_answers), "g_table_answer_seen");
    end else begin
      if (entries == 0 || broadcasts < 50 || bcast_marks == 0) fail("stream too short or nothing covered", "stream_seen");
      if (directed == 1 && page_faults == 0) fail("no page fault among the covered walks", "stream_fault_seen");
      if (directed == 3 && g_covers < 3) fail("fewer than three covering G-stage commands", "g_cover_seen");
    end
    $display(
        "requests %0d answers %0d entries %0d page faults %0d access faults %0d retries %0d fills %0d walks %0d expiries %0d guest faults %0d implicit %0d G hits %0d %0d fences %0d broadcasts %0d drops %0d stale %0d stale picks %0d late kept %0d max outstanding %0d checks %0d",
        issued, answered, entries, page_faults, access_faults, retries, fills, starts, expiries, guest_faults, implicit_faults, gpa_hits, wcg_hits, fences,
        broadcasts, drops, stale_total, stale_picks, late_kept, max_outstanding, checks);
    if (directed >= 3)
      $display("FORM 2 commands passed over %0d walks, %0d of them from a walk-cache table below a covered page",
               g_passed, g_passed_cached);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
