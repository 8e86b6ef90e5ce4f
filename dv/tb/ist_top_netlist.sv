// The synthesized netlist (ist_top_gate) behind the RTL ports of ist_top
module ist_top
  import ist_pkg::*;
#(
    parameter int NUM_CORES = ist_cfg_pkg::NUM_CORES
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

  localparam int REQ_W = $bits(ist_core_req_t);
  localparam int RSP_W = $bits(ist_core_rsp_t);
  localparam int FENCE_W = $bits(ist_core_fence_t);
  localparam int PMP_W = $bits(ist_pmp_wr_t);

  logic [NUM_CORES-1:0] req_valid;
  logic [NUM_CORES-1:0] req_ready;
  logic [NUM_CORES*REQ_W-1:0] req;
  logic [NUM_CORES-1:0] rsp_valid;
  logic [NUM_CORES*RSP_W-1:0] rsp;
  logic [NUM_CORES-1:0] init;
  logic [NUM_CORES-1:0] fence_valid;
  logic [NUM_CORES-1:0] fence_ready;
  logic [NUM_CORES*FENCE_W-1:0] fence;
  logic [NUM_CORES-1:0] fence_done;
  logic [NUM_CORES-1:0] pmp_resync;
  logic [NUM_CORES-1:0] pmp_wr_valid;
  logic [NUM_CORES*PMP_W-1:0] pmp_wr;
  logic [NUM_CORES-1:0] pmp_done;
  logic [$bits(ist_iommu_status_e)-1:0] iommu_cpl_status;

  // Synthesis flattens each per-core array with core 0 in the top slice
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    localparam int FLAT = NUM_CORES - 1 - c;

    assign req_valid[FLAT] = i_core_req_valid[c];
    assign req[FLAT*REQ_W+:REQ_W] = i_core_req[c];
    assign fence_valid[FLAT] = i_core_fence_valid[c];
    assign fence[FLAT*FENCE_W+:FENCE_W] = i_core_fence[c];
    assign pmp_wr_valid[FLAT] = i_core_pmp_wr_valid[c];
    assign pmp_wr[FLAT*PMP_W+:PMP_W] = i_core_pmp_wr[c];
    assign pmp_done[FLAT] = i_core_pmp_done[c];

    assign o_core_req_ready[c] = req_ready[FLAT];
    assign o_core_rsp_valid[c] = rsp_valid[FLAT];
    assign o_core_rsp[c] = rsp[FLAT*RSP_W+:RSP_W];
    assign o_core_init[c] = init[FLAT];
    assign o_core_fence_ready[c] = fence_ready[FLAT];
    assign o_core_fence_done[c] = fence_done[FLAT];
    assign o_core_pmp_resync[c] = pmp_resync[FLAT];
  end

  assign o_iommu_cpl_status = ist_iommu_status_e'(iommu_cpl_status);

  ist_top_gate u_gate (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_core_req_valid   (req_valid),
      .o_core_req_ready   (req_ready),
      .i_core_req         (req),
      .o_core_rsp_valid   (rsp_valid),
      .o_core_rsp         (rsp),
      .o_core_init        (init),
      .i_core_fence_valid (fence_valid),
      .o_core_fence_ready (fence_ready),
      .i_core_fence       (fence),
      .o_core_fence_done  (fence_done),
      .o_core_pmp_resync  (pmp_resync),
      .i_core_pmp_wr_valid(pmp_wr_valid),
      .i_core_pmp_wr      (pmp_wr),
      .i_core_pmp_done    (pmp_done),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awlock       (o_axi_awlock),
      .o_axi_awcache      (o_axi_awcache),
      .o_axi_awprot       (o_axi_awprot),
      .o_axi_awatop       (o_axi_awatop),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arlock       (o_axi_arlock),
      .o_axi_arcache      (o_axi_arcache),
      .o_axi_arprot       (o_axi_arprot),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pready       (o_apb_pready),
      .o_apb_pslverr      (o_apb_pslverr),
      .i_iommu_rst_n      (i_iommu_rst_n),
      .i_iommu_req_valid  (i_iommu_req_valid),
      .o_iommu_req_ready  (o_iommu_req_ready),
      .i_iommu_req        (i_iommu_req),
      .o_iommu_cpl_valid  (o_iommu_cpl_valid),
      .o_iommu_cpl_id     (o_iommu_cpl_id),
      .o_iommu_cpl_status (iommu_cpl_status),
      .o_iommu_init       (o_iommu_init),
      .o_irq_ras          (o_irq_ras),
      .o_irq_shoot        (o_irq_shoot)
  );

endmodule
