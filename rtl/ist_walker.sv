// Walker pool.
// Slice misses land in a requester table with one slot per port miss-queue entry, where
// they merge into a walk for the same page or wait for one of the walk contexts. The
// contexts share one step pipeline toward the walk caches, PMP and memory, fill the
// slices with the normalised leaf, and answer every merged requester on its own terms.
// In the full build a V=1 walk runs the VS stage, the G stage, or both nested, and a walk
// sets A and D in memory with AtomicCompare where ADUE allows it.
module ist_walker
  import ist_pkg::*;
  import ist_walker_pkg::*;
#(
    parameter int NUM_PORTS = ist_cfg_pkg::NUM_CORES,
    parameter int NUM_SLICES = ist_cfg_pkg::NUM_SLICES,
    parameter int MISSQ_ENTRIES = ist_cfg_pkg::MISSQ_ENTRIES,
    parameter int NUM_WALKERS = ist_cfg_pkg::NUM_WALKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_global_mode,

    // Slice misses
    input  logic       i_miss_valid[NUM_SLICES],
    input  ist_probe_t i_miss      [NUM_SLICES],
    output logic       o_miss_ready[NUM_SLICES],

    // Port contexts
    output logic     [MQ_W-1:0] o_ctx_mq,
    input  ist_ctx_t            i_ctx   [NUM_PORTS],

    // Answers and fills
    output logic        o_res_valid,
    output ist_result_t o_res,
    input  logic        i_res_ready,
    output logic        o_fill_valid,
    output ist_entry_t  o_fill,
    input  logic        i_fill_ready,
    input  logic        i_fill_idle,

    // Walk cache
    output logic           o_wc_lookup_valid,
    output ist_wc_lookup_t o_wc_lookup,
    input  logic           i_wc_result_valid,
    input  ist_wc_result_t i_wc_result,
    output logic           o_wc_fill_valid,
    output ist_wc_fill_t   o_wc_fill,

    // G-stage non-leaf and GPA-to-HPA caches (full build)
    output logic            o_wcg_lookup_valid,
    output ist_wcg_lookup_t o_wcg_lookup,
    input  logic            i_wcg_result_valid,
    input  ist_wc_result_t  i_wcg_result,
    input  logic            i_gpa_result_valid,
    input  ist_gpa_result_t i_gpa_result,
    output logic            o_wcg_fill_valid,
    output ist_wcg_fill_t   o_wcg_fill,
    output logic            o_gpa_fill_valid,
    output ist_gpa_fill_t   o_gpa_fill,

    // PMP
    output logic         o_pmp_req_valid,
    output ist_pmp_req_t o_pmp_req,
    input  logic         i_pmp_rsp_valid,
    input  ist_pmp_rsp_t i_pmp_rsp,

    // Memory
    output logic                           o_mem_rd_valid,
    output ist_mem_rd_t                    o_mem_rd,
    input  logic                           i_mem_rd_ready,
    output logic                           o_mem_amo_valid,
    output ist_mem_amo_t                   o_mem_amo,
    input  logic                           i_mem_amo_ready,
    input  logic                           i_mem_rsp_valid,
    input  ist_mem_rsp_t                   i_mem_rsp,
    input  logic         [NUM_WALKERS-1:0] i_mem_busy,

    // Fences
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    // Watchdog
    output logic [NUM_WALKERS-1:0] o_walk_active,
    output logic [NUM_WALKERS-1:0] o_walk_restart,
    input  logic [NUM_WALKERS-1:0] i_watchdog_expire
);

  logic                               start_valid;
  logic             [     WALK_W-1:0] start_walk;
  ist_walk_start_t                    start;
  ist_walk_key_t                      walk_key        [NUM_WALKERS];
  ist_req_attr_t                      walk_own        [NUM_WALKERS];
  logic             [NUM_WALKERS-1:0] walk_live;
  logic             [NUM_WALKERS-1:0] walk_open;
  logic             [NUM_WALKERS-1:0] walk_decided;
  logic             [NUM_WALKERS-1:0] walk_answerable;
  logic             [NUM_WALKERS-1:0] walk_kill;
  logic             [NUM_WALKERS-1:0] walk_end;
  logic             [NUM_WALKERS-1:0] walk_free;
  logic             [NUM_WALKERS-1:0] walk_release;
  ist_walk_answer_t                   walk_answer     [NUM_WALKERS];
  logic             [NUM_WALKERS-1:0] merged_any;
  logic             [     SEEN_W-1:0] seen_count;

  ist_walker_req #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLICES(NUM_SLICES),
      .MISSQ_ENTRIES(MISSQ_ENTRIES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_req (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_global_mode(i_global_mode),
      .i_miss_valid(i_miss_valid),
      .i_miss(i_miss),
      .o_miss_ready(o_miss_ready),
      .o_ctx_mq(o_ctx_mq),
      .i_ctx(i_ctx),
      .o_start_valid(start_valid),
      .o_start_walk(start_walk),
      .o_start(start),
      .i_walk_key(walk_key),
      .i_walk_own(walk_own),
      .i_walk_live(walk_live),
      .i_walk_open(walk_open),
      .i_walk_decided(walk_decided),
      .i_walk_answerable(walk_answerable),
      .i_walk_kill(walk_kill),
      .i_walk_end(walk_end),
      .i_walk_free(walk_free),
      .i_walk_release(walk_release),
      .i_walk_answer(walk_answer),
      .o_merged_any(merged_any),
      .i_fence_start(i_fence_start),
      .i_seen_count(seen_count),
      .o_res_valid(o_res_valid),
      .o_res(o_res),
      .i_res_ready(i_res_ready)
  );

  ist_walker_step #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_step (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start_valid(start_valid),
      .i_start_walk(start_walk),
      .i_start(start),
      .i_merged_any(merged_any),
      .o_walk_key(walk_key),
      .o_walk_own(walk_own),
      .o_walk_live(walk_live),
      .o_walk_open(walk_open),
      .o_walk_decided(walk_decided),
      .o_walk_answerable(walk_answerable),
      .o_walk_kill(walk_kill),
      .o_walk_end(walk_end),
      .o_walk_free(walk_free),
      .o_walk_release(walk_release),
      .o_walk_answer(walk_answer),
      .o_fill_valid(o_fill_valid),
      .o_fill(o_fill),
      .i_fill_ready(i_fill_ready),
      .i_fill_idle(i_fill_idle),
      .o_wc_lookup_valid(o_wc_lookup_valid),
      .o_wc_lookup(o_wc_lookup),
      .i_wc_result_valid(i_wc_result_valid),
      .i_wc_result(i_wc_result),
      .o_wc_fill_valid(o_wc_fill_valid),
      .o_wc_fill(o_wc_fill),
      .o_wcg_lookup_valid(o_wcg_lookup_valid),
      .o_wcg_lookup(o_wcg_lookup),
      .i_wcg_result_valid(i_wcg_result_valid),
      .i_wcg_result(i_wcg_result),
      .i_gpa_result_valid(i_gpa_result_valid),
      .i_gpa_result(i_gpa_result),
      .o_wcg_fill_valid(o_wcg_fill_valid),
      .o_wcg_fill(o_wcg_fill),
      .o_gpa_fill_valid(o_gpa_fill_valid),
      .o_gpa_fill(o_gpa_fill),
      .o_pmp_req_valid(o_pmp_req_valid),
      .o_pmp_req(o_pmp_req),
      .i_pmp_rsp_valid(i_pmp_rsp_valid),
      .i_pmp_rsp(i_pmp_rsp),
      .o_mem_rd_valid(o_mem_rd_valid),
      .o_mem_rd(o_mem_rd),
      .i_mem_rd_ready(i_mem_rd_ready),
      .o_mem_amo_valid(o_mem_amo_valid),
      .o_mem_amo(o_mem_amo),
      .i_mem_amo_ready(i_mem_amo_ready),
      .i_mem_rsp_valid(i_mem_rsp_valid),
      .i_mem_rsp(i_mem_rsp),
      .i_mem_busy(i_mem_busy),
      .i_fence_start(i_fence_start),
      .i_fence_op(i_fence_op),
      .o_fence_done(o_fence_done),
      .o_seen_count(seen_count),
      .o_walk_active(o_walk_active),
      .o_walk_restart(o_walk_restart),
      .i_watchdog_expire(i_watchdog_expire)
  );

  // Assertions
  a_no_amo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ist_cfg_pkg::FULL_BUILD || !o_mem_amo_valid);
  a_res_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid |-> (32'(o_res.port) < NUM_PORTS) && (32'(o_res.mq) < MISSQ_ENTRIES));

endmodule
