// VMID slot table of the full build.
// Each of the 32 slots is free, live (mapping one VMID) or retired. A port asks for a slot
// when a miss of its core names a VMID without one, and we map a free slot, or retire the
// least recently used slot that no core is running and let the port wait. A guest fence
// retires its VMID's slot when the slices take the fence, or every live slot when it names
// no VMID, and a retired slot is free again once every slice has swept it and no port
// holds an issued probe that carries it.
module ist_shoot_slots
  import ist_pkg::*;
#(
    parameter int NUM_PORTS  = 8,
    parameter int NUM_SLICES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot requests and use at the ports
    input logic [NUM_PORTS-1:0]                     i_req_valid,
    input logic [NUM_PORTS-1:0][        VMID_W-1:0] i_req_vmid,
    input logic [NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] i_port_held,
    input logic [NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] i_port_running,

    // Shared-array phase of a fence
    input logic          i_fence_start,
    input ist_fence_op_t i_fence_op,

    // Background sweeps
    output logic [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] o_sweep_pending,
    input  logic [NUM_SLICES-1:0]                     i_sweep_done,
    input  logic [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] i_sweep_mask,

    // Live mappings, read by every port and slice
    output ist_slot_view_t o_view
);

  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int COUNT_W = SLOT_W + 1;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_LIVE    = 2'd1,
    SLOT_RETIRED = 2'd2
  } slot_state_e;

  slot_state_e [NUM_VMID_SLOTS-1:0]                 state_r;
  slot_state_e [NUM_VMID_SLOTS-1:0]                 state_nxt;
  logic        [NUM_VMID_SLOTS-1:0][    VMID_W-1:0] vmid_r;
  logic        [NUM_VMID_SLOTS-1:0][NUM_SLICES-1:0] sweep_left_r;
  logic        [NUM_VMID_SLOTS-1:0][NUM_SLICES-1:0] sweep_left_nxt;
  // older_r[i][j] is set while slot i was used less recently than slot j
  logic        [NUM_VMID_SLOTS-1:0]                 older_r        [NUM_VMID_SLOTS];

  logic        [NUM_VMID_SLOTS-1:0]                 live;
  logic        [NUM_VMID_SLOTS-1:0]                 free;
  logic        [NUM_VMID_SLOTS-1:0]                 retired;
  logic        [NUM_VMID_SLOTS-1:0]                 held_any;
  logic        [NUM_VMID_SLOTS-1:0]                 running_any;
  logic        [NUM_VMID_SLOTS-1:0]                 touched;

  // Request pick
  logic        [     NUM_PORTS-1:0]                 pick;
  // The one-hot grant selects the VMID
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    PORT_IDX_W-1:0]                 pick_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             pick_valid;
  logic        [        VMID_W-1:0]                 pick_vmid;
  logic        [NUM_VMID_SLOTS-1:0]                 pick_match;
  logic        [NUM_VMID_SLOTS-1:0]                 free_first;
  logic                                             alloc;
  logic        [NUM_VMID_SLOTS-1:0]                 alloc_onehot;
  logic        [       COUNT_W-1:0]                 retired_count;
  logic        [       COUNT_W-1:0]                 asking_count;

  // Retirement
  logic        [NUM_VMID_SLOTS-1:0]                 eligible;
  logic        [NUM_VMID_SLOTS-1:0]                 victim;
  logic                                             exhaust;
  logic        [NUM_VMID_SLOTS-1:0]                 fence_match;
  logic        [NUM_VMID_SLOTS-1:0]                 fence_retire;
  logic        [NUM_VMID_SLOTS-1:0]                 retire;
  logic        [NUM_VMID_SLOTS-1:0]                 drained;

  always_comb begin
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      live[i] = state_r[i] == SLOT_LIVE;
      free[i] = state_r[i] == SLOT_FREE;
      retired[i] = state_r[i] == SLOT_RETIRED;
    end
    held_any = '0;
    running_any = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_any = held_any | i_port_held[p];
      running_any = running_any | i_port_running[p];
    end
  end

  // One port request per cycle, in turn
  ist_rr_arb #(
      .N(NUM_PORTS)
  ) u_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(i_req_valid),
      .i_advance(pick_valid),
      .o_grant(pick),
      .o_grant_idx(pick_idx),
      .o_valid(pick_valid)
  );

  // A request is registered at its port, so the VMID may have been mapped for another
  // port in the meantime
  always_comb begin
    pick_vmid = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pick[p]) pick_vmid = pick_vmid | i_req_vmid[p];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      pick_match[i]  = live[i] && (vmid_r[i] == pick_vmid);
      fence_match[i] = live[i] && (!i_fence_op.has_vmid || (vmid_r[i] == i_fence_op.vmid));
    end
  end

  assign free_first = free & (~free + 1'b1);
  assign alloc = pick_valid && (pick_match == '0) && (free != '0);
  assign alloc_onehot = alloc ? free_first : '0;

  // Victim: the least recently used live slot that no core runs. Slots that no probe
  // carries go first, because a held slot stays retired until its probes are answered,
  // which can take several walks.
  assign eligible = ((live & ~running_any & ~held_any & ~fence_retire) != '0) ?
      (live & ~running_any & ~held_any & ~fence_retire) : (live & ~running_any & ~fence_retire);

  always_comb begin
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      victim[i] = eligible[i];
      for (int j = 0; j < NUM_VMID_SLOTS; j++) begin
        if ((j != i) && eligible[j] && !older_r[i][j]) victim[i] = 1'b0;
      end
    end
  end

  // A new retirement only while fewer slots are on their way to free than ports wait.
  // A retired slot that a probe still carries is not counted, because its walk may wait
  // on memory for as long as the system likes, for example until the waiting port has
  // been served.
  always_comb begin
    retired_count = '0;
    for (int i = 0; i < NUM_VMID_SLOTS; i++) retired_count = retired_count + COUNT_W'(retired[i] && !held_any[i]);
    asking_count = '0;
    for (int p = 0; p < NUM_PORTS; p++) asking_count = asking_count + COUNT_W'(i_req_valid[p]);
  end

  assign exhaust = pick_valid && (pick_match == '0) && (free == '0) && (retired_count < asking_count);
  assign fence_retire = (i_fence_start && ist_fence_by_slot(i_fence_op)) ? fence_match : '0;
  assign retire = fence_retire | (exhaust ? victim : '0);
  assign drained = retired & ~held_any;

  // Slot states and sweeps
  always_comb begin
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      state_nxt[i] = state_r[i];
      sweep_left_nxt[i] = sweep_left_r[i];
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (i_sweep_done[s] && i_sweep_mask[s][i]) sweep_left_nxt[i][s] = 1'b0;
      end
      if (alloc_onehot[i]) begin
        state_nxt[i] = SLOT_LIVE;
      end else if (retire[i]) begin
        state_nxt[i] = SLOT_RETIRED;
        sweep_left_nxt[i] = '1;
      end else if (drained[i] && (sweep_left_r[i] == '0)) begin
        state_nxt[i] = SLOT_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_VMID_SLOTS{SLOT_FREE}};
      vmid_r <= '0;
      sweep_left_r <= '0;
    end else begin
      state_r <= state_nxt;
      sweep_left_r <= sweep_left_nxt;
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        if (alloc_onehot[i]) vmid_r[i] <= pick_vmid;
      end
    end
  end

  // Use order. Every slot that a core runs or a probe carries this cycle, and a new
  // mapping, moves ahead of the rest and keeps its order among them.
  assign touched = running_any | held_any | alloc_onehot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        for (int j = 0; j < NUM_VMID_SLOTS; j++) older_r[i][j] <= i < j;
      end
    end else begin
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        for (int j = 0; j < NUM_VMID_SLOTS; j++) begin
          if (touched[i] && !touched[j]) older_r[i][j] <= 1'b0;
          else if (!touched[i] && touched[j]) older_r[i][j] <= 1'b1;
        end
      end
    end
  end

  // Outputs
  always_comb begin
    o_view.live = live;
    o_view.vmid = vmid_r;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < NUM_VMID_SLOTS; i++) o_sweep_pending[s][i] = sweep_left_r[i][s];
    end
  end

  // Checks
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alloc_onehot));
  a_one_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(victim));
  a_victim_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible != '0) |-> (victim != '0));
  a_request_vmid_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_match));
  a_fence_vmid_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_op.has_vmid |-> $onehot0(fence_match));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_onehot & ~free) == '0);
  a_retire_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (retire & ~live) == '0);
  a_victim_not_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exhaust |-> (victim & running_any) == '0);

  for (genvar i = 0; i < NUM_VMID_SLOTS; i++) begin : g_slot_check
    a_free_to_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] == SLOT_FREE |=> state_r[i] inside {SLOT_FREE, SLOT_LIVE});
    a_live_to_retired :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] == SLOT_LIVE |=> state_r[i] inside {SLOT_LIVE, SLOT_RETIRED});
    a_retired_to_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] == SLOT_RETIRED |=> state_r[i] inside {SLOT_RETIRED, SLOT_FREE});
    a_free_swept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[i] == SLOT_FREE |-> sweep_left_r[i] == '0);
    a_free_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        state_r[i]
    ) == SLOT_RETIRED && state_r[i] == SLOT_FREE |-> $past(
        held_any[i]
    ) == 1'b0);
    a_live_vmid_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(live[i]) && live[i] |-> $stable(vmid_r[i]));
  end

  // A sweep finishes only for slots that were waiting for it
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_sweep_check
    a_sweep_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_sweep_done[s] |-> (i_sweep_mask[s] & ~o_sweep_pending[s]) == '0);
  end

endmodule
