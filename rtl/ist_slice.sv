// L2 TLB slice: eight ways of NUM_SETS sets in two groups of four, each way one
// single-port RAM with SEC-DED over its word. S1 gives the RAM cycle to initialization,
// fill, scrub and drop, or a probe, in that order, and ist_slice_lookup corrects and
// compares the words in S2 and S3. A running fence takes seven S1 cycles in eight and
// leaves the eighth to the others, so probes and fills go on during a sweep. A word
// whose corrected error comes back after its scrub is dropped and reported stuck, and
// ways that ist_ras lists as retired are never used. In the full build a guest word is
// alive only while its VMID slot is live, and retired slots are swept in the background.
module ist_slice
  import ist_pkg::*;
  import ist_slice_pkg::*;
#(
    parameter int SLICE_ID = 0,
    parameter int NUM_SETS = 256,
    parameter bit SLOTS = ist_cfg_pkg::FULL_BUILD
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_global_mode,
    input  logic i_ctrl_global_mode,
    output logic o_init_done,

    // Probes from the router
    input  logic             i_probe_valid,
    output logic             o_probe_ready,
    input  ist_slice_probe_t i_probe,

    // Hits toward the router
    output logic        o_res_valid,
    output ist_result_t o_res,
    input  logic        i_res_ready,

    // Misses toward the walker pool
    output logic       o_miss_valid,
    output ist_probe_t o_miss,
    input  logic       i_miss_ready,

    // Giant word repair
    output logic           o_giant_fix_valid,
    output ist_giant_fix_t o_giant_fix,

    // Fills
    input  logic       i_fill_valid,
    input  ist_entry_t i_fill,
    output logic       o_fill_ready,
    output logic       o_fill_busy,

    // Fences
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    // VMID slots
    input  ist_slot_view_t                      i_slot_view,
    input  logic           [NUM_VMID_SLOTS-1:0] i_sweep_pending,
    output logic                                o_sweep_done,
    output logic           [NUM_VMID_SLOTS-1:0] o_sweep_mask,

    // Errors, retire list and injection
    input  ist_retire_list_t i_retire,
    output ist_err_t o_err,
    input  ist_inj_t i_inj,
    output logic     o_inj_taken
);

  localparam int IDX_W = $clog2(NUM_SETS);
  localparam int CNT_W = IDX_W + 1;
  localparam int OUT_DEPTH = 4;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int REPAIR_SLOTS = 2;
  localparam int FENCE_Q_DEPTH = 4;
  localparam int FENCE_Q_PTR_W = $clog2(FENCE_Q_DEPTH);
  localparam int FENCE_Q_CNT_W = $clog2(FENCE_Q_DEPTH + 1);
  // Sweep cycles between two open cycles. Fences queue behind each other in ist_shoot,
  // so we keep the sweep close to its quiet length and give probes one cycle in eight.
  localparam int SWEEP_RUN = 7;
  localparam int TURN_W = 3;
  // The slot sweep takes every fourth S1 cycle from probes, and any cycle left idle
  localparam int SLOT_SWEEP_GAP = 3;
  localparam int SWEEP_Q_DEPTH = 4;
  localparam int SWEEP_Q_PTR_W = $clog2(SWEEP_Q_DEPTH);
  localparam int SWEEP_Q_CNT_W = $clog2(SWEEP_Q_DEPTH + 1);

  typedef enum logic [3:0] {
    S1_IDLE     = 4'd0,
    S1_INIT     = 4'd1,
    S1_BLIND    = 4'd2,
    S1_FENCE_WR = 4'd3,
    S1_FENCE_RD = 4'd4,
    S1_FILL_WR  = 4'd5,
    S1_FILL_RD  = 4'd6,
    S1_REPAIR   = 4'd7,
    S1_PROBE    = 4'd8,
    S1_SWEEP_WR = 4'd9,
    S1_SWEEP_RD = 4'd10
  } s1_op_e;

  typedef enum logic [1:0] {
    FILL_IDLE  = 2'd0,
    FILL_READ  = 2'd1,
    FILL_PIPE  = 2'd2,
    FILL_WRITE = 2'd3
  } fill_state_e;

  // Initialization
  logic                                                       init_done_r;
  logic             [                  CNT_W-1:0]             init_count_r;

  // Fence
  logic                                                       fence_hold_r;
  logic                                                       fence_active_r;
  logic                                                       fence_done_r;
  ist_slice_fence_e                                           fence_mode_r;
  logic             [                  CNT_W-1:0]             fence_idx_r;
  ist_fence_op_t                                              fence_op_r;
  logic                                                       fence_enter;
  logic                                                       fence_finish;
  logic             [                  CNT_W-1:0]             fence_limit;
  ist_slice_fence_e                                           fence_mode;
  logic             [                        1:0][ IDX_W-1:0] fence_rd_addr;
  logic                                                       fence_busy;
  logic                                                       fence_open;
  logic             [                 TURN_W-1:0]             fence_turn_r;

  // Fence write queue
  logic             [                        1:0][ IDX_W-1:0] fence_q_addr_r     [FENCE_Q_DEPTH];
  logic             [                   WAYS-1:0]             fence_q_mask_r     [FENCE_Q_DEPTH];
  logic             [          FENCE_Q_PTR_W-1:0]             fence_q_head_r;
  logic             [          FENCE_Q_PTR_W-1:0]             fence_q_tail_r;
  logic             [          FENCE_Q_CNT_W-1:0]             fence_q_count_r;
  logic                                                       fence_q_valid;
  logic                                                       fence_q_pop;
  logic             [                        1:0][ IDX_W-1:0] fence_q_addr;
  logic             [                   WAYS-1:0]             fence_q_mask;
  logic             [                   WAYS-1:0]             fence_q_spare      [FENCE_Q_DEPTH];
  logic             [          FENCE_Q_DEPTH-1:0]             fence_q_live;
  logic                                                       fill_wr;
  logic                                                       err_fenced;

  // Slot sweep
  logic                                                       slot_fence;
  logic                                                       sweep_active_r;
  logic                                                       sweep_done_r;
  logic             [                  CNT_W-1:0]             sweep_idx_r;
  logic             [         NUM_VMID_SLOTS-1:0]             sweep_mask_r;
  logic             [                        1:0]             sweep_turn_r;
  logic                                                       sweep_in_s2_r;
  logic                                                       sweep_in_s3_r;
  logic                                                       sweep_start;
  logic                                                       sweep_finish;
  logic                                                       sweep_room;
  logic                                                       sweep_want_rd;
  logic                                                       sweep_busy;
  logic                                                       sweep_open;
  logic                                                       sweep_wr_valid;
  logic             [                   WAYS-1:0]             sweep_wr_mask;
  logic                                                       sweep_rd_busy;
  logic             [                  IDX_W-1:0]             sweep_q_set_r      [SWEEP_Q_DEPTH];
  logic             [                   WAYS-1:0]             sweep_q_mask_r     [SWEEP_Q_DEPTH];
  logic             [          SWEEP_Q_PTR_W-1:0]             sweep_q_head_r;
  logic             [          SWEEP_Q_PTR_W-1:0]             sweep_q_tail_r;
  logic             [          SWEEP_Q_CNT_W-1:0]             sweep_q_count_r;
  logic                                                       sweep_q_valid;
  logic                                                       sweep_q_pop;

  // Fill
  fill_state_e                                                fill_state_r;
  ist_entry_t                                                 fill_r;
  logic             [                  WAY_W-1:0]             fill_way_r;
  logic                                                       fill_placed_r;
  logic                                                       fill_placed;
  logic             [                   WAYS-1:0]             fill_kill_r;
  logic             [                   WAYS-1:0]             fill_kill;
  ist_slice_word_t                                            fill_word;
  logic                                                       fill_group;
  logic             [                  IDX_W-1:0]             fill_set;
  logic                                                       fill_accept;
  ist_slot_find_t                                             fill_find;
  logic                                                       fill_unmapped_r;
  logic                                                       fill_alive;
  logic                                                       fill_write;

  // Scrub and drop slots
  logic             [           REPAIR_SLOTS-1:0]             repair_valid_r;
  logic             [                  WAY_W-1:0]             repair_way_r       [REPAIR_SLOTS];
  logic             [                  IDX_W-1:0]             repair_set_r       [REPAIR_SLOTS];
  logic                                                       repair_drop_r      [REPAIR_SLOTS];
  ist_slice_word_t                                            repair_word_r      [REPAIR_SLOTS];
  logic             [           REPAIR_SLOTS-1:0]             repair_cancel;
  logic                                                       repair_pick;
  logic                                                       repair_free;
  logic                                                       repair_slot;
  logic                                                       repair_dup;
  logic                                                       repair_push;
  logic                                                       report;

  // Broadcast count
  logic             [                 SEEN_W-1:0]             seen_count_r;
  ist_slice_probe_t                                           rd_probe;

  // S1
  s1_op_e                                                     s1_op;
  logic                                                       probe_go;
  logic             [                        1:0][ IDX_W-1:0] probe_addr;
  logic             [                        1:0][ SET_W-1:0] probe_sets;
  logic             [                        1:0][ SET_W-1:0] fence_sets;
  logic             [                        1:0][ SET_W-1:0] fill_sets;
  logic                                                       fill_hash;
  logic                                                       rd_valid;
  ist_slice_read_e                                            rd_kind;
  logic             [                        1:0][ IDX_W-1:0] rd_addr;
  logic             [                   WAYS-1:0]             rd_en;
  logic                                                       wr_valid;
  logic             [                        1:0][ IDX_W-1:0] wr_addr;
  logic             [                   WAYS-1:0]             wr_mask;
  ist_slice_word_t                                            wr_word;
  logic             [           WORD_CHECK_W-1:0]             wr_check;
  logic             [                 CODE_W-1:0]             wr_code;
  logic             [                 CODE_W-1:0]             inj_flip;
  logic             [                   WAYS-1:0]             wr_zero;
  logic                                                       inj_take;
  logic                                                       inj_taken_r;
  logic             [                   WAYS-1:0][CODE_W-1:0] rdata;
  logic             [                        1:0][ IDX_W-1:0] ram_addr;

  // S3 outcome
  logic                                                       res_push;
  ist_result_t                                                res_data;
  logic                                                       miss_push;
  ist_probe_t                                                 miss_data;
  logic                                                       giant_fix_valid;
  ist_giant_fix_t                                             giant_fix;
  logic                                                       err_valid;
  logic                                                       err_repair;
  logic             [                  WAY_W-1:0]             err_way;
  logic             [                  IDX_W-1:0]             err_set;
  logic                                                       err_corrected;
  logic                                                       err_stuck;
  logic             [           WORD_CHECK_W-1:0]             err_syndrome;
  ist_slice_word_t                                            err_word;
  logic                                                       fill_done;
  logic             [                  WAY_W-1:0]             fill_way;
  logic                                                       fence_wr_valid;
  logic             [                        1:0][ IDX_W-1:0] fence_wr_addr;
  logic             [                   WAYS-1:0]             fence_wr_mask;
  logic                                                       fence_rd_busy;

  // Output queues and credits
  logic                                                       res_push_ready;
  logic                                                       res_pop;
  logic                                                       miss_push_ready;
  logic                                                       miss_pop;
  logic             [               CREDIT_W-1:0]             res_count;
  logic             [               CREDIT_W-1:0]             miss_count;
  logic             [               CREDIT_W-1:0]             res_credit_r;
  logic             [               CREDIT_W-1:0]             miss_credit_r;
  ist_err_t                                                   err_r;
  logic                                                       giant_fix_valid_r;
  ist_giant_fix_t                                             giant_fix_r;

  // Probe acceptance, from registered state only
  assign o_probe_ready = init_done_r && fence_open && sweep_open &&
      (fill_state_r != FILL_READ) && (fill_state_r != FILL_WRITE) && (repair_valid_r == '0) &&
      (res_credit_r != '0) && (miss_credit_r != '0);
  assign probe_go = i_probe_valid && o_probe_ready;

  // Set indices
  assign probe_sets = ist_slice_sets(i_probe.probe.key.vpn);
  assign fence_sets = ist_slice_sets(fence_op_r.vpn);
  assign fill_sets = ist_slice_sets(fill_r.vpn);
  assign fill_hash = ist_group_hash(fill_r.vpn);

  for (genvar g = 0; g < 2; g++) begin : g_group_addr
    assign probe_addr[g] = IDX_W'(probe_sets[g]);
    assign fence_rd_addr[g] = (fence_mode_r == FM_ADDR) ? IDX_W'(fence_sets[g]) : fence_idx_r[IDX_W-1:0];
  end

  // A 2 MiB fill goes to the group of its region hash, the rest to the other group
  assign fill_word = ist_slice_word_of(fill_r);
  assign fill_group = (fill_word.size == SZ_2M) ? fill_hash : !fill_hash;
  assign fill_set = IDX_W'(fill_sets[fill_group]);

  // S1 arbitration. The sweep owns S1 except in open cycles, and it also takes any open
  // cycle that nothing else wants.
  assign fence_limit = (fence_mode_r == FM_ADDR) ? CNT_W'(1) : CNT_W'(NUM_SETS);
  assign fence_busy = fence_active_r && (fence_q_valid || (fence_idx_r != fence_limit));
  assign fence_open = !fence_busy || (fence_turn_r == '0);

  always_comb begin
    s1_op = S1_IDLE;
    if (!init_done_r) begin
      s1_op = S1_INIT;
    end else if (fence_busy && !fence_open) begin
      s1_op = (fence_mode_r == FM_BLIND) ? S1_BLIND : fence_q_valid ? S1_FENCE_WR : S1_FENCE_RD;
    end else if (fill_state_r == FILL_WRITE) begin
      s1_op = S1_FILL_WR;
    end else if (fill_state_r == FILL_READ) begin
      s1_op = S1_FILL_RD;
    end else if (repair_valid_r != '0) begin
      s1_op = S1_REPAIR;
    end else if (sweep_busy && !sweep_open) begin
      s1_op = sweep_q_valid ? S1_SWEEP_WR : S1_SWEEP_RD;
    end else if (probe_go) begin
      s1_op = S1_PROBE;
    end else if (fence_busy) begin
      s1_op = (fence_mode_r == FM_BLIND) ? S1_BLIND : fence_q_valid ? S1_FENCE_WR : S1_FENCE_RD;
    end else if (sweep_busy) begin
      s1_op = sweep_q_valid ? S1_SWEEP_WR : S1_SWEEP_RD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_turn_r <= '0;
    end else if (!fence_busy) begin
      fence_turn_r <= '0;
    end else if (fence_turn_r == '0) begin
      fence_turn_r <= TURN_W'(SWEEP_RUN);
    end else begin
      fence_turn_r <= fence_turn_r - 1'b1;
    end
  end

  // First valid scrub or drop slot
  always_comb begin
    repair_pick = 1'b0;
    for (int i = REPAIR_SLOTS - 1; i >= 0; i--) begin
      if (repair_valid_r[i]) repair_pick = i[0];
    end
  end

  // S1 read and write
  always_comb begin
    rd_valid = 1'b0;
    rd_kind = RD_PROBE;
    rd_addr = probe_addr;
    rd_en = '0;
    wr_valid = 1'b0;
    wr_addr = {2{init_count_r[IDX_W-1:0]}};
    wr_mask = '0;
    wr_word = '0;
    case (s1_op)
      S1_INIT: begin
        wr_valid = 1'b1;
        wr_mask  = '1;
      end
      S1_BLIND: begin
        wr_valid = 1'b1;
        wr_addr  = {2{fence_idx_r[IDX_W-1:0]}};
        wr_mask  = '1;
      end
      S1_FENCE_WR: begin
        wr_valid = 1'b1;
        wr_addr  = fence_q_addr;
        wr_mask  = fence_q_mask;
      end
      S1_FENCE_RD: begin
        rd_valid = 1'b1;
        rd_kind = RD_FENCE;
        rd_addr = fence_rd_addr;
        rd_en = '1;
      end
      S1_FILL_WR: begin
        wr_valid = 1'b1;
        wr_addr  = {2{fill_set}};
        wr_mask  = (WAYS'(fill_write) << fill_way_r) | fill_kill_r;
        wr_word  = fill_word;
      end
      S1_SWEEP_WR: begin
        wr_valid = 1'b1;
        wr_addr  = {2{sweep_q_set_r[sweep_q_head_r]}};
        wr_mask  = sweep_q_mask_r[sweep_q_head_r];
      end
      S1_SWEEP_RD: begin
        rd_valid = 1'b1;
        rd_kind = RD_SWEEP;
        rd_addr = {2{sweep_idx_r[IDX_W-1:0]}};
        rd_en = '1;
      end
      S1_FILL_RD: begin
        rd_valid = 1'b1;
        rd_kind = RD_FILL;
        rd_addr = {2{fill_set}};
        rd_en = fill_group ? {{GROUP_WAYS{1'b1}}, {GROUP_WAYS{1'b0}}} :
            {{GROUP_WAYS{1'b0}}, {GROUP_WAYS{1'b1}}};
      end
      S1_REPAIR: begin
        wr_valid = 1'b1;
        wr_addr  = {2{repair_set_r[repair_pick]}};
        wr_mask  = WAYS'(1) << repair_way_r[repair_pick];
        wr_word  = repair_drop_r[repair_pick] ? '0 : repair_word_r[repair_pick];
      end
      S1_PROBE: begin
        rd_valid = 1'b1;
        rd_en = i_probe.probe.force_walk ? '0 : '1;
      end
      default: ;
    endcase
  end

  // Write codeword, with any armed injection on the next fill
  ist_ecc_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(WORD_CHECK_W)
  ) u_enc (
      .i_data (wr_word),
      .o_check(wr_check)
  );

  assign inj_take = (s1_op == S1_FILL_WR) && fill_write && i_inj.armed && (32'(i_inj.inst) == SLICE_ID);
  assign inj_flip = (CODE_W'(1) << i_inj.bit0) | (i_inj.two ? (CODE_W'(1) << i_inj.bit1) : '0);
  assign wr_code  = {wr_check, wr_word} ^ (inj_take ? inj_flip : '0);
  assign wr_zero  = (s1_op == S1_FILL_WR) ? fill_kill_r : '0;

  // Way RAMs
  assign ram_addr = wr_valid ? wr_addr : rd_addr;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    ist_ram_sp #(
        .WIDTH(CODE_W),
        .DEPTH(NUM_SETS)
    ) u_ram (
        .i_clk(i_clk),
        .i_en(rd_en[w] || wr_mask[w]),
        .i_we(wr_valid),
        .i_addr(ram_addr[w/GROUP_WAYS]),
        .i_wdata(wr_zero[w] ? '0 : wr_code),
        .o_rdata(rdata[w])
    );
  end

  // S2 and S3
  ist_slice_lookup #(
      .SLICE_ID(SLICE_ID),
      .NUM_SETS(NUM_SETS),
      .IDX_W(IDX_W),
      .SLOTS(SLOTS)
  ) u_lookup (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_global_mode(i_global_mode),
      .i_ctrl_global_mode(i_ctrl_global_mode),
      .i_retire(i_retire),
      .i_rd_valid(rd_valid),
      .i_rd_kind(rd_kind),
      .i_rd_addr(rd_addr),
      .i_rd_en(rd_en),
      .i_rd_probe(rd_probe),
      .i_rdata(rdata),
      .i_wr_valid(wr_valid),
      .i_wr_addr(wr_addr),
      .i_wr_mask(wr_mask),
      .i_wr_fill(fill_wr),
      .i_fill_word(fill_word),
      .i_fill_group(fill_group),
      .i_fence_op(fence_op_r),
      .i_slot_view(i_slot_view),
      .i_sweep_slots(sweep_mask_r),
      .o_res_push(res_push),
      .o_res(res_data),
      .o_miss_push(miss_push),
      .o_miss(miss_data),
      .o_giant_fix_valid(giant_fix_valid),
      .o_giant_fix(giant_fix),
      .o_err_valid(err_valid),
      .o_err_repair(err_repair),
      .o_err_way(err_way),
      .o_err_set(err_set),
      .o_err_corrected(err_corrected),
      .o_err_stuck(err_stuck),
      .o_err_syndrome(err_syndrome),
      .o_err_word(err_word),
      .o_fill_done(fill_done),
      .o_fill_placed(fill_placed),
      .o_fill_way(fill_way),
      .o_fill_kill(fill_kill),
      .o_fence_wr_valid(fence_wr_valid),
      .o_fence_wr_addr(fence_wr_addr),
      .o_fence_wr_mask(fence_wr_mask),
      .o_fence_rd_busy(fence_rd_busy),
      .o_sweep_wr_valid(sweep_wr_valid),
      .o_sweep_wr_mask(sweep_wr_mask),
      .o_sweep_rd_busy(sweep_rd_busy)
  );

  // Initialization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_count_r <= '0;
    end else if (s1_op == S1_INIT) begin
      init_count_r <= init_count_r + 1'b1;
      init_done_r  <= init_count_r == CNT_W'(NUM_SETS - 1);
    end
  end

  // Fill
  assign o_fill_ready = init_done_r && (fill_state_r == FILL_IDLE) &&
      !(fence_hold_r && !fence_active_r);
  assign fill_accept  = i_fill_valid && o_fill_ready;
  assign o_fill_busy  = (fill_state_r != FILL_IDLE) || fill_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_state_r <= FILL_IDLE;
    end else begin
      case (fill_state_r)
        FILL_IDLE:  if (fill_accept) fill_state_r <= FILL_READ;
        FILL_READ:  if (s1_op == S1_FILL_RD) fill_state_r <= FILL_PIPE;
        FILL_PIPE:  if (fill_done) fill_state_r <= FILL_WRITE;
        FILL_WRITE: if (s1_op == S1_FILL_WR) fill_state_r <= FILL_IDLE;
        default:    fill_state_r <= FILL_IDLE;
      endcase
    end
  end

  // A guest fill takes its VMID's live slot as it enters, and is written only if that
  // slot is still live and maps the VMID when the word is written. A fill for a VMID
  // without a live slot is dropped.
  assign fill_find = ist_slot_find(i_slot_view, i_fill.vmid);
  assign fill_alive = !SLOTS || (fill_r.stage == STG_S) ||
      (!fill_unmapped_r && ist_slot_alive(i_slot_view, fill_r.slot, fill_r.vmid));
  assign fill_write = fill_placed_r && fill_alive;

  always_ff @(posedge i_clk) begin
    if (fill_accept) begin
      fill_r <= i_fill;
      fill_unmapped_r <= !fill_find.found;
      if (SLOTS && (i_fill.stage != STG_S)) fill_r.slot <= fill_find.slot;
    end
    if (fill_done) begin
      fill_way_r    <= fill_way;
      fill_placed_r <= fill_placed;
      fill_kill_r   <= fill_kill;
    end
  end

  // Fence
  // A guest address fence sweeps, because a VS superpage over smaller G-stage pages is
  // kept as pieces in the 4 KiB sets of other addresses of its range
  assign slot_fence = SLOTS && ist_fence_by_slot(i_fence_op);
  assign fence_mode = (fence_op_r.has_addr && (fence_op_r.kind == FK_VMA)) ? FM_ADDR :
      (!fence_op_r.has_addr && !fence_op_r.has_asid) ? FM_BLIND : FM_SWEEP;
  // A fence enters S1 once no fill sits between its read and its write. Fills are held
  // from the start pulse to the entry so that this wait always ends. Fills taken after
  // the start come from walks that phase 1 left unmarked, so they may pass the sweep.
  assign fence_enter = fence_hold_r && !fence_active_r && init_done_r && (fill_state_r == FILL_IDLE);
  assign fence_finish = fence_active_r && (fence_idx_r == fence_limit) && !fence_rd_busy &&
      !fence_q_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_hold_r   <= 1'b0;
      fence_active_r <= 1'b0;
      fence_done_r   <= 1'b0;
      fence_idx_r    <= '0;
      fence_mode_r   <= FM_ADDR;
    end else begin
      // A fence that retires a slot has nothing to do here, because the retirement kills
      // the words of the slot at once
      fence_done_r <= fence_finish || (i_fence_start && slot_fence);
      if (i_fence_start && !slot_fence) fence_hold_r <= 1'b1;
      else if (fence_finish) fence_hold_r <= 1'b0;
      if (fence_enter) begin
        fence_active_r <= 1'b1;
        fence_mode_r   <= fence_mode;
        fence_idx_r    <= '0;
      end else if (fence_finish) begin
        fence_active_r <= 1'b0;
      end else if ((s1_op == S1_BLIND) || (s1_op == S1_FENCE_RD)) begin
        fence_idx_r <= fence_idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fence_start) fence_op_r <= i_fence_op;
  end

  // Broadcast count. It steps with the done pulse, after the last fence write, so a probe
  // that S1 reads in a later cycle sees every word that the broadcast removed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_count_r <= '0;
    end else if ((fence_finish && fence_op_r.broadcast) || (i_fence_start && slot_fence && i_fence_op.broadcast)) begin
      seen_count_r <= seen_count_r + 1'b1;
    end
  end

  // Probe as read, with the older of the giant array's count and ours
  always_comb begin
    rd_probe = i_probe;
    if (!ist_seen_older(i_probe.seen.count, seen_count_r)) rd_probe.seen.count = seen_count_r;
  end

  // Fence write queue. A fill written to a queued way after the sweep read it holds a
  // newer word, so the way is taken out of the queued write. Scrubs and drops leave the
  // mask alone because they rewrite the word that the sweep judged, or clear it.
  assign fence_q_valid = fence_q_count_r != '0;
  assign fence_q_pop = s1_op == S1_FENCE_WR;
  assign fence_q_addr = fence_q_addr_r[fence_q_head_r];
  assign fence_q_mask = fence_q_mask_r[fence_q_head_r];
  assign fill_wr = s1_op == S1_FILL_WR;

  always_comb begin
    for (int i = 0; i < FENCE_Q_DEPTH; i++) begin
      fence_q_live[i] = FENCE_Q_CNT_W'(FENCE_Q_PTR_W'(i) - fence_q_head_r) < fence_q_count_r;
      for (int w = 0; w < WAYS; w++) begin
        fence_q_spare[i][w] = fill_wr && wr_mask[w] &&
            (wr_addr[w/GROUP_WAYS] == fence_q_addr_r[i][w/GROUP_WAYS]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_q_head_r  <= '0;
      fence_q_tail_r  <= '0;
      fence_q_count_r <= '0;
    end else begin
      if (fence_wr_valid) fence_q_tail_r <= fence_q_tail_r + 1'b1;
      if (fence_q_pop) fence_q_head_r <= fence_q_head_r + 1'b1;
      fence_q_count_r <= fence_q_count_r + FENCE_Q_CNT_W'(fence_wr_valid) - FENCE_Q_CNT_W'(fence_q_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < FENCE_Q_DEPTH; i++) begin
      fence_q_mask_r[i] <= fence_q_mask_r[i] & ~fence_q_spare[i];
    end
    if (fence_wr_valid) begin
      fence_q_addr_r[fence_q_tail_r] <= fence_wr_addr;
      fence_q_mask_r[fence_q_tail_r] <= fence_wr_mask;
    end
  end

  // A probe error on a word with a queued fence write is left to that write
  always_comb begin
    err_fenced = 1'b0;
    for (int i = 0; i < FENCE_Q_DEPTH; i++) begin
      if (fence_q_live[i] && fence_q_mask_r[i][err_way] &&
          (fence_q_addr_r[i][err_way[WAY_W-1]] == err_set)) begin
        err_fenced = 1'b1;
      end
    end
  end

  assign o_fence_done = fence_done_r;

  // Slot sweep. A pass reads every set and invalidates the guest words of the slots that
  // were retired when it started. Writes wait in a short queue, and a read is issued
  // only with room in it for every read in flight.
  assign sweep_q_valid = sweep_q_count_r != '0;
  assign sweep_q_pop = s1_op == S1_SWEEP_WR;
  assign sweep_room = 32'(sweep_q_count_r) + 32'(sweep_in_s2_r) + 32'(sweep_in_s3_r) < SWEEP_Q_DEPTH;
  assign sweep_want_rd = sweep_active_r && (sweep_idx_r != CNT_W'(NUM_SETS)) && sweep_room;
  assign sweep_busy = sweep_q_valid || sweep_want_rd;
  assign sweep_open = !sweep_busy || (sweep_turn_r != '0);
  assign sweep_start = SLOTS && init_done_r && !sweep_active_r && !sweep_done_r && (i_sweep_pending != '0);
  assign sweep_finish = sweep_active_r && (sweep_idx_r == CNT_W'(NUM_SETS)) && !sweep_in_s2_r &&
      !sweep_in_s3_r && !sweep_q_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b0;
      sweep_done_r <= 1'b0;
      sweep_idx_r <= '0;
      sweep_mask_r <= '0;
      sweep_turn_r <= '0;
      sweep_in_s2_r <= 1'b0;
      sweep_in_s3_r <= 1'b0;
    end else begin
      sweep_done_r <= sweep_finish;
      sweep_in_s2_r <= s1_op == S1_SWEEP_RD;
      sweep_in_s3_r <= sweep_in_s2_r;
      if (sweep_start) begin
        sweep_active_r <= 1'b1;
        sweep_idx_r <= '0;
        sweep_mask_r <= i_sweep_pending;
      end else if (sweep_finish) begin
        sweep_active_r <= 1'b0;
      end else if (s1_op == S1_SWEEP_RD) begin
        sweep_idx_r <= sweep_idx_r + 1'b1;
      end
      if (!sweep_busy) sweep_turn_r <= '0;
      else if (sweep_turn_r == '0) sweep_turn_r <= 2'(SLOT_SWEEP_GAP);
      else sweep_turn_r <= sweep_turn_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_q_head_r  <= '0;
      sweep_q_tail_r  <= '0;
      sweep_q_count_r <= '0;
    end else begin
      if (sweep_wr_valid) sweep_q_tail_r <= sweep_q_tail_r + 1'b1;
      if (sweep_q_pop) sweep_q_head_r <= sweep_q_head_r + 1'b1;
      sweep_q_count_r <= sweep_q_count_r + SWEEP_Q_CNT_W'(sweep_wr_valid) - SWEEP_Q_CNT_W'(sweep_q_pop);
    end
  end

  // A fill written to a queued way after the sweep read it holds a live word
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SWEEP_Q_DEPTH; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (fill_wr && wr_mask[w] && (wr_addr[w/GROUP_WAYS] == sweep_q_set_r[i])) sweep_q_mask_r[i][w] <= 1'b0;
      end
    end
    if (sweep_wr_valid) begin
      sweep_q_set_r[sweep_q_tail_r]  <= fence_wr_addr[0];
      sweep_q_mask_r[sweep_q_tail_r] <= sweep_wr_mask;
    end
  end

  assign o_sweep_done = sweep_done_r;
  assign o_sweep_mask = sweep_mask_r;

  // Scrub and drop slots
  always_comb begin
    repair_free = 1'b0;
    repair_slot = 1'b0;
    repair_dup  = 1'b0;
    for (int i = REPAIR_SLOTS - 1; i >= 0; i--) begin
      if (!repair_valid_r[i]) begin
        repair_free = 1'b1;
        repair_slot = i[0];
      end
      if (repair_valid_r[i] && (repair_way_r[i] == err_way) && (repair_set_r[i] == err_set)) begin
        repair_dup = 1'b1;
      end
    end
  end

  // Any write to the way after the read makes the queued word stale
  always_comb begin
    for (int i = 0; i < REPAIR_SLOTS; i++) begin
      repair_cancel[i] = wr_valid && wr_mask[repair_way_r[i]] &&
          (wr_addr[repair_way_r[i][WAY_W-1]] == repair_set_r[i]);
    end
  end

  // A fence read reports an error only when no probe has reported it already
  assign repair_push = err_valid && err_repair && repair_free && !repair_dup && !err_fenced;
  assign report = repair_push || (err_valid && !err_repair && !repair_dup);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_valid_r <= '0;
    end else begin
      repair_valid_r <= repair_valid_r & ~repair_cancel;
      if (repair_push) repair_valid_r[repair_slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (repair_push) begin
      repair_way_r[repair_slot]  <= err_way;
      repair_set_r[repair_slot]  <= err_set;
      repair_drop_r[repair_slot] <= !err_corrected || err_stuck;
      repair_word_r[repair_slot] <= err_word;
      repair_word_r[repair_slot].scrubbed <= 1'b1;
    end
  end

  // Output queues
  ist_fifo #(
      .WIDTH($bits(ist_result_t)),
      .DEPTH(OUT_DEPTH)
  ) u_res_q (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(res_push),
      .o_push_ready(res_push_ready),
      .i_push_data(res_data),
      .o_pop_valid(o_res_valid),
      .i_pop_ready(i_res_ready),
      .o_pop_data(o_res),
      .o_count(res_count)
  );

  ist_fifo #(
      .WIDTH($bits(ist_probe_t)),
      .DEPTH(OUT_DEPTH)
  ) u_miss_q (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(miss_push),
      .o_push_ready(miss_push_ready),
      .i_push_data(miss_data),
      .o_pop_valid(o_miss_valid),
      .i_pop_ready(i_miss_ready),
      .o_pop_data(o_miss),
      .o_count(miss_count)
  );

  assign res_pop  = o_res_valid && i_res_ready;
  assign miss_pop = o_miss_valid && i_miss_ready;

  // Every accepted probe holds a place in both queues until S3 returns the one it
  // does not use.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_credit_r  <= CREDIT_W'(OUT_DEPTH);
      miss_credit_r <= CREDIT_W'(OUT_DEPTH);
    end else begin
      res_credit_r  <= res_credit_r - CREDIT_W'(probe_go) + CREDIT_W'(miss_push) + CREDIT_W'(res_pop);
      miss_credit_r <= miss_credit_r - CREDIT_W'(probe_go) + CREDIT_W'(res_push) + CREDIT_W'(miss_pop);
    end
  end

  // Error report, giant repair and injection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r             <= '0;
      giant_fix_valid_r <= 1'b0;
      inj_taken_r       <= 1'b0;
    end else begin
      err_r.valid       <= report;
      err_r.array       <= ARR_SLICE;
      err_r.inst        <= 4'(SLICE_ID);
      err_r.index       <= SET_W'(err_set);
      err_r.way         <= err_way;
      err_r.corrected   <= err_corrected;
      err_r.syndrome    <= SYN_W'(err_syndrome);
      err_r.stuck       <= err_stuck;
      giant_fix_valid_r <= giant_fix_valid;
      inj_taken_r       <= inj_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (giant_fix_valid) giant_fix_r <= giant_fix;
  end

  assign o_err = err_r;
  assign o_giant_fix_valid = giant_fix_valid_r;
  assign o_giant_fix = giant_fix_r;
  assign o_inj_taken = inj_taken_r;
  assign o_init_done = init_done_r;

  // Checks
  a_seen_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_count_r != $past(seen_count_r) |-> fence_done_r);
  a_seen_no_write_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_done_r && !fence_hold_r |-> !(s1_op inside {S1_BLIND, S1_FENCE_WR, S1_FENCE_RD}));
  a_probe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_valid && !o_probe_ready |=> i_probe_valid && $stable(
      i_probe
  ));
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill
  ));
  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));
  a_miss_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_miss_valid && !i_miss_ready |=> o_miss_valid && $stable(
      o_miss
  ));
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_accept |-> fill_state_r == FILL_IDLE);
  a_fill_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_state_r != FILL_IDLE |-> o_fill_busy);
  a_fill_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_accept |-> i_fill.size inside {SZ_4K, SZ_64K, SZ_2M});
  a_sweep_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_busy && !fence_open |-> s1_op inside {S1_BLIND, S1_FENCE_WR, S1_FENCE_RD});
  a_open_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_busy && (fence_turn_r == TURN_W'(1)) |=> fence_open);
  a_no_fill_before_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_accept |-> !(fence_hold_r && !fence_active_r));
  a_fence_enters_without_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_enter |-> fill_state_r == FILL_IDLE);
  a_one_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_start |-> !fence_hold_r);
  a_res_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_credit_r <= CREDIT_W'(OUT_DEPTH));
  a_miss_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_credit_r <= CREDIT_W'(OUT_DEPTH));
  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_push |-> res_push_ready);
  a_miss_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_push |-> miss_push_ready);
  a_fence_q_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fence_q_count_r) < FENCE_Q_DEPTH);
  a_fence_q_in_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_q_valid |-> fence_active_r);
  a_res_queue_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(res_count) + 32'(res_credit_r) <= OUT_DEPTH);
  a_miss_queue_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(miss_count) + 32'(miss_credit_r) <= OUT_DEPTH);
  a_init_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done_r |-> init_count_r == CNT_W'(NUM_SETS));
  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_probe_ready || o_fill_ready) |-> init_done_r);
  a_fill_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_op == S1_FILL_WR) && wr_mask[fill_way_r] && !wr_zero[fill_way_r] && SLOTS && (wr_word.stage != STG_S) |->
      ist_slot_alive(i_slot_view, wr_word.slot, wr_word.vmid));
  a_sweep_q_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_wr_valid |-> 32'(sweep_q_count_r) < SWEEP_Q_DEPTH);
  a_sweep_read_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s1_op == S1_SWEEP_RD) |-> sweep_want_rd);
  a_sweep_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_active_r && !$past(sweep_start) |-> $stable(sweep_mask_r));
  a_sweep_reads_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_rd_busy == (sweep_in_s2_r || sweep_in_s3_r));
  a_no_repair_of_fenced_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) repair_push |-> !err_fenced);

  if (!SLOTS) begin : g_no_slot_check
    a_no_sweep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !sweep_active_r && (sweep_q_count_r == '0));
  end

endmodule
