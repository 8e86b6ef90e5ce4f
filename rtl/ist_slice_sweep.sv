// Slot sweep of a slice. A pass reads every set and invalidates the guest words of the
// slots that were retired when it started. Writes wait in a short queue, and a read is
// issued only with room in it for every read in flight. The sweep takes every fourth S1
// cycle from probes, and any cycle left idle.
module ist_slice_sweep
  import ist_pkg::*;
  import ist_slice_pkg::*;
#(
    parameter int NUM_SETS = 256,
    parameter int IDX_W = $clog2(NUM_SETS),
    parameter bit SLOTS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // VMID slots
    input  logic [NUM_VMID_SLOTS-1:0] i_sweep_pending,
    output logic                      o_sweep_done,
    output logic [NUM_VMID_SLOTS-1:0] o_sweep_mask,

    // Slice state
    input logic          i_init_done,
    input ist_slice_s1_e i_s1_op,

    // Fill write in the current cycle
    input logic                       i_fill_wr,
    input logic [     1:0][IDX_W-1:0] i_wr_addr,
    input logic [WAYS-1:0]            i_wr_mask,

    // Sweep outcome of S3
    input logic             i_sweep_wr_valid,
    input logic [IDX_W-1:0] i_sweep_wr_set,
    input logic [ WAYS-1:0] i_sweep_wr_mask,
    input logic             i_sweep_rd_busy,

    // Sweep state
    output logic             o_busy,
    output logic             o_open,
    output logic [IDX_W-1:0] o_rd_set,

    // Queued write
    output logic             o_q_valid,
    output logic [IDX_W-1:0] o_q_set,
    output logic [ WAYS-1:0] o_q_mask
);

  localparam int CNT_W = IDX_W + 1;
  localparam int SLOT_SWEEP_GAP = 3;
  localparam int SWEEP_Q_DEPTH = 4;
  localparam int SWEEP_Q_PTR_W = $clog2(SWEEP_Q_DEPTH);
  localparam int SWEEP_Q_CNT_W = $clog2(SWEEP_Q_DEPTH + 1);

  logic                      sweep_active_r;
  logic                      sweep_done_r;
  logic [         CNT_W-1:0] sweep_idx_r;
  logic [NUM_VMID_SLOTS-1:0] sweep_mask_r;
  logic [               1:0] sweep_turn_r;
  logic                      sweep_in_s2_r;
  logic                      sweep_in_s3_r;
  logic                      sweep_start;
  logic                      sweep_finish;
  logic                      sweep_room;
  logic                      sweep_want_rd;
  logic                      sweep_busy;
  logic                      sweep_open;
  logic [         IDX_W-1:0] sweep_q_set_r   [SWEEP_Q_DEPTH];
  logic [          WAYS-1:0] sweep_q_mask_r  [SWEEP_Q_DEPTH];
  logic [ SWEEP_Q_PTR_W-1:0] sweep_q_head_r;
  logic [ SWEEP_Q_PTR_W-1:0] sweep_q_tail_r;
  logic [ SWEEP_Q_CNT_W-1:0] sweep_q_count_r;
  logic                      sweep_q_valid;
  logic                      sweep_q_pop;

  // Pass and share of S1
  assign sweep_q_valid = sweep_q_count_r != '0;
  assign sweep_q_pop = i_s1_op == S1_SWEEP_WR;
  assign sweep_room = 32'(sweep_q_count_r) + 32'(sweep_in_s2_r) + 32'(sweep_in_s3_r) < SWEEP_Q_DEPTH;
  assign sweep_want_rd = sweep_active_r && (sweep_idx_r != CNT_W'(NUM_SETS)) && sweep_room;
  assign sweep_busy = sweep_q_valid || sweep_want_rd;
  assign sweep_open = !sweep_busy || (sweep_turn_r != '0);
  assign sweep_start = SLOTS && i_init_done && !sweep_active_r && !sweep_done_r && (i_sweep_pending != '0);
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
      sweep_done_r  <= sweep_finish;
      sweep_in_s2_r <= i_s1_op == S1_SWEEP_RD;
      sweep_in_s3_r <= sweep_in_s2_r;
      if (sweep_start) begin
        sweep_active_r <= 1'b1;
        sweep_idx_r <= '0;
        sweep_mask_r <= i_sweep_pending;
      end else if (sweep_finish) begin
        sweep_active_r <= 1'b0;
      end else if (i_s1_op == S1_SWEEP_RD) begin
        sweep_idx_r <= sweep_idx_r + 1'b1;
      end
      if (!sweep_busy) sweep_turn_r <= '0;
      else if (sweep_turn_r == '0) sweep_turn_r <= 2'(SLOT_SWEEP_GAP);
      else sweep_turn_r <= sweep_turn_r - 1'b1;
    end
  end

  // Write queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_q_head_r  <= '0;
      sweep_q_tail_r  <= '0;
      sweep_q_count_r <= '0;
    end else begin
      if (i_sweep_wr_valid) sweep_q_tail_r <= sweep_q_tail_r + 1'b1;
      if (sweep_q_pop) sweep_q_head_r <= sweep_q_head_r + 1'b1;
      sweep_q_count_r <= sweep_q_count_r + SWEEP_Q_CNT_W'(i_sweep_wr_valid) - SWEEP_Q_CNT_W'(sweep_q_pop);
    end
  end

  // A fill written to a queued way after the sweep read it holds a live word
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SWEEP_Q_DEPTH; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_fill_wr && i_wr_mask[w] && (i_wr_addr[w/GROUP_WAYS] == sweep_q_set_r[i]))
          sweep_q_mask_r[i][w] <= 1'b0;
      end
    end
    if (i_sweep_wr_valid) begin
      sweep_q_set_r[sweep_q_tail_r]  <= i_sweep_wr_set;
      sweep_q_mask_r[sweep_q_tail_r] <= i_sweep_wr_mask;
    end
  end

  // Outputs
  assign o_sweep_done = sweep_done_r;
  assign o_sweep_mask = sweep_mask_r;
  assign o_busy = sweep_busy;
  assign o_open = sweep_open;
  assign o_rd_set = sweep_idx_r[IDX_W-1:0];
  assign o_q_valid = sweep_q_valid;
  assign o_q_set = sweep_q_set_r[sweep_q_head_r];
  assign o_q_mask = sweep_q_mask_r[sweep_q_head_r];

  // Checks
  a_sweep_q_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_wr_valid |-> 32'(sweep_q_count_r) < SWEEP_Q_DEPTH);
  a_sweep_read_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_s1_op == S1_SWEEP_RD) |-> sweep_want_rd);
  a_sweep_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_active_r && !$past(
      sweep_start
  ) |-> $stable(
      sweep_mask_r
  ));
  a_sweep_reads_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_rd_busy == (sweep_in_s2_r || sweep_in_s3_r));

  if (!SLOTS) begin : g_no_slot_check
    a_no_sweep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !sweep_active_r && (sweep_q_count_r == '0));
  end

endmodule
