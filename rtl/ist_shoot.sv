// Fence engine for the cores' local fences, the APB broadcast queue and the IOMMU queue.
// Each core has a short queue of invalidations. Blocking fences and SFENCE.INVAL.IR hold
// the core busy until they finish, and the Svinval forms are acknowledged as soon as they
// are queued. Broadcast commands from APB and from the IOMMU stay in their queues until
// they complete. One sequencer runs one operation at a time through the walk,
// shared-array and port phases, and takes the three kinds of waiting work in turn. When
// it starts an operation it also takes the queue head of every other core that the
// operation covers, and each of those fences finishes with it. The engine also owns the
// mode that the arrays see: a CTRL write to global mode takes effect only after an
// operation that removes every entry of every core.
module ist_shoot
  import ist_pkg::*;
  import ist_regs_pkg::*;
#(
    parameter int NUM_CORES   = 8,
    parameter int NUM_SLICES  = 8,
    parameter int QUEUE_DEPTH = 4,
    parameter int IOMMU_QUEUE = 4,
    parameter bit V_FORMS     = ist_cfg_pkg::FULL_BUILD
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,  // slices still initializing

    // IOMMU invalidation channel
    input  logic                  i_iommu_rst_n,
    input  logic                  i_iommu_req_valid,
    output logic                  o_iommu_req_ready,
    input  ist_iommu_req_t        i_iommu_req,
    output logic                  o_iommu_cpl_valid,
    output logic [IOMMU_ID_W-1:0] o_iommu_cpl_id,
    output ist_iommu_status_e     o_iommu_cpl_status,

    // Core fence channels
    input  logic                            i_core_fence_valid[NUM_CORES],
    output logic                            o_core_fence_ready[NUM_CORES],
    input  ist_core_fence_t                 i_core_fence      [NUM_CORES],
    output logic                            o_core_fence_done [NUM_CORES],
    output logic            [NUM_CORES-1:0] o_core_fence_busy,

    // Fence operation to every unit
    output ist_fence_op_t o_fence_op,

    // Phase 1: walker pool and walk cache
    output logic o_walk_fence_start,
    input  logic i_walk_fence_done,
    input  logic i_wc_fence_done,

    // Phase 2: giant array and slices
    output logic                  o_array_fence_start,
    input  logic                  i_giant_fence_done,
    input  logic [NUM_SLICES-1:0] i_slice_fence_done,

    // Phase 3: core ports
    output logic                 o_port_fence_start,
    output ist_fence_op_t        o_port_fence_op  [NUM_CORES],
    input  logic [NUM_CORES-1:0] i_port_fence_done,

    // Register file
    input  ist_shoot_cfg_t  i_cfg,
    output ist_shoot_stat_t o_stat,

    // Mode that software asks for and the mode that the arrays use
    input  logic i_ctrl_global_mode,
    output logic o_global_mode
);

  localparam int CORE_IDX_W = NUM_CORES > 1 ? $clog2(NUM_CORES) : 1;
  localparam int COUNT_DEPTH_W = $clog2(QUEUE_DEPTH + 1);

  // Queued operation
  typedef struct packed {
    logic          blocking;  // acknowledge to the core when it finishes
    ist_fence_op_t op;
  } queue_entry_t;

  localparam int ENTRY_BITS = $bits(queue_entry_t);

  function automatic ist_fence_op_t fence_op_of(input ist_core_fence_t fence, input logic [CORE_W-1:0] core);
    ist_fence_op_t op;
    op = '0;
    case (fence.insn)
      FI_HFENCE_VVMA, FI_HINVAL_VVMA: op.kind = FK_VVMA;
      FI_HFENCE_GVMA, FI_HINVAL_GVMA: op.kind = FK_GVMA;
      default: op.kind = FK_VMA;
    endcase
    op.has_addr = fence.has_addr;
    op.vpn = fence.addr[49:12];
    op.has_asid = fence.has_asid;
    op.asid = fence.asid;
    op.has_vmid = fence.has_vmid || (op.kind == FK_VVMA);
    op.vmid = fence.vmid;
    op.core = core;
    op.cores = '0;
    op.cores[core] = 1'b1;
    op.broadcast = 1'b0;
    return op;
  endfunction

  // Local fence of another core whose every entry the chosen operation also removes
  function automatic logic merge_covers(input ist_fence_op_t chosen, input ist_fence_op_t other);
    logic addr_ok;
    logic asid_ok;
    logic vmid_ok;
    logic source_ok;
    logic unused_members;
    unused_members = ^{chosen.cores, chosen.by_core, other.cores, other.by_core};
    addr_ok = !chosen.has_addr || (other.has_addr && (other.vpn == chosen.vpn));
    asid_ok = !chosen.has_asid || (other.has_asid && (other.asid == chosen.asid));
    vmid_ok = !chosen.has_vmid || (other.has_vmid && (other.vmid == chosen.vmid));
    source_ok = !other.broadcast && (chosen.broadcast || (other.core != chosen.core));
    return (other.kind == chosen.kind) && addr_ok && asid_ok && vmid_ok && source_ok;
  endfunction

  // Sequencer state seen by the queues
  logic                          seq_idle;
  logic                          seq_finish;
  logic         [CORE_IDX_W-1:0] seq_core_r;
  logic         [ NUM_CORES-1:0] seq_cores_r;
  logic         [ NUM_CORES-1:0] seq_blocking_r;
  logic                          seq_bcast_r;
  logic                          seq_iommu_r;
  logic         [ NUM_CORES-1:0] pick;
  logic         [CORE_IDX_W-1:0] pick_idx;
  logic                          pick_valid;
  logic                          pick_local;
  logic                          pick_bcast;
  logic                          pick_iommu;
  logic                          pick_mode;
  logic                          seq_start;
  logic                          seq_mode_r;
  logic                          mode_r;
  logic                          mode_kept_r;
  logic                          mode_pending;
  logic         [ NUM_CORES-1:0] absorb;
  logic         [ NUM_CORES-1:0] bcast_absorb;
  logic         [ NUM_CORES-1:0] iommu_absorb;
  logic         [ NUM_CORES-1:0] queue_blocking;

  // Per-core queues and acknowledgement
  logic         [ NUM_CORES-1:0] queue_push;
  logic         [ NUM_CORES-1:0] queue_push_ready;
  logic         [ NUM_CORES-1:0] queue_valid;
  logic         [ NUM_CORES-1:0] queue_pop;
  logic         [ NUM_CORES-1:0] queue_empty;
  queue_entry_t                  queue_head        [NUM_CORES];
  logic         [ NUM_CORES-1:0] busy_r;
  logic         [ NUM_CORES-1:0] ir_wait_r;
  logic         [ NUM_CORES-1:0] done_r;
  logic         [ NUM_CORES-1:0] accept;
  logic         [ NUM_CORES-1:0] accept_blocking;
  logic         [ NUM_CORES-1:0] accept_ir;
  logic         [ NUM_CORES-1:0] accept_early_done;
  logic         [ NUM_CORES-1:0] ir_finish;
  logic         [ NUM_CORES-1:0] blocking_finish;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic                             runs_op;
    logic         [COUNT_DEPTH_W-1:0] count;
    queue_entry_t                     push_entry;

    // Ready never looks at the request, only at busy and free space
    assign o_core_fence_ready[c] = i_rst_n && !busy_r[c] && queue_push_ready[c];
    assign accept[c] = i_core_fence_valid[c] && o_core_fence_ready[c];

    always_comb begin
      runs_op = 1'b1;
      accept_blocking[c] = 1'b0;
      accept_ir[c] = 1'b0;
      accept_early_done[c] = 1'b0;
      case (i_core_fence[c].insn)
        FI_SFENCE_VMA: accept_blocking[c] = accept[c];
        FI_SINVAL_VMA: accept_early_done[c] = accept[c];
        // Without V = 1 translations the H forms remove nothing, so they finish at once
        FI_HFENCE_VVMA, FI_HFENCE_GVMA: begin
          runs_op = V_FORMS;
          accept_blocking[c] = accept[c] && V_FORMS;
          accept_early_done[c] = accept[c] && !V_FORMS;
        end
        FI_HINVAL_VVMA, FI_HINVAL_GVMA: begin
          runs_op = V_FORMS;
          accept_early_done[c] = accept[c];
        end
        FI_SFENCE_W_INVAL: begin
          runs_op = 1'b0;
          accept_early_done[c] = accept[c];
        end
        default: begin
          runs_op = 1'b0;
          accept_ir[c] = accept[c];
        end
      endcase
      queue_push[c] = accept[c] && runs_op;
    end

    assign push_entry.blocking = accept_blocking[c];
    assign push_entry.op = fence_op_of(i_core_fence[c], CORE_W'(c));

    ist_fifo #(
        .WIDTH(ENTRY_BITS),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(queue_push[c]),
        .o_push_ready(queue_push_ready[c]),
        .i_push_data(push_entry),
        .o_pop_valid(queue_valid[c]),
        .i_pop_ready(queue_pop[c]),
        .o_pop_data(queue_head[c]),
        .o_count(count)
    );

    assign queue_empty[c] = count == '0;

    // SFENCE.INVAL.IR finishes once nothing of its core is queued or running
    assign ir_finish[c] = ir_wait_r[c] && queue_empty[c] && !(!seq_idle && seq_cores_r[c]);
    assign blocking_finish[c] = seq_finish && seq_blocking_r[c];
    assign queue_blocking[c] = queue_head[c].blocking;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r[c] <= 1'b0;
        ir_wait_r[c] <= 1'b0;
        done_r[c] <= 1'b0;
      end else begin
        if (accept_blocking[c] || accept_ir[c]) busy_r[c] <= 1'b1;
        else if (ir_finish[c] || blocking_finish[c]) busy_r[c] <= 1'b0;

        if (accept_ir[c]) ir_wait_r[c] <= 1'b1;
        else if (ir_finish[c]) ir_wait_r[c] <= 1'b0;

        done_r[c] <= accept_early_done[c] || ir_finish[c] || blocking_finish[c];
      end
    end

    assign o_core_fence_done[c] = done_r[c];
    assign o_core_fence_busy[c] = busy_r[c] || accept_blocking[c] || accept_ir[c];
  end

  // Broadcast command queue
  logic                               bcast_valid;
  logic                               bcast_ready;
  logic                               bcast_push_ready;
  logic                               bcast_finish;
  logic                               bcast_done_r;
  ist_bcast_cmd_t                     bcast_head;
  logic           [BCAST_COUNT_W-1:0] bcast_count;
  logic           [        SEQ_W-1:0] issued_r;
  logic           [        SEQ_W-1:0] completed_r;

  ist_fifo #(
      .WIDTH($bits(ist_bcast_cmd_t)),
      .DEPTH(BCAST_DEPTH)
  ) u_bcast_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_cfg.bcast_push),
      .o_push_ready(bcast_push_ready),
      .i_push_data(i_cfg.bcast_cmd),
      .o_pop_valid(bcast_valid),
      .i_pop_ready(bcast_finish),
      .o_pop_data(bcast_head),
      .o_count(bcast_count)
  );

  assign bcast_finish = seq_finish && seq_bcast_r;

  // A broadcast names its own scope, so a VVMA command without VMID covers every VMID
  ist_fence_op_t bcast_op;

  always_comb begin
    bcast_op = '0;
    bcast_op.kind = bcast_head.form;
    bcast_op.has_addr = bcast_head.has_addr;
    bcast_op.vpn = bcast_head.vpn;
    bcast_op.has_asid = bcast_head.has_asid && (bcast_head.form != FK_GVMA);
    bcast_op.asid = bcast_head.asid;
    bcast_op.has_vmid = bcast_head.has_vmid && (bcast_head.form != FK_VMA);
    bcast_op.vmid = bcast_head.vmid;
    bcast_op.broadcast = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      completed_r <= '0;
      bcast_done_r <= 1'b0;
    end else begin
      if (i_cfg.bcast_push) issued_r <= issued_r + 1'b1;
      if (bcast_finish) completed_r <= completed_r + 1'b1;
      bcast_done_r <= bcast_finish && bcast_head.irq;
    end
  end

  // IOMMU command queue
  logic                              iommu_valid;
  logic                              iommu_finish;
  ist_fence_op_t                     iommu_op;
  logic          [IOMMU_COUNT_W-1:0] iommu_count;
  logic          [        SEQ_W-1:0] iommu_accepted;
  logic          [        SEQ_W-1:0] iommu_errors;

  ist_shoot_iommu #(
      .IOMMU_QUEUE(IOMMU_QUEUE)
  ) u_iommu (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init(i_init),
      .i_iommu_rst_n(i_iommu_rst_n),
      .i_req_valid(i_iommu_req_valid),
      .o_req_ready(o_iommu_req_ready),
      .i_req(i_iommu_req),
      .o_cpl_valid(o_iommu_cpl_valid),
      .o_cpl_id(o_iommu_cpl_id),
      .o_cpl_status(o_iommu_cpl_status),
      .o_cmd_valid(iommu_valid),
      .o_cmd_op(iommu_op),
      .i_cmd_finish(iommu_finish),
      .o_count(iommu_count),
      .o_accepted(iommu_accepted),
      .o_errors(iommu_errors)
  );

  assign iommu_finish = seq_finish && seq_iommu_r;

  // Round-robin pick among the queue heads
  ist_rr_arb #(
      .N(NUM_CORES)
  ) u_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(queue_valid),
      .i_advance(pick_local),
      .o_grant(pick),
      .o_grant_idx(pick_idx),
      .o_valid(pick_valid)
  );

  // A pending switch to global mode goes first. Otherwise the three kinds of work take
  // turns in the order local, APB, IOMMU, starting after the kind that ran last.
  typedef enum logic [1:0] {
    K_LOCAL = 2'd0,
    K_APB   = 2'd1,
    K_IOMMU = 2'd2
  } kind_e;

  kind_e last_kind_r;
  logic  pick_open;

  assign mode_pending = i_ctrl_global_mode && !mode_r;
  assign bcast_ready = bcast_valid && !i_cfg.bcast_hold;
  assign pick_open = seq_idle && !mode_pending;
  assign pick_mode = seq_idle && mode_pending;

  always_comb begin
    pick_bcast = 1'b0;
    pick_iommu = 1'b0;
    case (last_kind_r)
      K_APB: begin
        pick_iommu = iommu_valid;
        pick_bcast = bcast_ready && !iommu_valid && !pick_valid;
      end
      K_IOMMU: begin
        pick_bcast = bcast_ready && !pick_valid;
        pick_iommu = iommu_valid && !pick_valid && !bcast_ready;
      end
      default: begin
        pick_bcast = bcast_ready;
        pick_iommu = iommu_valid && !bcast_ready;
      end
    endcase
    pick_bcast = pick_bcast && pick_open;
    pick_iommu = pick_iommu && pick_open;
  end

  assign pick_local = pick_open && pick_valid && !pick_bcast && !pick_iommu;
  assign seq_start  = pick_mode || pick_bcast || pick_iommu || pick_local;

  // Heads that the chosen operation covers join it. Each pair of heads is compared every
  // cycle, so only an AND-OR with the grant follows the arbiter.
  logic [NUM_CORES-1:0] covers[NUM_CORES];

  always_comb begin
    for (int chosen = 0; chosen < NUM_CORES; chosen++) begin
      for (int other = 0; other < NUM_CORES; other++) begin
        covers[chosen][other] = queue_valid[other] && merge_covers(queue_head[chosen].op, queue_head[other].op);
      end
    end

    absorb = '0;
    for (int chosen = 0; chosen < NUM_CORES; chosen++) begin
      if (pick[chosen]) absorb |= covers[chosen];
    end

    for (int other = 0; other < NUM_CORES; other++) begin
      bcast_absorb[other] = queue_valid[other] && merge_covers(bcast_op, queue_head[other].op);
      iommu_absorb[other] = queue_valid[other] && merge_covers(iommu_op, queue_head[other].op);
    end
  end

  always_comb begin
    queue_pop = '0;
    if (pick_local) queue_pop = pick | absorb;
    else if (pick_bcast) queue_pop = bcast_absorb;
    else if (pick_iommu) queue_pop = iommu_absorb;
  end

  // Phase sequencer
  typedef enum logic [1:0] {
    S_IDLE  = 2'd0,
    S_WALK  = 2'd1,
    S_ARRAY = 2'd2,
    S_PORT  = 2'd3
  } state_e;

  state_e state_r;
  state_e state_nxt;
  ist_fence_op_t op_r;
  logic walk_start_r;
  logic array_start_r;
  logic port_start_r;
  logic walk_seen_r;
  logic wc_seen_r;
  logic giant_seen_r;
  logic [NUM_SLICES-1:0] slice_seen_r;
  logic [NUM_CORES-1:0] port_seen_r;
  logic walk_phase_done;
  logic array_phase_done;
  logic port_phase_done;
  logic [COUNT_W-1:0] fences_done_r;

  // A phase ends when every target has pulsed done, this cycle or earlier
  assign walk_phase_done = (walk_seen_r || i_walk_fence_done) && (wc_seen_r || i_wc_fence_done);
  assign array_phase_done = (giant_seen_r || i_giant_fence_done) &&
      ((slice_seen_r | i_slice_fence_done) == '1);
  assign port_phase_done = (port_seen_r | i_port_fence_done) == '1;

  assign seq_idle = state_r == S_IDLE;
  assign seq_finish = (state_r == S_PORT) && port_phase_done;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE:  if (seq_start) state_nxt = S_WALK;
      S_WALK:  if (walk_phase_done) state_nxt = S_ARRAY;
      S_ARRAY: if (array_phase_done) state_nxt = S_PORT;
      default: if (port_phase_done) state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      walk_start_r <= 1'b0;
      array_start_r <= 1'b0;
      port_start_r <= 1'b0;
      seq_core_r <= '0;
      seq_cores_r <= '0;
      seq_blocking_r <= '0;
      seq_bcast_r <= 1'b0;
      seq_iommu_r <= 1'b0;
      seq_mode_r <= 1'b0;
      last_kind_r <= K_LOCAL;
      fences_done_r <= '0;
    end else begin
      state_r <= state_nxt;
      walk_start_r <= seq_start;
      array_start_r <= (state_r == S_WALK) && walk_phase_done;
      port_start_r <= (state_r == S_ARRAY) && array_phase_done;
      if (seq_start) begin
        seq_core_r <= pick_idx;
        seq_cores_r <= queue_pop;
        seq_blocking_r <= queue_pop & queue_blocking;
        seq_bcast_r <= pick_bcast;
        seq_iommu_r <= pick_iommu;
        seq_mode_r <= pick_mode;
        if (pick_local) last_kind_r <= K_LOCAL;
        else if (pick_bcast) last_kind_r <= K_APB;
        else if (pick_iommu) last_kind_r <= K_IOMMU;
      end
      if (seq_finish) fences_done_r <= fences_done_r + COUNT_W'($countones(seq_cores_r));
    end
  end

  // Operation held from the first start to the last done. A local operation in
  // hart-local mode removes only the entries of the cores whose fences it carries.
  ist_fence_op_t local_op;
  ist_fence_op_t mode_op;

  always_comb begin
    local_op = queue_head[pick_idx].op;
    local_op.cores = (2 ** CORE_W)'(queue_pop);
    local_op.by_core = !o_global_mode;
    mode_op = '0;
    mode_op.kind = FK_ALL;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) op_r <= '0;
    else if (pick_mode) op_r <= mode_op;
    else if (pick_bcast) op_r <= bcast_op;
    else if (pick_iommu) op_r <= iommu_op;
    else if (pick_local) op_r <= local_op;
  end

  // Global mode starts when the flush that the switch started finishes. A CTRL write
  // back to hart-local mode during that flush voids it, so another one runs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= 1'b0;
      mode_kept_r <= 1'b0;
    end else begin
      if (!i_ctrl_global_mode) mode_r <= 1'b0;
      else if (seq_finish && seq_mode_r) mode_r <= mode_kept_r;

      if (pick_mode) mode_kept_r <= 1'b1;
      else if (!i_ctrl_global_mode) mode_kept_r <= 1'b0;
    end
  end

  assign o_global_mode = mode_r && i_ctrl_global_mode;

  // Done collection, cleared as the phase is entered so that no done of the previous
  // fence counts in the cycle of the start pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_seen_r <= 1'b0;
      wc_seen_r <= 1'b0;
      giant_seen_r <= 1'b0;
      slice_seen_r <= '0;
      port_seen_r <= '0;
    end else begin
      if (seq_idle) begin
        walk_seen_r <= 1'b0;
        wc_seen_r   <= 1'b0;
      end else begin
        walk_seen_r <= walk_seen_r || i_walk_fence_done;
        wc_seen_r   <= wc_seen_r || i_wc_fence_done;
      end

      if (state_r == S_WALK) begin
        giant_seen_r <= 1'b0;
        slice_seen_r <= '0;
      end else begin
        giant_seen_r <= giant_seen_r || i_giant_fence_done;
        slice_seen_r <= slice_seen_r | i_slice_fence_done;
      end

      if (state_r == S_ARRAY) port_seen_r <= '0;
      else port_seen_r <= port_seen_r | i_port_fence_done;
    end
  end

  assign o_fence_op = op_r;
  assign o_walk_fence_start = walk_start_r;
  assign o_array_fence_start = array_start_r;
  assign o_port_fence_start = port_start_r;

  // Each port reads a local operation as its own when its core is in the set, and the
  // mode flush as its own everywhere. A port holds only its own core's live entries.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      o_port_fence_op[c] = op_r;
      o_port_fence_op[c].by_core = 1'b0;
      if ((seq_cores_r[c] || seq_mode_r) && !op_r.broadcast) o_port_fence_op[c].core = CORE_W'(c);
    end
  end

  always_comb begin
    o_stat = '0;
    o_stat.fences_done = fences_done_r;
    o_stat.bcast_done = bcast_done_r;
    o_stat.bcast_count = bcast_count;
    o_stat.bcast_issued = issued_r;
    o_stat.bcast_completed = completed_r;
    o_stat.iommu_count = iommu_count;
    o_stat.iommu_accepted = iommu_accepted;
    o_stat.iommu_errors = iommu_errors;
  end

  // Phase and handshake checks
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {walk_start_r, array_start_r, port_start_r}
  ));
  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_idle |=> $stable(op_r));
  a_walk_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_fence_done |-> state_r == S_WALK && !walk_start_r && !walk_seen_r);
  a_wc_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wc_fence_done |-> state_r == S_WALK && !walk_start_r && !wc_seen_r);
  a_giant_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_giant_fence_done |-> state_r == S_ARRAY && !array_start_r && !giant_seen_r);
  a_slice_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_fence_done != '0 |-> state_r == S_ARRAY && !array_start_r &&
      (i_slice_fence_done & slice_seen_r) == '0);
  a_port_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_port_fence_done != '0 |-> state_r == S_PORT && !port_start_r &&
      (i_port_fence_done & port_seen_r) == '0);
  // Broadcast queue checks
  a_bcast_no_refused_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.bcast_push |-> bcast_push_ready);
  a_bcast_count_is_sequence_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SEQ_W'(bcast_count) == issued_r - completed_r);
  a_bcast_runs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_bcast_r && !seq_idle |-> bcast_valid);
  a_bcast_op_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !seq_idle |-> op_r.broadcast == (seq_bcast_r || seq_iommu_r));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({seq_bcast_r, seq_iommu_r, seq_mode_r}));
  a_iommu_runs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_iommu_r && !seq_idle |-> iommu_valid);
  a_chosen_core_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !seq_idle && !op_r.broadcast && !seq_mode_r |-> seq_cores_r[seq_core_r] && (op_r.core == CORE_W'(seq_core_r)));
  a_members_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !seq_idle && op_r.by_core |-> !op_r.broadcast && !seq_mode_r && (op_r.cores == (2 ** CORE_W)'(seq_cores_r)));
  a_mode_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_mode |-> queue_pop == '0);
  a_global_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(mode_r) |-> $past(seq_finish && seq_mode_r));
  a_absorb_with_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queue_pop & ~queue_valid) == '0);
  a_cores_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_idle |=> $stable(seq_cores_r));
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({pick_mode, pick_local, pick_bcast, pick_iommu}));
  a_kind_waits_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_start && !pick_mode && (pick_local ? K_LOCAL : pick_bcast ? K_APB : K_IOMMU) == last_kind_r |->
      (last_kind_r == K_LOCAL || !pick_valid) && (last_kind_r == K_APB || !bcast_ready) &&
      (last_kind_r == K_IOMMU || !iommu_valid));

  a_start_on_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_IDLE && $past(
      state_r
  ) != state_r |-> walk_start_r || array_start_r || port_start_r);

  // Core channel checks, on packed copies of the per-core signals. A request held
  // through reset may change afterwards, so only cycles out of reset count.
  logic            [NUM_CORES-1:0] request_held;
  logic            [NUM_CORES-1:0] request_valid;
  logic            [NUM_CORES-1:0] request_ready;
  ist_core_fence_t [NUM_CORES-1:0] request;

  assign request_held = i_rst_n ? request_valid & ~request_ready : '0;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      request_valid[c] = i_core_fence_valid[c];
      request_ready[c] = o_core_fence_ready[c];
      request[c] = i_core_fence[c];
    end
  end

  function automatic logic held_requests_stable(input logic [NUM_CORES-1:0] held,
                                                input ist_core_fence_t [NUM_CORES-1:0] now,
                                                input ist_core_fence_t [NUM_CORES-1:0] earlier);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (held[c] && (now[c] != earlier[c])) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_busy_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r & request_ready) == '0);
  a_one_done_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((accept_early_done & ir_finish) | (accept_early_done & blocking_finish) |
      (ir_finish & blocking_finish)) == '0);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(request_held) & ~request_valid) == '0);
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_requests_stable(
      $past(request_held), request, $past(request)
  ));

endmodule
