// ist_shoot behind the broadcast registers of ist_regs, with free cores, walkers, arrays and ports, for SymbiYosys and the Verilator run
module ist_shoot_props
  import ist_pkg::*;
  import ist_regs_pkg::*;
#(
    parameter int                NUM_CORES   = 2,
    parameter int                NUM_SLICES  = 2,
    parameter int                QUEUE_DEPTH = 2,
    parameter int                IOMMU_QUEUE = 2,
    parameter logic [ VPN_W-1:0] VPN_MASK    = '1,
    parameter logic [ASID_W-1:0] ASID_MASK   = '1,
    parameter logic [VMID_W-1:0] VMID_MASK   = '1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB writes
    input logic        i_write,
    input logic [ 2:0] i_write_reg,
    input logic [31:0] i_write_data,
    input logic        i_write_strobe_full,
    input logic        i_track,

    // Core fences, offered only while the channel is ready
    input logic            [NUM_CORES-1:0] i_fence_valid,
    input ist_core_fence_t [NUM_CORES-1:0] i_fence,

    // IOMMU channel; a request is taken only while ready
    input logic           i_iommu_rst_n,
    input logic           i_iommu_valid,
    input ist_iommu_req_t i_iommu_req,
    input logic           i_iommu_track,

    // Phase acknowledgements, passed only where the sequencer waits for them
    input logic                  i_walk_done,
    input logic                  i_wc_done,
    input logic                  i_giant_done,
    input logic [NUM_SLICES-1:0] i_slice_done,
    input logic [ NUM_CORES-1:0] i_port_done
);

  localparam int CORE_IDX_W = NUM_CORES > 1 ? $clog2(NUM_CORES) : 1;

  // Registers that the environment writes
  typedef enum logic [2:0] {
    W_CMD        = 3'd0,
    W_ADDR_LO    = 3'd1,
    W_ADDR_HI    = 3'd2,
    W_ID         = 3'd3,
    W_HOLD       = 3'd4,
    W_IRQ_STATUS = 3'd5,
    W_IRQ_ENABLE = 3'd6,
    W_CTRL       = 3'd7
  } write_reg_e;

  function automatic logic [APB_ADDR_W-1:0] reg_addr(input write_reg_e sel);
    case (sel)
      W_CMD: return 12'h10C;
      W_ADDR_LO: return 12'h100;
      W_ADDR_HI: return 12'h104;
      W_ID: return 12'h108;
      W_HOLD: return 12'h120;
      W_IRQ_STATUS: return 12'h010;
      W_IRQ_ENABLE: return 12'h014;
      default: return 12'h008;
    endcase
  endfunction

  // APB master: setup, then access, and the next setup may follow an access at once
  logic              setup_r;
  logic              access_r;
  write_reg_e        reg_r;
  logic       [31:0] data_r;
  logic              strobe_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r  <= 1'b0;
      access_r <= 1'b0;
    end else begin
      setup_r  <= i_write && !setup_r;
      access_r <= setup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && !setup_r) begin
      reg_r <= write_reg_e'(i_write_reg);
      data_r <= i_write_data;
      strobe_full_r <= i_write_strobe_full || (write_reg_e'(i_write_reg) != W_CMD);
    end
  end

  logic                   pslverr;
  logic                   irq_shoot;
  logic                   ctrl_global;
  ist_shoot_cfg_t         shoot_cfg;
  ist_shoot_stat_t        shoot_stat;
  ist_ras_cfg_t           ras_cfg;
  logic                   irq_ras;
  logic            [31:0] prdata;
  logic                   pready;

  ist_regs #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(setup_r || access_r),
      .i_apb_penable(access_r),
      .i_apb_pwrite(1'b1),
      .i_apb_paddr(reg_addr(reg_r)),
      .i_apb_pwdata(data_r),
      .i_apb_pstrb(strobe_full_r ? 4'hF : 4'h7),
      .i_apb_pprot(3'd0),
      .o_apb_prdata(prdata),
      .o_apb_pready(pready),
      .o_apb_pslverr(pslverr),
      .o_global_mode(ctrl_global),
      .o_ras_cfg(ras_cfg),
      .i_ras_stat('0),
      .o_shoot_cfg(shoot_cfg),
      .i_shoot_stat(shoot_stat),
      .o_irq_ras(irq_ras),
      .o_irq_shoot(irq_shoot)
  );

  // Phases as the property module sees them
  typedef enum logic [1:0] {
    P_IDLE  = 2'd0,
    P_WALK  = 2'd1,
    P_ARRAY = 2'd2,
    P_PORT  = 2'd3
  } phase_e;

  phase_e                  phase_r;
  logic                    walk_given_r;
  logic                    wc_given_r;
  logic                    giant_given_r;
  logic   [NUM_SLICES-1:0] slice_given_r;
  logic   [ NUM_CORES-1:0] port_given_r;
  logic                    array_due_r;
  logic                    port_due_r;

  // Acknowledgements only where the sequencer waits for them
  logic                    walk_done;
  logic                    wc_done;
  logic                    giant_done;
  logic   [NUM_SLICES-1:0] slice_done;
  logic   [ NUM_CORES-1:0] port_done;

  assign walk_done  = i_walk_done && phase_r == P_WALK && !walk_given_r;
  assign wc_done    = i_wc_done && phase_r == P_WALK && !wc_given_r;
  assign giant_done = i_giant_done && phase_r == P_ARRAY && !array_due_r && !giant_given_r;
  assign slice_done = phase_r == P_ARRAY && !array_due_r ? i_slice_done & ~slice_given_r : '0;
  assign port_done  = phase_r == P_PORT && !port_due_r ? i_port_done & ~port_given_r : '0;

  logic          [NUM_CORES-1:0] fence_ready;
  logic          [NUM_CORES-1:0] fence_valid;
  logic          [NUM_CORES-1:0] core_fence_done;
  logic          [NUM_CORES-1:0] core_fence_busy;
  ist_fence_op_t                 fence_op;
  ist_fence_op_t [NUM_CORES-1:0] port_fence_op;
  logic                          walk_start;
  logic                          array_start;
  logic                          port_start;
  logic                          global_mode;
  logic                          iommu_ready;
  logic                          iommu_valid;
  ist_iommu_req_t                iommu_req;
  logic                          cpl_valid;
  logic         [IOMMU_ID_W-1:0] cpl_id;
  logic         [           1:0] cpl_status;
  logic                          iommu_running;

  assign fence_valid = i_fence_valid & fence_ready;
  assign iommu_valid = i_iommu_valid && iommu_ready;

  always_comb begin
    iommu_req = i_iommu_req;
    iommu_req.vpn = i_iommu_req.vpn & VPN_MASK;
    iommu_req.asid = i_iommu_req.asid & ASID_MASK;
    iommu_req.vmid = i_iommu_req.vmid & VMID_MASK;
  end

  ist_shoot_packed #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .IOMMU_QUEUE(IOMMU_QUEUE)
  ) u_shoot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init(1'b0),
      .i_iommu_rst_n(i_iommu_rst_n),
      .i_iommu_req_valid(iommu_valid),
      .o_iommu_req_ready(iommu_ready),
      .i_iommu_req(iommu_req),
      .o_iommu_cpl_valid(cpl_valid),
      .o_iommu_cpl_id(cpl_id),
      .o_iommu_cpl_status(cpl_status),
      .o_iommu_running(iommu_running),
      .i_core_fence_valid(fence_valid),
      .o_core_fence_ready(fence_ready),
      .i_core_fence(i_fence),
      .o_core_fence_done(core_fence_done),
      .o_core_fence_busy(core_fence_busy),
      .o_fence_op(fence_op),
      .o_walk_fence_start(walk_start),
      .i_walk_fence_done(walk_done),
      .i_wc_fence_done(wc_done),
      .o_array_fence_start(array_start),
      .i_giant_fence_done(giant_done),
      .i_slice_fence_done(slice_done),
      .o_port_fence_start(port_start),
      .o_port_fence_op(port_fence_op),
      .i_port_fence_done(port_done),
      .i_cfg(shoot_cfg),
      .o_stat(shoot_stat),
      .i_ctrl_global_mode(ctrl_global),
      .o_global_mode(global_mode)
  );

  // Register writes as the environment made them
  logic [3:0] count_r;
  logic write_cmd;
  logic cmd_ok;
  logic accept;
  logic refuse_full;

  assign write_cmd = access_r && reg_r == W_CMD;
  assign cmd_ok = strobe_full_r && data_r[1:0] != 2'd3;
  assign accept = write_cmd && cmd_ok && count_r != 4'(BCAST_DEPTH);
  assign refuse_full = write_cmd && cmd_ok && count_r == 4'(BCAST_DEPTH);

  // Expected operands, compared in the bits of the masks
  typedef struct packed {
    ist_fence_kind_e   form;
    logic              has_addr;
    logic              has_asid;
    logic              has_vmid;
    logic              irq;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } command_t;

  logic     [ VPN_W-1:0] vpn_r;
  logic     [ASID_W-1:0] asid_r;
  logic     [VMID_W-1:0] vmid_r;
  logic                  hold_r;
  logic                  ctrl_r;
  logic                  irq_enable_r;
  command_t              written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vpn_r <= '0;
      asid_r <= '0;
      vmid_r <= '0;
      hold_r <= 1'b0;
      ctrl_r <= 1'b0;
      irq_enable_r <= 1'b0;
    end else if (access_r) begin
      case (reg_r)
        W_ADDR_LO: vpn_r[19:0] <= data_r[31:12] & VPN_MASK[19:0];
        W_ADDR_HI: vpn_r[VPN_W-1:20] <= data_r[VPN_W-21:0] & VPN_MASK[VPN_W-1:20];
        W_ID: begin
          asid_r <= data_r[ASID_W-1:0] & ASID_MASK;
          vmid_r <= data_r[16+:VMID_W] & VMID_MASK;
        end
        W_HOLD: hold_r <= data_r[0];
        W_IRQ_ENABLE: irq_enable_r <= data_r[16];
        W_CTRL: ctrl_r <= data_r[0];
        default: ;
      endcase
    end
  end

  always_comb begin
    written.form = ist_fence_kind_e'(data_r[1:0]);
    written.has_addr = data_r[4];
    written.has_asid = data_r[5];
    written.has_vmid = data_r[6];
    written.irq = data_r[8];
    written.vpn = vpn_r;
    written.asid = asid_r;
    written.vmid = vmid_r;
  end

  // One command that the environment picks is followed through the queue. It counts the
  // commands ahead of it, so the completion that retires it is known.
  logic           accept_r;
  logic           accept_rr;
  logic           finish;
  logic           bcast_r;
  logic           completion_r;
  command_t       tracked_r;
  logic           tracked_in_r;
  logic     [3:0] ahead_r;
  logic           tracked_done_r;
  logic           take;
  logic           tracked_out;

  assign take = accept && i_track && !tracked_in_r;
  assign tracked_out = finish && bcast_r && tracked_in_r && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      accept_r <= 1'b0;
      accept_rr <= 1'b0;
      completion_r <= 1'b0;
      tracked_in_r <= 1'b0;
      tracked_done_r <= 1'b0;
    end else begin
      count_r <= count_r + 4'(accept) - 4'(finish && bcast_r);
      accept_r <= accept;
      accept_rr <= accept_r;
      completion_r <= finish && bcast_r;
      tracked_done_r <= tracked_out;
      if (take) tracked_in_r <= 1'b1;
      else if (tracked_out) tracked_in_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      tracked_r <= written;
      ahead_r   <= count_r - 4'(finish && bcast_r);
    end else if (finish && bcast_r && ahead_r != '0) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  // The operation in flight. An operation starts only from idle, each later phase starts
  // in the cycle after the last acknowledgement of the phase before it, and the operation
  // ends with the last port acknowledgement.
  logic          idle;
  logic          walk_all;
  logic          array_all;
  logic          port_all;
  ist_fence_op_t op_mask;
  ist_fence_op_t op_seen;
  ist_fence_op_t op_r;

  assign idle = phase_r == P_IDLE && !walk_start;
  assign walk_all = (walk_given_r || walk_done) && (wc_given_r || wc_done);
  assign array_all = (giant_given_r || giant_done) && ((slice_given_r | slice_done) == '1);
  assign port_all = (port_given_r | port_done) == '1;
  assign finish = phase_r == P_PORT && !port_due_r && port_all;

  always_comb begin
    op_mask = '1;
    op_mask.vpn = VPN_MASK;
    op_mask.asid = ASID_MASK;
    op_mask.vmid = VMID_MASK;
    op_seen = fence_op & op_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= P_IDLE;
      bcast_r <= 1'b0;
      array_due_r <= 1'b0;
      port_due_r <= 1'b0;
      walk_given_r <= 1'b0;
      wc_given_r <= 1'b0;
      giant_given_r <= 1'b0;
      slice_given_r <= '0;
      port_given_r <= '0;
    end else begin
      array_due_r <= phase_r == P_WALK && walk_all;
      port_due_r  <= phase_r == P_ARRAY && !array_due_r && array_all;
      case (phase_r)
        P_IDLE: begin
          if (walk_start) begin
            phase_r <= P_WALK;
            bcast_r <= fence_op.broadcast && !iommu_running;
          end
          walk_given_r <= 1'b0;
          wc_given_r   <= 1'b0;
        end
        P_WALK: begin
          walk_given_r <= walk_given_r || walk_done;
          wc_given_r <= wc_given_r || wc_done;
          giant_given_r <= 1'b0;
          slice_given_r <= '0;
          if (walk_all) phase_r <= P_ARRAY;
        end
        P_ARRAY: begin
          giant_given_r <= giant_given_r || giant_done;
          slice_given_r <= slice_given_r | slice_done;
          port_given_r  <= '0;
          if (!array_due_r && array_all) phase_r <= P_PORT;
        end
        default: begin
          port_given_r <= port_given_r | port_done;
          if (finish) phase_r <= P_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) if (walk_start) op_r <= op_seen;

  logic bcast_start;

  assign bcast_start = walk_start && fence_op.broadcast && !iommu_running;

  // A broadcast starts only with a command in the queue, and with the tracked one once
  // no command is ahead of it
  logic tracked_matches;
  logic head_wrong;

  always_comb begin
    tracked_matches = fence_op.kind == tracked_r.form && fence_op.has_addr == tracked_r.has_addr &&
        op_seen.vpn == tracked_r.vpn && fence_op.has_asid == (tracked_r.has_asid && tracked_r.form != FK_GVMA) &&
        op_seen.asid == tracked_r.asid && fence_op.has_vmid == (tracked_r.has_vmid && tracked_r.form != FK_VMA) &&
        op_seen.vmid == tracked_r.vmid;
    head_wrong = bcast_start && (count_r <= 4'(accept_r) || (tracked_in_r && ahead_r == '0 && !tracked_matches));
  end

  // Turns: a broadcast that waits unheld when the sequencer is free gets it, or gets it
  // next when the last operation was a broadcast and a local fence waits. A pending switch
  // to global mode goes first.
  logic fifo_waiting;
  logic bcast_waiting_r;
  logic last_local_r;
  logic mode_pending;

  assign fifo_waiting = count_r > 4'(accept_r);
  assign mode_pending = ctrl_r && !global_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_waiting_r <= 1'b0;
      last_local_r <= 1'b0;
    end else begin
      bcast_waiting_r <= idle && fifo_waiting && !hold_r && !mode_pending;
      if (walk_start && fence_op.kind != FK_ALL) last_local_r <= !fence_op.broadcast;
    end
  end

  // Sequence numbers and the interrupt
  logic [SEQ_W-1:0] issued_r;
  logic [SEQ_W-1:0] completed_r;
  logic             irq_status_r;
  logic             irq_clear;

  assign irq_clear = access_r && reg_r == W_IRQ_STATUS && data_r[16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      completed_r <= '0;
      irq_status_r <= 1'b0;
    end else begin
      issued_r <= shoot_stat.bcast_issued;
      completed_r <= shoot_stat.bcast_completed;
      irq_status_r <= (irq_status_r && !irq_clear) || shoot_stat.bcast_done;
    end
  end

  // A full queue refused and a command completed since
  logic refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) refused_r <= 1'b0;
    else if (refuse_full) refused_r <= 1'b1;
  end

  // IOMMU requests. The register count shows when a request leaves the queue, one at a
  // time. One request that the environment picks is followed to its completion, which
  // must come in the cycle it leaves, with its ID and status, unless an IOMMU reset came
  // after its acceptance.
  localparam int HELD_W = $clog2(IOMMU_QUEUE + 1) + 1;

  logic              [    HELD_W-1:0] held_r;
  logic              [    HELD_W-1:0] held_now;
  logic                             iommu_accept;
  logic                             retire;
  logic                             held_wrong;
  logic                             i_tracked_in_r;
  logic                             i_silent_r;
  logic                             i_started_r;
  logic              [    HELD_W-1:0] i_ahead_r;
  ist_iommu_req_t                   i_tracked_r;
  logic                             i_take;
  logic                             i_out;
  logic              [           1:0] local_starts_r;
  logic              [           1:0] apb_starts_r;
  logic                             i_waiting;
  logic                             i_waiting_idle_r;
  logic                             iommu_start;
  logic                             apb_start;
  logic                             local_start;

  assign iommu_accept = iommu_valid;
  assign held_now = HELD_W'(shoot_stat.iommu_count);
  assign retire = held_now != held_r;
  assign held_wrong = held_now != held_r && held_now != held_r - 1'b1;
  assign i_take = iommu_accept && i_iommu_track && !i_tracked_in_r;
  assign i_out = i_tracked_in_r && retire && i_ahead_r == '0;
  assign iommu_start = walk_start && iommu_running;
  assign apb_start = walk_start && fence_op.broadcast && !iommu_running;
  assign local_start = walk_start && !fence_op.broadcast && fence_op.kind != FK_ALL;
  // The followed request is at the head from the cycle in which the one ahead of it leaves
  assign i_waiting = i_tracked_in_r && (i_ahead_r == '0 || (i_ahead_r == HELD_W'(1) && retire)) && !i_started_r &&
      i_tracked_r.form != IOMMU_FORM_RSVD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      i_tracked_in_r <= 1'b0;
      i_silent_r <= 1'b0;
      i_started_r <= 1'b0;
      local_starts_r <= '0;
      apb_starts_r <= '0;
      i_waiting_idle_r <= 1'b0;
    end else begin
      held_r <= held_now + HELD_W'(iommu_accept);
      if (i_take) i_tracked_in_r <= 1'b1;
      else if (i_out) i_tracked_in_r <= 1'b0;
      if (i_take) i_silent_r <= 1'b0;
      else if (!i_iommu_rst_n) i_silent_r <= 1'b1;
      if (i_take) i_started_r <= 1'b0;
      else if (iommu_start && i_tracked_in_r && i_ahead_r == '0) i_started_r <= 1'b1;
      if (!i_waiting) begin
        local_starts_r <= '0;
        apb_starts_r <= '0;
      end else begin
        if (local_start && local_starts_r != 2'd3) local_starts_r <= local_starts_r + 1'b1;
        if (apb_start && apb_starts_r != 2'd3) apb_starts_r <= apb_starts_r + 1'b1;
      end
      i_waiting_idle_r <= i_waiting && idle && !mode_pending;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      i_tracked_r <= iommu_req;
      i_ahead_r <= held_now;
    end else if (retire && i_ahead_r != '0) begin
      i_ahead_r <= i_ahead_r - 1'b1;
    end
  end

  logic cpl_unexpected;
  logic cpl_wrong;
  logic i_start_wrong;
  logic i_turns_wrong;
  logic i_stalled;
  logic i_ready_wrong;

  assign cpl_unexpected = cpl_valid && !retire;
  assign cpl_wrong = i_out && (cpl_valid != (!i_silent_r && i_iommu_rst_n) ||
      (cpl_valid && (cpl_id != i_tracked_r.id ||
      cpl_status != (i_tracked_r.form == IOMMU_FORM_RSVD ? IOMMU_BAD_FORM : IOMMU_OK))));
  assign i_start_wrong = iommu_start && (held_now == '0 || (i_tracked_in_r && i_ahead_r == '0 &&
      (i_tracked_r.form == IOMMU_FORM_RSVD || fence_op.kind != ist_fence_kind_e'(i_tracked_r.form) ||
      fence_op.has_addr != i_tracked_r.has_addr || op_seen.vpn != i_tracked_r.vpn)));
  assign i_turns_wrong = local_starts_r > 2'd1 || apb_starts_r > 2'd1;
  assign i_stalled = i_waiting_idle_r && !walk_start;
  assign i_ready_wrong = iommu_ready != (i_iommu_rst_n && held_now != HELD_W'(IOMMU_QUEUE));

  // Checks
  logic refuse_wrong;
  logic count_wrong;
  logic issued_wrong;
  logic completed_wrong;
  logic start_wrong;
  logic order_wrong;
  logic op_moved;
  logic stalled;
  logic turn_missed;
  logic irq_wrong;
  logic irq_missed;
  logic pin_wrong;

  assign refuse_wrong = access_r && pslverr != (write_cmd && !accept);
  assign count_wrong = shoot_stat.bcast_count + 4'(accept_r) != count_r;
  assign issued_wrong = shoot_stat.bcast_issued != issued_r + SEQ_W'(accept_rr);
  assign completed_wrong = shoot_stat.bcast_completed != completed_r + SEQ_W'(completion_r);
  assign start_wrong = walk_start && phase_r != P_IDLE;
  assign order_wrong = array_start != array_due_r || port_start != port_due_r;
  assign op_moved = phase_r != P_IDLE && op_seen != op_r;
  assign stalled = bcast_waiting_r && !walk_start;
  assign turn_missed = bcast_waiting_r && last_local_r && walk_start && !(fence_op.broadcast && !iommu_running);
  assign irq_wrong = shoot_stat.bcast_done && (!completion_r || (tracked_done_r && !tracked_r.irq));
  assign irq_missed = tracked_done_r && tracked_r.irq && !shoot_stat.bcast_done;
  assign pin_wrong = irq_shoot != (irq_status_r && irq_enable_r);

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  a_refuse :
  assert property (@(posedge i_clk) !i_rst_n || !refuse_wrong);
  a_count :
  assert property (@(posedge i_clk) !i_rst_n || !count_wrong);
  a_issued :
  assert property (@(posedge i_clk) !i_rst_n || !issued_wrong);
  a_completed :
  assert property (@(posedge i_clk) !i_rst_n || !completed_wrong);
  a_head :
  assert property (@(posedge i_clk) !i_rst_n || !head_wrong);
  a_one_op :
  assert property (@(posedge i_clk) !i_rst_n || !start_wrong);
  a_phase_order :
  assert property (@(posedge i_clk) !i_rst_n || !order_wrong);
  a_op_kept :
  assert property (@(posedge i_clk) !i_rst_n || !op_moved);
  a_no_stall :
  assert property (@(posedge i_clk) !i_rst_n || !stalled);
  a_turns :
  assert property (@(posedge i_clk) !i_rst_n || !turn_missed);
  a_irq :
  assert property (@(posedge i_clk) !i_rst_n || !irq_wrong);
  a_irq_tracked :
  assert property (@(posedge i_clk) !i_rst_n || !irq_missed);
  a_irq_pin :
  assert property (@(posedge i_clk) !i_rst_n || !pin_wrong);

  c_full_then_done :
  cover property (@(posedge i_clk) i_rst_n && refused_r && completion_r);

  a_iommu_held :
  assert property (@(posedge i_clk) !i_rst_n || !held_wrong);
  a_iommu_ready :
  assert property (@(posedge i_clk) !i_rst_n || !i_ready_wrong);
  a_iommu_cpl_retires :
  assert property (@(posedge i_clk) !i_rst_n || !cpl_unexpected);
  a_iommu_cpl_tracked :
  assert property (@(posedge i_clk) !i_rst_n || !cpl_wrong);
  a_iommu_head :
  assert property (@(posedge i_clk) !i_rst_n || !i_start_wrong);
  a_iommu_turns :
  assert property (@(posedge i_clk) !i_rst_n || !i_turns_wrong);
  a_iommu_no_stall :
  assert property (@(posedge i_clk) !i_rst_n || !i_stalled);

  c_iommu_silent :
  cover property (@(posedge i_clk) i_rst_n && i_out && i_silent_r && held_r > 1);
  c_iommu_turns :
  cover property (@(posedge i_clk) i_rst_n && iommu_start && i_tracked_in_r && local_starts_r == 2'd1 &&
                  apb_starts_r == 2'd1);
`else
  a_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_r |-> pslverr == (write_cmd && !accept));
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shoot_stat.bcast_count + 4'(accept_r) == count_r);
  a_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shoot_stat.bcast_issued == issued_r + SEQ_W'(accept_rr));
  a_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shoot_stat.bcast_completed == completed_r + SEQ_W'(completion_r));
  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bcast_start |-> count_r > 4'(accept_r) && (!tracked_in_r || ahead_r != '0 || tracked_matches));
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_start |-> phase_r == P_IDLE);
  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) array_start == array_due_r && port_start == port_due_r);
  a_op_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != P_IDLE |-> op_seen == op_r);
  a_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bcast_waiting_r |-> walk_start);
  a_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bcast_waiting_r && last_local_r && walk_start |-> fence_op.broadcast);
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shoot_stat.bcast_done |-> completion_r && (!tracked_done_r || tracked_r.irq));
  a_irq_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_done_r && tracked_r.irq |-> shoot_stat.bcast_done);
  a_irq_pin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_shoot == (irq_status_r && irq_enable_r));

  c_full_then_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_r && completion_r);

  a_iommu_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_now == held_r || held_now == held_r - 1'b1);
  a_iommu_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iommu_ready == (i_iommu_rst_n && held_now != HELD_W'(IOMMU_QUEUE)));
  a_iommu_cpl_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_valid |-> retire);
  a_iommu_cpl_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out |-> cpl_valid == (!i_silent_r && i_iommu_rst_n) && (!cpl_valid || (cpl_id == i_tracked_r.id &&
      cpl_status == (i_tracked_r.form == IOMMU_FORM_RSVD ? IOMMU_BAD_FORM : IOMMU_OK))));
  a_iommu_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start_wrong);
  a_iommu_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_waiting |-> local_starts_r <= 2'd1 && apb_starts_r <= 2'd1);
  a_iommu_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_waiting_idle_r |-> walk_start);

  c_iommu_silent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_out && i_silent_r && held_r > 1);
`endif

endmodule
