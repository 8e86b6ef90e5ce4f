// Isiolo-TLB top level.
// Eight core ports miss into a router that spreads probes over the slices. Slice misses
// go to the walker pool, which reads page tables through ist_mem and fills the slices
// back through the router. ist_shoot orders fences across every structure, and ist_ras
// and ist_regs give software the error logs, injection and configuration.
module ist_top
  import ist_pkg::*;
#(
    parameter int NUM_CORES = ist_cfg_pkg::NUM_CORES,
    parameter int NUM_SLICES = ist_cfg_pkg::NUM_SLICES,
    parameter int ITLB_ENTRIES = ist_cfg_pkg::ITLB_ENTRIES,
    parameter int DTLB_ENTRIES = ist_cfg_pkg::DTLB_ENTRIES,
    parameter int MISSQ_ENTRIES = ist_cfg_pkg::MISSQ_ENTRIES,
    parameter int GIANT_ENTRIES = ist_cfg_pkg::GIANT_ENTRIES,
    parameter int SLICE_SETS = ist_cfg_pkg::SLICE_SETS,
    parameter int NUM_WALKERS = ist_cfg_pkg::NUM_WALKERS,
    parameter int WC_S1_ENTRIES = ist_cfg_pkg::WC_S1_ENTRIES,
    parameter int WC_G_ENTRIES = ist_cfg_pkg::WC_G_ENTRIES,
    parameter int WC_GPA_ENTRIES = ist_cfg_pkg::WC_GPA_ENTRIES,
    parameter int PMP_ENTRIES = ist_cfg_pkg::PMP_ENTRIES,
    parameter int IOMMU_QUEUE = ist_cfg_pkg::IOMMU_QUEUE
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core translation channel
    input  logic          i_core_req_valid[NUM_CORES],
    output logic          o_core_req_ready[NUM_CORES],
    input  ist_core_req_t i_core_req      [NUM_CORES],
    output logic          o_core_rsp_valid[NUM_CORES],
    output ist_core_rsp_t o_core_rsp      [NUM_CORES],
    output logic          o_core_init     [NUM_CORES],

    // Core fence channel
    input  logic            i_core_fence_valid[NUM_CORES],
    output logic            o_core_fence_ready[NUM_CORES],
    input  ist_core_fence_t i_core_fence      [NUM_CORES],
    output logic            o_core_fence_done [NUM_CORES],

    // Core PMP channel
    output logic        o_core_pmp_resync  [NUM_CORES],
    input  logic        i_core_pmp_wr_valid[NUM_CORES],
    input  ist_pmp_wr_t i_core_pmp_wr      [NUM_CORES],
    input  logic        i_core_pmp_done    [NUM_CORES],

    // AXI4 master
    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [    PA_W-1:0] o_axi_awaddr,
    output logic [         7:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic                o_axi_awlock,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic [         5:0] o_axi_awatop,
    output logic                o_axi_wvalid,
    input  logic                i_axi_wready,
    output logic [        63:0] o_axi_wdata,
    output logic [         7:0] o_axi_wstrb,
    output logic                o_axi_wlast,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [    PA_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic                o_axi_arlock,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [        63:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // IOMMU invalidation channel
    input  logic                  i_iommu_rst_n,
    input  logic                  i_iommu_req_valid,
    output logic                  o_iommu_req_ready,
    input  ist_iommu_req_t        i_iommu_req,
    output logic                  o_iommu_cpl_valid,
    output logic [IOMMU_ID_W-1:0] o_iommu_cpl_id,
    output ist_iommu_status_e     o_iommu_cpl_status,
    output logic                  o_iommu_init,

    // Interrupts
    output logic o_irq_ras,
    output logic o_irq_shoot
);

  localparam int NUM_ERR_SRC = 2 * NUM_CORES + NUM_SLICES + 4;
  localparam int ERR_GIANT = 2 * NUM_CORES;
  localparam int ERR_SLICE0 = 2 * NUM_CORES + 1;
  localparam int ERR_WC = 2 * NUM_CORES + NUM_SLICES + 1;
  localparam int ERR_WC_G = ERR_WC + 1;
  localparam int ERR_WC_GPA = ERR_WC + 2;

  // Configuration from the register file
  logic global_mode;
  logic ctrl_global_mode;
  ist_regs_pkg::ist_ras_cfg_t ras_cfg;
  ist_regs_pkg::ist_ras_stat_t ras_stat;
  ist_regs_pkg::ist_shoot_cfg_t shoot_cfg;
  ist_regs_pkg::ist_shoot_stat_t shoot_stat;

  // Port and router
  logic [NUM_SLICES-1:0] port_probe_req[NUM_CORES];
  ist_probe_t [NUM_SLICES-1:0] port_probe[NUM_CORES];
  logic [NUM_SLICES-1:0] port_probe_accept[NUM_CORES];
  logic port_res_valid[NUM_CORES];
  ist_result_t port_res[NUM_CORES];
  logic port_res_ready[NUM_CORES];

  // Router and slices
  logic slice_probe_valid[NUM_SLICES];
  ist_slice_probe_t slice_probe[NUM_SLICES];
  logic slice_probe_ready[NUM_SLICES];
  logic slice_res_valid[NUM_SLICES];
  ist_result_t slice_res[NUM_SLICES];
  logic slice_res_ready[NUM_SLICES];
  logic slice_giant_fix_valid[NUM_SLICES];
  ist_giant_fix_t slice_giant_fix[NUM_SLICES];
  logic slice_fill_valid[NUM_SLICES];
  ist_entry_t slice_fill[NUM_SLICES];
  logic slice_fill_ready[NUM_SLICES];
  logic slice_fill_busy[NUM_SLICES];
  logic [NUM_SLICES-1:0] slice_init_done;
  logic slices_ready;

  // Slices and walker pool
  logic slice_miss_valid[NUM_SLICES];
  ist_probe_t slice_miss[NUM_SLICES];
  logic slice_miss_ready[NUM_SLICES];

  // Walker pool
  logic [MQ_W-1:0] walk_ctx_mq;
  ist_ctx_t port_ctx[NUM_CORES];
  logic walk_res_valid;
  ist_result_t walk_res;
  logic walk_res_ready;
  logic walk_fill_valid;
  ist_entry_t walk_fill;
  logic walk_fill_ready;
  logic fill_idle;
  logic wc_lookup_valid;
  ist_wc_lookup_t wc_lookup;
  logic wc_result_valid;
  ist_wc_result_t wc_result;
  logic wc_fill_valid;
  ist_wc_fill_t wc_fill;
  logic wcg_lookup_valid;
  ist_wcg_lookup_t wcg_lookup;
  logic wcg_result_valid;
  ist_wc_result_t wcg_result;
  logic gpa_result_valid;
  ist_gpa_result_t gpa_result;
  logic wcg_fill_valid;
  ist_wcg_fill_t wcg_fill;
  logic gpa_fill_valid;
  ist_gpa_fill_t gpa_fill;
  logic pmp_req_valid;
  ist_pmp_req_t pmp_req;
  logic pmp_rsp_valid;
  ist_pmp_rsp_t pmp_rsp;
  logic mem_rd_valid;
  ist_mem_rd_t mem_rd;
  logic mem_rd_ready;
  logic mem_amo_valid;
  ist_mem_amo_t mem_amo;
  logic mem_amo_ready;
  logic mem_rsp_valid;
  ist_mem_rsp_t mem_rsp;
  logic [NUM_WALKERS-1:0] mem_busy;
  logic [NUM_WALKERS-1:0] walk_active;
  logic [NUM_WALKERS-1:0] walk_restart;
  logic [NUM_WALKERS-1:0] watchdog_expire;

  // Fences
  ist_fence_op_t fence_op;
  logic [NUM_CORES-1:0] core_fence_busy;
  logic walk_fence_start;
  logic walk_fence_done;
  logic wc_fence_done;
  logic array_fence_start;
  logic giant_fence_done;
  logic [NUM_SLICES-1:0] slice_fence_done;
  logic port_fence_start;
  ist_fence_op_t port_fence_op[NUM_CORES];
  logic [NUM_CORES-1:0] port_fence_done;

  // VMID slots
  ist_slot_view_t slot_view;
  logic [NUM_CORES-1:0] slot_req_valid;
  logic [NUM_CORES-1:0][VMID_W-1:0] slot_req_vmid;
  logic [NUM_CORES-1:0][NUM_VMID_SLOTS-1:0] slot_held;
  logic [NUM_CORES-1:0][NUM_VMID_SLOTS-1:0] slot_running;
  logic [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] sweep_pending;
  logic [NUM_SLICES-1:0] sweep_done;
  logic [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] sweep_mask;

  // Errors and injection
  ist_err_t err[NUM_ERR_SRC];
  ist_inj_t inj[NUM_ARRAYS];
  ist_retire_list_t retire[NUM_ARRAYS];
  logic [NUM_ERR_SRC-1:0] inj_taken_src;
  logic [NUM_ARRAYS-1:0] inj_taken;

  // Core ports
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_port
    ist_core_port #(
        .NUM_SLICES(NUM_SLICES),
        .ITLB_ENTRIES(ITLB_ENTRIES),
        .DTLB_ENTRIES(DTLB_ENTRIES),
        .MISSQ_ENTRIES(MISSQ_ENTRIES)
    ) u_port (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_port_id(PORT_W'(c)),
        .i_global_mode(global_mode),
        .i_slices_ready(slices_ready),
        .i_fence_busy(core_fence_busy[c]),
        .i_req_valid(i_core_req_valid[c]),
        .o_req_ready(o_core_req_ready[c]),
        .i_req(i_core_req[c]),
        .o_rsp_valid(o_core_rsp_valid[c]),
        .o_rsp(o_core_rsp[c]),
        .o_init(o_core_init[c]),
        .o_pmp_resync(o_core_pmp_resync[c]),
        .i_pmp_done(i_core_pmp_done[c]),
        .o_probe_req(port_probe_req[c]),
        .o_probe(port_probe[c]),
        .i_probe_accept(port_probe_accept[c]),
        .i_res_valid(port_res_valid[c]),
        .i_res(port_res[c]),
        .o_res_ready(port_res_ready[c]),
        .i_ctx_mq(walk_ctx_mq),
        .o_ctx(port_ctx[c]),
        .i_fence_start(port_fence_start),
        .i_fence_op(port_fence_op[c]),
        .o_fence_done(port_fence_done[c]),
        .o_itlb_err(err[c]),
        .o_dtlb_err(err[NUM_CORES+c]),
        .i_itlb_retire(retire[ARR_ITLB]),
        .i_dtlb_retire(retire[ARR_DTLB]),
        .i_itlb_inj(inj[ARR_ITLB]),
        .i_dtlb_inj(inj[ARR_DTLB]),
        .o_itlb_inj_taken(inj_taken_src[c]),
        .o_dtlb_inj_taken(inj_taken_src[NUM_CORES+c]),
        .i_slot_view(slot_view),
        .o_slot_req_valid(slot_req_valid[c]),
        .o_slot_req_vmid(slot_req_vmid[c]),
        .o_slot_held(slot_held[c]),
        .o_slot_running(slot_running[c])
    );
  end

  // Router, giant array and response crossbar
  ist_router #(
      .NUM_PORTS(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .GIANT_ENTRIES(GIANT_ENTRIES)
  ) u_router (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_global_mode(global_mode),
      .i_ctrl_global_mode(ctrl_global_mode),
      .i_port_probe_req(port_probe_req),
      .i_port_probe(port_probe),
      .o_port_accept(port_probe_accept),
      .o_port_res_valid(port_res_valid),
      .o_port_res(port_res),
      .i_port_res_ready(port_res_ready),
      .o_slice_probe_valid(slice_probe_valid),
      .o_slice_probe(slice_probe),
      .i_slice_probe_ready(slice_probe_ready),
      .i_slice_res_valid(slice_res_valid),
      .i_slice_res(slice_res),
      .o_slice_res_ready(slice_res_ready),
      .i_slice_giant_fix_valid(slice_giant_fix_valid),
      .i_slice_giant_fix(slice_giant_fix),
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
      .i_fence_start(array_fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(giant_fence_done),
      .i_giant_retire(retire[ARR_GIANT]),
      .o_giant_err(err[ERR_GIANT]),
      .i_giant_inj(inj[ARR_GIANT]),
      .o_giant_inj_taken(inj_taken_src[ERR_GIANT])
  );

  // Slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    ist_slice #(
        .NUM_SETS(SLICE_SETS)
    ) u_slice (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_slice_id(INST_W'(s)),
        .i_global_mode(global_mode),
        .i_ctrl_global_mode(ctrl_global_mode),
        .o_init_done(slice_init_done[s]),
        .i_probe_valid(slice_probe_valid[s]),
        .o_probe_ready(slice_probe_ready[s]),
        .i_probe(slice_probe[s]),
        .o_res_valid(slice_res_valid[s]),
        .o_res(slice_res[s]),
        .i_res_ready(slice_res_ready[s]),
        .o_miss_valid(slice_miss_valid[s]),
        .o_miss(slice_miss[s]),
        .i_miss_ready(slice_miss_ready[s]),
        .o_giant_fix_valid(slice_giant_fix_valid[s]),
        .o_giant_fix(slice_giant_fix[s]),
        .i_fill_valid(slice_fill_valid[s]),
        .i_fill(slice_fill[s]),
        .o_fill_ready(slice_fill_ready[s]),
        .o_fill_busy(slice_fill_busy[s]),
        .i_fence_start(array_fence_start),
        .i_fence_op(fence_op),
        .o_fence_done(slice_fence_done[s]),
        .i_slot_view(slot_view),
        .i_sweep_pending(sweep_pending[s]),
        .o_sweep_done(sweep_done[s]),
        .o_sweep_mask(sweep_mask[s]),
        .i_retire(retire[ARR_SLICE]),
        .o_err(err[ERR_SLICE0+s]),
        .i_inj(inj[ARR_SLICE]),
        .o_inj_taken(inj_taken_src[ERR_SLICE0+s])
    );
  end

  assign slices_ready = &slice_init_done;

  // Walker pool
  ist_walker #(
      .NUM_PORTS(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .MISSQ_ENTRIES(MISSQ_ENTRIES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_walker (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_global_mode(global_mode),
      .i_miss_valid(slice_miss_valid),
      .i_miss(slice_miss),
      .o_miss_ready(slice_miss_ready),
      .o_ctx_mq(walk_ctx_mq),
      .i_ctx(port_ctx),
      .o_res_valid(walk_res_valid),
      .o_res(walk_res),
      .i_res_ready(walk_res_ready),
      .o_fill_valid(walk_fill_valid),
      .o_fill(walk_fill),
      .i_fill_ready(walk_fill_ready),
      .i_fill_idle(fill_idle),
      .o_wc_lookup_valid(wc_lookup_valid),
      .o_wc_lookup(wc_lookup),
      .i_wc_result_valid(wc_result_valid),
      .i_wc_result(wc_result),
      .o_wc_fill_valid(wc_fill_valid),
      .o_wc_fill(wc_fill),
      .o_wcg_lookup_valid(wcg_lookup_valid),
      .o_wcg_lookup(wcg_lookup),
      .i_wcg_result_valid(wcg_result_valid),
      .i_wcg_result(wcg_result),
      .i_gpa_result_valid(gpa_result_valid),
      .i_gpa_result(gpa_result),
      .o_wcg_fill_valid(wcg_fill_valid),
      .o_wcg_fill(wcg_fill),
      .o_gpa_fill_valid(gpa_fill_valid),
      .o_gpa_fill(gpa_fill),
      .o_pmp_req_valid(pmp_req_valid),
      .o_pmp_req(pmp_req),
      .i_pmp_rsp_valid(pmp_rsp_valid),
      .i_pmp_rsp(pmp_rsp),
      .o_mem_rd_valid(mem_rd_valid),
      .o_mem_rd(mem_rd),
      .i_mem_rd_ready(mem_rd_ready),
      .o_mem_amo_valid(mem_amo_valid),
      .o_mem_amo(mem_amo),
      .i_mem_amo_ready(mem_amo_ready),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp(mem_rsp),
      .i_mem_busy(mem_busy),
      .i_fence_start(walk_fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(walk_fence_done),
      .o_walk_active(walk_active),
      .o_walk_restart(walk_restart),
      .i_watchdog_expire(watchdog_expire)
  );

  // Walk caches
  ist_walk_cache #(
      .S1_ENTRIES(WC_S1_ENTRIES),
      .G_ENTRIES(WC_G_ENTRIES),
      .GPA_ENTRIES(WC_GPA_ENTRIES)
  ) u_walk_cache (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_global_mode(global_mode),
      .i_lookup_valid(wc_lookup_valid),
      .i_lookup(wc_lookup),
      .o_result_valid(wc_result_valid),
      .o_result(wc_result),
      .i_fill_valid(wc_fill_valid),
      .i_fill(wc_fill),
      .i_g_lookup_valid(wcg_lookup_valid),
      .i_g_lookup(wcg_lookup),
      .o_g_result_valid(wcg_result_valid),
      .o_g_result(wcg_result),
      .i_g_fill_valid(wcg_fill_valid),
      .i_g_fill(wcg_fill),
      .i_gpa_lookup_valid(wcg_lookup_valid),
      .i_gpa_lookup(wcg_lookup),
      .o_gpa_result_valid(gpa_result_valid),
      .o_gpa_result(gpa_result),
      .i_gpa_fill_valid(gpa_fill_valid),
      .i_gpa_fill(gpa_fill),
      .i_fence_start(walk_fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(wc_fence_done),
      .i_retire(retire[ARR_WC_S1]),
      .i_g_retire(retire[ARR_WC_G]),
      .i_gpa_retire(retire[ARR_WC_GPA]),
      .o_err(err[ERR_WC]),
      .i_inj(inj[ARR_WC_S1]),
      .o_inj_taken(inj_taken_src[ERR_WC]),
      .o_g_err(err[ERR_WC_G]),
      .i_g_inj(inj[ARR_WC_G]),
      .o_g_inj_taken(inj_taken_src[ERR_WC_G]),
      .o_gpa_err(err[ERR_WC_GPA]),
      .i_gpa_inj(inj[ARR_WC_GPA]),
      .o_gpa_inj_taken(inj_taken_src[ERR_WC_GPA])
  );

  // PMP and PMA
  ist_pmp #(
      .NUM_CORES(NUM_CORES),
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_pmp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_valid(i_core_pmp_wr_valid),
      .i_wr(i_core_pmp_wr),
      .i_req_valid(pmp_req_valid),
      .i_req(pmp_req),
      .o_rsp_valid(pmp_rsp_valid),
      .o_rsp(pmp_rsp)
  );

  // Memory master
  ist_mem #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_mem (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_valid(mem_rd_valid),
      .o_rd_ready(mem_rd_ready),
      .i_rd(mem_rd),
      .i_amo_valid(mem_amo_valid),
      .o_amo_ready(mem_amo_ready),
      .i_amo(mem_amo),
      .o_rsp_valid(mem_rsp_valid),
      .o_rsp(mem_rsp),
      .o_busy(mem_busy),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock(o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_awatop(o_axi_awatop),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock(o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast)
  );

  // Fence ordering
  assign o_iommu_init = !i_rst_n || !slices_ready;

  ist_shoot #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .IOMMU_QUEUE(IOMMU_QUEUE)
  ) u_shoot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init(!slices_ready),
      .i_iommu_rst_n(i_iommu_rst_n),
      .i_iommu_req_valid(i_iommu_req_valid),
      .o_iommu_req_ready(o_iommu_req_ready),
      .i_iommu_req(i_iommu_req),
      .o_iommu_cpl_valid(o_iommu_cpl_valid),
      .o_iommu_cpl_id(o_iommu_cpl_id),
      .o_iommu_cpl_status(o_iommu_cpl_status),
      .i_core_fence_valid(i_core_fence_valid),
      .o_core_fence_ready(o_core_fence_ready),
      .i_core_fence(i_core_fence),
      .o_core_fence_done(o_core_fence_done),
      .o_core_fence_busy(core_fence_busy),
      .o_fence_op(fence_op),
      .o_walk_fence_start(walk_fence_start),
      .i_walk_fence_done(walk_fence_done),
      .i_wc_fence_done(wc_fence_done),
      .o_array_fence_start(array_fence_start),
      .i_giant_fence_done(giant_fence_done),
      .i_slice_fence_done(slice_fence_done),
      .o_port_fence_start(port_fence_start),
      .o_port_fence_op(port_fence_op),
      .i_port_fence_done(port_fence_done),
      .i_cfg(shoot_cfg),
      .o_stat(shoot_stat),
      .i_ctrl_global_mode(ctrl_global_mode),
      .o_global_mode(global_mode)
  );

  // VMID slot table, full build only
  if (ist_cfg_pkg::FULL_BUILD) begin : g_slots
    ist_shoot_slots #(
        .NUM_PORTS (NUM_CORES),
        .NUM_SLICES(NUM_SLICES)
    ) u_slots (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req_valid(slot_req_valid),
        .i_req_vmid(slot_req_vmid),
        .i_port_held(slot_held),
        .i_port_running(slot_running),
        .i_fence_start(array_fence_start),
        .i_fence_op(fence_op),
        .o_sweep_pending(sweep_pending),
        .i_sweep_done(sweep_done),
        .i_sweep_mask(sweep_mask),
        .o_view(slot_view)
    );
  end else begin : g_no_slots
    // Native ports and slices leave these idle
    logic unused_slots;
    assign unused_slots = ^{slot_req_valid, slot_req_vmid, slot_held, slot_running, sweep_done, sweep_mask};
    assign slot_view = '0;
    assign sweep_pending = '0;
  end

  // Error logs, injection and watchdog
  for (genvar a = 0; a < NUM_ARRAYS; a++) begin : g_inj_taken
    always_comb begin
      inj_taken[a] = 1'b0;
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (ist_src_array(s) == a) inj_taken[a] |= inj_taken_src[s];
      end
    end
  end

  function automatic int ist_src_array(input int s);
    if (s < NUM_CORES) return int'(ARR_ITLB);
    if (s < 2 * NUM_CORES) return int'(ARR_DTLB);
    if (s == ERR_GIANT) return int'(ARR_GIANT);
    if (s < ERR_WC) return int'(ARR_SLICE);
    if (s == ERR_WC_G) return int'(ARR_WC_G);
    if (s == ERR_WC_GPA) return int'(ARR_WC_GPA);
    return int'(ARR_WC_S1);
  endfunction

  ist_ras #(
      .NUM_ERR_SRC(NUM_ERR_SRC),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_ras (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_err(err),
      .o_retire(retire),
      .o_inj(inj),
      .i_inj_taken(inj_taken),
      .i_walk_active(walk_active),
      .i_walk_restart(walk_restart),
      .o_watchdog_expire(watchdog_expire),
      .i_cfg(ras_cfg),
      .o_stat(ras_stat)
  );

  // Register file
  ist_regs #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pready(o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_global_mode(ctrl_global_mode),
      .o_ras_cfg(ras_cfg),
      .i_ras_stat(ras_stat),
      .o_shoot_cfg(shoot_cfg),
      .i_shoot_stat(shoot_stat),
      .o_irq_ras(o_irq_ras),
      .o_irq_shoot(o_irq_shoot)
  );

endmodule
