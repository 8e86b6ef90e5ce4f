// Fence engine testbench with responder models for every phase target
module tb_shoot;
  import ist_pkg::*;
  import ist_regs_pkg::*;

  localparam int NUM_CORES = 8;
  localparam int NUM_SLICES = 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int IOMMU_QUEUE = ist_cfg_pkg::IOMMU_QUEUE;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DONE_WAIT = 3;  // cycles allowed between the cause of a done and the pulse
  localparam bit V_FORMS = ist_cfg_pkg::FULL_BUILD;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  // DUT signals
  logic core_fence_valid[NUM_CORES];
  logic core_fence_ready[NUM_CORES];
  ist_core_fence_t core_fence[NUM_CORES];
  logic core_fence_done[NUM_CORES];
  logic [NUM_CORES-1:0] core_fence_busy;
  ist_fence_op_t fence_op;
  logic walk_start;
  logic walk_done = 1'b0;
  logic wc_done = 1'b0;
  logic array_start;
  logic giant_done = 1'b0;
  logic [NUM_SLICES-1:0] slice_done = '0;
  logic port_start;
  ist_fence_op_t port_fence_op[NUM_CORES];
  logic [NUM_CORES-1:0] port_done = '0;
  ist_shoot_cfg_t shoot_cfg = '0;
  ist_shoot_stat_t shoot_stat;
  logic ctrl_global_mode = 1'b0;
  logic global_mode;
  logic init = 1'b0;
  logic iommu_rst_n = 1'b1;
  logic iommu_req_valid = 1'b0;
  logic iommu_req_ready;
  ist_iommu_req_t iommu_req = '0;
  logic iommu_cpl_valid;
  logic [IOMMU_ID_W-1:0] iommu_cpl_id;
  ist_iommu_status_e iommu_cpl_status;

  initial begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_fence_valid[c] = 1'b0;
      core_fence[c] = '0;
    end
  end

  ist_shoot #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .IOMMU_QUEUE(IOMMU_QUEUE),
      .V_FORMS   (V_FORMS)
  ) u_shoot (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_init(init),
      .i_iommu_rst_n(iommu_rst_n),
      .i_iommu_req_valid(iommu_req_valid),
      .o_iommu_req_ready(iommu_req_ready),
      .i_iommu_req(iommu_req),
      .o_iommu_cpl_valid(iommu_cpl_valid),
      .o_iommu_cpl_id(iommu_cpl_id),
      .o_iommu_cpl_status(iommu_cpl_status),
      .i_core_fence_valid(core_fence_valid),
      .o_core_fence_ready(core_fence_ready),
      .i_core_fence(core_fence),
      .o_core_fence_done(core_fence_done),
      .o_core_fence_busy(core_fence_busy),
      .o_fence_op(fence_op),
      .o_walk_fence_start(walk_start),
      .i_walk_fence_done(walk_done),
      .i_wc_fence_done(wc_done),
      .o_array_fence_start(array_start),
      .i_giant_fence_done(giant_done),
      .i_slice_fence_done(slice_done),
      .o_port_fence_start(port_start),
      .o_port_fence_op(port_fence_op),
      .i_port_fence_done(port_done),
      .i_cfg(shoot_cfg),
      .o_stat(shoot_stat),
      .i_ctrl_global_mode(ctrl_global_mode),
      .o_global_mode(global_mode)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int test_errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      test_errors++;
      if (test_errors <= 10) $display("  FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("  FAIL: testbench watchdog at cycle %0d", cycle);
    failed++;
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Expected operation of a fence instruction. Without V forms (the native build) the H
  // forms are acknowledged in the cycle after acceptance and run nothing.
  function automatic bit h_form(input ist_fence_insn_e insn);
    return insn inside {FI_HFENCE_VVMA, FI_HFENCE_GVMA, FI_HINVAL_VVMA, FI_HINVAL_GVMA};
  endfunction

  function automatic bit runs(input ist_fence_insn_e insn);
    return insn != FI_SFENCE_W_INVAL && insn != FI_SFENCE_INVAL_IR && (V_FORMS || !h_form(insn));
  endfunction

  function automatic bit blocking(input ist_fence_insn_e insn);
    return insn == FI_SFENCE_VMA || (V_FORMS && (insn == FI_HFENCE_VVMA || insn == FI_HFENCE_GVMA));
  endfunction

  function automatic ist_fence_op_t expected_op(input ist_core_fence_t f, input int core);
    ist_fence_op_t op;
    op = '0;
    case (f.insn)
      FI_SFENCE_VMA, FI_SINVAL_VMA: op.kind = FK_VMA;
      FI_HFENCE_VVMA, FI_HINVAL_VVMA: op.kind = FK_VVMA;
      default: op.kind = FK_GVMA;
    endcase
    op.has_addr = f.has_addr;
    op.vpn = f.addr[49:12];
    op.has_asid = f.has_asid;
    op.asid = f.asid;
    op.has_vmid = (op.kind == FK_VVMA) ? 1'b1 : f.has_vmid;
    op.vmid = f.vmid;
    op.core = 3'(core);
    op.broadcast = 1'b0;
    return op;
  endfunction

  // Member set and core compare of a local operation, checked on their own
  function automatic ist_fence_op_t without_members(input ist_fence_op_t op);
    op.cores = '0;
    op.by_core = 1'b0;
    return op;
  endfunction

  // A queued fence joins a running one when the running one removes at least what it
  // would remove: same kind, and each of address, ASID and VMID either absent from the
  // running fence or present in both with the same value
  function automatic bit joins(input ist_fence_op_t running, input ist_fence_op_t queued);
    if (running.kind != queued.kind) return 1'b0;
    if (running.has_addr && !(queued.has_addr && queued.vpn == running.vpn)) return 1'b0;
    if (running.has_asid && !(queued.has_asid && queued.asid == running.asid)) return 1'b0;
    if (running.has_vmid && !(queued.has_vmid && queued.vmid == running.vmid)) return 1'b0;
    return 1'b1;
  endfunction

  // Accepted fences waiting for their done, per core
  typedef struct {
    ist_fence_insn_e insn;
    int              accept_cycle;
    int              serial;        // serial number of a running operation, else -1
    int              ready_cycle;   // cycle from which its done may come, -1 while not yet due
  } pending_t;

  pending_t pending[NUM_CORES][$];
  ist_fence_op_t queued_ops[NUM_CORES][$];
  int queued_serial[NUM_CORES][$];
  int queued_accept[NUM_CORES][$];
  int next_serial = 0;
  int ops_completed = 0;
  int ops_started = 0;
  int completed_serial[int];

  // Broadcast commands, from the queue head on; the head may be running
  ist_bcast_cmd_t bcast_queue[$];
  bit bcast_running = 1'b0;
  bit bcast_hold = 1'b0;
  logic [31:0] issued_expected = '0;
  logic [31:0] completed_expected = '0;
  bit bcast_done_expected = 1'b0;
  int bcasts_completed = 0;

  // IOMMU requests from acceptance on; the head may be running
  typedef struct {
    ist_iommu_req_t req;
    bit             silent;        // accepted before an IOMMU reset
    int             accept_cycle;
    int             ahead;         // requests held when it was accepted
    int             flush_base;    // mode flushes started before it, less one running at acceptance
    int             start_by;      // start bound from the restated formula, -1 when not yet known
  } iommu_entry_t;

  iommu_entry_t iommu_queue[$];
  bit iommu_running = 1'b0;
  bit cpl_due = 1'b0;
  logic [IOMMU_ID_W-1:0] cpl_id_expected;
  ist_iommu_status_e cpl_status_expected;
  logic [31:0] iommu_accepted_expected = '0;
  logic [31:0] iommu_errors_expected = '0;
  int iommu_completions = 0;
  int iommu_suppressed = 0;
  int iommu_bad_forms = 0;
  int iommu_started = 0;
  int iommu_full_seen = 0;
  int iommu_direct_starts = 0;

  // Turn taking among the three kinds of waiting work, in the order local, APB, IOMMU
  typedef enum int {
    KIND_LOCAL = 0,
    KIND_APB   = 1,
    KIND_IOMMU = 2
  } kind_e;

  bit waited[3] = '{0, 0, 0};
  bit idle_with_work = 1'b0;
  kind_e last_kind = KIND_LOCAL;
  int turn_checks = 0;
  int starts_while_kind_waits[3][3];
  int max_other_starts = 0;
  int longest[3] = '{0, 0, 0};
  int longest_flush = 0;
  int cur_start_cycle = 0;
  int bcast_arrival[$];
  int bcast_ahead[$];
  int bcast_flush_base[$];
  int bound_checks = 0;

  // Fence in progress
  bit in_fence = 1'b0;
  int phase = 0;
  ist_fence_op_t cur_op;
  int cur_serial;
  int cur_serials[NUM_CORES];
  bit [NUM_CORES-1:0] cur_cores;
  int cur_core;
  bit cur_bcast;
  bit cur_iommu;
  kind_e cur_kind;
  bit walk_seen;
  bit wc_seen;
  bit giant_seen;
  bit [NUM_SLICES-1:0] slice_seen;
  bit [NUM_CORES-1:0] port_seen;
  logic [15:0] count_expected = '0;
  int merged_fences = 0;
  int bcast_merged_fences = 0;
  int starts_seen = 0;
  int h_forms_done = 0;

  // Mode as the design should show it, and the flushes that a switch to global runs
  bit model_global = 1'b0;
  bit flush_kept = 1'b0;
  bit flush_due = 1'b0;
  bit global_prev = 1'b0;
  bit cur_mode = 1'b0;
  int mode_flushes = 0;
  int global_entries = 0;

  // Fairness: starts by each core while core d waits with work
  int starts_while_waiting[NUM_CORES][NUM_CORES];
  int wait_from[NUM_CORES];

  // Responder settings and schedules
  int max_delay = 1;
  int walk_due = -1;
  int wc_due = -1;
  int giant_due = -1;
  int slice_due[NUM_SLICES];
  int port_due[NUM_CORES];

  // Traffic settings
  int issue_percent = 0;
  int insn_weights[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
  bit core_enable[NUM_CORES];
  bit narrow_values = 1'b0;
  ist_core_fence_t scripted[NUM_CORES][$];

  function automatic int pick_delay();
    return $urandom_range(1, max_delay);
  endfunction

  function automatic void clear_model();
    for (int c = 0; c < NUM_CORES; c++) begin
      pending[c].delete();
      queued_ops[c].delete();
      queued_serial[c].delete();
      queued_accept[c].delete();
      wait_from[c] = -1;
      for (int d = 0; d < NUM_CORES; d++) starts_while_waiting[c][d] = 0;
    end
    in_fence = 1'b0;
    phase = 0;
    walk_due = -1;
    wc_due = -1;
    giant_due = -1;
    for (int s = 0; s < NUM_SLICES; s++) slice_due[s] = -1;
    for (int p = 0; p < NUM_CORES; p++) port_due[p] = -1;
    count_expected = '0;
    bcast_queue.delete();
    bcast_running = 1'b0;
    issued_expected = '0;
    completed_expected = '0;
    bcast_done_expected = 1'b0;
    iommu_queue.delete();
    iommu_running = 1'b0;
    cpl_due = 1'b0;
    iommu_accepted_expected = '0;
    iommu_errors_expected = '0;
    waited = '{0, 0, 0};
    idle_with_work = 1'b0;
    last_kind = KIND_LOCAL;
    for (int k = 0; k < 3; k++) for (int j = 0; j < 3; j++) starts_while_kind_waits[k][j] = 0;
    bcast_arrival.delete();
    bcast_ahead.delete();
    bcast_flush_base.delete();
    model_global = 1'b0;
    flush_kept = 1'b0;
    flush_due = 1'b0;
    global_prev = 1'b0;
    cur_mode = 1'b0;
  endfunction

  // Operation that a broadcast command must send, from the register map's scope rules
  function automatic ist_fence_op_t expected_bcast_op(input ist_bcast_cmd_t cmd);
    ist_fence_op_t op;
    op = '0;
    op.kind = cmd.form;
    op.has_addr = cmd.has_addr;
    op.vpn = cmd.vpn;
    op.has_asid = cmd.has_asid && cmd.form != FK_GVMA;
    op.asid = cmd.asid;
    op.has_vmid = cmd.has_vmid && cmd.form != FK_VMA;
    op.vmid = cmd.vmid;
    op.broadcast = 1'b1;
    return op;
  endfunction

  function automatic ist_fence_op_t expected_iommu_op(input ist_iommu_req_t req);
    ist_bcast_cmd_t cmd;
    cmd = '0;
    cmd.form = ist_fence_kind_e'(req.form);
    cmd.has_addr = req.has_addr;
    cmd.vpn = req.vpn;
    cmd.has_asid = req.has_asid;
    cmd.asid = req.asid;
    cmd.has_vmid = req.has_vmid;
    cmd.vmid = req.vmid;
    return expected_bcast_op(cmd);
  endfunction

  function automatic bit iommu_waiting();
    return iommu_queue.size() > 0 && !iommu_running && iommu_queue[0].req.form != IOMMU_FORM_RSVD;
  endfunction

  // Start bound of the interface specification for work that arrives in cycle t with k
  // of its own kind ahead, from the longest operation of each kind seen so far. Each
  // mode flush that runs between arrival and start, one already running at arrival
  // included, goes ahead of the waiting work and adds the longest flush and its gap.
  function automatic int start_bound(input kind_e kind, input int t, input int k, input int flushes);
    int step[3];
    int ahead_flushes;
    for (int i = 0; i < 3; i++) step[i] = longest[i] + 2;
    ahead_flushes = flushes * (longest_flush + 2);
    case (kind)
      KIND_APB:
      return t + 2 + (k + 1) * step[KIND_LOCAL] + (k + 1) * step[KIND_IOMMU] + k * step[KIND_APB] + ahead_flushes;
      default:
      return t + 2 + (k + 1) * step[KIND_LOCAL] + (k + 1) * step[KIND_APB] + k * step[KIND_IOMMU] + ahead_flushes;
    endcase
  endfunction

  // Count from which the flushes ahead of work arriving now are counted
  function automatic int flush_base_now();
    return mode_flushes - int'(in_fence && cur_mode);
  endfunction

  function automatic bit local_accepted_now();
    for (int c = 0; c < NUM_CORES; c++)
      if (core_fence_valid[c] && core_fence_ready[c] && runs(core_fence[c].insn)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit local_waiting();
    for (int c = 0; c < NUM_CORES; c++) if (queued_ops[c].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Heads the design saw when it chose, two edges back, join the operation that
  // covers them
  function automatic void take_covered_heads(input int chosen);
    for (int d = 0; d < NUM_CORES; d++) begin
      if (d == chosen || queued_ops[d].size() == 0) continue;
      if (queued_accept[d][0] > cycle - 2 || !joins(fence_op, queued_ops[d][0])) continue;
      cur_serials[d] = queued_serial[d][0];
      cur_cores[d] = 1'b1;
      merged_fences++;
      if (cur_bcast) bcast_merged_fences++;
      void'(queued_ops[d].pop_front());
      void'(queued_serial[d].pop_front());
      void'(queued_accept[d].pop_front());
    end
  endfunction

  // Everything is sampled at the rising edge, before the design's registers move
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!iommu_req_ready, "IOMMU ready during reset");
      check(!iommu_cpl_valid, "IOMMU completion during reset");
      clear_model();
    end else begin
      bit bcast_waits;
      bit mode_next;
      int flushes_ahead;
      int bound;
      bit now_waiting[3];
      bit popped;
      bit was_in_fence;
      kind_e start_kind;
      popped = 1'b0;
      was_in_fence = in_fence;
      check(global_mode == (model_global && ctrl_global_mode), $sformatf(
            "global mode %b, expected %b", global_mode, model_global && ctrl_global_mode));
      mode_next = model_global;
      check(shoot_stat.fences_done == count_expected, "completed fence count");
      check(shoot_stat.bcast_issued == issued_expected, $sformatf(
            "issued sequence %0d, expected %0d", shoot_stat.bcast_issued, issued_expected));
      check(shoot_stat.bcast_completed == completed_expected, $sformatf(
            "completed sequence %0d, expected %0d", shoot_stat.bcast_completed, completed_expected));
      check(int'(shoot_stat.bcast_count) == bcast_queue.size(), $sformatf(
            "queue count %0d, expected %0d", shoot_stat.bcast_count, bcast_queue.size()));
      check(shoot_stat.bcast_done == bcast_done_expected, "broadcast interrupt pulse");
      bcast_done_expected = 1'b0;

      // IOMMU channel as the model expects it in the sampled cycle
      check(iommu_req_ready == (iommu_rst_n && !init && iommu_queue.size() < IOMMU_QUEUE), $sformatf(
            "IOMMU ready %b with %0d held, init %b, IOMMU reset %b", iommu_req_ready, iommu_queue.size(), init,
            !iommu_rst_n));
      check(int'(shoot_stat.iommu_count) == iommu_queue.size(), $sformatf(
            "IOMMU count %0d, expected %0d", shoot_stat.iommu_count, iommu_queue.size()));
      check(shoot_stat.iommu_accepted == iommu_accepted_expected, "IOMMU accepted count");
      check(shoot_stat.iommu_errors == iommu_errors_expected, "IOMMU error count");
      if (iommu_queue.size() == IOMMU_QUEUE) iommu_full_seen++;
      check(iommu_cpl_valid == (cpl_due && iommu_rst_n), $sformatf(
            "IOMMU completion %b, expected %b", iommu_cpl_valid, cpl_due && iommu_rst_n));
      if (iommu_cpl_valid && cpl_due) begin
        check(iommu_cpl_id == cpl_id_expected && iommu_cpl_status == cpl_status_expected, $sformatf(
              "IOMMU completion ID %0d status %s, expected ID %0d status %s", iommu_cpl_id,
              iommu_cpl_status.name(), cpl_id_expected, cpl_status_expected.name()));
      end
      if (cpl_due && !iommu_rst_n) iommu_suppressed++;
      if (iommu_cpl_valid) begin
        iommu_completions++;
        if (iommu_cpl_status == IOMMU_BAD_FORM) iommu_errors_expected++;
      end
      cpl_due = 1'b0;

      // A start shown now was decided in the previous cycle, whose waiting work was
      // recorded at the previous edge before any update
      bcast_waits = bcast_queue.size() > 0 && !bcast_running && !shoot_cfg.bcast_hold;
      now_waiting[KIND_LOCAL] = local_waiting();
      now_waiting[KIND_APB] = bcast_waits;
      now_waiting[KIND_IOMMU] = iommu_waiting();
      if (walk_start) check((fence_op.kind == FK_ALL) == flush_due, $sformatf(
            "operation of kind %s with a switch to global %0s", fence_op.kind.name(), flush_due ? "due" : "not due"));
      if (idle_with_work) check(walk_start, "sequencer idle while work waits");
      start_kind = KIND_LOCAL;
      if (walk_start && fence_op.kind != FK_ALL) begin
        bit found;
        found = 1'b0;
        for (int step = 1; step <= 3 && !found; step++) begin
          kind_e k;
          k = kind_e'((int'(last_kind) + step) % 3);
          if (waited[k]) begin
            start_kind = k;
            found = 1'b1;
          end
        end
        check(found, "start with nothing waiting");
        check(fence_op.broadcast == (start_kind != KIND_LOCAL), $sformatf(
              "%0s operation where the turn is %s", fence_op.broadcast ? "broadcast" : "local", start_kind.name()));
        if (waited[0] + waited[1] + waited[2] > 1) turn_checks++;
        for (int k = 0; k < 3; k++) begin
          if (k == int'(start_kind) || !waited[k]) continue;
          starts_while_kind_waits[k][start_kind]++;
          if (starts_while_kind_waits[k][start_kind] > max_other_starts)
            max_other_starts = starts_while_kind_waits[k][start_kind];
          check(starts_while_kind_waits[k][start_kind] <= 1, $sformatf(
                "%s started twice while kind %0d waited", start_kind.name(), k));
        end
        for (int j = 0; j < 3; j++) starts_while_kind_waits[start_kind][j] = 0;
        last_kind = start_kind;
      end

      // Responder outputs must answer a start
      if (walk_done) check(in_fence && phase == 1 && !walk_seen, "walk done without start");
      if (wc_done) check(in_fence && phase == 1 && !wc_seen, "walk-cache done without start");
      if (giant_done) check(in_fence && phase == 2 && !giant_seen, "giant done without start");

      // Phase tracking
      if (in_fence) begin
        check(fence_op == cur_op, "fence operation stable while it runs");
        for (int p = 0; p < NUM_CORES; p++) begin
          ist_fence_op_t want;
          want = cur_op;
          if (!cur_op.broadcast && (cur_cores[p] || cur_mode)) want.core = 3'(p);
          want.by_core = 1'b0;
          check(port_fence_op[p] == want, $sformatf("port %0d operation", p));
        end
        if (walk_done) walk_seen = 1'b1;
        if (wc_done) wc_seen = 1'b1;
        if (giant_done) giant_seen = 1'b1;
        slice_seen |= slice_done;
        port_seen |= port_done;
      end

      check($onehot0({walk_start, array_start, port_start}), "one start at a time");
      if (walk_start || array_start || port_start) starts_seen++;

      if (walk_start) begin
        check(!in_fence, "walk start while a fence runs");
        in_fence = 1'b1;
        phase = 1;
        cur_op = fence_op;
        cur_core = int'(fence_op.core);
        cur_kind = start_kind;
        cur_bcast = fence_op.broadcast && cur_kind == KIND_APB;
        cur_iommu = fence_op.broadcast && cur_kind == KIND_IOMMU;
        cur_mode = fence_op.kind == FK_ALL;
        cur_start_cycle = cycle;
        cur_cores = '0;
        walk_seen = 1'b0;
        wc_seen = 1'b0;
        giant_seen = 1'b0;
        slice_seen = '0;
        port_seen = '0;
        walk_due = cycle + pick_delay();
        wc_due = cycle + pick_delay();
        if (cur_mode) begin
          ist_fence_op_t want;
          want = '0;
          want.kind = FK_ALL;
          check(fence_op == want, "flush before global mode removes everything of every core");
          cur_serial = -1;
          flush_kept = 1'b1;
          mode_flushes++;
        end else if (cur_bcast) begin
          ist_fence_op_t got;
          got = fence_op;
          got.core = '0;
          cur_serial = -1;
          if (bcast_queue.size() == 0 || bcast_running) begin
            check(1'b0, "broadcast start with no command waiting");
          end else begin
            check(got == expected_bcast_op(bcast_queue[0]), "broadcast operation of the queue head");
            check(!bcast_hold, "broadcast start while held");
            flushes_ahead = mode_flushes - bcast_flush_base[0];
            bound = start_bound(KIND_APB, bcast_arrival[0], bcast_ahead[0], flushes_ahead);
            if (bcast_arrival[0] >= 0)
              check(cycle <= bound, $sformatf(
                  "APB command pushed in cycle %0d with %0d ahead and %0d mode flushes started in cycle %0d, bound %0d",
                  bcast_arrival[0], bcast_ahead[0], flushes_ahead, cycle, bound));
            bound_checks++;
            bcast_running = 1'b1;
            take_covered_heads(-1);
          end
        end else if (cur_iommu) begin
          ist_fence_op_t got;
          got = fence_op;
          got.core = '0;
          cur_serial = -1;
          if (!iommu_waiting()) begin
            check(1'b0, "IOMMU start with no request waiting");
          end else begin
            check(got == expected_iommu_op(iommu_queue[0].req), "IOMMU operation of the queue head");
            flushes_ahead = mode_flushes - iommu_queue[0].flush_base;
            bound = start_bound(KIND_IOMMU, iommu_queue[0].accept_cycle, iommu_queue[0].ahead, flushes_ahead);
            check(cycle <= bound, $sformatf(
                  "IOMMU request accepted in cycle %0d with %0d ahead and %0d mode flushes started in cycle %0d, bound %0d",
                  iommu_queue[0].accept_cycle, iommu_queue[0].ahead, flushes_ahead, cycle, bound));
            if (iommu_queue[0].start_by >= 0) begin
              check(cycle == iommu_queue[0].start_by, $sformatf(
                    "IOMMU request accepted in cycle %0d into an idle engine started in cycle %0d",
                    iommu_queue[0].accept_cycle, cycle));
              iommu_direct_starts++;
            end
            bound_checks++;
            iommu_running = 1'b1;
            iommu_started++;
            take_covered_heads(-1);
          end
        end else if (queued_ops[cur_core].size() == 0) begin
          check(1'b0, $sformatf("start for core %0d with nothing queued", cur_core));
          cur_serial = -1;
        end else begin
          check(without_members(fence_op) == queued_ops[cur_core][0], $sformatf(
                "operation of core %0d in order", cur_core));
          cur_serial = queued_serial[cur_core][0];
          cur_serials[cur_core] = cur_serial;
          cur_cores[cur_core] = 1'b1;
          void'(queued_ops[cur_core].pop_front());
          void'(queued_serial[cur_core].pop_front());
          void'(queued_accept[cur_core].pop_front());
          take_covered_heads(cur_core);
          check(fence_op.by_core == !global_prev && fence_op.cores == cur_cores, $sformatf(
                "member cores %b of the operation, expected %b", fence_op.cores, cur_cores));
        end
        ops_started++;

        // round robin: no core starts twice while another one waits
        if (!fence_op.broadcast && !cur_mode) for (int d = 0; d < NUM_CORES; d++) begin
          if (d != cur_core && wait_from[d] >= 0) begin
            starts_while_waiting[d][cur_core]++;
            check(starts_while_waiting[d][cur_core] <= 1, $sformatf(
                  "core %0d starts twice while core %0d waits", cur_core, d));
          end
        end
        for (int served = 0; served < NUM_CORES; served++) begin
          if (!cur_cores[served]) continue;
          for (int d = 0; d < NUM_CORES; d++) starts_while_waiting[served][d] = 0;
          wait_from[served] = queued_ops[served].size() > 0 ? cycle : -1;
        end
      end

      if (array_start) begin
        check(in_fence && phase == 1, "array start out of order");
        check(walk_seen && wc_seen, "array start before walk and walk-cache done");
        phase = 2;
        giant_due = cycle + pick_delay();
        for (int s = 0; s < NUM_SLICES; s++) slice_due[s] = cycle + pick_delay();
      end

      if (port_start) begin
        check(in_fence && phase == 2, "port start out of order");
        check(giant_seen && slice_seen == '1, "port start before giant and slice done");
        phase = 3;
        for (int p = 0; p < NUM_CORES; p++) port_due[p] = cycle + pick_delay();
      end

      // Completion after the last port done
      if (in_fence && phase == 3 && port_seen == '1) begin
        in_fence = 1'b0;
        phase = 0;
        ops_completed++;
        if (cur_mode) mode_next = flush_kept;
        if (!cur_mode && cycle - cur_start_cycle > longest[cur_kind]) longest[cur_kind] = cycle - cur_start_cycle;
        if (cur_mode && cycle - cur_start_cycle > longest_flush) longest_flush = cycle - cur_start_cycle;
        if (cur_bcast) begin
          bcasts_completed++;
          completed_expected++;
          bcast_done_expected = bcast_queue[0].irq;
          void'(bcast_queue.pop_front());
          void'(bcast_arrival.pop_front());
          void'(bcast_ahead.pop_front());
          void'(bcast_flush_base.pop_front());
          bcast_running = 1'b0;
        end
        if (cur_iommu) begin
          iommu_entry_t head;
          head = iommu_queue.pop_front();
          cpl_due = !head.silent && iommu_rst_n;
          cpl_id_expected = head.req.id;
          cpl_status_expected = IOMMU_OK;
          iommu_running = 1'b0;
          popped = 1'b1;
        end
        for (int d = 0; d < NUM_CORES; d++) begin
          if (!cur_cores[d]) continue;
          count_expected++;
          completed_serial[cur_serials[d]] = cycle;
          foreach (pending[d][i]) begin
            if (pending[d][i].serial == cur_serials[d]) pending[d][i].ready_cycle = cycle + 1;
          end
        end
      end

      // A reserved FORM leaves as soon as it is at the head, without the sequencer
      if (!popped && iommu_queue.size() > 0 && iommu_queue[0].req.form == IOMMU_FORM_RSVD) begin
        iommu_entry_t head;
        check(!iommu_running, "reserved FORM at the head of a running queue");
        head = iommu_queue.pop_front();
        cpl_due = !head.silent && iommu_rst_n;
        cpl_id_expected = head.req.id;
        cpl_status_expected = IOMMU_BAD_FORM;
        iommu_bad_forms++;
      end

      // An IOMMU reset silences every request held after this cycle
      if (!iommu_rst_n) foreach (iommu_queue[i]) iommu_queue[i].silent = 1'b1;

      // IR becomes due once nothing earlier of its core is queued or running
      for (int c = 0; c < NUM_CORES; c++) begin
        foreach (pending[c][i]) begin
          if (pending[c][i].insn == FI_SFENCE_INVAL_IR && pending[c][i].ready_cycle < 0) begin
            if (queued_ops[c].size() == 0 && !(in_fence && cur_cores[c]))
              pending[c][i].ready_cycle = cycle + 1;
          end
        end
      end

      // Done pulses: in order, each for an accepted fence and not before it is due
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_fence_done[c]) begin
          if (pending[c].size() == 0) begin
            check(1'b0, $sformatf("done on core %0d with nothing pending", c));
          end else begin
            pending_t head;
            head = pending[c].pop_front();
            check(head.ready_cycle >= 0 && cycle >= head.ready_cycle, $sformatf(
                  "done on core %0d for %s before it is due", c, head.insn.name()));
            if (!V_FORMS && h_form(head.insn)) begin
              h_forms_done++;
              check(cycle == head.accept_cycle + 1, $sformatf(
                    "done on core %0d for %s accepted in cycle %0d came in cycle %0d", c, head.insn.name(),
                    head.accept_cycle, cycle));
            end
          end
        end
        if (pending[c].size() > 0 && pending[c][0].ready_cycle >= 0)
          check(cycle <= pending[c][0].ready_cycle + DONE_WAIT, $sformatf(
                "done on core %0d for %s is late", c, pending[c][0].insn.name()));
      end

      // Busy and ready
      for (int c = 0; c < NUM_CORES; c++) begin
        bit earlier;
        bit now;
        earlier = 1'b0;
        foreach (pending[c][i])
        if (blocking(pending[c][i].insn) || pending[c][i].insn == FI_SFENCE_INVAL_IR) earlier = 1'b1;
        now = core_fence_valid[c] && core_fence_ready[c] &&
            (blocking(core_fence[c].insn) || core_fence[c].insn == FI_SFENCE_INVAL_IR);
        check(core_fence_busy[c] == (earlier || now), $sformatf(
              "busy of core %0d is %b", c, core_fence_busy[c]));
        if (earlier) check(!core_fence_ready[c], $sformatf("core %0d ready while busy", c));
        // the design frees a queue entry one cycle before the model sees the start
        if (!earlier && queued_ops[c].size() < QUEUE_DEPTH)
          check(core_fence_ready[c], $sformatf("core %0d not ready with room", c));
      end

      // Acceptance
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_fence_valid[c] && core_fence_ready[c]) begin
          pending_t entry;
          entry.insn = core_fence[c].insn;
          entry.accept_cycle = cycle;
          entry.serial = -1;
          entry.ready_cycle = -1;
          if (!blocking(entry.insn) && entry.insn != FI_SFENCE_INVAL_IR) entry.ready_cycle = cycle + 1;
          if (runs(entry.insn)) begin
            entry.serial = next_serial;
            queued_ops[c].push_back(expected_op(core_fence[c], c));
            queued_serial[c].push_back(next_serial);
            queued_accept[c].push_back(cycle);
            next_serial++;
            if (wait_from[c] < 0) wait_from[c] = cycle;
          end
          pending[c].push_back(entry);
        end
      end

      // Broadcast pushes, and the sources that wait in the next cycle
      if (shoot_cfg.bcast_push) begin
        check(bcast_queue.size() < BCAST_DEPTH, "push only with room");
        bcast_queue.push_back(shoot_cfg.bcast_cmd);
        bcast_arrival.push_back(shoot_cfg.bcast_hold ? -1 : cycle);
        bcast_ahead.push_back(bcast_queue.size() - 1);
        bcast_flush_base.push_back(flush_base_now());
        issued_expected++;
      end

      // The start bound does not hold for a command that HOLD kept waiting
      if (shoot_cfg.bcast_hold) foreach (bcast_arrival[i]) bcast_arrival[i] = -1;

      // IOMMU acceptance. Into an empty queue of an idle engine with nothing else waiting,
      // the request must start two cycles later.
      if (iommu_req_valid && iommu_req_ready) begin
        iommu_entry_t entry;
        entry.req = iommu_req;
        entry.silent = 1'b0;
        entry.accept_cycle = cycle;
        entry.ahead = iommu_queue.size();
        entry.flush_base = flush_base_now();
        entry.start_by = -1;
        if (iommu_queue.size() == 0 && !in_fence && !walk_start && !now_waiting[KIND_LOCAL] &&
            !now_waiting[KIND_APB] && !flush_due && iommu_req.form != IOMMU_FORM_RSVD &&
            ctrl_global_mode == model_global && !shoot_cfg.bcast_push && !local_accepted_now())
          entry.start_by = cycle + 2;
        iommu_queue.push_back(entry);
        iommu_accepted_expected++;
      end

      // Waiting work of this cycle, for the start seen two edges on
      for (int k = 0; k < 3; k++) begin
        waited[k] = now_waiting[k];
        if (!now_waiting[k]) for (int j = 0; j < 3; j++) starts_while_kind_waits[k][j] = 0;
      end
      idle_with_work = !was_in_fence && !walk_start && (now_waiting[0] || now_waiting[1] || now_waiting[2]);

      // A write back to hart-local mode takes effect at once and voids a running flush
      if (!ctrl_global_mode) begin
        mode_next  = 1'b0;
        flush_kept = 1'b0;
      end
      if (mode_next && !model_global) global_entries++;
      model_global = mode_next;
      global_prev = global_mode;
      flush_due = ctrl_global_mode && !model_global && !in_fence;
    end
    cycle <= cycle + 1;
  end

  // Ready as the core saw it at the last edge
  logic core_fence_ready_sampled[NUM_CORES];

  // Responders and cores drive after the falling edge
  function automatic ist_core_fence_t random_fence();
    ist_core_fence_t f;
    int total;
    int roll;
    total = 0;
    for (int i = 0; i < 8; i++) total += insn_weights[i];
    roll   = $urandom_range(0, total - 1);
    f.insn = FI_SFENCE_VMA;
    for (int i = 0; i < 8; i++) begin
      if (roll < insn_weights[i]) begin
        f.insn = ist_fence_insn_e'(i);
        break;
      end
      roll -= insn_weights[i];
    end
    f.has_addr = 1'($urandom);
    f.addr = {$urandom, $urandom};
    f.has_asid = 1'($urandom);
    f.asid = 16'($urandom);
    f.has_vmid = 1'($urandom);
    f.vmid = 14'($urandom);
    // Few distinct values, so that queue heads often match
    if (narrow_values) begin
      f.addr = 64'($urandom_range(1, 2)) << 12 | 64'($urandom_range(0, 4095));
      f.asid = 16'($urandom_range(1, 2));
      f.vmid = 14'($urandom_range(1, 2));
    end
    return f;
  endfunction

  function automatic ist_core_fence_t make_fence(input ist_fence_insn_e insn, input bit has_addr,
                                                 input logic [63:0] addr, input bit has_asid,
                                                 input logic [15:0] asid);
    ist_core_fence_t f;
    f = '0;
    f.insn = insn;
    f.has_addr = has_addr;
    f.addr = addr;
    f.has_asid = has_asid;
    f.asid = asid;
    return f;
  endfunction

  always @(negedge clk) begin
    walk_done = rst_n && (cycle == walk_due);
    wc_done = rst_n && (cycle == wc_due);
    giant_done = rst_n && (cycle == giant_due);
    for (int s = 0; s < NUM_SLICES; s++) slice_done[s] = rst_n && (cycle == slice_due[s]);
    for (int p = 0; p < NUM_CORES; p++) port_done[p] = rst_n && (cycle == port_due[p]);

    for (int c = 0; c < NUM_CORES; c++) begin
      // a request stays until it is taken
      if (core_fence_valid[c] && !(core_fence_ready_sampled[c])) continue;
      core_fence_valid[c] = 1'b0;
      if (rst_n && scripted[c].size() > 0) begin
        core_fence_valid[c] = 1'b1;
        core_fence[c] = scripted[c].pop_front();
      end else if (core_enable[c] && $urandom_range(0, 99) < issue_percent) begin
        core_fence_valid[c] = 1'b1;
        core_fence[c] = random_fence();
      end
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) core_fence_ready_sampled[c] <= core_fence_ready[c] && rst_n;
  end

  // Broadcast commands, pushed only with room as the register file does
  int bcast_percent = 0;
  int bcast_irq_percent = 50;
  bit forced_push = 1'b0;
  ist_bcast_cmd_t forced_cmd;

  function automatic ist_bcast_cmd_t random_cmd();
    ist_bcast_cmd_t cmd;
    cmd.form = ist_fence_kind_e'($urandom_range(0, 2));
    cmd.has_addr = 1'($urandom);
    cmd.has_asid = 1'($urandom);
    cmd.has_vmid = 1'($urandom);
    cmd.irq = $urandom_range(0, 99) < bcast_irq_percent;
    cmd.vpn = VPN_W'({$urandom, $urandom});
    cmd.asid = 16'($urandom);
    cmd.vmid = 14'($urandom);
    if (narrow_values) begin
      cmd.vpn = VPN_W'($urandom_range(1, 2));
      cmd.asid = 16'($urandom_range(1, 2));
      cmd.vmid = 14'($urandom_range(1, 2));
    end
    return cmd;
  endfunction

  always @(negedge clk) begin
    shoot_cfg.bcast_push = 1'b0;
    if (forced_push) begin
      shoot_cfg.bcast_push = 1'b1;
      shoot_cfg.bcast_cmd = forced_cmd;
      forced_push = 1'b0;
    end else if (rst_n && bcast_queue.size() < BCAST_DEPTH && $urandom_range(0, 99) < bcast_percent) begin
      shoot_cfg.bcast_push = 1'b1;
      shoot_cfg.bcast_cmd  = random_cmd();
    end
  end

  // IOMMU requests. The channel lets the IOMMU withdraw or change a request that was
  // not taken, so the driver draws a new one every cycle.
  int iommu_percent = 0;
  int iommu_reserved_percent = 10;
  ist_iommu_req_t iommu_scripted[$];

  function automatic ist_iommu_req_t random_iommu_req();
    ist_iommu_req_t req;
    req.form = $urandom_range(0, 99) < iommu_reserved_percent ? IOMMU_FORM_RSVD :
        ist_iommu_form_e'($urandom_range(0, 2));
    req.has_addr = 1'($urandom);
    req.vpn = VPN_W'({$urandom, $urandom});
    req.has_asid = 1'($urandom);
    req.asid = 16'($urandom);
    req.has_vmid = 1'($urandom);
    req.vmid = 14'($urandom);
    req.id = IOMMU_ID_W'($urandom);
    if (narrow_values) begin
      req.vpn = VPN_W'($urandom_range(1, 2));
      req.asid = 16'($urandom_range(1, 2));
      req.vmid = 14'($urandom_range(1, 2));
    end
    return req;
  endfunction

  logic iommu_ready_sampled = 1'b0;

  always @(posedge clk) iommu_ready_sampled <= iommu_req_ready && iommu_req_valid;

  always @(negedge clk) begin
    if (iommu_scripted.size() > 0 && iommu_req_valid && iommu_ready_sampled) void'(iommu_scripted.pop_front());
    iommu_req_valid = 1'b0;
    if (iommu_scripted.size() > 0) begin
      iommu_req_valid = 1'b1;
      iommu_req = iommu_scripted[0];
    end else if (rst_n && $urandom_range(0, 99) < iommu_percent) begin
      iommu_req_valid = 1'b1;
      iommu_req = random_iommu_req();
    end
  end

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int limit;
    issue_percent = 0;
    limit = cycle + 20000;
    while (cycle < limit) begin
      bit busy;
      @(posedge clk);
      bcast_percent = 0;
      iommu_percent = 0;
      busy = in_fence || bcast_queue.size() > 0 || shoot_cfg.bcast_push || iommu_queue.size() > 0 || cpl_due ||
          iommu_scripted.size() > 0;
      for (int c = 0; c < NUM_CORES; c++)
      if (pending[c].size() > 0 || queued_ops[c].size() > 0 || core_fence_valid[c] || scripted[c].size() > 0)
        busy = 1'b1;
      if (!busy) break;
    end
    check(cycle < limit, "fences drained");
    idle(5);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void set_weights(input int w0, input int w1, input int w2, input int w3, input int w4,
                                      input int w5, input int w6, input int w7);
    insn_weights = '{w0, w1, w2, w3, w4, w5, w6, w7};
  endfunction

  function automatic void enable_cores(input int n);
    for (int c = 0; c < NUM_CORES; c++) core_enable[c] = c < n;
  endfunction

  // Tests

  // One fence of each kind from one core, with dones in the cycle after each start
  task automatic t_each_kind();
    max_delay = 1;
    enable_cores(1);
    for (int k = 0; k < 8; k++) begin
      set_weights(k == 0, k == 1, k == 2, k == 3, k == 4, k == 5, k == 6, k == 7);
      issue_percent = 100;
      while (!core_fence_valid[0]) @(posedge clk);
      issue_percent = 0;
      drain();
    end
  endtask

  task automatic t_random_delays();
    enable_cores(NUM_CORES);
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    for (int round = 0; round < 6; round++) begin
      max_delay = (round % 3 == 0) ? 1 : (round % 3 == 1 ? 6 : 25);
      issue_percent = 5 + 10 * round;
      idle(3000);
      drain();
    end
  endtask

  task automatic t_svinval_batches();
    enable_cores(NUM_CORES);
    max_delay = 8;
    // mostly SINVAL and HINVAL with some SFENCE.W.INVAL and SFENCE.INVAL.IR
    set_weights(0, 0, 0, 6, 3, 3, 1, 2);
    issue_percent = 60;
    idle(6000);
    drain();
  endtask

  task automatic t_fairness();
    enable_cores(NUM_CORES);
    max_delay = 3;
    set_weights(0, 0, 0, 1, 1, 1, 0, 0);
    issue_percent = 100;
    idle(4000);
    drain();
  endtask

  task automatic t_blocking_busy();
    enable_cores(NUM_CORES);
    max_delay = 12;
    set_weights(4, 2, 2, 1, 0, 0, 0, 1);
    issue_percent = 30;
    idle(4000);
    drain();
  endtask

  // Reset in mid-traffic abandons every fence; a fence in the first cycle after reset is served
  task automatic t_reset_in_traffic();
    enable_cores(NUM_CORES);
    max_delay = 10;
    set_weights(2, 1, 1, 2, 1, 1, 1, 1);
    for (int round = 0; round < 5; round++) begin
      issue_percent = 40;
      idle(200 + $urandom_range(0, 200));
      do_reset(2);
      // the cores drive a fence in the first cycle after reset
      @(posedge clk);
      check(core_fence_ready[0] === 1'b1, "ready in the first cycle after reset");
      issue_percent = 0;
      drain();
      check(shoot_stat.fences_done == count_expected, "count restarts after reset");
    end
  endtask

  // One command of every form and scope, each run alone
  task automatic t_bcast_each_scope();
    enable_cores(0);
    max_delay = 2;
    for (int form = 0; form < 3; form++) begin
      for (int scope = 0; scope < 8; scope++) begin
        ist_bcast_cmd_t cmd;
        cmd = random_cmd();
        cmd.form = ist_fence_kind_e'(form);
        {cmd.has_vmid, cmd.has_asid, cmd.has_addr} = 3'(scope);
        cmd.irq = scope[0] ^ form[0];
        forced_cmd = cmd;
        forced_push = 1'b1;
        @(negedge clk);
        drain();
      end
    end
    check(completed_expected == 24, "every command completed");
  endtask

  // Eight commands held in the queue, then released; they complete in order
  task automatic t_bcast_queue_full();
    logic [31:0] completed_before;
    completed_before = shoot_stat.bcast_completed;
    enable_cores(0);
    max_delay = 4;
    shoot_cfg.bcast_hold = 1'b1;
    bcast_percent = 100;
    idle(40);
    bcast_percent = 0;
    idle(2);
    check(bcast_queue.size() == BCAST_DEPTH, "queue filled");
    check(shoot_stat.bcast_count == BCAST_COUNT_W'(BCAST_DEPTH), "count reads eight");
    check(shoot_stat.bcast_completed == completed_before && !in_fence, "nothing starts while held");
    @(negedge clk);
    shoot_cfg.bcast_hold = 1'b0;
    drain();
    check(shoot_stat.bcast_completed == completed_before + 32'(BCAST_DEPTH), "all eight complete");
  endtask

  // A stream of local fences from every core against a stream of commands
  task automatic t_bcast_fairness();
    int locals_before;
    int bcasts_before;
    enable_cores(NUM_CORES);
    max_delay = 3;
    set_weights(2, 1, 1, 1, 1, 1, 0, 0);
    issue_percent = 100;
    bcast_percent = 100;
    turn_checks = 0;
    max_other_starts = 0;
    locals_before = int'(count_expected);
    bcasts_before = bcasts_completed;
    idle(6000);
    check(turn_checks > 200, $sformatf("both sources waited often (%0d)", turn_checks));
    check(bcasts_completed - bcasts_before > 100, "commands progress under local fences");
    check(int'(count_expected) - locals_before > 100, "local fences progress under commands");
    check(max_other_starts <= 1, "one operation of each other kind at most while a command waits");
    drain();
  endtask

  // Random mix with random phase delays and the hold bit toggling
  task automatic t_bcast_mixed();
    enable_cores(NUM_CORES);
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    for (int round = 0; round < 6; round++) begin
      max_delay = (round % 3 == 0) ? 1 : (round % 3 == 1 ? 6 : 25);
      issue_percent = 5 + 8 * round;
      bcast_percent = 3 + 6 * round;
      for (int i = 0; i < 10; i++) begin
        @(negedge clk);
        shoot_cfg.bcast_hold = $urandom_range(0, 3) == 0;
        idle(150);
      end
      @(negedge clk);
      shoot_cfg.bcast_hold = 1'b0;
      drain();
    end
  endtask

  // Reset with commands queued abandons them, and a push in the first cycle after reset
  // is taken and numbered one
  task automatic t_bcast_reset();
    enable_cores(NUM_CORES);
    set_weights(2, 1, 1, 2, 1, 1, 1, 1);
    for (int round = 0; round < 4; round++) begin
      max_delay = 10;
      issue_percent = 20;
      bcast_percent = 30;
      shoot_cfg.bcast_hold = round[0];
      idle(100 + $urandom_range(0, 100));
      check(bcast_queue.size() > 0, "commands queued at reset");
      issue_percent = 0;
      bcast_percent = 0;
      @(negedge clk);
      rst_n = 1'b0;
      shoot_cfg.bcast_hold = 1'b0;
      @(negedge clk);
      @(posedge clk);
      #1;
      forced_cmd = random_cmd();
      forced_cmd.irq = 1'b1;
      forced_push = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      check(shoot_stat.bcast_issued == 32'd1 && shoot_stat.bcast_count == 1, "push after reset numbered one");
      drain();
      check(shoot_stat.bcast_completed == 32'd1, "command after reset completes");
    end
  endtask

  // Cores queue fences behind a slow one, and every head the chosen fence covers joins it
  task automatic merge_case(input ist_core_fence_t first, input ist_core_fence_t others[NUM_CORES],
                            input int expected_joins);
    int merged_before;
    int ops_before;
    merged_before = merged_fences;
    ops_before = ops_completed;
    scripted[0].push_back(first);
    idle(4);
    for (int c = 1; c < NUM_CORES; c++) scripted[c].push_back(others[c]);
    drain();
    if (expected_joins >= 0)
      check(merged_fences - merged_before == expected_joins, $sformatf(
            "%0d fences joined, expected %0d", merged_fences - merged_before, expected_joins));
  endtask

  task automatic t_merge_directed();
    ist_core_fence_t others[NUM_CORES];
    enable_cores(0);
    issue_percent = 0;
    max_delay = 30;

    // Seven cores fence one page while core 0 runs a fence
    for (int c = 0; c < NUM_CORES; c++) others[c] = make_fence(FI_SFENCE_VMA, 1, 64'h5000, 1, 16'd3);
    merge_case(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0), others, 6);

    // Different pages in the same 2 MiB range do not join each other
    for (int c = 0; c < NUM_CORES; c++) others[c] = make_fence(FI_SFENCE_VMA, 1, 64'h20_0000 + 64'(c) * 64'h1000, 0, 0);
    merge_case(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0), others, 0);

    // Blocking and Svinval forms of one kind and page join, an ASID-only fence does not
    for (int c = 0; c < NUM_CORES; c++)
      others[c] = make_fence(c[0] ? FI_SINVAL_VMA : FI_SFENCE_VMA, 1, 64'h7000 + 64'(c), 1, 16'd9);
    others[4] = make_fence(FI_SFENCE_VMA, 0, 0, 1, 16'd9);
    merge_case(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0), others, 5);

    // Another kind or ASID never joins
    for (int c = 0; c < NUM_CORES; c++) others[c] = make_fence(FI_SINVAL_VMA, 1, 64'h9000, 1, 16'd4);
    others[2] = make_fence(FI_HINVAL_VVMA, 1, 64'h9000, 1, 16'd4);
    others[3] = make_fence(FI_SINVAL_VMA, 1, 64'h9000, 1, 16'd5);
    others[5] = make_fence(FI_SINVAL_VMA, 1, 64'h9000, 0, 16'd4);
    merge_case(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0), others, -1);

    // SFENCE.INVAL.IR after a joined SINVAL waits for the merged run only
    for (int c = 1; c < NUM_CORES; c++) begin
      scripted[c].push_back(make_fence(FI_SINVAL_VMA, 0, 0, 1, 16'd6));
      scripted[c].push_back(make_fence(FI_SFENCE_INVAL_IR, 0, 0, 0, 0));
    end
    scripted[0].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
    drain();
  endtask

  // Random fences over two pages, two ASIDs and two VMIDs, so that heads often join
  task automatic t_merge_random();
    int merged_before;
    int bcast_merged_before;
    merged_before = merged_fences;
    bcast_merged_before = bcast_merged_fences;
    enable_cores(NUM_CORES);
    narrow_values = 1'b1;
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    for (int round = 0; round < 6; round++) begin
      max_delay = (round % 3 == 0) ? 1 : (round % 3 == 1 ? 6 : 25);
      issue_percent = 10 + 15 * round;
      bcast_percent = round[0] ? 10 : 0;
      idle(3000);
      drain();
    end
    narrow_values = 1'b0;
    check(merged_fences - merged_before > 200, $sformatf("fences joined (%0d)", merged_fences - merged_before));
    check(bcast_merged_fences - bcast_merged_before > 20, $sformatf(
          "fences joined a command (%0d)", bcast_merged_fences - bcast_merged_before));
  endtask

  // CTRL writes between the two modes under fence and broadcast traffic. Each switch to
  // global mode must run one flush of everything first, and a switch back voids it.
  task automatic t_mode_switch();
    int flushes_before;
    int entries_before;
    flushes_before = mode_flushes;
    entries_before = global_entries;
    enable_cores(NUM_CORES);
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    max_delay = 6;
    issue_percent = 15;
    bcast_percent = 2;
    for (int n = 0; n < 60; n++) begin
      idle($urandom_range(n % 4 == 0 ? 12 : 400, 1));
      @(negedge clk);
      ctrl_global_mode = !ctrl_global_mode;
    end
    @(negedge clk);
    ctrl_global_mode = 1'b1;
    drain();
    check(global_mode, "global mode after the last flush");
    @(negedge clk);
    ctrl_global_mode = 1'b0;
    idle(2);
    check(!global_mode, "hart-local mode at once");
    check(mode_flushes - flushes_before >= 25, $sformatf("flushes run (%0d)", mode_flushes - flushes_before));
    check(global_entries - entries_before >= 10, $sformatf("global mode entered (%0d)",
                                                            global_entries - entries_before));
  endtask

  // Native build: H forms from every core at full rate start no operation, hold up no
  // core and count nothing, then share the channel with the forms that run
  task automatic t_h_forms();
    ist_fence_op_t   op_before;
    logic     [15:0] count_before;
    int              starts_before;
    int              h_before;
    enable_cores(NUM_CORES);
    max_delay = 4;
    set_weights(0, 1, 1, 0, 1, 1, 0, 0);
    issue_percent = 100;
    @(posedge clk);
    op_before = fence_op;
    count_before = shoot_stat.fences_done;
    starts_before = starts_seen;
    h_before = h_forms_done;
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      check(fence_op == op_before, "operation output unchanged by H forms");
      check(core_fence_busy == '0, "no core busy with H forms alone");
    end
    drain();
    check(starts_seen == starts_before, $sformatf("%0d starts for H forms alone", starts_seen - starts_before));
    check(shoot_stat.fences_done == count_before, "H forms counted as fences");
    check(h_forms_done - h_before > 4 * 3000, $sformatf("H forms acknowledged (%0d)", h_forms_done - h_before));

    // Every form, with slow responders so that H forms meet running operations
    h_before = h_forms_done;
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    for (int round = 0; round < 3; round++) begin
      max_delay = round == 0 ? 1 : (round == 1 ? 8 : 25);
      issue_percent = 20 + 30 * round;
      idle(2000);
      drain();
    end
    check(h_forms_done - h_before > 200, $sformatf("H forms among the others (%0d)", h_forms_done - h_before));
  endtask

  // Every form and scope of IOMMU request alone on an idle engine, each started two
  // cycles after acceptance; FORM 3 completes with an error and runs nothing
  task automatic t_iommu_each_form();
    int completions_before;
    int direct_before;
    int errors_before;
    enable_cores(0);
    max_delay = 2;
    completions_before = iommu_completions;
    direct_before = iommu_direct_starts;
    errors_before = int'(iommu_errors_expected);
    for (int form = 0; form < 4; form++) begin
      for (int scope = 0; scope < 8; scope++) begin
        ist_iommu_req_t req;
        int starts_before;
        starts_before = iommu_started;
        req = random_iommu_req();
        req.form = ist_iommu_form_e'(form);
        {req.has_vmid, req.has_asid, req.has_addr} = 3'(scope);
        req.id = IOMMU_ID_W'(8 * form + scope);
        iommu_scripted.push_back(req);
        drain();
        check(iommu_started - starts_before == (form == 3 ? 0 : 1), $sformatf("form %0d ran %0d operations", form,
                                                                             iommu_started - starts_before));
      end
    end
    check(iommu_completions - completions_before == 32, "every request completed");
    check(iommu_direct_starts - direct_before == 24, "every runnable request started two cycles after acceptance");
    check(int'(shoot_stat.iommu_errors) - errors_before == 8, "reserved forms counted as errors");
  endtask

  // Slow phases keep the queue full, so ready falls and rises with the completions
  task automatic t_iommu_queue_full();
    int completions_before;
    enable_cores(0);
    completions_before = iommu_completions;
    iommu_full_seen = 0;
    iommu_reserved_percent = 10;
    for (int round = 0; round < 3; round++) begin
      max_delay = round == 0 ? 2 : 40;
      iommu_percent = 100;
      idle(1500);
      drain();
    end
    check(iommu_full_seen > 500, $sformatf("queue full in %0d cycles", iommu_full_seen));
    check(iommu_completions - completions_before > 100, "requests completed");
  endtask

  // Reserved forms among runnable ones and local fences complete in order
  task automatic t_iommu_reserved();
    int bad_before;
    enable_cores(NUM_CORES);
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    bad_before = iommu_bad_forms;
    iommu_reserved_percent = 50;
    for (int round = 0; round < 3; round++) begin
      max_delay = round == 0 ? 1 : 12;
      issue_percent = 10;
      iommu_percent = 40;
      idle(2000);
      drain();
    end
    iommu_reserved_percent = 10;
    check(iommu_bad_forms - bad_before > 100, $sformatf("reserved forms (%0d)", iommu_bad_forms - bad_before));
  endtask

  // The IOMMU is reset alone in mid-stream. Earlier requests still run but complete
  // silently, and a request in the first cycle after the reset is taken and answered.
  task automatic t_iommu_reset();
    int taken_first;
    int silenced_rounds;
    enable_cores(NUM_CORES);
    set_weights(2, 1, 1, 2, 1, 1, 1, 1);
    taken_first = 0;
    silenced_rounds = 0;
    for (int round = 0; round < 12; round++) begin
      ist_iommu_req_t req;
      int held;
      max_delay = round % 3 == 0 ? 2 : 8;
      issue_percent = round % 2 == 0 ? 2 : 8;
      bcast_percent = 2;
      iommu_percent = 4;
      idle(100 + $urandom_range(0, 150));
      @(negedge clk);
      iommu_rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      // presented in the last reset cycle and held into the first one after it
      iommu_percent = 0;
      req = random_iommu_req();
      req.form = ist_iommu_form_e'(round % 4);
      req.id = IOMMU_ID_W'(200 + round);
      iommu_scripted.push_back(req);
      @(posedge clk);
      #1;
      held = iommu_queue.size();
      if (held > 0) silenced_rounds++;
      @(negedge clk);
      iommu_rst_n = 1'b1;
      @(posedge clk);
      #1;
      if (held < IOMMU_QUEUE) begin
        check(iommu_queue.size() > 0 && iommu_queue[$].req.id == req.id && iommu_queue[$].accept_cycle == cycle - 1,
              "request in the first cycle after the IOMMU reset taken");
        taken_first++;
      end
      drain();
    end
    check(taken_first >= 6, $sformatf("first-cycle requests taken (%0d)", taken_first));
    check(silenced_rounds >= 6, $sformatf("resets with requests held (%0d)", silenced_rounds));
    check(iommu_suppressed > 0 || silenced_rounds > 0, "completions suppressed");
  endtask

  // The block is reset with IOMMU requests held. Nothing completes for them, ready stays
  // low through initialization, and a request in the first cycle after it is served.
  task automatic t_iommu_block_reset();
    int completions_before;
    enable_cores(NUM_CORES);
    set_weights(2, 1, 1, 2, 1, 1, 1, 1);
    for (int round = 0; round < 6; round++) begin
      ist_iommu_req_t req;
      max_delay = 10;
      issue_percent = 20;
      bcast_percent = 10;
      iommu_percent = 50;
      idle(150 + $urandom_range(0, 100));
      check(iommu_queue.size() > 0 || cpl_due, "requests held at reset");
      issue_percent = 0;
      bcast_percent = 0;
      iommu_percent = 0;
      @(negedge clk);
      rst_n = 1'b0;
      init = 1'b1;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      req = random_iommu_req();
      req.form = ist_iommu_form_e'(round % 3);
      req.id = IOMMU_ID_W'(100 + round);
      iommu_scripted.push_back(req);
      repeat (round == 0 ? 1 : 20) @(negedge clk);
      completions_before = iommu_completions;
      init = 1'b0;
      @(posedge clk);
      #1;
      check(iommu_queue.size() == 1 && iommu_queue[0].req.id == req.id && iommu_queue[0].accept_cycle == cycle - 1,
            "request in the first cycle after initialization taken");
      drain();
      check(iommu_completions - completions_before == 1, "only the new request completes");
      check(shoot_stat.iommu_accepted == 32'd1, "accepted count restarts at reset");
    end
  endtask

  // All three kinds wait most of the time; each waits for at most one of each other kind
  task automatic t_three_sources();
    int locals_before;
    int bcasts_before;
    int iommus_before;
    enable_cores(NUM_CORES);
    max_delay = 3;
    set_weights(2, 1, 1, 1, 1, 1, 0, 0);
    issue_percent = 100;
    bcast_percent = 100;
    iommu_percent = 100;
    iommu_reserved_percent = 5;
    turn_checks = 0;
    max_other_starts = 0;
    bound_checks = 0;
    locals_before = int'(count_expected);
    bcasts_before = bcasts_completed;
    iommus_before = iommu_started;
    idle(8000);
    check(turn_checks > 300, $sformatf("several kinds waited often (%0d)", turn_checks));
    check(bcasts_completed - bcasts_before > 100, "APB commands progress");
    check(iommu_started - iommus_before > 100, "IOMMU commands progress");
    check(int'(count_expected) - locals_before > 100, "local fences progress");
    check(max_other_starts == 1, $sformatf("most operations of one kind while another waited: %0d", max_other_starts));
    check(bound_checks > 200, "start bounds checked");
    drain();
    iommu_reserved_percent = 10;
  endtask

  // Random traffic of the three sources, with IOMMU resets, the hold bit and narrow
  // operands so that commands of both sources take local fences
  task automatic t_iommu_random();
    int completions_before;
    completions_before = iommu_completions;
    enable_cores(NUM_CORES);
    set_weights(3, 2, 2, 3, 2, 2, 1, 2);
    for (int round = 0; round < 6; round++) begin
      narrow_values = round[0];
      max_delay = (round % 3 == 0) ? 1 : (round % 3 == 1 ? 6 : 25);
      issue_percent = 5 + 8 * round;
      bcast_percent = 3 + 4 * round;
      iommu_percent = 5 + 10 * round;
      for (int i = 0; i < 10; i++) begin
        @(negedge clk);
        shoot_cfg.bcast_hold = $urandom_range(0, 3) == 0;
        if ($urandom_range(0, 4) == 0) begin
          iommu_rst_n = 1'b0;
          repeat ($urandom_range(1, 4)) @(negedge clk);
          iommu_rst_n = 1'b1;
        end
        idle(150);
      end
      @(negedge clk);
      shoot_cfg.bcast_hold = 1'b0;
      drain();
    end
    narrow_values = 1'b0;
    check(iommu_completions - completions_before > 150, $sformatf("IOMMU completions (%0d)",
                                                                 iommu_completions - completions_before));
  endtask

  task automatic run(input string test);
    string only;
    string name;
    // Native runs carry a prefix, so that one list names the runs of both builds
    name = V_FORMS ? test : {"native_", test};
    if ($value$plusargs("test=%s", only) && only != name) return;
    test_errors = 0;
    case (test)
      "each_kind": t_each_kind();
      "random_delays": t_random_delays();
      "svinval_batches": t_svinval_batches();
      "fairness": t_fairness();
      "blocking_busy": t_blocking_busy();
      "reset_in_traffic": t_reset_in_traffic();
      "bcast_each_scope": t_bcast_each_scope();
      "bcast_queue_full": t_bcast_queue_full();
      "bcast_fairness": t_bcast_fairness();
      "bcast_mixed": t_bcast_mixed();
      "bcast_reset": t_bcast_reset();
      "merge_directed": t_merge_directed();
      "merge_random": t_merge_random();
      "mode_switch": t_mode_switch();
      "h_forms": t_h_forms();
      "iommu_each_form": t_iommu_each_form();
      "iommu_queue_full": t_iommu_queue_full();
      "iommu_reserved": t_iommu_reserved();
      "iommu_reset": t_iommu_reset();
      "iommu_block_reset": t_iommu_block_reset();
      "three_sources": t_three_sources();
      "iommu_random": t_iommu_random();
      default: check(1'b0, {"unknown test ", name});
    endcase
    if (ops_started == 0) check(1'b0, "no fence ran");
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s (%0d operations)", name, ops_completed);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
    ops_started   = 0;
    ops_completed = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < NUM_CORES; c++) core_enable[c] = 1'b0;
    clear_model();
    do_reset(4);
    run("each_kind");
    run("random_delays");
    run("svinval_batches");
    run("fairness");
    run("blocking_busy");
    run("reset_in_traffic");
    run("bcast_each_scope");
    run("bcast_queue_full");
    run("bcast_fairness");
    run("bcast_mixed");
    run("bcast_reset");
    run("merge_directed");
    run("mode_switch");
    run("merge_random");
    if (!V_FORMS) run("h_forms");
    run("iommu_each_form");
    run("iommu_queue_full");
    run("iommu_reserved");
    run("iommu_reset");
    run("iommu_block_reset");
    run("three_sources");
    run("iommu_random");
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
