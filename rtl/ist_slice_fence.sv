// Fence engine of a slice. An address fence reads its two sets once, a blind fence
// writes every set invalid, and any other first-stage fence reads every set and writes
// back the words that S3 finds covered, through a short write queue. A guest fence
// finishes in the next cycle without touching the array. The engine owns seven S1
// cycles in eight while it runs, and it counts the broadcasts that the slice has finished.
module ist_slice_fence
  import ist_pkg::*;
  import ist_slice_pkg::*;
#(
    parameter int NUM_SETS = 256,
    parameter int IDX_W = $clog2(NUM_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fence from ist_shoot
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    // Slice state
    input logic          i_init_done,
    input logic          i_fill_idle,
    input ist_slice_s1_e i_s1_op,

    // Fill write in the current cycle
    input logic                       i_fill_wr,
    input logic [     1:0][IDX_W-1:0] i_wr_addr,
    input logic [WAYS-1:0]            i_wr_mask,

    // Fence outcome of S3
    input logic                       i_fence_wr_valid,
    input logic [     1:0][IDX_W-1:0] i_fence_wr_addr,
    input logic [WAYS-1:0]            i_fence_wr_mask,
    input logic                       i_fence_rd_busy,

    // Error that S3 reports
    input  logic [WAY_W-1:0] i_err_way,
    input  logic [IDX_W-1:0] i_err_set,
    output logic             o_err_fenced,

    // Fence state
    output logic                                    o_hold,
    output logic                                    o_active,
    output ist_slice_fence_e                        o_mode,
    output logic             [IDX_W-1:0]            o_blind_set,
    output ist_fence_op_t                           o_op,
    output logic                                    o_busy,
    output logic                                    o_open,
    output logic             [      1:0][IDX_W-1:0] o_rd_addr,

    // Queued write
    output logic                       o_q_valid,
    output logic [     1:0][IDX_W-1:0] o_q_addr,
    output logic [WAYS-1:0]            o_q_mask,

    // Broadcast count
    output logic [SEEN_W-1:0] o_seen_count
);

  localparam int CNT_W = IDX_W + 1;
  localparam int FENCE_Q_DEPTH = 4;
  localparam int FENCE_Q_PTR_W = $clog2(FENCE_Q_DEPTH);
  localparam int FENCE_Q_CNT_W = $clog2(FENCE_Q_DEPTH + 1);
  // Sweep cycles between two open cycles. Fences queue behind each other in ist_shoot,
  // so we keep the sweep close to its quiet length and give probes one cycle in eight.
  localparam int SWEEP_RUN = 7;
  localparam int TURN_W = 3;

  // Fence
  logic                                            fence_hold_r;
  logic                                            fence_active_r;
  logic                                            fence_done_r;
  ist_slice_fence_e                                fence_mode_r;
  logic             [        CNT_W-1:0]            fence_idx_r;
  ist_fence_op_t                                   fence_op_r;
  logic                                            fence_enter;
  logic                                            fence_finish;
  logic             [        CNT_W-1:0]            fence_limit;
  ist_slice_fence_e                                fence_mode;
  logic             [              1:0][SET_W-1:0] fence_sets;
  logic             [              1:0][IDX_W-1:0] fence_rd_addr;
  logic                                            fence_busy;
  logic                                            fence_open;
  logic             [       TURN_W-1:0]            fence_turn_r;
  logic                                            guest_fence;

  // Fence write queue
  logic             [              1:0][IDX_W-1:0] fence_q_addr_r  [FENCE_Q_DEPTH];
  logic             [         WAYS-1:0]            fence_q_mask_r  [FENCE_Q_DEPTH];
  logic             [FENCE_Q_PTR_W-1:0]            fence_q_head_r;
  logic             [FENCE_Q_PTR_W-1:0]            fence_q_tail_r;
  logic             [FENCE_Q_CNT_W-1:0]            fence_q_count_r;
  logic                                            fence_q_valid;
  logic                                            fence_q_pop;
  logic             [         WAYS-1:0]            fence_q_spare   [FENCE_Q_DEPTH];
  logic             [FENCE_Q_DEPTH-1:0]            fence_q_live;
  logic                                            err_fenced;

  // Broadcast count
  logic             [       SEEN_W-1:0]            seen_count_r;

  // Set indices
  assign fence_sets = ist_slice_sets(fence_op_r.vpn);

  for (genvar g = 0; g < 2; g++) begin : g_group_addr
    assign fence_rd_addr[g] = (fence_mode_r == FM_ADDR) ? IDX_W'(fence_sets[g]) : fence_idx_r[IDX_W-1:0];
  end

  // Share of S1
  assign fence_limit = (fence_mode_r == FM_ADDR) ? CNT_W'(1) : CNT_W'(NUM_SETS);
  assign fence_busy  = fence_active_r && (fence_q_valid || (fence_idx_r != fence_limit));
  assign fence_open  = !fence_busy || (fence_turn_r == '0);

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

  // Fence
  assign guest_fence = ist_fence_by_slot(i_fence_op);
  assign fence_mode = (fence_op_r.has_addr && (fence_op_r.kind == FK_VMA)) ? FM_ADDR :
      (!fence_op_r.has_addr && !fence_op_r.has_asid) ? FM_BLIND : FM_SWEEP;
  // A fence enters S1 once no fill sits between its read and its write. Fills are held
  // from the start pulse to the entry so that this wait always ends. Fills taken after
  // the start come from walks that phase 1 left unmarked, so they may pass the sweep.
  assign fence_enter = fence_hold_r && !fence_active_r && i_init_done && i_fill_idle;
  assign fence_finish = fence_active_r && (fence_idx_r == fence_limit) && !i_fence_rd_busy &&
      !fence_q_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_hold_r   <= 1'b0;
      fence_active_r <= 1'b0;
      fence_done_r   <= 1'b0;
      fence_idx_r    <= '0;
      fence_mode_r   <= FM_ADDR;
    end else begin
      // A guest fence reads nothing here. In the full build its slot retirement kills the
      // words of the slot at once, and the native build keeps no guest words.
      fence_done_r <= fence_finish || (i_fence_start && guest_fence);
      if (i_fence_start && !guest_fence) fence_hold_r <= 1'b1;
      else if (fence_finish) fence_hold_r <= 1'b0;
      if (fence_enter) begin
        fence_active_r <= 1'b1;
        fence_mode_r   <= fence_mode;
        fence_idx_r    <= '0;
      end else if (fence_finish) begin
        fence_active_r <= 1'b0;
      end else if ((i_s1_op == S1_BLIND) || (i_s1_op == S1_FENCE_RD)) begin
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
    end else if ((fence_finish && fence_op_r.broadcast) || (i_fence_start && guest_fence && i_fence_op.broadcast)) begin
      seen_count_r <= seen_count_r + 1'b1;
    end
  end

  // Fence write queue. A fill written to a queued way after the sweep read it holds a
  // newer word, so the way is taken out of the queued write. Scrubs and drops leave the
  // mask alone because they rewrite the word that the sweep judged, or clear it.
  assign fence_q_valid = fence_q_count_r != '0;
  assign fence_q_pop   = i_s1_op == S1_FENCE_WR;

  always_comb begin
    for (int i = 0; i < FENCE_Q_DEPTH; i++) begin
      fence_q_live[i] = FENCE_Q_CNT_W'(FENCE_Q_PTR_W'(i) - fence_q_head_r) < fence_q_count_r;
      for (int w = 0; w < WAYS; w++) begin
        fence_q_spare[i][w] = i_fill_wr && i_wr_mask[w] &&
            (i_wr_addr[w/GROUP_WAYS] == fence_q_addr_r[i][w/GROUP_WAYS]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_q_head_r  <= '0;
      fence_q_tail_r  <= '0;
      fence_q_count_r <= '0;
    end else begin
      if (i_fence_wr_valid) fence_q_tail_r <= fence_q_tail_r + 1'b1;
      if (fence_q_pop) fence_q_head_r <= fence_q_head_r + 1'b1;
      fence_q_count_r <= fence_q_count_r + FENCE_Q_CNT_W'(i_fence_wr_valid) - FENCE_Q_CNT_W'(fence_q_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < FENCE_Q_DEPTH; i++) begin
      fence_q_mask_r[i] <= fence_q_mask_r[i] & ~fence_q_spare[i];
    end
    if (i_fence_wr_valid) begin
      fence_q_addr_r[fence_q_tail_r] <= i_fence_wr_addr;
      fence_q_mask_r[fence_q_tail_r] <= i_fence_wr_mask;
    end
  end

  // A probe error on a word with a queued fence write is left to that write
  always_comb begin
    err_fenced = 1'b0;
    for (int i = 0; i < FENCE_Q_DEPTH; i++) begin
      if (fence_q_live[i] && fence_q_mask_r[i][i_err_way] &&
          (fence_q_addr_r[i][i_err_way[WAY_W-1]] == i_err_set)) begin
        err_fenced = 1'b1;
      end
    end
  end

  // Outputs
  assign o_fence_done = fence_done_r;
  assign o_err_fenced = err_fenced;
  assign o_hold = fence_hold_r;
  assign o_active = fence_active_r;
  assign o_mode = fence_mode_r;
  assign o_blind_set = fence_idx_r[IDX_W-1:0];
  assign o_op = fence_op_r;
  assign o_busy = fence_busy;
  assign o_open = fence_open;
  assign o_rd_addr = fence_rd_addr;
  assign o_q_valid = fence_q_valid;
  assign o_q_addr = fence_q_addr_r[fence_q_head_r];
  assign o_q_mask = fence_q_mask_r[fence_q_head_r];
  assign o_seen_count = seen_count_r;

  // Checks
  a_seen_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && (seen_count_r != $past(seen_count_r)) |-> fence_done_r);
  a_seen_no_write_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_done_r && !fence_hold_r |-> !(i_s1_op inside {S1_BLIND, S1_FENCE_WR, S1_FENCE_RD}));
  a_open_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_busy && (fence_turn_r == TURN_W'(1)) |=> fence_open);
  a_fence_enters_without_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_enter |-> i_fill_idle);
  a_one_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_start |-> !fence_hold_r);
  a_fence_q_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fence_q_count_r) < FENCE_Q_DEPTH);
  a_fence_q_in_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_q_valid |-> fence_active_r);

endmodule
