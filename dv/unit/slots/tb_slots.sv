// VMID slot testbench: the slot table with two slices that sweep for it
module tb_slots
  import ist_pkg::*;
#(
    parameter int NUM_SETS = 16
);

  localparam int NUM_PORTS = 2;
  localparam int NUM_SLICES = 2;
  localparam int WAIT_LIMIT = 20000;
  // Slot states as the table encodes them
  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_RETIRED = 2'd2;

  logic clk = 1'b0;
  logic rst_n;

  // Table connections
  logic [NUM_PORTS-1:0] req_valid;
  logic [NUM_PORTS-1:0][VMID_W-1:0] req_vmid;
  logic [NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] held;
  logic [NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] running;
  logic fence_start;
  ist_fence_op_t fence_op;
  logic [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] sweep_pending;
  logic [NUM_SLICES-1:0] sweep_done;
  logic [NUM_SLICES-1:0][NUM_VMID_SLOTS-1:0] sweep_mask;
  ist_slot_view_t view;

  // Slice connections
  logic init_done[NUM_SLICES];
  logic probe_valid[NUM_SLICES];
  logic probe_ready[NUM_SLICES];
  ist_slice_probe_t probe[NUM_SLICES];
  logic res_valid[NUM_SLICES];
  ist_result_t res[NUM_SLICES];
  logic miss_valid[NUM_SLICES];
  ist_probe_t miss[NUM_SLICES];
  logic giant_fix_valid[NUM_SLICES];
  ist_giant_fix_t giant_fix[NUM_SLICES];
  logic fill_valid[NUM_SLICES];
  ist_entry_t fill[NUM_SLICES];
  logic fill_ready[NUM_SLICES];
  logic fill_busy[NUM_SLICES];
  logic fence_done[NUM_SLICES];
  ist_err_t err[NUM_SLICES];
  logic inj_taken[NUM_SLICES];
  ist_retire_list_t retire;
  ist_inj_t inj;

  ist_shoot_slots #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_slots (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(req_valid),
      .i_req_vmid(req_vmid),
      .i_port_held(held),
      .i_port_running(running),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_sweep_pending(sweep_pending),
      .i_sweep_done(sweep_done),
      .i_sweep_mask(sweep_mask),
      .o_view(view)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    ist_slice #(
        .NUM_SETS(NUM_SETS),
        .SLOTS(1'b1)
    ) u_slice (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_slice_id(INST_W'(s)),
        .i_global_mode(1'b1),
        .i_ctrl_global_mode(1'b1),
        .o_init_done(init_done[s]),
        .i_probe_valid(probe_valid[s]),
        .o_probe_ready(probe_ready[s]),
        .i_probe(probe[s]),
        .o_res_valid(res_valid[s]),
        .o_res(res[s]),
        .i_res_ready(1'b1),
        .o_miss_valid(miss_valid[s]),
        .o_miss(miss[s]),
        .i_miss_ready(1'b1),
        .o_giant_fix_valid(giant_fix_valid[s]),
        .o_giant_fix(giant_fix[s]),
        .i_fill_valid(fill_valid[s]),
        .i_fill(fill[s]),
        .o_fill_ready(fill_ready[s]),
        .o_fill_busy(fill_busy[s]),
        .i_fence_start(fence_start),
        .i_fence_op(fence_op),
        .o_fence_done(fence_done[s]),
        .i_slot_view(view),
        .i_sweep_pending(sweep_pending[s]),
        .o_sweep_done(sweep_done[s]),
        .o_sweep_mask(sweep_mask[s]),
        .i_retire(retire),
        .o_err(err[s]),
        .i_inj(inj),
        .o_inj_taken(inj_taken[s])
    );
  end

  always #5 clk = !clk;

  string test_name;
  int errors;
  longint cycle;
  int sweeps_seen[NUM_SLICES];

  // Every slot that each slice has swept since it was last retired, as the table must see it
  bit [NUM_VMID_SLOTS-1:0] swept_since_retire[NUM_SLICES];
  bit [NUM_VMID_SLOTS-1:0] live_before;
  bit [NUM_VMID_SLOTS-1:0] was_retired;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants checked every cycle from the outputs alone, sampled between edges
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        for (int j = i + 1; j < NUM_VMID_SLOTS; j++) begin
          if (view.live[i] && view.live[j] && (view.vmid[i] == view.vmid[j]))
            fail($sformatf("slots %0d and %0d both map VMID %0d", i, j, view.vmid[i]));
        end
        // A slot that becomes live again must have been swept by every slice
        if (view.live[i] && !live_before[i] && was_retired[i]) begin
          for (int s = 0; s < NUM_SLICES; s++) begin
            if (!swept_since_retire[s][i]) fail($sformatf("slot %0d reused before slice %0d swept it", i, s));
          end
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sweep_done[s]) begin
          sweeps_seen[s]++;
          swept_since_retire[s] |= sweep_mask[s];
        end
      end
      for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
        if (live_before[i] && !view.live[i]) begin
          was_retired[i] = 1'b1;
          for (int s = 0; s < NUM_SLICES; s++) swept_since_retire[s][i] = 1'b0;
        end
      end
      live_before <= view.live;
    end else begin
      live_before <= '0;
      was_retired = '0;
      for (int s = 0; s < NUM_SLICES; s++) swept_since_retire[s] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = '0;
    req_vmid = '0;
    held = '0;
    running = '0;
    fence_start = 1'b0;
    fence_op = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      probe_valid[s] = 1'b0;
      probe[s] = '0;
      fill_valid[s] = 1'b0;
      fill[s] = '0;
    end
    step(3);
    rst_n = 1'b1;
    for (int c = 0; c < 4 * NUM_SETS + 20; c++) begin
      step();
      if (init_done[0] && init_done[1]) break;
    end
    if (!(init_done[0] && init_done[1])) fail("slices do not initialize");
    if (view.live != '0) fail("slots live after reset");
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sweep_pending[s] != '0) fail("sweeps pending after reset");
    end
  endtask

  function automatic int slot_of(input logic [VMID_W-1:0] vmid);
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      if (view.live[i] && (view.vmid[i] == vmid)) return i;
    end
    return -1;
  endfunction

  function automatic int live_count();
    return $countones(view.live);
  endfunction

  // A port asks until its VMID is mapped, as a port does, and returns the slot and wait
  task automatic map_vmid(input int port, input logic [VMID_W-1:0] vmid, output int slot, output int waited);
    waited = 0;
    slot = slot_of(vmid);
    while (slot < 0 && waited < WAIT_LIMIT) begin
      req_valid[port] = 1'b1;
      req_vmid[port] = vmid;
      step();
      waited++;
      slot = slot_of(vmid);
    end
    req_valid[port] = 1'b0;
    if (slot < 0) fail($sformatf("VMID %0d never mapped", vmid));
  endtask

  function automatic ist_entry_t guest_entry(input logic [VMID_W-1:0] vmid, input int slot, input logic [VPN_W-1:0] vpn,
                                             input logic [PPN_W-1:0] ppn);
    ist_entry_t e;
    e = '0;
    e.vpn = vpn;
    e.ppn = ppn;
    e.size = SZ_4K;
    e.leaf_size = SZ_4K;
    e.stage = STG_VSG;
    e.asid = 16'h0011;
    e.vmid = vmid;
    e.slot = SLOT_W'(slot);
    e.perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b1, d: 1'b1};
    e.gperm = '{r: 1'b1, w: 1'b1, x: 1'b0, d: 1'b1};
    return e;
  endfunction

  function automatic ist_key_t key_of(input logic [VMID_W-1:0] vmid, input int slot, input logic [VPN_W-1:0] vpn);
    ist_key_t k;
    k = '0;
    k.vpn = vpn;
    k.stage = STG_VSG;
    k.asid = 16'h0011;
    k.vmid = vmid;
    k.slot = SLOT_W'(slot);
    return k;
  endfunction

  // The walker leaves the slot field of a fill at zero, and the slice chooses the slot
  task automatic do_fill(input int s, input ist_entry_t e);
    int c;
    fill[s] = e;
    fill[s].slot = '0;
    fill_valid[s] = 1'b1;
    c = 0;
    #1;
    while (!fill_ready[s] && c < WAIT_LIMIT) begin
      step();
      #1;
      c++;
    end
    step();
    fill_valid[s] = 1'b0;
    c = 0;
    while (fill_busy[s] && c < WAIT_LIMIT) begin
      step();
      c++;
    end
    step(2);
  endtask

  task automatic do_probe(input int s, input ist_key_t key, output bit hit, output ist_entry_t answer);
    int c;
    probe[s] = '0;
    probe[s].probe.key = key;
    probe_valid[s] = 1'b1;
    c = 0;
    #1;
    while (!probe_ready[s] && c < WAIT_LIMIT) begin
      step();
      #1;
      c++;
    end
    step();
    probe_valid[s] = 1'b0;
    hit = 1'b0;
    answer = '0;
    c = 0;
    while (c < WAIT_LIMIT) begin
      #1;
      if (res_valid[s]) begin
        hit = 1'b1;
        answer = res[s].entry;
        break;
      end
      if (miss_valid[s]) break;
      step();
      c++;
    end
    if (c >= WAIT_LIMIT) fail("probe never answered");
    step();
  endtask

  task automatic expect_ppn(input int s, input ist_key_t key, input logic [PPN_W-1:0] ppn, input string what);
    bit hit;
    ist_entry_t answer;
    do_probe(s, key, hit, answer);
    if (!hit) fail($sformatf("%s: expected a hit", what));
    else if (answer.ppn != ppn) fail($sformatf("%s: hit with PPN %0h, expected %0h", what, answer.ppn, ppn));
  endtask

  task automatic expect_miss(input int s, input ist_key_t key, input string what);
    bit hit;
    ist_entry_t answer;
    do_probe(s, key, hit, answer);
    if (hit) fail($sformatf("%s: expected a miss, got PPN %0h of VMID %0d", what, answer.ppn, answer.vmid));
  endtask

  // Shared-array phase of a fence: returns the cycles until both slices acknowledged
  task automatic array_fence(input ist_fence_op_t op, output int cycles);
    bit [NUM_SLICES-1:0] seen;
    fence_op = op;
    fence_start = 1'b1;
    step();
    fence_start = 1'b0;
    seen = '0;
    cycles = 1;
    while (seen != '1 && cycles < WAIT_LIMIT) begin
      for (int s = 0; s < NUM_SLICES; s++) if (fence_done[s]) seen[s] = 1'b1;
      if (seen == '1) break;
      step();
      cycles++;
    end
    if (seen != '1) fail("fence never acknowledged");
  endtask

  function automatic ist_fence_op_t vmid_fence(input ist_fence_kind_e kind, input logic [VMID_W-1:0] vmid,
                                               input bit has_addr, input logic [VPN_W-1:0] vpn);
    ist_fence_op_t op;
    op = '0;
    op.kind = kind;
    op.has_vmid = 1'b1;
    op.vmid = vmid;
    op.has_addr = has_addr;
    op.vpn = vpn;
    op.broadcast = 1'b1;
    return op;
  endfunction

  // Wait until a slot is free again, counting cycles
  task automatic wait_not_retired(input int slot, output int cycles);
    cycles = 0;
    while (cycles < WAIT_LIMIT) begin
      if (u_slots.state_r[slot] == STATE_FREE) break;
      step();
      cycles++;
    end
    if (cycles >= WAIT_LIMIT) fail($sformatf("slot %0d never freed", slot));
  endtask


  // Host probes offered to both slices in every cycle while traffic_on is set, so that a
  // sweep gets only its own share of S1. Results are taken and dropped.
  // A probe stays offered until it is taken, and the last one is taken before traffic stops.
  bit traffic_on;
  int traffic_count;
  bit traffic_taken[NUM_SLICES];

  always @(negedge clk) begin
    if ((traffic_on || traffic_count != 0) && rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (traffic_taken[s] || !probe_valid[s]) begin
          probe_valid[s] = traffic_on;
          if (traffic_on) begin
            probe[s] = '0;
            probe[s].probe.key.vpn = 38'h3_0000 + 38'(traffic_count * 7 + s);
            probe[s].probe.key.stage = STG_S;
          end
        end
      end
      traffic_count++;
      #1;
      for (int s = 0; s < NUM_SLICES; s++) traffic_taken[s] = probe_valid[s] && probe_ready[s];
      if (!traffic_on && !probe_valid[0] && !probe_valid[1]) traffic_count = 0;
    end
  end

  function automatic ist_fence_op_t guest_fence(input ist_fence_kind_e kind, input bit has_addr,
                                                input logic [VPN_W-1:0] vpn);
    ist_fence_op_t op;
    op = '0;
    op.kind = kind;
    op.has_addr = has_addr;
    op.vpn = vpn;
    op.broadcast = 1'b1;
    return op;
  endfunction

  function automatic ist_entry_t host_entry(input logic [VPN_W-1:0] vpn, input logic [PPN_W-1:0] ppn);
    ist_entry_t e;
    e = guest_entry(14'd0, 0, vpn, ppn);
    e.stage = STG_S;
    e.vmid = '0;
    return e;
  endfunction

  function automatic ist_key_t host_key(input logic [VPN_W-1:0] vpn);
    ist_key_t k;
    k = key_of(14'd0, 0, vpn);
    k.stage = STG_S;
    return k;
  endfunction

  // Map VMIDs base + 1 to base + 32 so that every slot is live, and give each a guest word
  // at its own address in both slices
  task automatic fill_table(input int base, output int slots[NUM_VMID_SLOTS]);
    int waited;
    for (int v = 0; v < NUM_VMID_SLOTS; v++) begin
      map_vmid(v % NUM_PORTS, 14'(base + v + 1), slots[v], waited);
      for (int s = 0; s < NUM_SLICES; s++) do_fill(s, guest_entry(14'(base + v + 1), slots[v], 38'h4_0000 + 38'(v * 4099),
                                                                   44'h0d000 + 44'(v)));
    end
    if (view.live != '1) fail("32 VMIDs did not fill the table");
  endtask

  // Cycles from now until the slot table has a free slot again
  task automatic wait_any_free(output int cycles);
    cycles = 0;
    while (cycles < 8 * WAIT_LIMIT) begin
      for (int i = 0; i < NUM_VMID_SLOTS; i++) if (u_slots.state_r[i] == STATE_FREE) return;
      step();
      cycles++;
    end
    fail("no slot freed after the retirement");
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Distinct VMIDs get distinct slots, and a mapped VMID is never mapped again
  task automatic test_alloc();
    int slot;
    int waited;
    int first;
    map_vmid(0, 14'd10, first, waited);
    if (waited > 4) fail($sformatf("first mapping took %0d cycles", waited));
    // Both ports ask for one new VMID in the same cycles
    req_valid = '1;
    req_vmid[0] = 14'd20;
    req_vmid[1] = 14'd20;
    step(6);
    req_valid = '0;
    step(2);
    if (live_count() != 2) fail($sformatf("two VMIDs asked for, %0d slots live", live_count()));
    if (slot_of(14'd10) != first) fail("VMID 10 moved to another slot");
    for (int v = 100; v < 120; v++) begin
      map_vmid(v % 2, 14'(v), slot, waited);
    end
    if (live_count() != 22) fail($sformatf("22 VMIDs mapped, %0d slots live", live_count()));
    // Asking again for a mapped VMID changes nothing
    req_valid[1] = 1'b1;
    req_vmid[1] = 14'd105;
    step(5);
    req_valid[1] = 1'b0;
    step(2);
    if (live_count() != 22) fail("a request for a mapped VMID took another slot");
    $display("INFO first mapping in %0d cycles, 22 slots live", waited);
  endtask

  // A VMID fence retires the slot at once and the slices acknowledge in a cycle. Words
  // of the slot are dead right away, other guests keep theirs, and the sweep clears the
  // words before the slot is mapped again.
  task automatic test_retire_fence();
    int slot_a;
    int slot_b;
    int slot_again;
    int waited;
    int cycles;
    int free_cycles;
    ist_entry_t ea;
    ist_entry_t eb;
    map_vmid(0, 14'd7, slot_a, waited);
    map_vmid(0, 14'd8, slot_b, waited);
    ea = guest_entry(14'd7, slot_a, 38'h12345, 44'h0a000);
    eb = guest_entry(14'd8, slot_b, 38'h12345, 44'h0b000);
    for (int s = 0; s < NUM_SLICES; s++) begin
      do_fill(s, ea);
      do_fill(s, eb);
      expect_ppn(s, key_of(14'd7, slot_a, 38'h12345), 44'h0a000, "VMID 7 before its fence");
      expect_ppn(s, key_of(14'd8, slot_b, 38'h12345), 44'h0b000, "VMID 8 before the fence");
    end
    array_fence(vmid_fence(FK_GVMA, 14'd7, 1'b1, 38'h00777), cycles);
    if (cycles > 2) fail($sformatf("slot fence took %0d cycles in the slices", cycles));
    if (view.live[slot_a]) fail("slot still live after its fence");
    if (slot_of(14'd7) >= 0) fail("VMID 7 still mapped after its fence");
    // A probe that still carries the old slot misses before the sweep has run
    expect_miss(0, key_of(14'd7, slot_a, 38'h12345), "old slot right after the fence");
    expect_ppn(1, key_of(14'd8, slot_b, 38'h12345), 44'h0b000, "VMID 8 after VMID 7's fence");
    wait_not_retired(slot_a, free_cycles);
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (u_slots.sweep_left_r[slot_a] != '0) fail("slot freed with a sweep pending");
    end
    // The lowest free slot is taken first, so VMID 7 gets its old slot back
    map_vmid(1, 14'd7, slot_again, waited);
    if (slot_again != slot_a) fail($sformatf("VMID 7 got slot %0d, expected %0d", slot_again, slot_a));
    for (int s = 0; s < NUM_SLICES; s++) begin
      expect_miss(s, key_of(14'd7, slot_again, 38'h12345), "swept word after the slot came back");
      expect_ppn(s, key_of(14'd8, slot_b, 38'h12345), 44'h0b000, "VMID 8 after the sweep");
    end
    $display("INFO slices acknowledged in %0d cycles, slot free %0d cycles later", cycles, free_cycles);
  endtask

  // Guest address fences of either kind retire the slot too, and a host fence does not
  task automatic test_fence_kinds();
    int slot;
    int waited;
    int cycles;
    ist_fence_op_t op;
    map_vmid(0, 14'd30, slot, waited);
    array_fence(vmid_fence(FK_VVMA, 14'd30, 1'b1, 38'h00001), cycles);
    step();
    if (slot_of(14'd30) >= 0) fail("HFENCE.VVMA of one address left the slot live");
    map_vmid(0, 14'd31, slot, waited);
    op = vmid_fence(FK_VVMA, 14'd31, 1'b0, '0);
    op.has_asid = 1'b1;
    op.asid = 16'h0011;
    array_fence(op, cycles);
    step();
    if (slot_of(14'd31) >= 0) fail("HFENCE.VVMA of one ASID left the slot live");
    map_vmid(0, 14'd32, slot, waited);
    op = '0;
    op.kind = FK_VMA;
    op.has_addr = 1'b1;
    op.vpn = 38'h00001;
    array_fence(op, cycles);
    step();
    if (slot_of(14'd32) != slot) fail("a host address fence retired a guest slot");
    if (cycles < 2) fail("a host address fence finished without reading its sets");
  endtask

  // More VMIDs than slots: the least recently used slot that no core runs is retired,
  // the asking port waits for its sweep, and running slots are never taken
  task automatic test_exhaust();
    int slots[int];
    int slot;
    int waited;
    int victim_expected;
    int max_wait;
    for (int v = 1; v <= NUM_VMID_SLOTS; v++) begin
      map_vmid(0, 14'(v), slot, waited);
      slots[v] = slot;
    end
    if (view.live != '1) fail("32 VMIDs did not fill the table");
    // Cores run VMIDs 1 and 2, so the oldest slot that nobody runs holds VMID 3
    running[0] = '0;
    running[0][slots[1]] = 1'b1;
    running[1] = '0;
    running[1][slots[2]] = 1'b1;
    victim_expected = slots[3];
    req_valid[1] = 1'b1;
    req_vmid[1] = 14'd200;
    step(3);
    if (view.live[victim_expected]) fail("VMID 3's slot was not retired");
    if (live_count() != NUM_VMID_SLOTS - 1) fail($sformatf("%0d slots retired for one request", NUM_VMID_SLOTS - live_count()));
    if (slot_of(14'd200) >= 0) fail("VMID 200 mapped before the sweep");
    map_vmid(1, 14'd200, slot, waited);
    if (slot != victim_expected) fail($sformatf("VMID 200 got slot %0d, expected %0d", slot, victim_expected));
    if (waited < NUM_SETS) fail($sformatf("VMID 200 mapped after %0d cycles, before a sweep could finish", waited));
    $display("INFO first exhaustion waited %0d cycles", waited);
    // Forty-eight more guests in turn; the running ones stay
    max_wait = 0;
    for (int v = 300; v < 348; v++) begin
      map_vmid(v % 2, 14'(v), slot, waited);
      if (waited > max_wait) max_wait = waited;
      if (slot == slots[1] || slot == slots[2]) fail($sformatf("VMID %0d took a running slot", v));
    end
    if (slot_of(14'd1) != slots[1] || slot_of(14'd2) != slots[2]) fail("a running VMID lost its slot");
    if (live_count() > NUM_VMID_SLOTS) fail("more live slots than the table holds");
    running = '0;
    $display("INFO 48 more VMIDs mapped, longest wait %0d cycles", max_wait);
  endtask

  // The victim is the least recently used slot. A probe that holds a slot for one cycle
  // and a core that runs one for one cycle each make that slot the most recent.
  task automatic test_victim_order();
    int slots[int];
    int slot;
    int waited;
    for (int v = 1; v <= NUM_VMID_SLOTS; v++) begin
      map_vmid(0, 14'(v + 400), slot, waited);
      slots[v] = slot;
    end
    if (view.live != '1) fail("32 VMIDs did not fill the table");
    step(2);
    held[1][slots[1]] = 1'b1;
    step();
    held[1] = '0;
    running[0][slots[2]] = 1'b1;
    step();
    running[0] = '0;
    step(2);
    req_valid[1] = 1'b1;
    req_vmid[1] = 14'd500;
    step(3);
    req_valid[1] = 1'b0;
    if (!view.live[slots[1]]) fail("the slot that a probe held last was retired");
    if (!view.live[slots[2]]) fail("the slot that a core ran last was retired");
    if (view.live[slots[3]]) fail("the least recently used slot was not retired");
    if (live_count() != NUM_VMID_SLOTS - 1) fail($sformatf("%0d slots retired for one request", NUM_VMID_SLOTS - live_count()));
    map_vmid(1, 14'd500, slot, waited);
    if (slot != slots[3]) fail($sformatf("VMID 500 got slot %0d, expected %0d", slot, slots[3]));
  endtask

  // A late fill from a walk of a VMID whose slot was retired and given to another guest.
  // It must not land under the new guest, whose probe would then hit the old guest's
  // host page.
  task automatic test_late_fill();
    int slot_a;
    int slot_b;
    int slot_a2;
    int waited;
    int cycles;
    int free_cycles;
    ist_entry_t ea;
    ist_entry_t eb;
    // Fill all slots but one, so that a freed slot is the only one left
    for (int v = 1; v < NUM_VMID_SLOTS; v++) map_vmid(0, 14'(v + 500), slot_a, waited);
    map_vmid(0, 14'd5, slot_a, waited);
    ea = guest_entry(14'd5, slot_a, 38'h0abcd, 44'h0aaaa);
    do_fill(0, ea);
    expect_ppn(0, key_of(14'd5, slot_a, 38'h0abcd), 44'h0aaaa, "VMID 5 before retirement");
    array_fence(vmid_fence(FK_VVMA, 14'd5, 1'b0, '0), cycles);
    wait_not_retired(slot_a, free_cycles);
    map_vmid(1, 14'd6, slot_b, waited);
    if (slot_b != slot_a) fail("the freed slot was not reused");
    // The walk of VMID 5 fills now, after its slot went to VMID 6
    do_fill(0, ea);
    expect_miss(0, key_of(14'd6, slot_b, 38'h0abcd), "VMID 6 after VMID 5's late fill");
    expect_miss(0, key_of(14'd5, slot_a, 38'h0abcd), "VMID 5 with its old slot after the late fill");
    eb = guest_entry(14'd6, slot_b, 38'h0abcd, 44'h0bbbb);
    do_fill(0, eb);
    expect_ppn(0, key_of(14'd6, slot_b, 38'h0abcd), 44'h0bbbb, "VMID 6's own fill");
    // With a new slot of its own, VMID 5's fill lands there and VMID 6 keeps its page
    slot_a2 = slot_of(14'd520);
    array_fence(vmid_fence(FK_GVMA, 14'd520, 1'b0, '0), cycles);
    wait_not_retired(slot_a2, free_cycles);
    map_vmid(0, 14'd5, slot_a2, waited);
    do_fill(0, ea);
    expect_ppn(0, key_of(14'd5, slot_a2, 38'h0abcd), 44'h0aaaa, "VMID 5 under its new slot");
    expect_ppn(0, key_of(14'd6, slot_b, 38'h0abcd), 44'h0bbbb, "VMID 6 after VMID 5 came back");
    // Fills racing the retirement of their slot, at every offset
    for (int offset = 0; offset < 8; offset++) begin
      int slot_c;
      map_vmid(0, 14'd40, slot_c, waited);
      fork
        do_fill(0, guest_entry(14'd40, slot_c, 38'h0c000 + 38'(offset), 44'h0cccc));
        begin
          step(offset);
          array_fence(vmid_fence(FK_GVMA, 14'd40, 1'b0, '0), cycles);
        end
      join
      wait_not_retired(slot_c, free_cycles);
      map_vmid(0, 14'd41, slot_a2, waited);
      expect_miss(0, key_of(14'd41, slot_a2, 38'h0c000 + 38'(offset)), $sformatf("race at offset %0d", offset));
      array_fence(vmid_fence(FK_GVMA, 14'd41, 1'b0, '0), cycles);
      wait_not_retired(slot_a2, free_cycles);
    end
  endtask

  // A retired slot stays retired while a port holds a probe that carries it
  task automatic test_held();
    int slot;
    int waited;
    int cycles;
    int free_cycles;
    map_vmid(0, 14'd60, slot, waited);
    held[1][slot] = 1'b1;
    array_fence(vmid_fence(FK_GVMA, 14'd60, 1'b0, '0), cycles);
    step(NUM_SETS * 16 + 200);
    if (sweep_pending[0][slot] || sweep_pending[1][slot]) fail("sweep did not finish");
    if (u_slots.state_r[slot] != STATE_RETIRED) fail("held slot left the retired state");
    held[1][slot] = 1'b0;
    wait_not_retired(slot, free_cycles);
    if (free_cycles > 2) fail($sformatf("slot freed %0d cycles after the port let go", free_cycles));
  endtask

  // A full table with one slot retired and held for good still serves a new VMID. The
  // walk behind the held slot may wait until this port has been served, as in the late
  // fill case at the top level.
  task automatic test_held_full();
    int slot;
    int held_slot;
    int waited;
    int cycles;
    for (int v = 1; v <= NUM_VMID_SLOTS; v++) map_vmid(0, 14'(v + 800), slot, waited);
    held_slot = slot_of(14'd801);
    held[0][held_slot] = 1'b1;
    array_fence(vmid_fence(FK_GVMA, 14'd801, 1'b0, '0), cycles);
    step(NUM_SETS * 8 + 50);
    map_vmid(1, 14'd900, slot, waited);
    if (slot < 0) fail("new VMID not served while a retired slot is held");
    else if (slot == held_slot) fail("held slot was reused");
    if (u_slots.state_r[held_slot] != STATE_RETIRED) fail("held slot left the retired state");
    held[0][held_slot] = 1'b0;
    $display("INFO new VMID mapped %0d cycles after its request with a held slot retired", waited);
  endtask

  // A guest fence without a VMID retires every live slot at once. The slices acknowledge in
  // a cycle, host words stay, one sweep pass per slice frees every slot in the same cycle,
  // and a held slot alone stays retired until its probe is answered.
  task automatic test_retire_all();
    int slots[NUM_VMID_SLOTS];
    int passes_before[NUM_SLICES];
    int cycles;
    int wait_free;
    int waited;
    int slot;
    int held_slot;
    ist_fence_op_t op;
    ist_entry_t host;
    fill_table(1000, slots);
    host = host_entry(38'h4_0000, 44'h0e000);
    for (int s = 0; s < NUM_SLICES; s++) do_fill(s, host);
    held_slot = slots[5];
    held[1][held_slot] = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) passes_before[s] = sweeps_seen[s];
    op = guest_fence(FK_VVMA, 1'b1, 38'h0_0123);
    op.has_asid = 1'b1;
    op.asid = 16'h0077;
    array_fence(op, cycles);
    if (cycles > 2) fail($sformatf("slices took %0d cycles for a guest fence without a VMID", cycles));
    step();
    if (view.live != '0) fail($sformatf("slots still live after a guest fence without a VMID: %h", view.live));
    for (int v = 0; v < NUM_VMID_SLOTS; v += 7) begin
      expect_miss(v % NUM_SLICES, key_of(14'(1000 + v + 1), slots[v], 38'h4_0000 + 38'(v * 4099)),
                  $sformatf("VMID %0d right after the retirement", 1000 + v + 1));
    end
    expect_ppn(0, host_key(38'h4_0000), 44'h0e000, "host word after the retirement");
    // The guest of the first slot asks again from now on
    req_valid[0] = 1'b1;
    req_vmid[0] = 14'd1001;
    wait_any_free(wait_free);
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      if ((i != held_slot) && (u_slots.state_r[i] != STATE_FREE)) fail($sformatf("slot %0d not freed with the others", i));
    end
    if (u_slots.state_r[held_slot] != STATE_RETIRED) fail("held slot left the retired state");
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sweeps_seen[s] - passes_before[s] != 1)
        fail($sformatf("slice %0d took %0d sweep passes for one retirement", s, sweeps_seen[s] - passes_before[s]));
    end
    map_vmid(0, 14'd1001, slot, waited);
    held[1] = '0;
    step(3);
    if (u_slots.state_r[held_slot] != STATE_FREE) fail("held slot not freed once its probe was answered");
    // Every guest comes back to its old slot, the lowest free one, and none of its old words
    // may hit there
    for (int v = 1; v < NUM_VMID_SLOTS; v++) begin
      map_vmid(v % NUM_PORTS, 14'(1000 + v + 1), slot, waited);
      if (slot != slots[v]) fail($sformatf("VMID %0d got slot %0d, expected its old slot %0d", 1000 + v + 1, slot, slots[v]));
    end
    for (int v = 0; v < NUM_VMID_SLOTS; v++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        expect_miss(s, key_of(14'(1000 + v + 1), slots[v], 38'h4_0000 + 38'(v * 4099)), "old word under its reused slot");
      end
    end
    expect_ppn(1, host_key(38'h4_0000), 44'h0e000, "host word after the sweep");
    for (int s = 0; s < NUM_SLICES; s++) do_fill(s, guest_entry(14'd1004, slots[3], 38'h4_0000 + 38'(3 * 4099), 44'h0f003));
    expect_ppn(0, key_of(14'd1004, slots[3], 38'h4_0000 + 38'(3 * 4099)), 44'h0f003, "new fill on a reused slot");
    $display("INFO retire-all: slices acknowledged in %0d cycles, first slot free %0d cycles later, %0d sets, idle slices",
             cycles, wait_free, NUM_SETS);
  endtask

  // Both guest fence kinds without a VMID, with and without an address, retire every slot,
  // and a host fence retires none. Each runs with probes offered to both slices in every
  // cycle, and a new guest waits for one sweep pass, which is measured.
  task automatic test_retire_all_busy();
    int slots[NUM_VMID_SLOTS];
    int passes_before[NUM_SLICES];
    int cycles;
    int waited;
    int slot;
    int worst;
    ist_fence_op_t ops[4];
    ist_fence_op_t host_op;
    ops[0] = guest_fence(FK_GVMA, 1'b0, '0);
    ops[1] = guest_fence(FK_GVMA, 1'b1, 38'h0_4444);
    ops[2] = guest_fence(FK_VVMA, 1'b0, '0);
    ops[3] = guest_fence(FK_VVMA, 1'b1, 38'h0_4444);
    ops[3].broadcast = 1'b0;
    worst = 0;
    for (int k = 0; k < 4; k++) begin
      fill_table(3000 + 100 * k, slots);
      traffic_on = 1'b1;
      step(20);
      for (int s = 0; s < NUM_SLICES; s++) passes_before[s] = sweeps_seen[s];
      // The fence pulse goes straight to the slices, which take it between probes
      fence_op = ops[k];
      fence_start = 1'b1;
      step();
      fence_start = 1'b0;
      step();
      if (view.live != '0) fail($sformatf("fence %0d left slots live: %h", k, view.live));
      map_vmid(k % NUM_PORTS, 14'(3900 + k), slot, waited);
      if (waited < NUM_SETS) fail($sformatf("fence %0d: new VMID mapped after %0d cycles, before a sweep", k, waited));
      if (waited > worst) worst = waited;
      traffic_on = 1'b0;
      step(4);
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sweeps_seen[s] - passes_before[s] != 1)
          fail($sformatf("fence %0d: slice %0d took %0d passes", k, s, sweeps_seen[s] - passes_before[s]));
      end
      for (int v = 0; v < NUM_VMID_SLOTS; v += 5) begin
        expect_miss(v % NUM_SLICES, key_of(14'(3000 + 100 * k + v + 1), slots[v], 38'h4_0000 + 38'(v * 4099)),
                    $sformatf("fence %0d: word of VMID %0d", k, 3000 + 100 * k + v + 1));
      end
      // Free the rest of the table for the next round
      for (int v = 1; v < NUM_VMID_SLOTS; v++) map_vmid(v % NUM_PORTS, 14'(3950 + 100 * k + v), slot, waited);
      array_fence(guest_fence(FK_GVMA, 1'b0, '0), cycles);
      wait_any_free(waited);
      step(4);
    end
    host_op = '0;
    host_op.kind = FK_VMA;
    host_op.broadcast = 1'b1;
    map_vmid(0, 14'd3999, slot, waited);
    array_fence(host_op, cycles);
    step();
    if (slot_of(14'd3999) != slot) fail("a host fence without operands retired a guest slot");
    $display("INFO retire-all with probes in every cycle: new guest mapped after at most %0d cycles, %0d sets", worst,
             NUM_SETS);
  endtask

  // A retirement while a pass for one earlier VMID runs: the slots retired after the start
  // wait for the next pass, which sweeps all of them, so no slice runs more than two passes
  task automatic test_retire_all_mid_pass();
    int slots[NUM_VMID_SLOTS];
    int passes_before[NUM_SLICES];
    int cycles;
    int waited;
    int slot;
    fill_table(5000, slots);
    for (int s = 0; s < NUM_SLICES; s++) passes_before[s] = sweeps_seen[s];
    array_fence(vmid_fence(FK_GVMA, 14'd5001, 1'b0, '0), cycles);
    step(NUM_SETS / 2);
    if (!u_slots.sweep_left_r[slots[0]][0]) fail("first pass over before the second retirement");
    array_fence(guest_fence(FK_GVMA, 1'b0, '0), cycles);
    step();
    if (view.live != '0) fail("slots live after the retirement");
    waited = 0;
    while (waited < 8 * WAIT_LIMIT) begin
      slot = 0;
      for (int i = 0; i < NUM_VMID_SLOTS; i++) slot += int'(u_slots.state_r[i] == STATE_FREE);
      if (slot == NUM_VMID_SLOTS) break;
      step();
      waited++;
    end
    if (slot != NUM_VMID_SLOTS) fail("slots never freed");
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sweeps_seen[s] - passes_before[s] != 2)
        fail($sformatf("slice %0d took %0d passes for two retirements", s, sweeps_seen[s] - passes_before[s]));
    end
    for (int v = 0; v < NUM_VMID_SLOTS; v++) begin
      map_vmid(v % NUM_PORTS, 14'(5000 + v + 1), slot, cycles);
      if (slot != slots[v]) fail($sformatf("VMID %0d got slot %0d, expected its old slot %0d", 5000 + v + 1, slot, slots[v]));
    end
    for (int v = 0; v < NUM_VMID_SLOTS; v += 3) begin
      expect_miss(v % NUM_SLICES, key_of(14'(5000 + v + 1), slots[v], 38'h4_0000 + 38'(v * 4099)), "word after two passes");
    end
    $display("INFO retire-all during a pass: every slot free %0d cycles after the retirement", waited);
  endtask

  // Fills and probes racing a retirement of every slot, at each offset. A fill that lands
  // under a retired slot, or a probe that hits on one once the view has dropped it, would
  // give the next owner of the slot the old guest's page.
  task automatic test_retire_all_race();
    int slot;
    int slot_again;
    int waited;
    int cycles;
    int fence_cycle;
    int probe_cycle;
    int slot_old;
    int slot_old_again;
    bit hit;
    ist_entry_t answer;
    for (int offset = 0; offset < 10; offset++) begin
      map_vmid(0, 14'd70, slot, waited);
      map_vmid(1, 14'd71, slot_again, waited);
      do_fill(1, guest_entry(14'd71, slot_again, 38'h0e000, 44'h0e0e0));
      fork
        do_fill(0, guest_entry(14'd70, slot, 38'h0c100 + 38'(offset), 44'h0c0c0));
        begin
          step(offset);
          fence_cycle = int'(cycle);
          array_fence(guest_fence((offset % 2) ? FK_VVMA : FK_GVMA, offset > 4, 38'h0_0999), cycles);
        end
        begin
          step(10 - offset);
          probe_cycle = int'(cycle);
          do_probe(1, key_of(14'd71, slot_again, 38'h0e000), hit, answer);
        end
      join
      if (probe_cycle > fence_cycle && hit)
        fail($sformatf("offset %0d: probe after the retirement hit on a retired slot", offset));
      if (view.live != '0) fail($sformatf("offset %0d: slots live after the retirement", offset));
      wait_not_retired(slot, cycles);
      wait_not_retired(slot_again, cycles);
      map_vmid(0, 14'd70, slot_old, waited);
      map_vmid(1, 14'd71, slot_old_again, waited);
      if (slot_old != slot || slot_old_again != slot_again) fail($sformatf("offset %0d: VMIDs moved to other slots", offset));
      expect_miss(0, key_of(14'd70, slot, 38'h0c100 + 38'(offset)), $sformatf("offset %0d: fill under the reused slot", offset));
      expect_miss(1, key_of(14'd71, slot_again, 38'h0e000), $sformatf("offset %0d: word under the reused slot", offset));
      array_fence(guest_fence(FK_GVMA, 1'b0, '0), cycles);
      wait_not_retired(slot, cycles);
      wait_not_retired(slot_again, cycles);
    end
  endtask

  // Reset in the middle of sweeps empties the table and the slices
  task automatic test_reset_mid();
    int slot;
    int waited;
    int cycles;
    ist_entry_t e;
    for (int v = 1; v <= 8; v++) begin
      map_vmid(0, 14'(v + 700), slot, waited);
      e = guest_entry(14'(v + 700), slot, 38'(v * 4096), 44'(v));
      do_fill(0, e);
      do_fill(1, e);
    end
    for (int v = 1; v <= 4; v++) array_fence(vmid_fence(FK_VVMA, 14'(v + 700), 1'b0, '0), cycles);
    step(NUM_SETS / 2);
    if (sweep_pending[0] == '0 && sweep_pending[1] == '0) fail("no sweep running at the reset");
    do_reset();
    for (int v = 1; v <= 8; v++) begin
      map_vmid(0, 14'(v + 700), slot, waited);
      if (slot != v - 1) fail($sformatf("VMID %0d got slot %0d after reset, expected %0d", v + 700, slot, v - 1));
      expect_miss(0, key_of(14'(v + 700), slot, 38'(v * 4096)), "word after reset");
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    retire = '0;
    inj = '0;
    traffic_on = 1'b0;
    traffic_count = 0;
    was_retired = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "alloc";
    do_reset();
    case (test_name)
      "alloc": test_alloc();
      "retire_fence": test_retire_fence();
      "fence_kinds": test_fence_kinds();
      "exhaust": test_exhaust();
      "victim_order": test_victim_order();
      "late_fill": test_late_fill();
      "held": test_held();
      "held_full": test_held_full();
      "reset_mid": test_reset_mid();
      "retire_all": test_retire_all();
      "retire_all_busy": test_retire_all_busy();
      "retire_all_mid_pass": test_retire_all_mid_pass();
      "retire_all_race": test_retire_all_race();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    step(4);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
