// Random stimulus for the formal property modules, run in Verilator with their concurrent assertions
module tb_props;
  import ist_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int RESET_ODDS = 5_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // Reset at the start and now and then in mid-traffic
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle < 4) rst_n <= 1'b0;
    else if ($urandom_range(RESET_ODDS - 1) == 0) rst_n <= 1'b0;
    else rst_n <= 1'b1;
  end

  // FIFO
  logic       fifo_push_valid;
  logic [3:0] fifo_push_data;
  logic       fifo_pop_ready;
  logic       fifo_tag;

  ist_fifo_props #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_fifo (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_valid(fifo_push_valid),
      .i_push_data(fifo_push_data),
      .i_pop_ready(fifo_pop_ready),
      .i_tag(fifo_tag)
  );

  always @(negedge clk) begin
    fifo_push_valid <= $urandom_range(99) < 60;
    fifo_push_data <= 4'($urandom);
    fifo_pop_ready <= $urandom_range(99) < 50;
    fifo_tag <= $urandom_range(99) < 10;
  end

  // Arbiter
  localparam int ARB_N = 5;

  logic [ARB_N-1:0] arb_req;
  logic             arb_advance;

  ist_rr_arb_props #(
      .N(ARB_N)
  ) u_arb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req(arb_req),
      .i_advance(arb_advance)
  );

  // Requesters keep asking until granted, and a few drop out
  always @(negedge clk) begin
    for (int i = 0; i < ARB_N; i++) begin
      if (!rst_n || u_arb.grant[i] && arb_advance) arb_req[i] <= $urandom_range(99) < 40;
      else if (!arb_req[i]) arb_req[i] <= $urandom_range(99) < 40;
      else if ($urandom_range(99) < 2) arb_req[i] <= 1'b0;
    end
    arb_advance <= $urandom_range(99) < 80;
  end

  // Memory
  localparam int MEM_WALKERS = 4;

  logic                mem_rd_valid;
  logic [  WALK_W-1:0] mem_rd_walk;
  logic [    PA_W-1:0] mem_rd_addr;
  logic                mem_amo_valid;
  logic [  WALK_W-1:0] mem_amo_walk;
  logic [    PA_W-1:0] mem_amo_addr;
  logic [        63:0] mem_amo_compare;
  logic [        63:0] mem_amo_swap;
  logic                mem_arready;
  logic                mem_awready;
  logic                mem_wready;
  logic                mem_rvalid;
  logic [AXI_ID_W-1:0] mem_rid;
  logic [        63:0] mem_rdata;
  logic [         1:0] mem_rresp;
  logic                mem_bvalid;
  logic [AXI_ID_W-1:0] mem_bid;
  logic [         1:0] mem_bresp;
  logic [AXI_ID_W-1:0] mem_track_id;
  int                  mem_phase;

  ist_mem_props #(
      .NUM_WALKERS(MEM_WALKERS),
      .AMO_SLOTS  (2)
  ) u_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rd_valid(mem_rd_valid),
      .i_rd_walk(mem_rd_walk),
      .i_rd_addr(mem_rd_addr),
      .i_amo_valid(mem_amo_valid),
      .i_amo_walk(mem_amo_walk),
      .i_amo_addr(mem_amo_addr),
      .i_amo_compare(mem_amo_compare),
      .i_amo_swap(mem_amo_swap),
      .i_arready(mem_arready),
      .i_awready(mem_awready),
      .i_wready(mem_wready),
      .i_rvalid(mem_rvalid),
      .i_rid(mem_rid),
      .i_rdata(mem_rdata),
      .i_rresp(mem_rresp),
      .i_bvalid(mem_bvalid),
      .i_bid(mem_bid),
      .i_bresp(mem_bresp),
      .i_track_id(mem_track_id)
  );

  // Slow responses in some phases fill every ID. A response names a random ID, which the
  // property module drops unless that ID waits for it.
  always @(negedge clk) begin
    if (cycle % 500 == 0) mem_phase <= $urandom_range(2);
    mem_rd_valid <= $urandom_range(99) < 50;
    mem_rd_walk <= WALK_W'($urandom);
    mem_rd_addr <= PA_W'({$urandom, $urandom});
    mem_amo_valid <= $urandom_range(99) < 15;
    mem_amo_walk <= WALK_W'($urandom);
    mem_amo_addr <= PA_W'({$urandom, $urandom});
    mem_amo_compare <= {$urandom, $urandom};
    mem_amo_swap <= {$urandom, $urandom};
    mem_arready <= $urandom_range(99) < 70;
    mem_awready <= $urandom_range(99) < 70;
    mem_wready <= $urandom_range(99) < 70;
    mem_rvalid <= $urandom_range(99) < (mem_phase == 0 ? 5 : 80);
    mem_rid <= AXI_ID_W'($urandom);
    mem_rdata <= {$urandom, $urandom};
    mem_rresp <= $urandom_range(99) < 10 ? 2'($urandom) : 2'b00;
    mem_bvalid <= $urandom_range(99) < (mem_phase == 0 ? 5 : 80);
    mem_bid <= AXI_ID_W'($urandom);
    mem_bresp <= $urandom_range(99) < 10 ? 2'($urandom) : 2'b00;
    mem_track_id <= AXI_ID_W'($urandom);
  end

  // VMID slots
  localparam int SLOT_PORTS = 2;
  localparam int SLOT_SLICES = 2;
  localparam int SLOT_VMIDS = 48;

  logic          [ SLOT_PORTS-1:0]                     slot_req_valid;
  logic          [ SLOT_PORTS-1:0][        VMID_W-1:0] slot_req_vmid;
  logic          [ SLOT_PORTS-1:0][NUM_VMID_SLOTS-1:0] slot_held = '0;
  logic          [ SLOT_PORTS-1:0][NUM_VMID_SLOTS-1:0] slot_running;
  logic                                                slot_fence_start;
  ist_fence_op_t                                       slot_fence_op;
  logic          [SLOT_SLICES-1:0]                     slot_sweep_done;
  logic          [SLOT_SLICES-1:0][NUM_VMID_SLOTS-1:0] slot_sweep_mask;

  ist_shoot_slots_props #(
      .NUM_PORTS (SLOT_PORTS),
      .NUM_SLICES(SLOT_SLICES)
  ) u_slots (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(slot_req_valid),
      .i_req_vmid(slot_req_vmid),
      .i_port_held(slot_held),
      .i_port_running(slot_running),
      .i_fence_start(slot_fence_start),
      .i_fence_op(slot_fence_op),
      .i_sweep_done(slot_sweep_done),
      .i_sweep_mask(slot_sweep_mask)
  );

  // A port asks for one VMID until it is live. A held slot stays held for a while, and the
  // property module keeps new held bits to slots that were live.
  always @(negedge clk) begin
    for (int p = 0; p < SLOT_PORTS; p++) begin
      if (!slot_req_valid[p] || ist_slot_find(u_slots.view, slot_req_vmid[p]).found) begin
        slot_req_valid[p] <= $urandom_range(99) < 30;
        slot_req_vmid[p]  <= VMID_W'($urandom_range(SLOT_VMIDS - 1));
      end
      slot_held[p] <= (slot_held[p] & ~(NUM_VMID_SLOTS'($urandom_range(
          99
      ) < 10) << $urandom_range(
          NUM_VMID_SLOTS - 1
      ))) | (NUM_VMID_SLOTS'($urandom_range(
          99
      ) < 20) << $urandom_range(
          NUM_VMID_SLOTS - 1
      ));
      slot_running[p] <= $urandom_range(99) < 50 ? NUM_VMID_SLOTS'(1 << $urandom_range(NUM_VMID_SLOTS - 1)) : '0;
    end
    slot_fence_start <= $urandom_range(99) < 3;
    slot_fence_op <= '0;
    slot_fence_op.kind <= ist_fence_kind_e'($urandom_range(3));
    slot_fence_op.has_vmid <= $urandom_range(99) < 70;
    slot_fence_op.vmid <= VMID_W'($urandom_range(SLOT_VMIDS - 1));
    for (int s = 0; s < SLOT_SLICES; s++) begin
      slot_sweep_done[s] <= $urandom_range(99) < 10;
      slot_sweep_mask[s] <= $urandom >> $urandom_range(31);
    end
  end

  // Miss queue
  localparam int MQ_SLICES = 2;
  localparam int MQ_ENTRIES = 4;

  logic                          mq_request;
  logic                          mq_request_hits;
  logic          [          1:0] mq_root_pick;
  ist_key_t                      mq_key;
  logic                          mq_force_walk;
  ist_req_attr_t                 mq_attr;
  logic          [     XLEN-1:0] mq_va;
  logic          [MQ_SLICES-1:0] mq_accept;
  logic                          mq_done;
  logic          [          1:0] mq_done_pick;
  logic                          mq_done_free;
  logic                          mq_done_force_walk;
  logic                          mq_fence_start;
  ist_fence_op_t                 mq_fence_op;
  logic          [     MQ_W-1:0] mq_look_mq;
  ist_size_e                     mq_look_size;
  logic          [     MQ_W-1:0] mq_ctx_mq;

  ist_core_port_missq_props #(
      .NUM_SLICES   (MQ_SLICES),
      .MISSQ_ENTRIES(MQ_ENTRIES),
      .CTX_ENTRIES  (2)
  ) u_missq (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_request(mq_request),
      .i_request_hits(mq_request_hits),
      .i_root_pick(mq_root_pick),
      .i_key(mq_key),
      .i_force_walk(mq_force_walk),
      .i_attr(mq_attr),
      .i_va(mq_va),
      .i_accept(mq_accept),
      .i_done(mq_done),
      .i_done_pick(mq_done_pick),
      .i_done_free(mq_done_free),
      .i_done_force_walk(mq_done_force_walk),
      .i_fence_start(mq_fence_start),
      .i_fence_op(mq_fence_op),
      .i_look_mq(mq_look_mq),
      .i_look_size(mq_look_size),
      .i_ctx_mq(mq_ctx_mq)
  );

  always @(negedge clk) begin
    mq_request <= $urandom_range(99) < 60;
    mq_request_hits <= $urandom_range(99) < 30;
    mq_root_pick <= 2'($urandom);
    mq_key <= ist_key_t'({$urandom, $urandom, $urandom, $urandom});
    mq_force_walk <= $urandom_range(99) < 10;
    mq_attr <= ist_req_attr_t'($urandom);
    mq_va <= {$urandom, $urandom};
    mq_accept <= MQ_SLICES'($urandom);
    mq_done <= $urandom_range(99) < 40;
    mq_done_pick <= 2'($urandom);
    mq_done_free <= $urandom_range(99) < 70;
    mq_done_force_walk <= $urandom_range(99) < 20;
    mq_fence_start <= $urandom_range(99) < 3;
    mq_fence_op <= ist_fence_op_t'({$urandom, $urandom, $urandom, $urandom});
    mq_look_mq <= MQ_W'($urandom);
    mq_look_size <= ist_size_e'($urandom_range(4));
    mq_ctx_mq <= MQ_W'($urandom);
  end

  // SEC-DED codes at every width that the design encodes
  localparam int ECC_WIDTHS[6] = '{94, 111, 112, 145, 146, 147};

  int ecc_double_seen[6];

  for (genvar w = 0; w < 6; w++) begin : g_ecc
    localparam int DATA_W = ECC_WIDTHS[w];
    localparam int CODE_W = DATA_W + ist_ecc_check_w(DATA_W);
    localparam int POS_W = $clog2(CODE_W);

    logic [DATA_W-1:0] data;
    logic [       1:0] flips;
    logic [ POS_W-1:0] first;
    logic [ POS_W-1:0] second;
    int                pick;

    ist_ecc_props #(
        .DATA_W(DATA_W)
    ) u_ecc (
        .i_clk(clk),
        .i_data(data),
        .i_flips(flips),
        .i_first(first),
        .i_second(second)
    );

    always @(negedge clk) begin
      data  <= DATA_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
      flips <= 2'($urandom_range(2));
      pick = $urandom_range(CODE_W - 1);
      first  <= POS_W'(pick);
      second <= POS_W'((pick + $urandom_range(CODE_W - 2) + 1) % CODE_W);
    end

    always @(posedge clk) if (u_ecc.legal && u_ecc.double && u_ecc.uncorrectable) ecc_double_seen[w]++;
  end

  // Fence engine behind the broadcast registers
  localparam int SHOOT_CORES = 2;
  localparam int SHOOT_SLICES = 2;

  logic                               shoot_write;
  logic            [             2:0] shoot_write_reg;
  logic            [            31:0] shoot_write_data;
  logic                               shoot_write_strobe_full;
  logic                               shoot_track;
  logic                               shoot_iommu_rst_n;
  logic                               shoot_iommu_valid;
  ist_iommu_req_t                     shoot_iommu_req;
  logic                               shoot_iommu_track;
  logic            [ SHOOT_CORES-1:0] shoot_fence_valid;
  ist_core_fence_t [ SHOOT_CORES-1:0] shoot_fence;
  logic                               shoot_walk_done;
  logic                               shoot_wc_done;
  logic                               shoot_giant_done;
  logic            [SHOOT_SLICES-1:0] shoot_slice_done;
  logic            [ SHOOT_CORES-1:0] shoot_port_done;
  int                                 shoot_phase;
  logic            [             2:0] shoot_reg;
  logic            [            31:0] shoot_data;

  ist_shoot_props #(
      .NUM_CORES (SHOOT_CORES),
      .NUM_SLICES(SHOOT_SLICES)
  ) u_shoot (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_write(shoot_write),
      .i_write_reg(shoot_write_reg),
      .i_write_data(shoot_write_data),
      .i_write_strobe_full(shoot_write_strobe_full),
      .i_track(shoot_track),
      .i_iommu_rst_n(shoot_iommu_rst_n),
      .i_iommu_valid(shoot_iommu_valid),
      .i_iommu_req(shoot_iommu_req),
      .i_iommu_track(shoot_iommu_track),
      .i_fence_valid(shoot_fence_valid),
      .i_fence(shoot_fence),
      .i_walk_done(shoot_walk_done),
      .i_wc_done(shoot_wc_done),
      .i_giant_done(shoot_giant_done),
      .i_slice_done(shoot_slice_done),
      .i_port_done(shoot_port_done)
  );

  // Mostly commands, a few operand, hold, interrupt and mode writes. Slow phases let the
  // queue fill, and few addresses let fences cover each other.
  always @(negedge clk) begin
    if (cycle % 300 == 0) shoot_phase <= $urandom_range(2);
    shoot_write <= $urandom_range(99) < 70;
    shoot_reg = $urandom_range(99) < 60 ? 3'd0 : 3'($urandom_range(7));
    shoot_data = $urandom;
    shoot_data[31:12] = 20'($urandom_range(3));
    if (shoot_reg == 3'd0 && $urandom_range(99) < 90) shoot_data[1:0] = 2'($urandom_range(2));
    if (shoot_reg >= 3'd4) shoot_data[0] = $urandom_range(99) < 20;
    shoot_write_reg <= shoot_reg;
    shoot_write_data <= shoot_data;
    shoot_write_strobe_full <= $urandom_range(99) < 95;
    shoot_track <= $urandom_range(99) < 20;
    shoot_iommu_rst_n <= $urandom_range(999) >= 5;
    shoot_iommu_valid <= $urandom_range(99) < (shoot_phase == 0 ? 60 : 15);
    shoot_iommu_req <= ist_iommu_req_t'({$urandom, $urandom, $urandom, $urandom});
    shoot_iommu_track <= $urandom_range(99) < 20;
    for (int c = 0; c < SHOOT_CORES; c++) begin
      shoot_fence_valid[c] <= $urandom_range(99) < 10;
      shoot_fence[c] <= ist_core_fence_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      shoot_fence[c].addr <= XLEN'($urandom_range(1)) << 12;
      shoot_fence[c].asid <= ASID_W'($urandom_range(1));
      shoot_fence[c].vmid <= VMID_W'($urandom_range(1));
    end
    shoot_walk_done <= $urandom_range(99) < (shoot_phase == 0 ? 3 : 50);
    shoot_wc_done <= $urandom_range(99) < (shoot_phase == 0 ? 3 : 50);
    shoot_giant_done <= $urandom_range(99) < 50;
    shoot_slice_done <= SHOOT_SLICES'($urandom);
    shoot_port_done <= SHOOT_CORES'($urandom);
  end

  // Pseudo-LRU at a size that is not a power of two and at the DTLB size. In some phases
  // every touch takes the victim, so that whole rounds of victim fills are checked.
  localparam int PLRU_SMALL = 6;
  localparam int PLRU_LARGE = 48;

  logic                          plru_victim_phase;
  logic                          plru_small_touch;
  logic [$clog2(PLRU_SMALL)-1:0] plru_small_touch_idx;
  logic                          plru_small_ahead_valid;
  logic [$clog2(PLRU_SMALL)-1:0] plru_small_ahead_idx;
  logic                          plru_large_touch;
  logic [$clog2(PLRU_LARGE)-1:0] plru_large_touch_idx;
  logic                          plru_large_ahead_valid;
  logic [$clog2(PLRU_LARGE)-1:0] plru_large_ahead_idx;

  ist_plru_props #(
      .N(PLRU_SMALL)
  ) u_plru_small (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_touch(plru_small_touch),
      .i_touch_idx(plru_small_touch_idx),
      .i_ahead_valid(plru_small_ahead_valid),
      .i_ahead_idx(plru_small_ahead_idx)
  );

  ist_plru_props #(
      .N(PLRU_LARGE)
  ) u_plru_large (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_touch(plru_large_touch),
      .i_touch_idx(plru_large_touch_idx),
      .i_ahead_valid(plru_large_ahead_valid),
      .i_ahead_idx(plru_large_ahead_idx)
  );

  always @(negedge clk) begin
    if (cycle % 300 == 0) plru_victim_phase <= 1'($urandom_range(1));
    plru_small_touch <= $urandom_range(99) < 60;
    plru_small_ahead_valid <= !plru_victim_phase && $urandom_range(99) < 40;
    plru_small_ahead_idx <= 3'($urandom_range(PLRU_SMALL - 1));
    plru_small_touch_idx <= plru_victim_phase ? u_plru_small.victim : 3'($urandom_range(PLRU_SMALL - 1));
    plru_large_touch <= $urandom_range(99) < 60;
    plru_large_ahead_valid <= !plru_victim_phase && $urandom_range(99) < 40;
    plru_large_ahead_idx <= 6'($urandom_range(PLRU_LARGE - 1));
    plru_large_touch_idx <= plru_victim_phase ? u_plru_large.victim : 6'($urandom_range(PLRU_LARGE - 1));
  end

  // Events that the assertions must have seen
  int fifo_second_seen = 0;
  int arb_longest_seen = 0;
  int mem_answers = 0;
  int mem_amo_b_last = 0;
  int mem_all_ids = 0;
  int mem_id_reused = 0;
  int slot_fence_retired = 0;
  int slot_victims = 0;
  int slot_reused = 0;
  int mq_full_reissue = 0;
  int shoot_done_after_full = 0;
  int shoot_irqs = 0;
  int shoot_turns = 0;
  int iommu_answered = 0;
  int iommu_silenced = 0;
  int iommu_turns = 0;
  int plru_small_rounds = 0;
  int plru_large_rounds = 0;
  logic [NUM_VMID_SLOTS-1:0] slot_was_retired = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fifo.b_out && u_fifo.a_data_r != u_fifo.b_data_r) fifo_second_seen++;
      for (int i = 0; i < ARB_N; i++) begin
        if (u_arb.grant[i] && u_arb.passed_r[i] == 3'(ARB_N - 1)) arb_longest_seen++;
      end
      if (u_shoot.refused_r && u_shoot.completion_r) shoot_done_after_full++;
      if (u_shoot.tracked_done_r && u_shoot.shoot_stat.bcast_done) shoot_irqs++;
      if (u_shoot.bcast_waiting_r && u_shoot.last_local_r) shoot_turns++;
      if (u_shoot.i_out && u_shoot.cpl_valid) iommu_answered++;
      if (u_shoot.i_out && u_shoot.i_silent_r) iommu_silenced++;
      if (u_shoot.iommu_start && u_shoot.i_waiting && u_shoot.local_starts_r != '0 && u_shoot.apb_starts_r != '0)
        iommu_turns++;
      if (u_missq.used_r == 3'(MQ_ENTRIES) && u_missq.done && !mq_done_free) mq_full_reissue++;
      if (u_plru_small.round_done) plru_small_rounds++;
      if (u_plru_large.round_done) plru_large_rounds++;
      if (u_mem.rsp_valid) mem_answers++;
      if (u_mem.b_answer && u_mem.bid == u_mem.track_id_r) mem_amo_b_last++;
      if (u_mem.open_r == '1) mem_all_ids++;
      if (u_mem.ar_fire && u_mem.answered_once_r[u_mem.arid]) mem_id_reused++;
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        if (u_slots.retired_now[i] && u_slots.fence_hit_r[i]) slot_fence_retired++;
        if (u_slots.retired_now[i] && !u_slots.fence_hit_r[i]) slot_victims++;
        if (u_slots.raised[i] && slot_was_retired[i]) slot_reused++;
        if (u_slots.retired_now[i]) slot_was_retired[i] = 1'b1;
      end
    end else begin
      slot_was_retired = '0;
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $display("fifo second entry out: %0d", fifo_second_seen);
    $display("arbiter grants after the longest wait: %0d", arb_longest_seen);
    $display("memory answers: %0d, followed atomics with B last: %0d, cycles with every ID open: %0d, IDs reused: %0d",
             mem_answers, mem_amo_b_last, mem_all_ids, mem_id_reused);
    $display("double errors reported at each ECC width: %0d %0d %0d %0d %0d %0d", ecc_double_seen[0],
             ecc_double_seen[1], ecc_double_seen[2], ecc_double_seen[3], ecc_double_seen[4], ecc_double_seen[5]);
    $display(
        "broadcasts completed after a refusal: %0d, interrupts of followed commands: %0d, turns after a local fence: %0d",
        shoot_done_after_full, shoot_irqs, shoot_turns);
    $display("followed IOMMU requests answered: %0d, silenced by an IOMMU reset: %0d, started after a local and an APB operation: %0d",
             iommu_answered, iommu_silenced, iommu_turns);
    $display("miss queue results sent back with every entry in use: %0d", mq_full_reissue);
    $display("pseudo-LRU rounds of victim fills: %0d of %0d entries, %0d of %0d", plru_small_rounds, PLRU_SMALL,
             plru_large_rounds, PLRU_LARGE);
    $display("slots retired by a fence: %0d, as victims: %0d, mapped again: %0d", slot_fence_retired, slot_victims,
             slot_reused);
    if (fifo_second_seen > 0 && arb_longest_seen > 0 && mem_answers > 0 && mem_amo_b_last > 0 && mem_all_ids > 0 && mem_id_reused > 0 &&
        slot_fence_retired > 0 && slot_victims > 0 && slot_reused > 0 && mq_full_reissue > 0 &&
        !(0 inside {ecc_double_seen}) && shoot_done_after_full > 0 && shoot_irqs > 0 && shoot_turns > 0 &&
        plru_small_rounds > 0 && plru_large_rounds > 0 && iommu_answered > 0 && iommu_silenced > 0 && iommu_turns > 0)
      $display("PASS props %0d cycles", CYCLES);
    else $display("FAIL props: an event that the assertions check was never reached");
    $finish;
  end

endmodule
