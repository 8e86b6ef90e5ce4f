// ist_shoot with packed core channels, so that a property module read apart from it can connect them
module ist_shoot_packed
  import ist_pkg::*;
  import ist_regs_pkg::*;
#(
    parameter int NUM_CORES   = 2,
    parameter int NUM_SLICES  = 2,
    parameter int QUEUE_DEPTH = 2,
    parameter int IOMMU_QUEUE = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    input  logic                  i_iommu_rst_n,
    input  logic                  i_iommu_req_valid,
    output logic                  o_iommu_req_ready,
    input  ist_iommu_req_t        i_iommu_req,
    output logic                  o_iommu_cpl_valid,
    output logic [IOMMU_ID_W-1:0] o_iommu_cpl_id,
    output ist_iommu_status_e     o_iommu_cpl_status,

    // Source of the running operation, which the fence operation does not show
    output logic o_iommu_running,

    input  logic            [NUM_CORES-1:0] i_core_fence_valid,
    output logic            [NUM_CORES-1:0] o_core_fence_ready,
    input  ist_core_fence_t [NUM_CORES-1:0] i_core_fence,
    output logic            [NUM_CORES-1:0] o_core_fence_done,
    output logic            [NUM_CORES-1:0] o_core_fence_busy,

    output ist_fence_op_t o_fence_op,

    output logic o_walk_fence_start,
    input  logic i_walk_fence_done,
    input  logic i_wc_fence_done,

    output logic                  o_array_fence_start,
    input  logic                  i_giant_fence_done,
    input  logic [NUM_SLICES-1:0] i_slice_fence_done,

    output logic                          o_port_fence_start,
    output ist_fence_op_t [NUM_CORES-1:0] o_port_fence_op,
    input  logic          [NUM_CORES-1:0] i_port_fence_done,

    input  ist_shoot_cfg_t  i_cfg,
    output ist_shoot_stat_t o_stat,

    input  logic i_ctrl_global_mode,
    output logic o_global_mode
);

  logic            fence_valid[NUM_CORES];
  logic            fence_ready[NUM_CORES];
  ist_core_fence_t fence      [NUM_CORES];
  logic            fence_done [NUM_CORES];
  ist_fence_op_t   port_op    [NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      fence_valid[c] = i_core_fence_valid[c];
      fence[c] = i_core_fence[c];
      o_core_fence_ready[c] = fence_ready[c];
      o_core_fence_done[c] = fence_done[c];
      o_port_fence_op[c] = port_op[c];
    end
  end

  ist_shoot #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .IOMMU_QUEUE(IOMMU_QUEUE)
  ) u_shoot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init(i_init),
      .i_iommu_rst_n(i_iommu_rst_n),
      .i_iommu_req_valid(i_iommu_req_valid),
      .o_iommu_req_ready(o_iommu_req_ready),
      .i_iommu_req(i_iommu_req),
      .o_iommu_cpl_valid(o_iommu_cpl_valid),
      .o_iommu_cpl_id(o_iommu_cpl_id),
      .o_iommu_cpl_status(o_iommu_cpl_status),
      .i_core_fence_valid(fence_valid),
      .o_core_fence_ready(fence_ready),
      .i_core_fence(fence),
      .o_core_fence_done(fence_done),
      .o_core_fence_busy(o_core_fence_busy),
      .o_fence_op(o_fence_op),
      .o_walk_fence_start(o_walk_fence_start),
      .i_walk_fence_done(i_walk_fence_done),
      .i_wc_fence_done(i_wc_fence_done),
      .o_array_fence_start(o_array_fence_start),
      .i_giant_fence_done(i_giant_fence_done),
      .i_slice_fence_done(i_slice_fence_done),
      .o_port_fence_start(o_port_fence_start),
      .o_port_fence_op(port_op),
      .i_port_fence_done(i_port_fence_done),
      .i_cfg(i_cfg),
      .o_stat(o_stat),
      .i_ctrl_global_mode(i_ctrl_global_mode),
      .o_global_mode(o_global_mode)
  );

  assign o_iommu_running = u_shoot.seq_iommu_r;

endmodule
