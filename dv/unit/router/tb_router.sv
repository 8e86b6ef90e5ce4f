// Unit testbench of ist_router
module tb_router
  import ist_pkg::*;
#(
    parameter int NP = 8,
    parameter int NS = 8,
    parameter int NG = 16
);

  localparam int NSRC = NS + 1;
  localparam int SLICE_IDX_W = NS > 1 ? $clog2(NS) : 1;
  localparam int DW = GIANT_DATA_W;
  localparam int CKW = GIANT_CHECK_W;
  localparam int CODE_W = DW + CKW;
  localparam int MQ_DEPTH = 16;
  localparam longint INF = 64'h7fff_ffff_ffff_ffff;

  // Clock, reset and run control
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;
  string test_name;
  int run_cycles;
  int watchdog;
  logic global_mode = 1'b0;

  always #5 clk = ~clk;

  // DUT signals
  logic             [NS-1:0] port_probe_req   [NP];
  ist_probe_t       [NS-1:0] port_probe       [NP];
  logic             [NS-1:0] port_accept      [NP];
  logic                      port_res_valid   [NP];
  ist_result_t               port_res         [NP];
  logic                      port_res_ready   [NP];
  logic                      slice_probe_valid[NS];
  ist_slice_probe_t          slice_probe      [NS];
  logic                      slice_probe_ready[NS];
  logic                      slice_res_valid  [NS];
  ist_result_t               slice_res        [NS];
  logic                      slice_res_ready  [NS];
  logic                      fix_valid        [NS];
  ist_giant_fix_t            fix              [NS];
  logic                      slice_fill_valid [NS];
  ist_entry_t                slice_fill       [NS];
  logic                      slice_fill_ready [NS];
  logic                      slice_fill_busy  [NS];
  logic                      walk_res_valid;
  ist_result_t               walk_res;
  logic                      walk_res_ready;
  logic                      walk_fill_valid;
  ist_entry_t                walk_fill;
  logic                      walk_fill_ready;
  logic                      fill_idle;
  logic                      fence_start;
  ist_fence_op_t             fence_op;
  logic                      fence_done;
  ist_err_t                  giant_err;
  ist_inj_t                  giant_inj;
  logic                      giant_inj_taken;

  ist_router #(
      .NUM_PORTS(NP),
      .NUM_SLICES(NS),
      .GIANT_ENTRIES(NG)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_global_mode(global_mode),
      .i_ctrl_global_mode(global_mode),
      .i_port_probe_req(port_probe_req),
      .i_port_probe(port_probe),
      .o_port_accept(port_accept),
      .o_port_res_valid(port_res_valid),
      .o_port_res(port_res),
      .i_port_res_ready(port_res_ready),
      .o_slice_probe_valid(slice_probe_valid),
      .o_slice_probe(slice_probe),
      .i_slice_probe_ready(slice_probe_ready),
      .i_slice_res_valid(slice_res_valid),
      .i_slice_res(slice_res),
      .o_slice_res_ready(slice_res_ready),
      .i_slice_giant_fix_valid(fix_valid),
      .i_slice_giant_fix(fix),
      .o_slice_fill_valid(slice_fill_valid),
      .o_slice_fill(slice_fill),
      .i_slice_fill_ready(slice_fill_ready),
      .i_slice_fill_busy(slice_fill_busy),
      .i_walk_res_valid(walk_res_valid),
      .i_walk_res(walk_res),
      .o_walk_res_ready(walk_res_ready),
      .i_walk_fill_valid(walk_fill_valid),
      .i_walk_fill(walk_fill),
      .o_walk_fill_ready(walk_fill_ready),
      .o_fill_idle(fill_idle),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .o_giant_err(giant_err),
      .i_giant_inj(giant_inj),
      .o_giant_inj_taken(giant_inj_taken)
  );

  // Reference SEC-DED. Data bit i sits at the i-th codeword position that is not a power
  // of two, and the check word is the overall parity above the Hamming bits.
  function automatic int code_pos(input int i);
    int pos = 0;
    int seen = -1;
    while (seen < i) begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end
    return pos;
  endfunction

  function automatic logic [CKW-1:0] ref_enc(input logic [DW-1:0] d);
    logic [CKW-2:0] ham = '0;
    for (int i = 0; i < DW; i++) begin
      if (d[i]) ham ^= (CKW - 1)'(code_pos(i));
    end
    return {^{d, ham}, ham};
  endfunction

  typedef struct {
    logic [DW-1:0] data;
    logic [SYN_W-1:0] syndrome;
    bit clean;
    bit corrected;
    bit bad;
  } dec_t;

  function automatic dec_t ref_dec(input logic [DW-1:0] d, input logic [CKW-1:0] c);
    dec_t r;
    logic [CKW-2:0] syn;
    logic overall;
    syn = ref_enc(d) [CKW-2:0] ^ c[CKW-2:0];
    overall = ^{d, c};
    r.data = d;
    r.syndrome = SYN_W'({overall, syn});
    r.clean = !overall && syn == '0;
    r.corrected = 1'b0;
    r.bad = 1'b0;
    if (!r.clean) begin
      if (!overall) r.bad = 1'b1;
      else if ((syn & (syn - 1'b1)) == '0) r.corrected = 1'b1;  // check bit or overall bit
      else begin
        r.bad = 1'b1;
        for (int i = 0; i < DW; i++) begin
          if (code_pos(i) == int'(syn)) begin
            r.data[i] = ~d[i];
            r.bad = 1'b0;
            r.corrected = 1'b1;
          end
        end
      end
    end
    return r;
  endfunction

  function automatic ist_entry_t entry_of(input logic [DW-1:0] d);
    return ist_entry_t'(d[ENTRY_W-1:0]);
  endfunction

  // Any key that could match both entries, compared at the larger page
  function automatic bit ref_overlap(input ist_entry_t a, input ist_entry_t b);
    logic [VPN_W-1:0] big;
    big = ist_size_mask(a.size);
    if (b.size > a.size) big = ist_size_mask(b.size);
    if (((a.vpn ^ b.vpn) & big) != '0) return 0;
    if (a.stage != b.stage) return 0;
    if (a.stage != STG_G && a.s_mode != b.s_mode) return 0;
    if ((a.stage == STG_G || a.stage == STG_VSG) && a.g_mode != b.g_mode) return 0;
    if (a.stage != STG_S && a.vmid != b.vmid) return 0;
    if (a.stage != STG_G && !a.glob && !b.glob && a.asid != b.asid) return 0;
    if (!global_mode && a.core != b.core) return 0;
    return 1;
  endfunction

  function automatic bit covered_at(input logic [DW-1:0] d, input ist_fence_op_t f);
    return d[DW-1] && ist_fence_covers(entry_of(d), f);
  endfunction

  function automatic int slice_of(input logic [VPN_W-1:0] vpn);
    return int'(SLICE_IDX_W'(ist_slice_hash(vpn)));
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Giant-array model. Each version of a stored word may be present from t_maybe until
  // t_gone and must be present from t_present until t_maybe_gone.
  typedef struct {
    int id;
    logic [DW-1:0] data;
    logic [CKW-1:0] check;
    longint t_maybe;
    longint t_present;
    longint t_maybe_gone;
    longint t_gone;
    bit unresolved;
  } ver_t;

  ver_t vers[int];
  int next_ver = 0;
  int next_id = 0;
  int pend_fill = -1;  // version of the giant fill in flight
  int pend_victims[$];

  function automatic longint lmin(input longint a, input longint b);
    return a < b ? a : b;
  endfunction

  function automatic bit possible_at(input ver_t v, input longint t);
    return v.t_maybe <= t && t < v.t_gone;
  endfunction

  function automatic bit certain_at(input ver_t v, input longint t);
    return v.t_present <= t && t < v.t_maybe_gone;
  endfunction

  function automatic bit key_hits(input logic [DW-1:0] d, input ist_key_t k);
    return d[DW-1] && ist_key_match(entry_of(d), k, global_mode, 1'b0);
  endfunction

  int giant_checks = 0;
  longint bcast_done_t[$];  // cycles of the broadcast done pulses since reset
  int giant_hits_seen = 0;
  int giant_must_hits = 0;

  task automatic check_lookup(input ist_key_t k, input longint t, input ist_slice_probe_t sp);
    bit found = 0;
    bit must = 0;
    int bcasts = 0;
    giant_checks++;
    // The probe carries the giant array's broadcast count of its lookup cycle
    foreach (bcast_done_t[i]) if (bcast_done_t[i] < t) bcasts++;
    if (sp.seen.too_old || (sp.seen.count != SEEN_W'(bcasts)))
      fail($sformatf("probe looked up at %0d carries count %0d, expected %0d", t, sp.seen.count, SEEN_W'(bcasts)));
    foreach (vers[i]) begin
      if (possible_at(vers[i], t) && key_hits(vers[i].data, k)) begin
        if (sp.giant_hit && vers[i].data == sp.giant_data && vers[i].check == sp.giant_check)
          found = 1;
        if (certain_at(vers[i], t)) must = 1;
      end
    end
    if (must) giant_must_hits++;
    if (sp.giant_hit) begin
      giant_hits_seen++;
      if (!found)
        fail($sformatf(
             "giant hit on word %h/%h that the model cannot hold at %0d",
             sp.giant_data,
             sp.giant_check,
             t
             ));
      if (32'(sp.giant_idx) >= NG) fail("giant index out of range");
    end else if (must) begin
      fail($sformatf("giant miss where the model holds a matching word at %0d (vpn %h)", t, k.vpn));
    end
  endtask

  task automatic model_fill(input ist_entry_t e, input longint h);
    ver_t nv;
    int   occupied  [int];
    int   victim_ids[int];
    nv.id = next_id++;
    nv.data = {1'b1, e};
    nv.check = ref_enc(nv.data);
    nv.t_maybe = h + 2;
    nv.t_present = INF;
    nv.t_maybe_gone = INF;
    nv.t_gone = INF;
    nv.unresolved = 1;
    pend_victims.delete();
    foreach (vers[i]) begin
      if (vers[i].t_gone != INF || !vers[i].data[DW-1]) continue;
      if (ref_overlap(entry_of(vers[i].data), e)) begin
        pend_victims.push_back(i);
        victim_ids[vers[i].id] = 1;
      end
    end
    foreach (vers[i]) begin
      if (victim_ids.exists(vers[i].id)) vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, h + 2);
      else if (vers[i].t_gone == INF && vers[i].data[DW-1]) occupied[vers[i].id] = 1;
    end
    // A full array evicts an entry that the model cannot name
    if (occupied.num() + 1 > NG) begin
      foreach (vers[i]) vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, h + 2);
    end
    pend_fill = next_ver;
    vers[next_ver++] = nv;
  endtask

  task automatic resolve_fill(input longint t);
    if (pend_fill < 0) return;
    vers[pend_fill].t_present  = lmin(vers[pend_fill].t_present, t);
    vers[pend_fill].unresolved = 0;
    foreach (pend_victims[j]) vers[pend_victims[j]].t_gone = lmin(vers[pend_victims[j]].t_gone, t);
    pend_victims.delete();
    pend_fill = -1;
  endtask

  task automatic model_fence(input ist_fence_op_t f, input longint s, input longint d);
    foreach (vers[i]) begin
      bit   cov;
      dec_t dc;
      if (vers[i].t_gone <= d) continue;
      dc  = ref_dec(vers[i].data, vers[i].check);
      cov = covered_at(vers[i].data, f) || !dc.clean;
      if (vers[i].unresolved) begin
        if (cov) vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, s + 1);
      end else if (vers[i].t_present > d) begin
        if (cov) vers[i].t_gone = lmin(vers[i].t_gone, d + 1);
        vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, d + 1);
      end else if (cov) begin
        vers[i].t_gone = lmin(vers[i].t_gone, d + 1);
        vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, s + 1);
      end
    end
  endtask

  task automatic model_drop(input logic [DW-1:0] d, input logic [CKW-1:0] c, input longint l,
                            input longint f);
    int ids[int];
    foreach (vers[i]) begin
      if (vers[i].data == d && vers[i].check == c && possible_at(vers[i], l)) ids[vers[i].id] = 1;
    end
    foreach (vers[i]) begin
      if (ids.exists(vers[i].id)) begin
        vers[i].t_gone = lmin(vers[i].t_gone, f + 1);
        vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, f + 1);
      end else if (vers[i].t_maybe > l && vers[i].t_gone > f) begin
        vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, f + 1);
      end
    end
  endtask

  task automatic add_clean(input int i, input longint f, input bit bounded);
    ver_t c;
    dec_t dc;
    dc = ref_dec(vers[i].data, vers[i].check);
    if (!dc.corrected) return;
    foreach (vers[j]) begin
      if (vers[j].id == vers[i].id && vers[j].data == dc.data && vers[j].check == ref_enc(
              dc.data
          ) && vers[j].t_gone == vers[i].t_gone)
        return;
    end
    c = vers[i];
    c.data = dc.data;
    c.check = ref_enc(dc.data);
    c.t_maybe = f + 1;
    c.t_present = bounded ? f + 2 + NG : INF;
    c.unresolved = 0;
    if (bounded) begin
      vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, f + 1);
      vers[i].t_gone = lmin(vers[i].t_gone, f + 2 + NG);
    end else begin
      vers[i].t_maybe_gone = lmin(vers[i].t_maybe_gone, f + 1);
    end
    vers[next_ver++] = c;
  endtask

  task automatic model_scrub(input logic [DW-1:0] d, input logic [CKW-1:0] c, input longint l,
                             input longint f);
    int hit_list [$];
    int late_list[$];
    foreach (vers[i]) begin
      dec_t dc;
      if (vers[i].data == d && vers[i].check == c && possible_at(
              vers[i], l
          ) && vers[i].t_gone > f) begin
        hit_list.push_back(i);
      end else if (vers[i].t_maybe > l && vers[i].t_gone > f && !vers[i].unresolved) begin
        dc = ref_dec(vers[i].data, vers[i].check);
        if (dc.corrected) late_list.push_back(i);
      end
    end
    foreach (hit_list[j]) add_clean(hit_list[j], f, 1);
    foreach (late_list[j]) add_clean(late_list[j], f, 0);
  endtask

  task automatic prune_model();
    int old[$];
    foreach (vers[i]) begin
      if (vers[i].t_gone < cyc - 2000) old.push_back(i);
    end
    foreach (old[j]) vers.delete(old[j]);
  endtask

  // Stimulus state
  typedef struct {
    ist_probe_t probe;
    int slice;
  } miss_t;

  typedef struct {
    ist_probe_t probe;
    longint t_lookup;
  } exp_probe_t;

  miss_t port_q[NP][$];
  exp_probe_t exp_probe[NS][$];
  ist_result_t exp_res[NSRC][NP][$];
  ist_entry_t exp_fill[NS][$];
  logic [NS-1:0] req_shown[NP];
  ist_probe_t shown_probe[NP][NS];

  // Knobs
  int p_probe_ready = 80;
  int p_port_ready = 80;
  int p_res = 30;
  int p_fill = 3;
  int p_giant_fill = 40;
  int p_fence = 1;
  int p_inj = 2;
  int p_new_miss = 60;
  int p_slice_fill_ready = 70;
  bit fixes_on = 1;
  bit rand_traffic = 1;
  int giant_probe_share = 50;

  // Counters
  int probes_accepted = 0;
  int probes_delivered = 0;
  int results_sent = 0;
  int results_delivered = 0;
  int fills_sent = 0;
  int fills_delivered = 0;
  int giant_fills = 0;
  int fences_done = 0;
  int injections = 0;
  int fixes_sent = 0;
  int reports_seen = 0;
  int res_seq = 0;

  // Source drivers
  logic src_valid_drv[NSRC];
  ist_result_t src_res_drv[NSRC];
  logic src_ready_seen[NSRC];

  // Fence state
  bit fence_active = 0;
  longint fence_s = 0;
  ist_fence_op_t fence_op_r;

  // Fixes waiting to be sent, one per slice per cycle
  typedef struct {
    ist_giant_fix_t fix;
    logic [DW-1:0] data;
    logic [CKW-1:0] check;
    longint t_lookup;
  } fix_job_t;
  fix_job_t fix_jobs[NS][$];
  fix_job_t fix_now[NS];
  bit fix_now_valid[NS];

  typedef struct {
    ist_giant_fix_t fix;
    longint t;
    bit used;
  } fix_log_t;
  fix_log_t fix_log[$];

  // Injection
  bit inj_armed = 0;
  ist_inj_t inj_cfg;
  longint inj_armed_at = 0;

  // Busy timers of the slice fill side
  int busy_timer[NS];

  // Giant key pools
  logic [VPN_W-1:0] region_pool[4];
  int giant_seen_total = 0;

  function automatic ist_key_t random_key(input bit giant_like);
    ist_key_t k;
    k = '0;
    k.vpn = {$urandom, $urandom};
    if (giant_like) begin
      k.vpn = region_pool[$urandom_range(0, 3)] | (VPN_W'($urandom) & VPN_W'(27'h7ff_ffff));
      if ($urandom_range(0, 1)) k.vpn[26:18] = 9'($urandom_range(0, 1));
    end
    k.stage  = ist_stage_e'($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0);
    k.s_mode = 1'($urandom_range(0, 1));
    k.g_mode = 1'($urandom_range(0, 1));
    k.asid   = 16'($urandom_range(1, 2));
    k.vmid   = 14'($urandom_range(5, 6));
    k.slot   = 5'($urandom);
    k.core   = 3'($urandom_range(0, 1));
    return k;
  endfunction

  function automatic ist_entry_t random_giant(input ist_key_t k);
    ist_entry_t e;
    e = '0;
    e.size = $urandom_range(0, 3) == 0 ? SZ_512G : SZ_1G;
    e.leaf_size = e.size;
    e.vpn = k.vpn;
    e.ppn = {$urandom, $urandom};
    e.ppn[26:0] = '0;
    e.stage = k.stage;
    e.s_mode = k.s_mode;
    e.g_mode = k.g_mode;
    e.asid = k.asid;
    e.glob = $urandom_range(0, 4) == 0;
    e.vmid = k.vmid;
    e.slot = k.slot;
    e.core = k.core;
    e.perm = 5'($urandom);
    e.gperm = 4'($urandom);
    e.pbmt = 2'($urandom);
    return e;
  endfunction

  function automatic ist_entry_t random_small();
    ist_entry_t e;
    ist_key_t   k;
    k = random_key(0);
    e = random_giant(k);
    e.size = ist_size_e'($urandom_range(0, 2));
    e.leaf_size = e.size;
    return e;
  endfunction

  function automatic ist_fence_op_t random_fence();
    ist_fence_op_t f;
    ist_key_t k;
    k = random_key(1);
    f = '0;
    f.kind = ist_fence_kind_e'($urandom_range(0, 2));
    f.has_addr = $urandom_range(0, 1);
    f.vpn = k.vpn;
    f.has_asid = $urandom_range(0, 1);
    f.asid = k.asid;
    f.has_vmid = $urandom_range(0, 1);
    f.vmid = k.vmid;
    f.core = k.core;
    return f;
  endfunction

  task automatic add_miss(input int p, input ist_key_t k);
    miss_t m;
    m.probe = '0;
    m.probe.port = PORT_W'(p);
    m.probe.mq = MQ_W'($urandom);
    m.probe.key = k;
    m.probe.force_walk = 1'($urandom_range(0, 7) == 0);
    m.probe.attr = '0;
    m.probe.attr.access = ist_access_e'($urandom_range(0, 2));
    m.slice = slice_of(k.vpn);
    port_q[p].push_back(m);
  endtask

  function automatic ist_result_t random_result(input int src);
    ist_result_t r;
    r = '0;
    r.port = PORT_W'($urandom_range(0, NP - 1));
    r.mq = MQ_W'($urandom);
    r.kind = ist_result_kind_e'($urandom_range(0, 2));
    r.entry = ist_entry_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    r.cause = 5'($urandom);
    r.gpa = {8'(src), 16'h0, 32'(res_seq)};
    res_seq++;
    return r;
  endfunction

  // Drivers and scoreboard, all on the rising edge with nonblocking updates
  task automatic clear_state();
    for (int p = 0; p < NP; p++) begin
      port_q[p].delete();
      for (int i = 0; i < NSRC; i++) exp_res[i][p].delete();
    end
    walk_fill_pending = 0;
    walk_fill_shown   = 0;
    for (int s = 0; s < NS; s++) begin
      check_probe_stable[s] = 0;
      exp_probe[s].delete();
      exp_fill[s].delete();
      fix_jobs[s].delete();
      fix_now_valid[s] = 0;
      busy_timer[s] = 0;
    end
    for (int i = 0; i < NSRC; i++) src_valid_drv[i] = 0;
    vers.delete();
    pend_fill = -1;
    pend_victims.delete();
    fence_active = 0;
    inj_armed = 0;
    fix_log.delete();
    bcast_done_t.delete();
  endtask

  bit walk_fill_pending = 0;
  bit walk_fill_shown = 0;
  logic giant_last_corrected = 1'b0;
  bit rst_prev = 1'b1;
  ist_slice_probe_t last_giant_sp;
  longint last_giant_t = 0;
  longint first_accept = -1;
  ist_entry_t walk_fill_drv;
  bit fence_req = 0;
  ist_fence_op_t fence_req_op;
  bit check_probe_stable[NS];
  ist_slice_probe_t last_probe[NS];
  bit directed_quiet = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    rst_prev <= rst_n;
    if (!rst_n && !rst_prev) begin
      // Outputs must be idle during reset
      for (int s = 0; s < NS; s++) begin
        if (slice_probe_valid[s] || slice_fill_valid[s]) fail("slice output valid during reset");
      end
      for (int p = 0; p < NP; p++) begin
        if (port_accept[p] != '0 || port_res_valid[p]) fail("port output valid during reset");
      end
    end else if (rst_n) begin
      sample_and_check();
    end
    drive();
  end

  task automatic sample_and_check();
    // Fill idle
    begin
      bit any_pending = 0;
      for (int s = 0; s < NS; s++) begin
        if (exp_fill[s].size() != 0 || slice_fill_busy[s]) any_pending = 1;
      end
      if (fill_idle) begin
        if (any_pending) fail("fill idle while a fill is held");
        if (pend_fill >= 0 && cyc >= vers[pend_fill].t_maybe) resolve_fill(cyc);
      end
      if (pend_fill >= 0 && !fence_active && !any_pending && vers[pend_fill].t_maybe + 1 < cyc &&
          fence_s + 3 < cyc && !fill_idle)
        fail("giant fill not written in time");
    end

    // Accepts
    for (int p = 0; p < NP; p++) begin
      if ((port_accept[p] & ~req_shown[p]) != '0)
        fail($sformatf("port %0d accepted without a request", p));
      if (!$onehot0(port_accept[p])) fail($sformatf("port %0d accepted twice", p));
      for (int s = 0; s < NS; s++) begin
        if (port_accept[p][s] && req_shown[p][s]) begin
          exp_probe_t ep;
          int idx = -1;
          foreach (port_q[p][i]) begin
            if (idx < 0 && port_q[p][i].slice == s) idx = i;
          end
          if (idx < 0) fail("accept for a slice with no waiting miss");
          else begin
            ep.probe = port_q[p][idx].probe;
            ep.t_lookup = cyc;
            exp_probe[s].push_back(ep);
            port_q[p].delete(idx);
            probes_accepted++;
            if (first_accept < 0) first_accept = cyc;
          end
        end
      end
    end
    for (int s = 0; s < NS; s++) begin
      int takers = 0;
      for (int p = 0; p < NP; p++) takers += int'(port_accept[p][s]);
      if (takers > 1) fail($sformatf("slice %0d got %0d probes in one cycle", s, takers));
    end

    // Probes at the slices
    for (int s = 0; s < NS; s++) begin
      if (check_probe_stable[s] && (!slice_probe_valid[s] || slice_probe[s] != last_probe[s]))
        fail($sformatf("slice %0d probe changed while stalled", s));
      check_probe_stable[s] = slice_probe_valid[s] && !slice_probe_ready[s];
      last_probe[s] = slice_probe[s];
      if (slice_probe_valid[s] && slice_probe_ready[s]) begin
        if (exp_probe[s].size() == 0) fail($sformatf("unexpected probe at slice %0d", s));
        else begin
          exp_probe_t ep = exp_probe[s].pop_front();
          if (slice_probe[s].probe != ep.probe) fail($sformatf("slice %0d probe mismatch", s));
          if (slice_of(slice_probe[s].probe.key.vpn) != s) fail("probe at the wrong slice");
          check_lookup(ep.probe.key, ep.t_lookup, slice_probe[s]);
          probes_delivered++;
          if (slice_probe[s].giant_hit) begin
            last_giant_sp = slice_probe[s];
            last_giant_t  = ep.t_lookup;
          end
          if (slice_probe[s].giant_hit && fixes_on) plan_fix(s, slice_probe[s], ep.t_lookup);
        end
      end
    end

    // Results at the ports
    for (int p = 0; p < NP; p++) begin
      if (port_res_valid[p] && port_res_ready[p]) begin
        int src = int'(port_res[p].gpa[55:48]);
        if (src >= NSRC || int'(port_res[p].port) != p) fail("result at the wrong port");
        else if (exp_res[src][p].size() == 0) fail($sformatf("unexpected result at port %0d", p));
        else begin
          ist_result_t r = exp_res[src][p].pop_front();
          if (r != port_res[p])
            fail($sformatf("result mismatch at port %0d from source %0d", p, src));
          results_delivered++;
        end
      end
    end

    // Results taken from the sources
    for (int i = 0; i < NSRC; i++) begin
      logic rdy = i < NS ? slice_res_ready[i] : walk_res_ready;
      if (src_valid_drv[i] && rdy) begin
        exp_res[i][int'(src_res_drv[i].port)].push_back(src_res_drv[i]);
        src_valid_drv[i] = 0;
        results_sent++;
      end
    end

    // Slice fills
    for (int s = 0; s < NS; s++) begin
      if (slice_fill_valid[s] && slice_fill_ready[s]) begin
        if (exp_fill[s].size() == 0) fail($sformatf("unexpected fill at slice %0d", s));
        else if (exp_fill[s].pop_front() != slice_fill[s])
          fail($sformatf("fill mismatch at slice %0d", s));
        fills_delivered++;
        busy_timer[s] = $urandom_range(1, 4);
      end
    end

    // Injection
    if (giant_inj_taken) begin
      if (!inj_armed) fail("injection taken while not armed");
      else if (pend_fill < 0) fail("injection taken with no giant fill in flight");
      else begin
        logic [CODE_W-1:0] cw = {vers[pend_fill].check, vers[pend_fill].data};
        cw[inj_cfg.bit0] = ~cw[inj_cfg.bit0];
        if (inj_cfg.two) cw[inj_cfg.bit1] = ~cw[inj_cfg.bit1];
        vers[pend_fill].data  = cw[DW-1:0];
        vers[pend_fill].check = cw[CODE_W-1:DW];
        resolve_fill(cyc + 1);
        injections++;
      end
      if (fence_active) fail("giant write during a fence");
      inj_armed = 0;
    end

    // Walker fills
    if (walk_fill_shown && walk_fill_ready) begin
      if (walk_fill_drv.size == SZ_1G || walk_fill_drv.size == SZ_512G) begin
        resolve_fill(cyc + 1);
        model_fill(walk_fill_drv, cyc);
        giant_fills++;
      end else begin
        exp_fill[slice_of(walk_fill_drv.vpn)].push_back(walk_fill_drv);
        resolve_fill(cyc + 1);
      end
      walk_fill_pending = 0;
      fills_sent++;
    end

    // Fence
    if (fence_done) begin
      if (!fence_active) fail("fence done without a fence");
      else if (cyc - fence_s > 3) fail("fence done too late");
      else begin
        model_fence(fence_op_r, fence_s, cyc);
        fences_done++;
        if (fence_op_r.broadcast) bcast_done_t.push_back(cyc);
      end
      fence_active = 0;
    end else if (fence_active && cyc - fence_s > 3) begin
      fail("fence done missing");
      fence_active = 0;
    end

    // Error reports
    if (giant_err.valid) begin
      bit ok = 0;
      giant_last_corrected = giant_err.corrected;
      reports_seen++;
      if (giant_err.array != ARR_GIANT || giant_err.inst != 0 || giant_err.way != 0)
        fail("bad report fields");
      foreach (fix_log[i]) begin
        if (!ok && !fix_log[i].used && 32'(fix_log[i].fix.idx) == 32'(giant_err.index) &&
            fix_log[i].fix.drop == !giant_err.corrected && fix_log[i].fix.syndrome == giant_err.syndrome) begin
          ok = 1;
          fix_log[i].used = 1;
        end
      end
      if (!ok) fail($sformatf("report for entry %0d matches no fix", giant_err.index));
    end
    while (fix_log.size() > 0 && fix_log[0].t + 200 < cyc) void'(fix_log.pop_front());

    // Fixes sent in this cycle reach the model
    for (int s = 0; s < NS; s++) begin
      if (fix_now_valid[s]) begin
        fix_log_t fl;
        if (fix_now[s].fix.drop)
          model_drop(fix_now[s].data, fix_now[s].check, fix_now[s].t_lookup, cyc);
        else model_scrub(fix_now[s].data, fix_now[s].check, fix_now[s].t_lookup, cyc);
        fl.fix = fix_now[s].fix;
        fl.t = cyc;
        fl.used = 0;
        fix_log.push_back(fl);
        fixes_sent++;
      end
    end

    if (cyc % 512 == 0) prune_model();
  endtask

  // Slice side: decode the giant word and decide the repair
  task automatic plan_fix(input int s, input ist_slice_probe_t sp, input longint l);
    dec_t dc;
    fix_job_t job;
    dc = ref_dec(sp.giant_data, sp.giant_check);
    if (dc.clean) return;
    job.fix.idx = sp.giant_idx;
    job.fix.syndrome = dc.syndrome;
    job.fix.drop = dc.bad || !key_hits(dc.data, sp.probe.key);
    job.data = sp.giant_data;
    job.check = sp.giant_check;
    job.t_lookup = l;
    fix_jobs[s].push_back(job);
  endtask

  task automatic drive();
    show_ports(1);
    for (int p = 0; p < NP; p++) port_res_ready[p] <= $urandom_range(0, 99) < p_port_ready;

    // Slices
    for (int s = 0; s < NS; s++) begin
      slice_probe_ready[s] <= $urandom_range(0, 99) < p_probe_ready;
      slice_fill_ready[s]  <= $urandom_range(0, 99) < p_slice_fill_ready;
      if (busy_timer[s] > 0) busy_timer[s]--;
      slice_fill_busy[s] <= busy_timer[s] > 0;
      fix_now_valid[s] = 0;
      if (fix_jobs[s].size() > 0 && rst_n) begin
        fix_now[s] = fix_jobs[s].pop_front();
        fix_now_valid[s] = 1;
      end
      fix_valid[s] <= fix_now_valid[s];
      fix[s] <= fix_now[s].fix;
    end

    // Result sources
    for (int i = 0; i < NSRC; i++) begin
      if (!src_valid_drv[i] && rand_traffic && rst_n && $urandom_range(0, 99) < p_res) begin
        src_valid_drv[i] = 1;
        src_res_drv[i]   = random_result(i);
      end
      if (i < NS) begin
        slice_res_valid[i] <= src_valid_drv[i];
        slice_res[i] <= src_res_drv[i];
      end else begin
        walk_res_valid <= src_valid_drv[i];
        walk_res <= src_res_drv[i];
      end
    end

    // Port misses
    if (rand_traffic && rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (port_q[p].size() < MQ_DEPTH && $urandom_range(0, 99) < p_new_miss)
          add_miss(p, random_key($urandom_range(0, 99) < giant_probe_share));
      end
    end

    // Walker fills
    if (!walk_fill_pending && rand_traffic && rst_n && $urandom_range(0, 99) < p_fill) begin
      walk_fill_pending = 1;
      if ($urandom_range(0, 99) < p_giant_fill) walk_fill_drv = random_giant(random_key(1));
      else walk_fill_drv = random_small();
    end
    walk_fill_shown = walk_fill_pending && rst_n;
    walk_fill_valid <= walk_fill_shown;
    walk_fill <= walk_fill_drv;

    // Fences
    fence_start <= 1'b0;
    if (!fence_active && rst_n && (fence_req || (rand_traffic && $urandom_range(
            0, 999
        ) < 10 * p_fence))) begin
      fence_op_r = fence_req ? fence_req_op : random_fence();
      if ($urandom_range(0, 9) == 0 && !fence_req) fence_op_r.has_addr = 0;
      if (!fence_req) fence_op_r.broadcast = $urandom_range(0, 1);
      if ($urandom_range(0, 19) == 0 && !fence_req) begin
        fence_op_r.has_asid = 0;
        fence_op_r.has_vmid = 0;
      end
      fence_req = 0;
      fence_active = 1;
      fence_s = cyc + 1;
      fence_start <= 1'b1;
      fence_op <= fence_op_r;
    end

    // Injection
    if (!inj_armed && rand_traffic && rst_n && $urandom_range(0, 999) < 10 * p_inj) begin
      arm_injection($urandom_range(0, 1), $urandom_range(0, CODE_W - 1), $urandom_range(
                    0, CODE_W - 1));
    end
    giant_inj <= inj_armed ? inj_cfg : '0;
  endtask

  // Ports: oldest waiting miss per slice, nothing while in reset
  task automatic show_ports(input bit nba);
    for (int p = 0; p < NP; p++) begin
      logic [NS-1:0] req = '0;
      ist_probe_t [NS-1:0] pr;
      for (int s = 0; s < NS; s++) pr[s] = ist_probe_t'({$urandom, $urandom, $urandom, $urandom});
      foreach (port_q[p][i]) begin
        if (!req[port_q[p][i].slice]) begin
          req[port_q[p][i].slice] = 1'b1;
          pr[port_q[p][i].slice]  = port_q[p][i].probe;
        end
      end
      if (!rst_n) req = '0;
      req_shown[p] = req;
      if (nba) begin
        port_probe_req[p] <= req;
        port_probe[p] <= pr;
      end else begin
        port_probe_req[p] = req;
        port_probe[p] = pr;
      end
    end
  endtask

  task automatic arm_injection(input bit two, input int bit0, input int bit1);
    inj_cfg = '0;
    inj_cfg.armed = 1'b1;
    inj_cfg.inst = $urandom_range(0, 9) == 0 ? 4'd1 : 4'd0;
    inj_cfg.two = two && bit0 != bit1;
    inj_cfg.bit0 = INJ_BIT_W'(bit0);
    inj_cfg.bit1 = INJ_BIT_W'(bit1);
    // Another instance never takes it, so only arm instance 0 for long
    if (inj_cfg.inst != 0) inj_cfg.inst = 0;
    inj_armed = 1;
    inj_armed_at = cyc;
  endtask

  // Directed code acts just after an edge, so it never races the edge-driven code
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic do_fill(input ist_entry_t e);
    while (walk_fill_pending) wait_cycles(1);
    walk_fill_drv = e;
    walk_fill_pending = 1;
    wait_cycles(1);
    while (walk_fill_pending) wait_cycles(1);
    wait_cycles(4);
  endtask

  task automatic do_fence(input ist_fence_op_t f);
    while (fence_active) wait_cycles(1);
    fence_req_op = f;
    fence_req = 1;
    wait_cycles(1);
    while (fence_active || fence_req) wait_cycles(1);
    wait_cycles(2);
  endtask

  // Probe from port 0 and check for a giant hit or miss (-1 leaves it to the model)
  task automatic probe_expect(input ist_key_t k, input int expect_hit, input string what);
    int hits_before = giant_hits_seen;
    int seen_before = probes_delivered;
    add_miss(0, k);
    port_q[0][port_q[0].size()-1].probe.force_walk = 1'b0;
    repeat (40) begin
      wait_cycles(1);
      if (probes_delivered > seen_before && port_q[0].size() == 0) break;
    end
    wait_cycles(2);
    if (probes_delivered == seen_before) fail({what, ": probe never delivered"});
    else if (expect_hit >= 0 && (giant_hits_seen > hits_before) != (expect_hit != 0))
      fail($sformatf("%s: expected giant %s", what, expect_hit ? "hit" : "miss"));
  endtask

  function automatic ist_key_t key_of(input ist_entry_t e);
    ist_key_t k;
    k = '0;
    k.vpn = e.vpn;
    k.stage = e.stage;
    k.s_mode = e.s_mode;
    k.g_mode = e.g_mode;
    k.asid = e.asid;
    k.vmid = e.vmid;
    k.slot = e.slot;
    k.core = e.core;
    return k;
  endfunction

  function automatic int field_bit(input string name);
    // Bit positions inside the data word, from the packed layout of ist_entry_t
    ist_entry_t e;
    e = '0;
    if (name == "ppn") e.ppn[30] = 1'b1;
    else if (name == "vpn") e.vpn[30] = 1'b1;
    else if (name == "asid") e.asid[3] = 1'b1;
    else if (name == "glob") e.glob = 1'b1;
    for (int i = 0; i < ENTRY_W; i++) if (e[i]) return i;
    return 0;
  endfunction

  // Sources come out of reset idle
  task automatic idle_inputs();
    for (int s = 0; s < NS; s++) begin
      slice_res_valid[s] = 1'b0;
      fix_valid[s] = 1'b0;
      slice_fill_busy[s] = 1'b0;
    end
    walk_res_valid = 1'b0;
    walk_fill_valid = 1'b0;
    fence_start = 1'b0;
    giant_inj = '0;
  endtask

  task automatic clear_all();
    ist_fence_op_t f;
    for (int kind = 0; kind < 3; kind++) begin
      f = '0;
      f.kind = ist_fence_kind_e'(kind);
      do_fence(f);
    end
  endtask

  task automatic directed_giant();
    ist_entry_t g1, g2, g3, g4, g5;
    ist_key_t k;
    ist_fence_op_t f;
    int r0;

    // Fill, hit, miss
    k = random_key(1);
    k.stage = STG_S;
    k.core = 3'd0;
    k.vpn = region_pool[0] | 38'h1234;
    g1 = random_giant(k);
    g1.size = SZ_1G;
    g1.glob = 0;
    do_fill(g1);
    probe_expect(k, 1, "hit after fill");
    k.vpn[20] = ~k.vpn[20];
    probe_expect(k, 0, "other GiB misses");
    k.vpn[20] = ~k.vpn[20];
    k.asid = k.asid + 1;
    probe_expect(k, 0, "other ASID misses");
    k.asid = k.asid - 1;

    // A 512 GiB page over it replaces it
    g2 = g1;
    g2.size = SZ_512G;
    g2.leaf_size = SZ_512G;
    g2.ppn = 44'h123_4000_0000 & ~44'h7ff_ffff;
    do_fill(g2);
    probe_expect(k, 1, "512G page hit");
    if (last_giant_sp.giant_data[ENTRY_W-1:0] != g2) fail("512G page hit returned another word");

    // Corrected error in a translation bit, fixed by two slices at once, reported once
    r0 = reports_seen;
    fixes_on = 0;
    k.vpn = region_pool[1] | 38'h55;
    g3 = random_giant(k);
    g3.glob = 0;
    arm_injection(0, field_bit("ppn"), 0);
    do_fill(g3);
    if (injections == 0) fail("injection not taken");
    probe_expect(k, 1, "corrected word still hits");
    if (ref_dec(last_giant_sp.giant_data, last_giant_sp.giant_check).clean)
      fail("injected word reads clean");
    // Two slices report the same word in one cycle, and one of them again a cycle later
    // while the scrub is still waiting
    fixes_on = 1;
    plan_fix(0, last_giant_sp, last_giant_t);
    plan_fix(0, last_giant_sp, last_giant_t);
    if (NS > 1) plan_fix(1, last_giant_sp, last_giant_t);
    wait_cycles(30);
    if (reports_seen - r0 != 1)
      fail($sformatf("corrected error reported %0d times", reports_seen - r0));
    else if (giant_last_corrected != 1) fail("corrected error reported as a drop");
    probe_expect(k, 1, "scrubbed word hits");
    if (!ref_dec(last_giant_sp.giant_data, last_giant_sp.giant_check).clean)
      fail("word not clean after the scrub");
    if (reports_seen - r0 != 1) fail("scrubbed word reported again");

    // Double error: drop, one report, then a miss
    r0 = reports_seen;
    k.vpn = region_pool[2] | 38'h99;
    g4 = random_giant(k);
    g4.glob = 0;
    arm_injection(1, field_bit("ppn"), field_bit("ppn") + 3);
    do_fill(g4);
    probe_expect(k, 1, "double error word still matches on stored bits");
    wait_cycles(10);
    if (reports_seen - r0 != 1)
      fail($sformatf("uncorrectable error reported %0d times", reports_seen - r0));
    else if (giant_last_corrected != 0) fail("uncorrectable error reported as corrected");
    probe_expect(k, 0, "dropped word misses");

    // A flipped tag bit that matches another page is dropped by the slice
    r0 = reports_seen;
    k.vpn = region_pool[3] | 38'h77;
    g5 = random_giant(k);
    g5.glob = 0;
    arm_injection(0, field_bit("vpn"), 0);
    do_fill(g5);
    probe_expect(k, 0, "original page misses on the flipped tag");
    k.vpn[30] = ~k.vpn[30];
    probe_expect(k, 1, "flipped page hits on stored bits");
    wait_cycles(10);
    if (reports_seen - r0 != 1 || giant_last_corrected != 0)
      fail("mismatch drop not reported as a drop");
    probe_expect(k, 0, "mismatching word gone");

    // A check-bit error hidden from the fence filter is still removed
    fixes_on = 0;
    k.vpn = region_pool[3] | 38'h1_0000_0000;
    k.asid = 16'd1;
    k.stage = STG_S;
    g5 = random_giant(k);
    g5.glob = 0;
    arm_injection(0, field_bit("asid"), 0);
    do_fill(g5);
    f = '0;
    f.kind = FK_VMA;
    f.has_asid = 1'b1;
    f.asid = 16'd2;
    do_fence(f);
    probe_expect(k, 0, "error word gone after fence");
    k.asid = 16'd1 ^ (16'd1 << 3);
    probe_expect(k, 0, "error word gone for its flipped ASID");
    fixes_on = 1;

    // Fence coverage over a set of entries
    for (int round = 0; round < 12; round++) begin
      ist_entry_t set[6];
      if (round % 4 == 0) clear_all();
      for (int i = 0; i < 6; i++) begin
        set[i] = random_giant(random_key(1));
        set[i].vpn[37:30] = 8'(round * 8 + i);
        do_fill(set[i]);
      end
      f = random_fence();
      if (round % 3 == 0) f.vpn = set[$urandom_range(0, 5)].vpn;
      do_fence(f);
      for (int i = 0; i < 6; i++) begin
        probe_expect(key_of(set[i]), -1, "fence coverage");
      end
    end

    // Fill held off by a fence with injection armed
    fixes_on = 1;
    arm_injection(0, field_bit("ppn"), 0);
    walk_fill_drv = random_giant(random_key(1));
    fence_req_op = random_fence();
    fence_req = 1;
    walk_fill_pending = 1;
    wait_cycles(1);
    while (fence_active || fence_req || walk_fill_pending) wait_cycles(1);
    wait_cycles(10);
    if (inj_armed) fail("injection not taken after the fence");
  endtask


  // Throughput: every port holds up to 16 misses for random slices
  task automatic throughput();
    int  start_probes;
    int  window;
    real rate;
    p_probe_ready = 100;
    p_new_miss = 100;
    p_res = 0;
    p_fill = 0;
    p_fence = 0;
    p_inj = 0;
    giant_probe_share = 0;
    wait_cycles(1000);
    start_probes = probes_delivered;
    window = 10000;
    wait_cycles(window);
    rate = real'(probes_delivered - start_probes) / real'(window);
    $display("THROUGHPUT %0.3f probes per cycle over %0d cycles (%0d ports, %0d slices)", rate,
             window, NP, NS);
    if (NP == 8 && NS == 8 && rate < 5.0) fail("allocator below 5 probes per cycle");
  endtask

  // Reset in mid-traffic, then a probe in the first cycle after it
  task automatic reset_test();
    ist_key_t k;
    for (int round = 0; round < 3; round++) begin
      wait_cycles(1000 + $urandom_range(0, 500));
      if (probes_delivered == 0) fail("no probes before the reset");
      rst_n = 1'b0;
      wait_cycles(3);
      clear_state();
      rand_traffic = 0;
      p_probe_ready = 100;
      k = random_key(1);
      add_miss(0, k);
      first_accept = -1;
      // Release, and show the miss in the first cycle after reset
      rst_n = 1'b1;
      show_ports(0);
      idle_inputs();
      wait_cycles(1);
      if (first_accept != cyc - 1) fail("probe in the first cycle after reset not accepted");
      wait_cycles(3);
      if (exp_probe[slice_of(k.vpn)].size() != 0 || port_q[0].size() != 0)
        fail("probe after reset not delivered");
      p_probe_ready = 80;
      rand_traffic  = 1;
    end
    wait_cycles(2000);
  endtask

  // Run
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if ($test$plusargs("global")) global_mode = 1'b1;
    for (int i = 0; i < 4; i++) begin
      region_pool[i] = '0;
      region_pool[i][37:27] = 11'($urandom);
    end
    clear_state();
    for (int p = 0; p < NP; p++) req_shown[p] = '0;
    for (int s = 0; s < NS; s++) check_probe_stable[s] = 0;
    walk_fill_valid = 0;
    fence_start = 0;
    giant_inj = '0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test_name)
      "random": wait_cycles(run_cycles);
      "giant": begin
        rand_traffic = 0;
        directed_giant();
        rand_traffic = 1;
        wait_cycles(run_cycles);
      end
      "throughput": throughput();
      "reset": reset_test();
      default: fail({"unknown test ", test_name});
    endcase

    // Drain and check that everything arrived exactly once
    rand_traffic = 0;
    p_probe_ready = 100;
    p_port_ready = 100;
    p_slice_fill_ready = 100;
    wait_cycles(200);
    for (int p = 0; p < NP; p++) begin
      if (port_q[p].size() != 0) fail($sformatf("port %0d still holds misses", p));
      for (int i = 0; i < NSRC; i++)
      if (exp_res[i][p].size() != 0) fail($sformatf("results from %0d lost for port %0d", i, p));
    end
    for (int s = 0; s < NS; s++) begin
      if (exp_probe[s].size() != 0) fail($sformatf("probes lost at slice %0d", s));
      if (exp_fill[s].size() != 0) fail($sformatf("fills lost at slice %0d", s));
    end
    if (!fill_idle) fail("fill path not idle at the end");
    if (probes_delivered == 0) fail("no probes delivered");
    if (test_name != "throughput") begin
      if (results_delivered == 0) fail("no results delivered");
      if (giant_hits_seen == 0) fail("no giant hits checked");
      if (giant_must_hits == 0) fail("no certain giant lookups checked");
      if (fences_done == 0) fail("no fences run");
    end
    $display(
        "STATS %s: probes %0d/%0d results %0d/%0d fills %0d/%0d giant fills %0d giant checks %0d hits %0d certain %0d fences %0d injections %0d fixes %0d reports %0d",
        test_name, probes_delivered, probes_accepted, results_delivered, results_sent,
        fills_delivered, fills_sent, giant_fills, giant_checks, giant_hits_seen, giant_must_hits,
        fences_done, injections, fixes_sent, reports_seen);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end


  // Cycle watchdog
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200000;
    repeat (watchdog) @(posedge clk);
    $display("FAIL %s: watchdog expired", test_name);
    $finish;
  end

endmodule
