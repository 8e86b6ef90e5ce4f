// Fence engine testbench with responder models for every phase target
module tb_shoot;
  import ist_pkg::*;
  import ist_regs_pkg::*;

  localparam int NUM_CORES = 8;
  localparam int NUM_SLICES = 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DONE_WAIT = 3;  // cycles allowed between the cause of a done and the pulse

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
  logic [NUM_CORES-1:0] port_done = '0;
  ist_shoot_cfg_t shoot_cfg = '0;
  ist_shoot_stat_t shoot_stat;

  initial begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_fence_valid[c] = 1'b0;
      core_fence[c] = '0;
    end
  end

  ist_shoot #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_shoot (
      .i_clk(clk),
      .i_rst_n(rst_n),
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
      .i_port_fence_done(port_done),
      .i_cfg(shoot_cfg),
      .o_stat(shoot_stat)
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

  // Expected operation of a fence instruction
  function automatic bit runs(input ist_fence_insn_e insn);
    return insn != FI_SFENCE_W_INVAL && insn != FI_SFENCE_INVAL_IR;
  endfunction

  function automatic bit blocking(input ist_fence_insn_e insn);
    return insn == FI_SFENCE_VMA || insn == FI_HFENCE_VVMA || insn == FI_HFENCE_GVMA;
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
  int next_serial = 0;
  int ops_completed = 0;
  int ops_started = 0;
  int completed_serial[int];

  // Fence in progress
  bit in_fence = 1'b0;
  int phase = 0;
  ist_fence_op_t cur_op;
  int cur_serial;
  int cur_core;
  bit walk_seen;
  bit wc_seen;
  bit giant_seen;
  bit [NUM_SLICES-1:0] slice_seen;
  bit [NUM_CORES-1:0] port_seen;
  logic [15:0] count_expected = '0;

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

  function automatic int pick_delay();
    return $urandom_range(1, max_delay);
  endfunction

  function automatic void clear_model();
    for (int c = 0; c < NUM_CORES; c++) begin
      pending[c].delete();
      queued_ops[c].delete();
      queued_serial[c].delete();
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
  endfunction

  // Everything is sampled at the rising edge, before the design's registers move
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      check(shoot_stat.fences_done == count_expected, "completed fence count");
      check(shoot_stat.bcast_done == 1'b0, "no broadcast completion");

      // Responder outputs must answer a start
      if (walk_done) check(in_fence && phase == 1 && !walk_seen, "walk done without start");
      if (wc_done) check(in_fence && phase == 1 && !wc_seen, "walk-cache done without start");
      if (giant_done) check(in_fence && phase == 2 && !giant_seen, "giant done without start");

      // Phase tracking
      if (in_fence) begin
        check(fence_op == cur_op, "fence operation stable while it runs");
        if (walk_done) walk_seen = 1'b1;
        if (wc_done) wc_seen = 1'b1;
        if (giant_done) giant_seen = 1'b1;
        slice_seen |= slice_done;
        port_seen |= port_done;
      end

      check($onehot0({walk_start, array_start, port_start}), "one start at a time");

      if (walk_start) begin
        check(!in_fence, "walk start while a fence runs");
        in_fence = 1'b1;
        phase = 1;
        cur_op = fence_op;
        cur_core = int'(fence_op.core);
        walk_seen = 1'b0;
        wc_seen = 1'b0;
        giant_seen = 1'b0;
        slice_seen = '0;
        port_seen = '0;
        walk_due = cycle + pick_delay();
        wc_due = cycle + pick_delay();
        if (queued_ops[cur_core].size() == 0) begin
          check(1'b0, $sformatf("start for core %0d with nothing queued", cur_core));
          cur_serial = -1;
        end else begin
          check(fence_op == queued_ops[cur_core][0], $sformatf("operation of core %0d in order", cur_core));
          cur_serial = queued_serial[cur_core][0];
          void'(queued_ops[cur_core].pop_front());
          void'(queued_serial[cur_core].pop_front());
        end
        ops_started++;

        // round robin: no core starts twice while another one waits
        for (int d = 0; d < NUM_CORES; d++) begin
          if (d != cur_core && wait_from[d] >= 0) begin
            starts_while_waiting[d][cur_core]++;
            check(starts_while_waiting[d][cur_core] <= 1, $sformatf(
                  "core %0d starts twice while core %0d waits", cur_core, d));
          end
        end
        for (int d = 0; d < NUM_CORES; d++) starts_while_waiting[cur_core][d] = 0;
        wait_from[cur_core] = queued_ops[cur_core].size() > 0 ? cycle : -1;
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
        count_expected++;
        if (cur_serial >= 0) completed_serial[cur_serial] = cycle;
        foreach (pending[cur_core][i]) begin
          if (pending[cur_core][i].serial == cur_serial && cur_serial >= 0)
            pending[cur_core][i].ready_cycle = cycle + 1;
        end
      end

      // IR becomes due once nothing earlier of its core is queued or running
      for (int c = 0; c < NUM_CORES; c++) begin
        foreach (pending[c][i]) begin
          if (pending[c][i].insn == FI_SFENCE_INVAL_IR && pending[c][i].ready_cycle < 0) begin
            if (queued_ops[c].size() == 0 && !(in_fence && cur_core == c))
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
            next_serial++;
            if (wait_from[c] < 0) wait_from[c] = cycle;
          end
          pending[c].push_back(entry);
        end
      end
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
      if (core_enable[c] && $urandom_range(0, 99) < issue_percent) begin
        core_fence_valid[c] = 1'b1;
        core_fence[c] = random_fence();
      end
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) core_fence_ready_sampled[c] <= core_fence_ready[c] && rst_n;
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
      busy = in_fence;
      for (int c = 0; c < NUM_CORES; c++)
      if (pending[c].size() > 0 || queued_ops[c].size() > 0 || core_fence_valid[c]) busy = 1'b1;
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

  task automatic run(input string name);
    test_errors = 0;
    case (name)
      "each_kind": t_each_kind();
      "random_delays": t_random_delays();
      "svinval_batches": t_svinval_batches();
      "fairness": t_fairness();
      "blocking_busy": t_blocking_busy();
      "reset_in_traffic": t_reset_in_traffic();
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
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
