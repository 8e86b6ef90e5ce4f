// Walker pool unit testbench
module tb_walker;
  import ist_pkg::*;

  localparam int NP = 8;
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
  int    p_broadcast;  // percent of fences that are broadcasts
  int    fence_gap;
  bit    stall_on;
  bit    full_check;
  int    wd_limit;
  bit    debug;

  // Failure accounting
  int    errors = 0;
  int    checks = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR: %s", cycle, msg);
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

  function automatic longint unsigned mem_now(input longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 64'd0;
  endfunction

  function automatic longint unsigned mem_at(input longint unsigned addr, input longint t);
    longint unsigned v;
    v = mem_now(addr);
    for (int i = changes.size() - 1; i >= 0; i--) begin
      if (changes[i].addr == addr && changes[i].t > t) v = changes[i].old_value;
    end
    return v;
  endfunction

  // Contexts
  typedef struct {
    longint unsigned satp;
    bit pbmte;
  } context_t;
  context_t ctxs[NCTX];
  longint unsigned mapped_va[$];
  int mapped_ctx[$];
  longint unsigned leaf_addr[$];  // non-NAPOT leaf PTE addresses that fences may change
  int leaf_ctx[$];
  longint unsigned leaf_va[$];

  function automatic int ctx_of_port(input int port, input int which);
    return (port + 3 * which) % NCTX;
  endfunction

  function automatic bit ctx_used_by(input int c, input int port);
    return global_mode || ctx_of_port(port, 0) == c || ctx_of_port(port, 1) == c;
  endfunction

  function automatic int levels_of(input longint unsigned satp);
    return satp[63:60] == 4'd9 ? 4 : 3;
  endfunction

  function automatic longint unsigned sext_va(input longint unsigned va, input int levels);
    int top;
    top = 12 + 9 * levels - 1;
    for (int b = top + 1; b < 64; b++) va[b] = va[top];
    return va;
  endfunction

  // Walk model, written from the Sv39 and Sv48 translation process
  typedef struct {
    bit fault;
    bit [4:0] cause;
    bit walk_fault;  // fault found before the permission check
    ist_entry_t entry;
    longint unsigned final_pte;
    bit touches_stall;
  } model_t;

  function automatic bit [4:0] page_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return 5'd12;
      ACC_STORE, ACC_AMO: return 5'd15;
      default: return 5'd13;
    endcase
  endfunction

  function automatic bit [4:0] access_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return 5'd1;
      ACC_STORE, ACC_AMO: return 5'd7;
      default: return 5'd5;
    endcase
  endfunction

  function automatic model_t model_walk(input longint unsigned va, input longint unsigned satp, input bit pbmte,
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

  // Page tables
  function automatic longint unsigned alloc_table();
    return next_table++;
  endfunction

  function automatic longint unsigned rand_leaf(input int level, input bit napot);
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

  function automatic void map_page(input int c, input longint unsigned va, input int level, input bit napot);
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

  function automatic longint unsigned pick_index(input int i);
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

  function automatic void build_tables();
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
    bit              dropped;    // a broadcast covered it in flight: drop and reissue
    int              drop_fence;
    longint          t_ready;    // earliest reissue
    int              retries;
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
  localparam int ANSWER_LIMIT = 5;  // answer FIFO and the selected answer
  int drops = 0;
  int drv_slot[NS];
  bit miss_taken[NS];
  longint unsigned hot_va[4];
  int hot_ctx[4];
  int hot_leaf[4];

  // Every port answers the context read in the same cycle
  function automatic void drive_ctx();
    for (int p = 0; p < NP; p++) begin
      ctx[p] = '0;
      ctx[p].va = slot[p*MQ+int'(ctx_mq)].va;
      ctx[p].satp = ctxs[slot[p*MQ+int'(ctx_mq)].ctx_id].satp;
      ctx[p].vsatp = 64'h0;
      ctx[p].hgatp = 64'h0;
    end
  endfunction

  function automatic ist_probe_t make_probe(input int s);
    ist_probe_t p;
    longint unsigned satp;
    p = '0;
    satp = ctxs[slot[s].ctx_id].satp;
    p.port = PORT_W'(s / MQ);
    p.mq = MQ_W'(s % MQ);
    p.key.vpn = slot[s].va[49:12];
    p.key.stage = STG_S;
    p.key.s_mode = satp[63:60] == 4'd9;
    p.key.asid = satp[59:44];
    p.key.core = CORE_W'(s / MQ);
    p.attr = slot[s].attr;
    return p;
  endfunction

  function automatic void new_request(input int s);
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
    slot[s].busy = 1;
    slot[s].in_walker = 0;
    slot[s].reissue = 1;
    slot[s].t_first = -1;
    slot[s].t_req = -1;
    slot[s].dropped = 0;
    slot[s].t_ready = cycle;
    slot[s].retries = 0;
    issued++;
  endfunction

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

  function automatic bit fence_covers(input fence_rec_t f, input longint unsigned va, input int c);
    model_t m;
    model_t mf;
    ist_req_attr_t attr;
    attr = '0;
    m = model_walk(va, ctxs[c].satp, ctxs[c].pbmte, attr, 0, cycle);
    if (f.op.has_asid && (f.op.asid != ctxs[c].satp[59:44] || (!m.walk_fault && m.entry.glob))) return 0;
    if (f.op.has_addr) begin
      mf = model_walk(sext_va(f.va, levels_of(ctxs[c].satp)), ctxs[c].satp, ctxs[c].pbmte, attr, 0, cycle);
      return mf.final_pte == m.final_pte;
    end
    return 1;
  endfunction

  // Candidate times: the last covering fence start before t_req, then every later change
  function automatic void candidate_times(input longint unsigned va, input int c, input longint t_req,
                                          input longint t_now, ref longint times[$]);
    longint lower;
    lower = 0;
    foreach (fence_log[i]) begin
      if (fence_log[i].t <= t_req && fence_covers(fence_log[i], va, c)) lower = fence_log[i].t;
    end
    times.delete();
    times.push_back(lower);
    foreach (changes[i]) begin
      if (changes[i].t > lower && changes[i].t <= t_now) times.push_back(changes[i].t);
    end
  endfunction

  function automatic bit entry_equal(input ist_entry_t got, input ist_entry_t exp, input int port,
                                     input bit exact_glob);
    if (got.vpn != exp.vpn || got.ppn != exp.ppn || got.size != exp.size ||
        got.leaf_size != exp.leaf_size || got.napot != exp.napot || got.stage != exp.stage ||
        got.s_mode != exp.s_mode || got.g_mode != 0 || got.asid != exp.asid || got.vmid != 0 ||
        got.slot != 0 || got.perm != exp.perm || got.gperm != 0 || got.pbmt != exp.pbmt)
      return 0;
    if (got.glob && !exp.glob) return 0;
    if (exact_glob && got.glob != exp.glob) return 0;
    if (!global_mode && port >= 0 && int'(got.core) != port) return 0;
    return 1;
  endfunction

  // Checks of one answer
  function automatic void check_answer(input ist_result_t r);
    int s;
    longint times[$];
    bit ok;
    s = int'(r.port) * MQ + int'(r.mq);
    checks++;
    if (!slot[s].busy || !slot[s].in_walker) begin
      fail($sformatf("answer for slot %0d that holds no accepted miss", s));
      return;
    end
    slot[s].in_walker = 0;
    if (r.kind == RES_RETRY) begin
      retries++;
      slot[s].retries++;
      if (slot[s].retries > 16) fail($sformatf("slot %0d retried %0d times", s, slot[s].retries));
      slot[s].reissue = 1;
      slot[s].t_ready = cycle + 1 + $urandom % 8;
      if (slot[s].dropped) begin
        slot[s].dropped = 0;
        slot[s].t_req = -1;
      end
      return;
    end
    // Like the port, drop the answer of a miss that a broadcast covered and send it again.
    // Only the answers already chosen when the broadcast started may still show the old
    // memory, and the walker holds at most ANSWER_LIMIT of them.
    if (slot[s].dropped) begin
      bit fresh;
      candidate_times(slot[s].va, slot[s].ctx_id, cycle, cycle, times);
      fresh = 0;
      foreach (times[i]) begin
        model_t m;
        m = model_walk(slot[s].va, ctxs[slot[s].ctx_id].satp, ctxs[slot[s].ctx_id].pbmte, slot[s].attr, 1, times[i]);
        if (m.touches_stall && r.kind == RES_FAULT && r.cause == access_cause(slot[s].attr.access)) fresh = 1;
        if (m.fault && r.kind == RES_FAULT && r.cause == m.cause) fresh = 1;
        if (!m.fault && r.kind == RES_ENTRY && entry_equal(r.entry, m.entry, s / MQ, !wc_on)) fresh = 1;
      end
      if (!fresh) begin
        stale_answers[slot[s].drop_fence]++;
        stale_total++;
        if (stale_answers[slot[s].drop_fence] > ANSWER_LIMIT)
          fail($sformatf("slot %0d answered from a walk that a broadcast marked", s));
      end
      slot[s].dropped = 0;
      slot[s].t_req = -1;
      slot[s].reissue = 1;
      slot[s].t_ready = cycle + 1 + $urandom % 8;
      drops++;
      return;
    end
    candidate_times(slot[s].va, slot[s].ctx_id, slot[s].t_req, cycle, times);
    ok = 0;
    foreach (times[i]) begin
      model_t m;
      m = model_walk(slot[s].va, ctxs[slot[s].ctx_id].satp, ctxs[slot[s].ctx_id].pbmte, slot[s].attr, 1, times[i]);
      if (m.touches_stall && r.kind == RES_FAULT && r.cause == access_cause(slot[s].attr.access)) ok = 1;
      if (m.fault && r.kind == RES_FAULT && r.cause == m.cause) ok = 1;
      if (!m.fault && r.kind == RES_ENTRY && entry_equal(r.entry, m.entry, s / MQ, !wc_on)) ok = 1;
      if (!ok && i == times.size() - 1) begin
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
             ));
      end
    end
    if (r.kind == RES_ENTRY) entries++;
    else if (r.cause == access_cause(slot[s].attr.access)) access_faults++;
    else page_faults++;
    slot[s].busy = 0;
    answered++;
    outstanding--;
  endfunction

  function automatic void check_fill(input ist_entry_t e);
    bit ok;
    bit any_ctx;
    ok = 0;
    any_ctx = 0;
    fills++;
    // Only a fill shown before the fence started may still transfer during it
    if ((fence_active || fence_start) && !(fill_shown_t >= 0 && fill_shown_t <= fence_t_start))
      fail("fill during a fence");
    for (int c = 0; c < NCTX; c++) begin
      longint unsigned satp;
      longint unsigned va;
      longint times[$];
      ist_req_attr_t attr;
      satp = ctxs[c].satp;
      if (satp[59:44] != e.asid || (satp[63:60] == 4'd9) != e.s_mode) continue;
      if (!ctx_used_by(c, int'(e.core))) continue;
      any_ctx = 1;
      va = sext_va({26'd0, e.vpn, 12'd0}, levels_of(satp));
      attr = '0;
      // A fill held across a fence start was produced when it was first shown
      candidate_times(va, c, fill_shown_t >= 0 ? longint'(fill_shown_t) : cycle,
                      fill_shown_t >= 0 ? longint'(fill_shown_t) : cycle, times);
      foreach (times[i]) begin
        model_t m;
        m = model_walk(va, satp, ctxs[c].pbmte, attr, 0, times[i]);
        if (!m.walk_fault && entry_equal(e, m.entry, -1, !wc_on)) ok = 1;
      end
    end
    if (!any_ctx || !ok)
      fail($sformatf(
           "fill vpn %h asid %h core %0d ppn %h size %0d does not match the model", e.vpn, e.asid, e.core, e.ppn, e.size
           ));
    checks++;
  endfunction

  // Walk-cache model: the deepest cached table for a key
  typedef struct {ist_wc_fill_t f;} wc_entry_t;
  wc_entry_t wc_store[$];
  ist_wc_result_t wc_pipe[3];
  logic wc_pipe_valid[3];
  ist_pmp_rsp_t pmp_pipe[3];
  logic pmp_pipe_valid[3];

  function automatic ist_wc_result_t wc_lookup_model(input ist_wc_lookup_t l);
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
      if (f.asid != l.asid) continue;
      if (!global_mode && f.core != l.core) continue;
      if (!r.hit || f.level < r.level) begin
        r.hit   = 1;
        r.level = f.level;
        r.ppn   = f.ppn;
      end
    end
    return r;
  endfunction

  function automatic void check_wc_fill(input ist_wc_fill_t f);
    bit ok;
    ok = 0;
    for (int c = 0; c < NCTX; c++) begin
      longint unsigned satp;
      longint unsigned va;
      longint unsigned a;
      longint unsigned pte;
      int levels;
      satp = ctxs[c].satp;
      if (satp[59:44] != f.asid || (satp[63:60] == 4'd9) != f.s_mode) continue;
      if (!ctx_used_by(c, int'(f.core))) continue;
      levels = levels_of(satp);
      va = sext_va({26'd0, f.vpn, 12'd0}, levels);
      a = satp[43:0];
      for (int i = levels - 1; i > int'(f.level); i--) begin
        pte = mem_now((a << 12) + ((va >> (12 + 9 * i)) & 64'h1ff) * 8);
        a   = pte[53:10];
      end
      if (a == f.ppn) ok = 1;
    end
    if (!ok)
      fail($sformatf("walk-cache fill vpn %h level %0d ppn %h is not a table of the walk", f.vpn, f.level, f.ppn));
    checks++;
  endfunction

  // Memory model
  typedef struct {
    int walk;
    longint unsigned addr;
    longint due;
  } mem_req_t;
  mem_req_t mem_pend[$];
  bit stall_released = 0;
  int wd_count[NW];

  // Per-cycle input drive
  task automatic drive();
    // Answers, fills and reads take backpressure
    res_ready <= ($urandom % 100) < p_res_ready;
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
        k = due[$urandom%due.size()];
        mem_rsp_valid <= 1'b1;
        mem_rsp.walk  <= WALK_W'(mem_pend[k].walk);
        mem_rsp.amo   <= 1'b0;
        mem_rsp.err   <= slverr_addr.exists(mem_pend[k].addr);
        mem_rsp.data  <= slverr_addr.exists(mem_pend[k].addr) ? 64'hdead : mem_now(mem_pend[k].addr);
        mem_pend.delete(k);
      end
    end

    // Walk cache and PMP answer two cycles after the request
    wc_result_valid <= wc_pipe_valid[1];
    wc_result <= wc_pipe[1];
    pmp_rsp_valid <= pmp_pipe_valid[1];
    pmp_rsp <= pmp_pipe[1];

    // Watchdog
    for (int w = 0; w < NW; w++) begin
      watchdog_expire[w] <= wd_count[w] == wd_limit;
    end

    // Fences, each after a change of one leaf PTE
    fence_start <= 1'b0;
    if (fences_on && !fence_active && cycle >= fence_t_next && leaf_addr.size() > 0) begin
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
      if (idle && ($urandom % 100) < p_issue) begin
        int s;
        int found;
        found = -1;
        for (int tries = 0; tries < 8 && found < 0; tries++) begin
          s = $urandom % SLOTS;
          if (slot[s].busy && slot[s].reissue && slot[s].t_ready <= cycle) found = s;
          else if (!slot[s].busy && issued < n_requests) begin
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
  task automatic sample ();
    drive_ctx();
    #1;
    // Slice misses
    for (int k = 0; k < NS; k++) begin
      if (miss_valid[k] && miss_ready[k]) begin
        int s;
        s = drv_slot[k];
        if (slot[s].in_walker) fail("slot sent twice");
        slot[s].in_walker = 1;
        if (slot[s].t_req < 0) slot[s].t_req = cycle;
        if (slot[s].t_first < 0) begin
          slot[s].t_first = cycle;
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
        end
        miss_taken[k] = 1;
      end
    end

    // Answers and fills
    if (res_valid && res_ready) check_answer(res);
    if (fence_start && fence_op.broadcast) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot[s].busy && slot[s].in_walker && fence_covers(fence_log[$], slot[s].va, slot[s].ctx_id))
        begin
          slot[s].dropped = 1;
          slot[s].drop_fence = fence_log.size() - 1;
        end
      end
    end
    if (fill_valid && !fill_ready && fill_shown_t < 0) fill_shown_t = cycle;
    if (fill_valid && fill_ready) begin
      check_fill(fill);
      fill_shown_t = -1;
      fill_written.push_back(cycle + 1 + $urandom % 6);
    end
    while (fill_written.size() > 0 && fill_written[0] < cycle - 10) void'(fill_written.pop_front());

    // Walk cache
    if (fence_start) wc_store.delete();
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

    // PMP
    pmp_pipe[1] = pmp_pipe[0];
    pmp_pipe_valid[1] = pmp_pipe_valid[0];
    pmp_pipe_valid[0] = pmp_req_valid;
    if (pmp_req_valid) begin
      pmp_pipe[0].walk = pmp_req.walk;
      pmp_pipe[0].ok   = !denied_page.exists(pmp_req.addr >> 12);
      if (pmp_req.write) fail("PMP check of a write");
      if (pmp_req.addr[2:0] != 0) fail("PTE address not aligned");
    end

    // Memory
    if (mem_rd_valid && mem_rd_ready) begin
      int lat;
      lat = 20 + $urandom % 41;
      foreach (mem_pend[i]) if (mem_pend[i].walk == int'(mem_rd.walk)) fail("second read of one walk");
      mem_pend.push_back('{walk: int'(mem_rd.walk), addr: longint'(mem_rd.addr), due: cycle + lat});
    end
    if (mem_amo_valid) fail("AtomicCompare in the native build");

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
      if (!fence_active) fail("fence done without a fence");
      foreach (fill_written[i]) if (fill_written[i] >= cycle) fail("fence done before a fill was written");
      if (cycle - fence_t_start > 40) fail($sformatf("fence took %0d cycles", cycle - fence_t_start));
      fence_active = 0;
    end
    if (fence_active && cycle - fence_t_start > 200) begin
      fail("fence never done");
      fence_active = 0;
    end

    // Requests that wait too long
    for (int s = 0; s < SLOTS; s++) begin
      if (slot[s].busy && slot[s].t_first >= 0 && cycle - slot[s].t_first > 40000) begin
        fail($sformatf("slot %0d unanswered for %0d cycles", s, cycle - slot[s].t_first));
        slot[s].busy = 0;
      end
    end
  endtask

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
    p_broadcast = 0;
    fence_gap = 40;
    stall_on = 0;
    full_check = 0;
    wd_limit = 1 << 30;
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
      "fence_storm": begin
        fences_on = 1;
        global_mode = 1'b1;
        p_hot = 80;
        p_issue = 60;
        n_requests = 4000;
        fence_gap = 2;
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
    for (int w = 0; w < NW; w++) wd_count[w] = 0;
    for (int i = 0; i < 3; i++) begin
      wc_pipe_valid[i] = 0;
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
    wc_result = '0;
    pmp_rsp_valid = 0;
    pmp_rsp = '0;
    fence_start = 0;
    fence_op = '0;
    watchdog_expire = '0;

    build_tables();
    for (int h = 0; h < 4; h++) begin
      int k;
      if (fences_on) begin
        hot_leaf[h] = $urandom % leaf_addr.size();
        hot_va[h]   = leaf_va[hot_leaf[h]];
        hot_ctx[h]  = leaf_ctx[hot_leaf[h]];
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
      drive();
      #3;
      sample ();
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
      if (issued >= n_requests && answered == issued && !fence_active && cycle > 100) break;
      if (cycle > 400000) begin
        fail($sformatf("cycle limit reached with %0d of %0d answered", answered, issued));
        break;
      end
    end

    // Let every context drain, then check the pool is quiet
    repeat (200) @(posedge clk);
    if (walk_active != '0) fail("walks still active at the end");
    if (full_check && max_outstanding != SLOTS) fail($sformatf("only %0d misses outstanding at most", max_outstanding));
    if (test_name == "merge" && (retries == 0 || 2 * starts >= issued)) fail("no merge or park seen");
    if (test_name == "errors" && access_faults == 0) fail("no access fault seen");
    if (test_name == "watchdog" && (expiries == 0 || access_faults == 0)) fail("no watchdog expiry seen");
    if (fences_on && fences == 0) fail("no fence ran");
    if (p_broadcast > 0 && (broadcasts == 0 || drops == 0)) fail("no broadcast covered a miss in flight");
    if (entries == 0 || page_faults == 0) fail("no entries or no page faults");
    $display(
        "requests %0d answers %0d entries %0d page faults %0d access faults %0d retries %0d fills %0d walks %0d expiries %0d fences %0d broadcasts %0d drops %0d stale %0d max outstanding %0d checks %0d",
        issued, answered, entries, page_faults, access_faults, retries, fills, starts, expiries, fences,
        broadcasts, drops, stale_total, max_outstanding, checks);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
