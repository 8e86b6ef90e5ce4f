// ist_shoot_slots with its own slot states built from the view, for SymbiYosys and the Verilator run
module ist_shoot_slots_props
  import ist_pkg::*;
#(
    parameter int NUM_PORTS  = 2,
    parameter int NUM_SLICES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic          [ NUM_PORTS-1:0]                     i_req_valid,
    input logic          [ NUM_PORTS-1:0][        VMID_W-1:0] i_req_vmid,
    input logic          [ NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] i_port_held,
    input logic          [ NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] i_port_running,
    input logic                                               i_fence_start,
    input ist_fence_op_t                                      i_fence_op,
    input logic          [NUM_SLICES-1:0]                     i_sweep_done,
    input logic          [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] i_sweep_mask
);

  // A port holds a slot only through probes issued while the slot was live in that cycle or
  // the one before (the miss queue reads the view a cycle late), and a slice sweeps only
  // pending slots
  logic           [     NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] port_held;
  logic           [     NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] port_held_r;
  logic           [    NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] sweep_mask;
  logic           [    NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] sweep_pending;
  ist_slot_view_t                                          view;
  logic           [NUM_VMID_SLOTS-1:0]                     live;
  logic           [NUM_VMID_SLOTS-1:0]                     live_r;
  logic           [NUM_VMID_SLOTS-1:0]                     live_rr;

  assign live = view.live;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) port_held[p] = i_port_held[p] & (port_held_r[p] | live_rr | live_r | live);
    for (int s = 0; s < NUM_SLICES; s++) sweep_mask[s] = i_sweep_mask[s] & sweep_pending[s];
  end

  ist_shoot_slots #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_slots (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(i_req_valid),
      .i_req_vmid(i_req_vmid),
      .i_port_held(port_held),
      .i_port_running(i_port_running),
      .i_fence_start(i_fence_start),
      .i_fence_op(i_fence_op),
      .o_sweep_pending(sweep_pending),
      .i_sweep_done(i_sweep_done),
      .i_sweep_mask(sweep_mask),
      .o_view(view)
  );

  logic [NUM_VMID_SLOTS-1:0] held_any;
  logic [NUM_VMID_SLOTS-1:0] running_any;

  always_comb begin
    held_any = '0;
    running_any = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_any = held_any | port_held[p];
      running_any = running_any | i_port_running[p];
    end
  end

  // Slot states as the view shows them. A slot that leaves the live set is retired, and
  // it is free from the cycle after one in which no sweep is pending and no port holds it.
  logic [NUM_VMID_SLOTS-1:0]                 free_r;
  logic [NUM_VMID_SLOTS-1:0]                 free_prev_r;
  logic [NUM_VMID_SLOTS-1:0]                 retired_now;
  logic [NUM_VMID_SLOTS-1:0]                 raised;
  logic [NUM_VMID_SLOTS-1:0]                 idle_free;
  logic [NUM_VMID_SLOTS-1:0][    VMID_W-1:0] vmid_r;
  logic [NUM_VMID_SLOTS-1:0][NUM_SLICES-1:0] pending_r;
  logic [NUM_VMID_SLOTS-1:0][NUM_SLICES-1:0] pending_expected;
  logic [NUM_VMID_SLOTS-1:0]                 fence_hit_r;
  logic [NUM_VMID_SLOTS-1:0]                 victim_ok_r;

  assign retired_now = live_r & ~live;
  assign raised = live & ~live_r;
  assign idle_free = free_r & ~live;

  always_comb begin
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      for (int s = 0; s < NUM_SLICES; s++) pending_expected[i][s] = retired_now[i] || pending_r[i][s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      live_rr <= '0;
      free_r <= '1;
      free_prev_r <= '1;
      pending_r <= '0;
      port_held_r <= '0;
      fence_hit_r <= '0;
      victim_ok_r <= '0;
    end else begin
      live_r <= live;
      live_rr <= live_r;
      free_prev_r <= free_r;
      port_held_r <= port_held;
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        if (live[i]) free_r[i] <= 1'b0;
        else if (!free_r[i]) free_r[i] <= pending_expected[i] == '0 && !held_any[i];
        for (int s = 0; s < NUM_SLICES; s++) begin
          pending_r[i][s] <= pending_expected[i][s] && !(i_sweep_done[s] && sweep_mask[s][i]);
        end
        fence_hit_r[i] <= i_fence_start && ist_fence_by_slot(i_fence_op) && live[i] &&
            (!i_fence_op.has_vmid || (view.vmid[i] == i_fence_op.vmid));
        victim_ok_r[i] <= i_req_valid != '0 && idle_free == '0 && !running_any[i];
      end
    end
  end

  always_ff @(posedge i_clk) vmid_r <= view.vmid;

  // Slot 0 mapped again after a retirement
  logic retired_once_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retired_once_r <= 1'b0;
    else if (retired_now[0]) retired_once_r <= 1'b1;
  end

  // Checks of the view
  logic                      duplicate;
  logic                      vmid_moved;
  logic                      pending_wrong;
  logic [NUM_VMID_SLOTS-1:0] lower_free;
  logic                      raise_wrong;
  logic                      retire_wrong;
  logic                      fence_missed;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      for (int j = i + 1; j < NUM_VMID_SLOTS; j++) begin
        if (live[i] && live[j] && view.vmid[i] == view.vmid[j]) duplicate = 1'b1;
      end
    end
  end

  always_comb begin
    vmid_moved = 1'b0;
    pending_wrong = 1'b0;
    raise_wrong = 1'b0;
    retire_wrong = 1'b0;
    fence_missed = 1'b0;
    lower_free = '0;
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      if (live_r[i] && live[i] && view.vmid[i] != vmid_r[i]) vmid_moved = 1'b1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sweep_pending[s][i] != pending_expected[i][s]) pending_wrong = 1'b1;
      end
      if (raised[i] && (!free_prev_r[i] || lower_free != '0)) raise_wrong = 1'b1;
      if (retired_now[i] && !fence_hit_r[i] && !victim_ok_r[i]) retire_wrong = 1'b1;
      if (fence_hit_r[i] && live[i]) fence_missed = 1'b1;
      lower_free[i] = free_prev_r[i] && !live_r[i];
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  a_unique :
  assert property (@(posedge i_clk) !i_rst_n || !duplicate);
  a_vmid_kept :
  assert property (@(posedge i_clk) !i_rst_n || !vmid_moved);
  a_pending :
  assert property (@(posedge i_clk) !i_rst_n || !pending_wrong);
  a_map_free :
  assert property (@(posedge i_clk) !i_rst_n || !raise_wrong);
  a_retire_cause :
  assert property (@(posedge i_clk) !i_rst_n || !retire_wrong);
  a_fence_retires :
  assert property (@(posedge i_clk) !i_rst_n || !fence_missed);
  a_one_map :
  assert property (@(posedge i_clk) !i_rst_n || (raised & (raised - 1'b1)) == '0);

  c_reuse :
  cover property (@(posedge i_clk) i_rst_n && raised[0] && retired_once_r);
  c_retire_two :
  cover property (@(posedge i_clk) i_rst_n && (retired_now & (retired_now - 1'b1)) != '0);
`else
  a_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate);
  a_vmid_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !vmid_moved);
  a_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_wrong);
  a_map_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raised != '0 |-> !raise_wrong);
  a_retire_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_now != '0 |-> !retire_wrong);
  a_fence_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_hit_r != '0 |-> !fence_missed);
  a_one_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(raised));

  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) raised[0] && retired_once_r);
  c_retire_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !$onehot0(retired_now));
`endif

endmodule
