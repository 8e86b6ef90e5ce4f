// Synthesized ist_top started from X: every control output must be known after reset
`timescale 1ns / 1ps

module ist_tb_netlist_x #(
    parameter int NUM_CORES = 2,
    parameter int CYCLES = 2000
);

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [NUM_CORES-1:0] pmp_done = '0;
  logic                 psel = 1'b0;
  logic                 penable = 1'b0;

  wire  [NUM_CORES-1:0] req_ready;
  wire  [NUM_CORES-1:0] rsp_valid;
  wire  [NUM_CORES-1:0] init;
  wire  [NUM_CORES-1:0] fence_ready;
  wire  [NUM_CORES-1:0] fence_done;
  wire  [NUM_CORES-1:0] pmp_resync;
  wire                  awvalid;
  wire                  wvalid;
  wire                  bready;
  wire                  arvalid;
  wire                  rready;
  wire                  pready;
  wire                  pslverr;
  wire                  irq_ras;
  wire                  irq_shoot;
  wire                  iommu_req_ready;
  wire                  iommu_cpl_valid;
  wire                  iommu_init;

  always #5 clk = ~clk;

  // Every request, fence, PMP, IOMMU and bus input stays idle, so only reset and
  // initialization run
  ist_top_gate u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_core_req_valid   ('0),
      .o_core_req_ready   (req_ready),
      .i_core_req         ('0),
      .o_core_rsp_valid   (rsp_valid),
      .o_core_rsp         (),
      .o_core_init        (init),
      .i_core_fence_valid ('0),
      .o_core_fence_ready (fence_ready),
      .i_core_fence       ('0),
      .o_core_fence_done  (fence_done),
      .o_core_pmp_resync  (pmp_resync),
      .i_core_pmp_wr_valid('0),
      .i_core_pmp_wr      ('0),
      .i_core_pmp_done    (pmp_done),
      .o_axi_awvalid      (awvalid),
      .i_axi_awready      (1'b1),
      .o_axi_awid         (),
      .o_axi_awaddr       (),
      .o_axi_awlen        (),
      .o_axi_awsize       (),
      .o_axi_awburst      (),
      .o_axi_awlock       (),
      .o_axi_awcache      (),
      .o_axi_awprot       (),
      .o_axi_awatop       (),
      .o_axi_wvalid       (wvalid),
      .i_axi_wready       (1'b1),
      .o_axi_wdata        (),
      .o_axi_wstrb        (),
      .o_axi_wlast        (),
      .i_axi_bvalid       (1'b0),
      .o_axi_bready       (bready),
      .i_axi_bid          ('0),
      .i_axi_bresp        ('0),
      .o_axi_arvalid      (arvalid),
      .i_axi_arready      (1'b1),
      .o_axi_arid         (),
      .o_axi_araddr       (),
      .o_axi_arlen        (),
      .o_axi_arsize       (),
      .o_axi_arburst      (),
      .o_axi_arlock       (),
      .o_axi_arcache      (),
      .o_axi_arprot       (),
      .i_axi_rvalid       (1'b0),
      .o_axi_rready       (rready),
      .i_axi_rid          ('0),
      .i_axi_rdata        ('0),
      .i_axi_rresp        ('0),
      .i_axi_rlast        (1'b0),
      .i_apb_psel         (psel),
      .i_apb_penable      (penable),
      .i_apb_pwrite       (1'b0),
      .i_apb_paddr        ('0),
      .i_apb_pwdata       ('0),
      .i_apb_pstrb        ('0),
      .i_apb_pprot        ('0),
      .o_apb_prdata       (),
      .o_apb_pready       (pready),
      .o_apb_pslverr      (pslverr),
      .i_iommu_rst_n      (rst_n),
      .i_iommu_req_valid  (1'b0),
      .o_iommu_req_ready  (iommu_req_ready),
      .i_iommu_req        ('0),
      .o_iommu_cpl_valid  (iommu_cpl_valid),
      .o_iommu_cpl_id     (),
      .o_iommu_cpl_status (),
      .o_iommu_init       (iommu_init),
      .o_irq_ras          (irq_ras),
      .o_irq_shoot        (irq_shoot)
  );

  wire [6*NUM_CORES+12:0] control = {
    req_ready,
    rsp_valid,
    init,
    fence_ready,
    fence_done,
    pmp_resync,
    awvalid,
    wvalid,
    bready,
    arvalid,
    rready,
    pready,
    pslverr,
    iommu_req_ready,
    iommu_cpl_valid,
    iommu_init,
    irq_ras,
    irq_shoot
  };

  int unsigned errors = 0;
  int unsigned checked = 0;
  bit checking = 1'b0;

  // Sampled half a cycle after each edge
  always @(negedge clk) begin
    if (checking) begin
      checked++;
      if (^control === 1'bx) begin
        errors++;
        if (errors <= 10)
          $display(
              "CHECK-FAIL x_control: cycle %0d after reset: control outputs %b", checked, control
          );
      end
    end
  end

  initial begin
    repeat (20) @(posedge clk);
    #1 rst_n = 1'b1;
    checking = 1'b1;

    // The cores answer the PMP resync at once, with no entries to send
    wait (pmp_resync == '1);
    @(posedge clk);
    #1 pmp_done = '1;
    @(posedge clk);
    #1 pmp_done = '0;

    // One APB read of the ID register, to see pready and pslverr driven
    wait (init == '0);
    @(posedge clk);
    #1 psel = 1'b1;
    @(posedge clk);
    #1 penable = 1'b1;
    wait (pready === 1'b1);
    @(posedge clk);
    #1 psel = 1'b0;
    penable = 1'b0;

    while (checked < CYCLES) @(posedge clk);
    if (req_ready !== '1) begin
      errors++;
      $display("CHECK-FAIL x_ready: requests still refused %0d cycles after reset (%b)", checked,
               req_ready);
    end
    if (iommu_req_ready !== 1'b1) begin
      errors++;
      $display("CHECK-FAIL x_iommu_ready: IOMMU requests still refused %0d cycles after reset", checked);
    end
    if (errors == 0) $display("RESULT netlist_x PASS: %0d cycles checked", checked);
    else $display("RESULT netlist_x FAIL: %0d errors in %0d cycles", errors, checked);
    $finish;
  end

  // Initialization must end well within the run
  initial begin
    #(10 * (CYCLES + 1000));
    $display("RESULT netlist_x FAIL: time-out, init %b pready %b", init, pready);
    $finish;
  end

endmodule
