// Command queue of the IOMMU invalidation channel.
// Each accepted request waits in order until the sequencer has run it as a broadcast, and
// its completion goes out in the cycle after it leaves the queue. A reserved FORM never
// reaches the sequencer and leaves as soon as it is at the head. An IOMMU reset marks every
// held request silent: it still runs, but its completion is dropped.
module ist_shoot_iommu
  import ist_pkg::*;
  import ist_regs_pkg::*;
#(
    parameter int IOMMU_QUEUE = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // IOMMU side
    input  logic                               i_iommu_rst_n,
    input  logic                               i_req_valid,
    output logic                               o_req_ready,
    input  ist_iommu_req_t                     i_req,
    output logic                               o_cpl_valid,
    output logic              [IOMMU_ID_W-1:0] o_cpl_id,
    output ist_iommu_status_e                  o_cpl_status,

    // Sequencer side
    output logic          o_cmd_valid,
    output ist_fence_op_t o_cmd_op,
    input  logic          i_cmd_finish,

    // Register file view
    output logic [IOMMU_COUNT_W-1:0] o_count,
    output logic [        SEQ_W-1:0] o_accepted,
    output logic [        SEQ_W-1:0] o_errors
);

  localparam int HELD_W = $clog2(IOMMU_QUEUE + 1);

  logic                               push_ready;
  logic                               accept;
  logic                               head_valid;
  logic                               head_reserved;
  logic                               pop;
  logic                               cpl_valid_r;
  logic              [IOMMU_ID_W-1:0] cpl_id_r;
  ist_iommu_status_e                  cpl_status_r;
  logic              [    HELD_W-1:0] count;
  logic              [    HELD_W-1:0] silent_r;
  logic              [     SEQ_W-1:0] accepted_r;
  logic              [     SEQ_W-1:0] errors_r;
  ist_iommu_req_t                     head;

  // Acceptance
  assign o_req_ready = i_rst_n && i_iommu_rst_n && !i_init && push_ready;
  assign accept = i_req_valid && o_req_ready;

  ist_fifo #(
      .WIDTH($bits(ist_iommu_req_t)),
      .DEPTH(IOMMU_QUEUE)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(accept),
      .o_push_ready(push_ready),
      .i_push_data(i_req),
      .o_pop_valid(head_valid),
      .i_pop_ready(pop),
      .o_pop_data(head),
      .o_count(count)
  );

  // Head to the sequencer
  assign head_reserved = head_valid && (head.form == IOMMU_FORM_RSVD);
  assign o_cmd_valid = head_valid && !head_reserved;
  assign pop = head_reserved || i_cmd_finish;

  // The form codes equal the fence kinds, and the operands that a form ignores are cleared
  always_comb begin
    o_cmd_op = '0;
    o_cmd_op.kind = ist_fence_kind_e'(head.form);
    o_cmd_op.has_addr = head.has_addr;
    o_cmd_op.vpn = head.vpn;
    o_cmd_op.has_asid = head.has_asid && (head.form != IOMMU_FORM_GVMA);
    o_cmd_op.asid = head.asid;
    o_cmd_op.has_vmid = head.has_vmid && (head.form != IOMMU_FORM_VMA);
    o_cmd_op.vmid = head.vmid;
    o_cmd_op.broadcast = 1'b1;
  end

  // Silent requests. Ready is low during an IOMMU reset, so every held request is older
  // than the reset and the silent ones are always the oldest in the queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) silent_r <= '0;
    else if (!i_iommu_rst_n) silent_r <= count - HELD_W'(pop);
    else if (pop && silent_r != '0) silent_r <= silent_r - 1'b1;
  end

  // Completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cpl_valid_r <= 1'b0;
    else cpl_valid_r <= pop && i_iommu_rst_n && (silent_r == '0);
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      cpl_id_r <= head.id;
      cpl_status_r <= head_reserved ? IOMMU_BAD_FORM : IOMMU_OK;
    end
  end

  // The gate drops a completion that falls in the first cycle of either reset
  assign o_cpl_valid = cpl_valid_r && i_rst_n && i_iommu_rst_n;
  assign o_cpl_id = cpl_id_r;
  assign o_cpl_status = cpl_status_r;

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      errors_r   <= '0;
    end else begin
      if (accept) accepted_r <= accepted_r + 1'b1;
      if (o_cpl_valid && (o_cpl_status == IOMMU_BAD_FORM)) errors_r <= errors_r + 1'b1;
    end
  end

  assign o_count = IOMMU_COUNT_W'(count);
  assign o_accepted = accepted_r;
  assign o_errors = errors_r;

  // Queue checks
  a_finish_runs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_finish |-> o_cmd_valid);
  a_silent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) silent_r <= count);
  a_no_accept_in_iommu_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_iommu_rst_n |-> !accept);
  a_completion_follows_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> $past(pop));
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= HELD_W'(IOMMU_QUEUE));

endmodule
