// L2 TLB slice: eight ways of NUM_SETS sets in two groups of four, each way one
// single-port RAM with SEC-DED over its word. S1 gives the RAM cycle to initialization,
// the fence engine (ist_slice_fence), fill, scrub and drop (ist_slice_repair), the slot
// sweep (ist_slice_sweep) or a probe, and ist_slice_lookup corrects and compares the
// words in S2 and S3. Ways that ist_ras lists as retired are never used, and in the full
// build a guest word is alive only while its VMID slot is live.
module ist_slice
  import ist_pkg::*;
  import ist_slice_pkg::*;
#(
    parameter int NUM_SETS = 256,
    parameter bit SLOTS = ist_cfg_pkg::FULL_BUILD
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic [INST_W-1:0] i_slice_id,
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
    output ist_err_t         o_err,
    input  ist_inj_t         i_inj,
    output logic             o_inj_taken
);

  localparam int IDX_W = $clog2(NUM_SETS);
  localparam int CNT_W = IDX_W + 1;
  localparam int OUT_DEPTH = 4;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    FILL_IDLE  = 2'd0,
    FILL_READ  = 2'd1,
    FILL_PIPE  = 2'd2,
    FILL_WRITE = 2'd3
  } fill_state_e;

  // Initialization
  logic                                              init_done_r;
  logic             [         CNT_W-1:0]             init_count_r;

  // Fence engine
  logic                                              fence_hold;
  logic                                              fence_active;
  ist_slice_fence_e                                  fence_schedule;
  logic             [         IDX_W-1:0]             fence_blind_set;
  ist_fence_op_t                                     fence_op;
  logic             [               1:0][ IDX_W-1:0] fence_rd_addr;
  logic                                              fence_busy;
  logic                                              fence_open;
  logic                                              fence_q_valid;
  logic             [               1:0][ IDX_W-1:0] fence_q_addr;
  logic             [          WAYS-1:0]             fence_q_mask;
  logic                                              fill_wr;
  logic                                              err_fenced;

  // Slot sweep
  logic                                              sweep_busy;
  logic                                              sweep_open;
  logic             [         IDX_W-1:0]             sweep_rd_set;
  logic                                              sweep_q_valid;
  logic             [         IDX_W-1:0]             sweep_q_set;
  logic             [          WAYS-1:0]             sweep_q_mask;
  logic             [NUM_VMID_SLOTS-1:0]             sweep_mask;
  logic                                              sweep_wr_valid;
  logic             [          WAYS-1:0]             sweep_wr_mask;
  logic                                              sweep_rd_busy;

  // Fill
  fill_state_e                                       fill_state_r;
  ist_entry_t                                        fill_r;
  logic             [         WAY_W-1:0]             fill_way_r;
  logic                                              fill_placed_r;
  logic                                              fill_placed;
  logic             [          WAYS-1:0]             fill_kill_r;
  logic             [          WAYS-1:0]             fill_kill;
  ist_slice_word_t                                   fill_word;
  logic                                              fill_group;
  logic             [         IDX_W-1:0]             fill_set;
  logic                                              fill_accept;
  ist_slot_find_t                                    fill_find;
  logic                                              fill_unmapped_r;
  logic                                              fill_alive;
  logic                                              fill_write;
  logic                                              fill_dead;

  // Scrub and drop slots
  logic                                              repair_busy;
  logic             [         IDX_W-1:0]             repair_set;
  logic             [         WAY_W-1:0]             repair_way;
  ist_slice_word_t                                   repair_word;
  logic                                              report;

  // Broadcast count
  logic             [        SEEN_W-1:0]             seen_count;
  ist_slice_probe_t                                  rd_probe;

  // S1
  ist_slice_s1_e                                     s1_op;
  logic                                              probe_go;
  logic             [               1:0][ IDX_W-1:0] probe_addr;
  logic             [               1:0][ SET_W-1:0] probe_sets;
  logic             [               1:0][ SET_W-1:0] fill_sets;
  logic                                              fill_hash;
  logic                                              rd_valid;
  ist_slice_read_e                                   rd_kind;
  logic             [               1:0][ IDX_W-1:0] rd_addr;
  logic             [          WAYS-1:0]             rd_en;
  logic                                              wr_valid;
  logic             [               1:0][ IDX_W-1:0] wr_addr;
  logic             [          WAYS-1:0]             wr_mask;
  ist_slice_word_t                                   wr_word;
  logic             [  WORD_CHECK_W-1:0]             wr_check;
  logic             [  WORD_CHECK_W-1:0]             valid_column;
  logic             [        CODE_W-1:0]             wr_code;
  logic             [        CODE_W-1:0]             inj_flip;
  logic             [          WAYS-1:0]             wr_zero;
  logic                                              inj_take;
  logic                                              inj_taken_r;
  logic             [          WAYS-1:0][CODE_W-1:0] rdata;
  logic             [               1:0][ IDX_W-1:0] ram_addr;

  // S3 outcome
  logic                                              res_push;
  ist_result_t                                       res_data;
  logic                                              miss_push;
  ist_probe_t                                        miss_data;
  logic                                              giant_fix_valid;
  ist_giant_fix_t                                    giant_fix;
  logic                                              err_valid;
  logic                                              err_repair;
  logic             [         WAY_W-1:0]             err_way;
  logic             [         IDX_W-1:0]             err_set;
  logic                                              err_corrected;
  logic                                              err_stuck;
  logic             [  WORD_CHECK_W-1:0]             err_syndrome;
  ist_slice_word_t                                   err_word;
  logic                                              fill_done;
  logic             [         WAY_W-1:0]             fill_way;
  logic                                              fence_wr_valid;
  logic             [               1:0][ IDX_W-1:0] fence_wr_addr;
  logic             [          WAYS-1:0]             fence_wr_mask;
  logic                                              fence_rd_busy;

  // Output queues and credits
  logic                                              res_push_ready;
  logic                                              res_pop;
  logic                                              miss_push_ready;
  logic                                              miss_pop;
  logic             [      CREDIT_W-1:0]             res_count;
  logic             [      CREDIT_W-1:0]             miss_count;
  logic             [      CREDIT_W-1:0]             res_credit_r;
  logic             [      CREDIT_W-1:0]             miss_credit_r;
  ist_err_t                                          err_r;
  logic                                              giant_fix_valid_r;
  ist_giant_fix_t                                    giant_fix_r;

  // Probe acceptance, from registered state only
  assign o_probe_ready = init_done_r && fence_open && sweep_open &&
      (fill_state_r != FILL_READ) && (fill_state_r != FILL_WRITE) && !repair_busy &&
      (res_credit_r != '0) && (miss_credit_r != '0);
  assign probe_go = i_probe_valid && o_probe_ready;

  // Set indices
  assign probe_sets = ist_slice_sets(i_probe.probe.key.vpn);
  assign fill_sets = ist_slice_sets(fill_r.vpn);
  assign fill_hash = ist_group_hash(fill_r.vpn);

  for (genvar g = 0; g < 2; g++) begin : g_group_addr
    assign probe_addr[g] = IDX_W'(probe_sets[g]);
  end

  // A 2 MiB fill goes to the group of its region hash, the rest to the other group
  assign fill_word  = ist_slice_word_of(fill_r);
  assign fill_group = (fill_word.size == SZ_2M) ? fill_hash : !fill_hash;
  assign fill_set   = IDX_W'(fill_sets[fill_group]);

  // S1 arbitration. The sweep owns S1 except in open cycles, and it also takes any open
  // cycle that nothing else wants.
  always_comb begin
    s1_op = S1_IDLE;
    if (!init_done_r) begin
      s1_op = S1_INIT;
    end else if (fence_busy && !fence_open) begin
      s1_op = (fence_schedule == FM_BLIND) ? S1_BLIND : fence_q_valid ? S1_FENCE_WR : S1_FENCE_RD;
    end else if (fill_state_r == FILL_WRITE) begin
      s1_op = S1_FILL_WR;
    end else if (fill_state_r == FILL_READ) begin
      s1_op = S1_FILL_RD;
    end else if (repair_busy) begin
      s1_op = S1_REPAIR;
    end else if (sweep_busy && !sweep_open) begin
      s1_op = sweep_q_valid ? S1_SWEEP_WR : S1_SWEEP_RD;
    end else if (probe_go) begin
      s1_op = S1_PROBE;
    end else if (fence_busy) begin
      s1_op = (fence_schedule == FM_BLIND) ? S1_BLIND : fence_q_valid ? S1_FENCE_WR : S1_FENCE_RD;
    end else if (sweep_busy) begin
      s1_op = sweep_q_valid ? S1_SWEEP_WR : S1_SWEEP_RD;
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
        wr_addr  = {2{fence_blind_set}};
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
        wr_addr  = {2{sweep_q_set}};
        wr_mask  = sweep_q_mask;
      end
      S1_SWEEP_RD: begin
        rd_valid = 1'b1;
        rd_kind = RD_SWEEP;
        rd_addr = {2{sweep_rd_set}};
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
        wr_addr  = {2{repair_set}};
        wr_mask  = WAYS'(1) << repair_way;
        wr_word  = repair_word;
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

  // Check bits of the valid bit alone, a constant
  ist_ecc_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(WORD_CHECK_W)
  ) u_valid_enc (
      .i_data ({1'b1, (WORD_W - 1)'(0)}),
      .o_check(valid_column)
  );

  // A fill whose slot died after it entered is written as an invalid word. The code is
  // linear, so clearing the valid bit only flips its own column of check bits, and the
  // slot check reaches neither the write mask nor the repair and hazard logic behind it.
  assign fill_dead = (s1_op == S1_FILL_WR) && !fill_alive;
  assign inj_take = (s1_op == S1_FILL_WR) && fill_write && fill_alive && i_inj.armed &&
      (i_inj.inst == i_slice_id);
  assign inj_flip = (CODE_W'(1) << i_inj.bit0) | (i_inj.two ? (CODE_W'(1) << i_inj.bit1) : '0);
  assign wr_code = {wr_check, wr_word} ^ (inj_take ? inj_flip : '0) ^
      (fill_dead ? {valid_column, 1'b1, (WORD_W - 1)'(0)} : '0);
  assign wr_zero = (s1_op == S1_FILL_WR) ? fill_kill_r : '0;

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
      .NUM_SETS(NUM_SETS),
      .IDX_W(IDX_W),
      .SLOTS(SLOTS)
  ) u_lookup (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slice_id(i_slice_id),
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
      .i_fence_op(fence_op),
      .i_slot_view(i_slot_view),
      .i_sweep_slots(sweep_mask),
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
      !(fence_hold && !fence_active);
  assign fill_accept = i_fill_valid && o_fill_ready;
  assign o_fill_busy = (fill_state_r != FILL_IDLE) || fill_accept;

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

  // A guest fill takes its VMID's live slot as it enters, and its word is valid only if
  // that slot is still live and maps the VMID when the word is written. A fill for a
  // VMID without a live slot is dropped.
  assign fill_find = ist_slot_find(i_slot_view, i_fill.vmid);
  assign fill_alive = !SLOTS || (fill_r.stage == STG_S) || ist_slot_alive(
      i_slot_view, fill_r.slot, fill_r.vmid
  );
  assign fill_write = fill_placed_r && !(SLOTS && (fill_r.stage != STG_S) && fill_unmapped_r);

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

  // Fence engine
  assign fill_wr = s1_op == S1_FILL_WR;

  ist_slice_fence #(
      .NUM_SETS(NUM_SETS),
      .IDX_W(IDX_W)
  ) u_fence (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_fence_start(i_fence_start),
      .i_fence_op(i_fence_op),
      .o_fence_done(o_fence_done),
      .i_init_done(init_done_r),
      .i_fill_idle(fill_state_r == FILL_IDLE),
      .i_s1_op(s1_op),
      .i_fill_wr(fill_wr),
      .i_wr_addr(wr_addr),
      .i_wr_mask(wr_mask),
      .i_fence_wr_valid(fence_wr_valid),
      .i_fence_wr_addr(fence_wr_addr),
      .i_fence_wr_mask(fence_wr_mask),
      .i_fence_rd_busy(fence_rd_busy),
      .i_err_way(err_way),
      .i_err_set(err_set),
      .o_err_fenced(err_fenced),
      .o_hold(fence_hold),
      .o_active(fence_active),
      .o_mode(fence_schedule),
      .o_blind_set(fence_blind_set),
      .o_op(fence_op),
      .o_busy(fence_busy),
      .o_open(fence_open),
      .o_rd_addr(fence_rd_addr),
      .o_q_valid(fence_q_valid),
      .o_q_addr(fence_q_addr),
      .o_q_mask(fence_q_mask),
      .o_seen_count(seen_count)
  );

  // Probe as read, with the older of the giant array's count and ours
  always_comb begin
    rd_probe = i_probe;
    if (!ist_seen_older(i_probe.seen.count, seen_count)) rd_probe.seen.count = seen_count;
  end

  // Slot sweep
  ist_slice_sweep #(
      .NUM_SETS(NUM_SETS),
      .IDX_W(IDX_W),
      .SLOTS(SLOTS)
  ) u_sweep (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sweep_pending(i_sweep_pending),
      .o_sweep_done(o_sweep_done),
      .o_sweep_mask(sweep_mask),
      .i_init_done(init_done_r),
      .i_s1_op(s1_op),
      .i_fill_wr(fill_wr),
      .i_wr_addr(wr_addr),
      .i_wr_mask(wr_mask),
      .i_sweep_wr_valid(sweep_wr_valid),
      .i_sweep_wr_set(fence_wr_addr[0]),
      .i_sweep_wr_mask(sweep_wr_mask),
      .i_sweep_rd_busy(sweep_rd_busy),
      .o_busy(sweep_busy),
      .o_open(sweep_open),
      .o_rd_set(sweep_rd_set),
      .o_q_valid(sweep_q_valid),
      .o_q_set(sweep_q_set),
      .o_q_mask(sweep_q_mask)
  );

  assign o_sweep_mask = sweep_mask;

  // Scrub and drop slots
  ist_slice_repair #(
      .NUM_SETS(NUM_SETS),
      .IDX_W(IDX_W)
  ) u_repair (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_err_valid(err_valid),
      .i_err_repair(err_repair),
      .i_err_way(err_way),
      .i_err_set(err_set),
      .i_err_corrected(err_corrected),
      .i_err_stuck(err_stuck),
      .i_err_word(err_word),
      .i_err_fenced(err_fenced),
      .o_report(report),
      .i_wr_valid(wr_valid),
      .i_wr_addr(wr_addr),
      .i_wr_mask(wr_mask),
      .o_busy(repair_busy),
      .o_set(repair_set),
      .o_way(repair_way),
      .o_word(repair_word)
  );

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
      err_r.inst        <= i_slice_id;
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
  a_slice_id_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_slice_id));
  a_fill_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_state_r != FILL_IDLE |-> o_fill_busy);
  a_fill_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_accept |-> i_fill.size inside {SZ_4K, SZ_64K, SZ_2M});
  a_sweep_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_busy && !fence_open |-> s1_op inside {S1_BLIND, S1_FENCE_WR, S1_FENCE_RD});
  a_no_fill_before_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_accept |-> !(fence_hold && !fence_active));
  a_res_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_credit_r <= CREDIT_W'(OUT_DEPTH));
  a_miss_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_credit_r <= CREDIT_W'(OUT_DEPTH));
  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_push |-> res_push_ready);
  a_miss_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_push |-> miss_push_ready);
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
      (s1_op == S1_FILL_WR) && wr_mask[fill_way_r] && !wr_zero[fill_way_r] && wr_code[WORD_W-1] && SLOTS &&
      (wr_word.stage != STG_S) |->
      ist_slot_alive(
      i_slot_view, wr_word.slot, wr_word.vmid
  ));

endmodule
