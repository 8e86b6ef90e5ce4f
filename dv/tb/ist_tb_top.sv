// Top-level testbench: ist_top with eight core models, the AXI memory model and an APB
// driver. The test is chosen with +test=NAME and seeded with +seed=N.
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
`timescale 1ns / 1ps

module ist_tb_top
  import ist_pkg::*;
  import ist_tb_pkg::*;
;

  localparam int NUM_CORES = ist_cfg_pkg::NUM_CORES;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle;

  // Core channels
  logic                             core_req_valid   [NUM_CORES];
  logic                             core_req_ready   [NUM_CORES];
  ist_core_req_t                    core_req         [NUM_CORES];
  logic                             core_rsp_valid   [NUM_CORES];
  ist_core_rsp_t                    core_rsp         [NUM_CORES];
  logic                             core_init        [NUM_CORES];
  logic                             core_fence_valid [NUM_CORES];
  logic                             core_fence_ready [NUM_CORES];
  ist_core_fence_t                  core_fence       [NUM_CORES];
  logic                             core_fence_done  [NUM_CORES];
  logic                             core_pmp_resync  [NUM_CORES];
  logic                             core_pmp_wr_valid[NUM_CORES];
  ist_pmp_wr_t                      core_pmp_wr      [NUM_CORES];
  logic                             core_pmp_done    [NUM_CORES];

  // AXI
  logic                             axi_awvalid;
  logic                             axi_awready;
  logic            [  AXI_ID_W-1:0] axi_awid;
  logic            [      PA_W-1:0] axi_awaddr;
  logic            [           7:0] axi_awlen;
  logic            [           2:0] axi_awsize;
  logic            [           1:0] axi_awburst;
  logic                             axi_awlock;
  logic            [           3:0] axi_awcache;
  logic            [           2:0] axi_awprot;
  logic            [           5:0] axi_awatop;
  logic                             axi_wvalid;
  logic                             axi_wready;
  logic            [          63:0] axi_wdata;
  logic            [           7:0] axi_wstrb;
  logic                             axi_wlast;
  logic                             axi_bvalid;
  logic                             axi_bready;
  logic            [  AXI_ID_W-1:0] axi_bid;
  logic            [           1:0] axi_bresp;
  logic                             axi_arvalid;
  logic                             axi_arready;
  logic            [  AXI_ID_W-1:0] axi_arid;
  logic            [      PA_W-1:0] axi_araddr;
  logic            [           7:0] axi_arlen;
  logic            [           2:0] axi_arsize;
  logic            [           1:0] axi_arburst;
  logic                             axi_arlock;
  logic            [           3:0] axi_arcache;
  logic            [           2:0] axi_arprot;
  logic                             axi_rvalid;
  logic                             axi_rready;
  logic            [  AXI_ID_W-1:0] axi_rid;
  logic            [          63:0] axi_rdata;
  logic            [           1:0] axi_rresp;
  logic                             axi_rlast;

  // APB and interrupts
  logic                             apb_psel;
  logic                             apb_penable;
  logic                             apb_pwrite;
  logic            [APB_ADDR_W-1:0] apb_paddr;
  logic            [          31:0] apb_pwdata;
  logic            [           3:0] apb_pstrb;
  logic            [           2:0] apb_pprot;
  logic            [          31:0] apb_prdata;
  logic                             apb_pready;
  logic                             apb_pslverr;
  logic                             irq_ras;
  logic                             irq_shoot;

  // IOMMU invalidation channel
  logic                             iommu_rst_n;
  logic                             iommu_req_valid;
  logic                             iommu_req_ready;
  ist_iommu_req_t                   iommu_req;
  logic                             iommu_cpl_valid;
  logic            [IOMMU_ID_W-1:0] iommu_cpl_id;
  ist_iommu_status_e                iommu_cpl_status;
  logic                             iommu_init;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    cycle_now = cycle;
  end

  ist_top u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_core_req_valid   (core_req_valid),
      .o_core_req_ready   (core_req_ready),
      .i_core_req         (core_req),
      .o_core_rsp_valid   (core_rsp_valid),
      .o_core_rsp         (core_rsp),
      .o_core_init        (core_init),
      .i_core_fence_valid (core_fence_valid),
      .o_core_fence_ready (core_fence_ready),
      .i_core_fence       (core_fence),
      .o_core_fence_done  (core_fence_done),
      .o_core_pmp_resync  (core_pmp_resync),
      .i_core_pmp_wr_valid(core_pmp_wr_valid),
      .i_core_pmp_wr      (core_pmp_wr),
      .i_core_pmp_done    (core_pmp_done),
      .o_axi_awvalid      (axi_awvalid),
      .i_axi_awready      (axi_awready),
      .o_axi_awid         (axi_awid),
      .o_axi_awaddr       (axi_awaddr),
      .o_axi_awlen        (axi_awlen),
      .o_axi_awsize       (axi_awsize),
      .o_axi_awburst      (axi_awburst),
      .o_axi_awlock       (axi_awlock),
      .o_axi_awcache      (axi_awcache),
      .o_axi_awprot       (axi_awprot),
      .o_axi_awatop       (axi_awatop),
      .o_axi_wvalid       (axi_wvalid),
      .i_axi_wready       (axi_wready),
      .o_axi_wdata        (axi_wdata),
      .o_axi_wstrb        (axi_wstrb),
      .o_axi_wlast        (axi_wlast),
      .i_axi_bvalid       (axi_bvalid),
      .o_axi_bready       (axi_bready),
      .i_axi_bid          (axi_bid),
      .i_axi_bresp        (axi_bresp),
      .o_axi_arvalid      (axi_arvalid),
      .i_axi_arready      (axi_arready),
      .o_axi_arid         (axi_arid),
      .o_axi_araddr       (axi_araddr),
      .o_axi_arlen        (axi_arlen),
      .o_axi_arsize       (axi_arsize),
      .o_axi_arburst      (axi_arburst),
      .o_axi_arlock       (axi_arlock),
      .o_axi_arcache      (axi_arcache),
      .o_axi_arprot       (axi_arprot),
      .i_axi_rvalid       (axi_rvalid),
      .o_axi_rready       (axi_rready),
      .i_axi_rid          (axi_rid),
      .i_axi_rdata        (axi_rdata),
      .i_axi_rresp        (axi_rresp),
      .i_axi_rlast        (axi_rlast),
      .i_apb_psel         (apb_psel),
      .i_apb_penable      (apb_penable),
      .i_apb_pwrite       (apb_pwrite),
      .i_apb_paddr        (apb_paddr),
      .i_apb_pwdata       (apb_pwdata),
      .i_apb_pstrb        (apb_pstrb),
      .i_apb_pprot        (apb_pprot),
      .o_apb_prdata       (apb_prdata),
      .o_apb_pready       (apb_pready),
      .o_apb_pslverr      (apb_pslverr),
      .i_iommu_rst_n      (iommu_rst_n),
      .i_iommu_req_valid  (iommu_req_valid),
      .o_iommu_req_ready  (iommu_req_ready),
      .i_iommu_req        (iommu_req),
      .o_iommu_cpl_valid  (iommu_cpl_valid),
      .o_iommu_cpl_id     (iommu_cpl_id),
      .o_iommu_cpl_status (iommu_cpl_status),
      .o_iommu_init       (iommu_init),
      .o_irq_ras          (irq_ras),
      .o_irq_shoot        (irq_shoot)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    ist_tb_core #(
        .CORE(c)
    ) u_core (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_cycle       (cycle),
        .o_req_valid   (core_req_valid[c]),
        .i_req_ready   (core_req_ready[c]),
        .o_req         (core_req[c]),
        .i_rsp_valid   (core_rsp_valid[c]),
        .i_rsp         (core_rsp[c]),
        .i_init        (core_init[c]),
        .o_fence_valid (core_fence_valid[c]),
        .i_fence_ready (core_fence_ready[c]),
        .o_fence       (core_fence[c]),
        .i_fence_done  (core_fence_done[c]),
        .i_pmp_resync  (core_pmp_resync[c]),
        .o_pmp_wr_valid(core_pmp_wr_valid[c]),
        .o_pmp_wr      (core_pmp_wr[c]),
        .o_pmp_done    (core_pmp_done[c])
    );
  end

  ist_tb_axi #(
      .NATIVE(!ist_cfg_pkg::FULL_BUILD)
  ) u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awlock (axi_awlock),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_awatop (axi_awatop),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arlock (axi_arlock),
      .i_arprot (axi_arprot),
      .i_arcache(axi_arcache),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast)
  );

  ist_tb_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

  ist_tb_iommu u_iommu (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cycle      (cycle),
      .o_iommu_rst_n(iommu_rst_n),
      .o_req_valid  (iommu_req_valid),
      .i_req_ready  (iommu_req_ready),
      .o_req        (iommu_req),
      .i_cpl_valid  (iommu_cpl_valid),
      .i_cpl_id     (iommu_cpl_id),
      .i_cpl_status (iommu_cpl_status),
      .i_init       (iommu_init)
  );

  // A synthesized netlist keeps none of the internal names that the statistics, the trace
  // and a few tests read (IST_NETLIST, set by dv/run_netlist.sh)
`ifndef IST_NETLIST
  `include "ist_tb_shoot_stats.svh"
`endif
  `include "ist_tb_tests.svh"

endmodule

`ifndef IST_NETLIST
`include "ist_tb_l1_trace.svh"
`endif
