// VMID slots seen from a full-build core port: slot requests, probe slots and held slots
module tb_slots_port
  import ist_pkg::*;
;

  localparam int NUM_PORTS = 2;
  localparam int NUM_SLICES = 8;
  localparam int MISSQ_ENTRIES = 16;
  localparam int WAIT_LIMIT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slices_ready = 1'b0;
  logic pmp_done = 1'b0;
  logic req_valid = 1'b0;
  logic req_ready;
  ist_core_req_t req = '0;
  logic rsp_valid;
  ist_core_rsp_t rsp;
  logic init;
  logic pmp_resync;
  logic [NUM_SLICES-1:0] probe_req;
  ist_probe_t [NUM_SLICES-1:0] probe;
  logic [NUM_SLICES-1:0] probe_accept = '0;
  logic res_valid = 1'b0;
  ist_result_t res = '0;
  logic res_ready;
  ist_ctx_t ctx;
  logic fence_done;
  ist_err_t itlb_err;
  ist_err_t dtlb_err;
  logic itlb_inj_taken;
  logic dtlb_inj_taken;

  // Slot table, with port 1 played by the testbench
  logic [NUM_PORTS-1:0] slot_req_valid;
  logic [NUM_PORTS-1:0][VMID_W-1:0] slot_req_vmid;
  logic [NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] slot_held;
  logic [NUM_PORTS-1:0][NUM_VMID_SLOTS-1:0] slot_running;
  logic fence_start = 1'b0;
  ist_fence_op_t fence_op = '0;
  logic [0:0][NUM_VMID_SLOTS-1:0] sweep_pending;
  logic [0:0] sweep_done = '0;
  logic [0:0][NUM_VMID_SLOTS-1:0] sweep_mask = '0;
  ist_slot_view_t view;

  ist_core_port #(
      .NUM_SLICES(NUM_SLICES),
      .ITLB_ENTRIES(32),
      .DTLB_ENTRIES(48),
      .MISSQ_ENTRIES(MISSQ_ENTRIES)
  ) u_port (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_port_id('0),
      .i_global_mode(1'b0),
      .i_slices_ready(slices_ready),
      .i_fence_busy(1'b0),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .o_init(init),
      .o_pmp_resync(pmp_resync),
      .i_pmp_done(pmp_done),
      .o_probe_req(probe_req),
      .o_probe(probe),
      .i_probe_accept(probe_accept),
      .i_res_valid(res_valid),
      .i_res(res),
      .o_res_ready(res_ready),
      .i_ctx_mq('0),
      .o_ctx(ctx),
      .i_fence_start(1'b0),
      .i_fence_op('0),
      .o_fence_done(fence_done),
      .o_itlb_err(itlb_err),
      .o_dtlb_err(dtlb_err),
      .i_itlb_retire('0),
      .i_dtlb_retire('0),
      .i_itlb_inj('0),
      .i_dtlb_inj('0),
      .o_itlb_inj_taken(itlb_inj_taken),
      .o_dtlb_inj_taken(dtlb_inj_taken),
      .i_slot_view(view),
      .o_slot_req_valid(slot_req_valid[0]),
      .o_slot_req_vmid(slot_req_vmid[0]),
      .o_slot_held(slot_held[0]),
      .o_slot_running(slot_running[0])
  );

  ist_shoot_slots #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(1)
  ) u_slots (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(slot_req_valid),
      .i_req_vmid(slot_req_vmid),
      .i_port_held(slot_held),
      .i_port_running(slot_running),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_sweep_pending(sweep_pending),
      .i_sweep_done(sweep_done),
      .i_sweep_mask(sweep_mask),
      .o_view(view)
  );

  always #5 clk = !clk;

  string test_name;
  int errors = 0;
  bit sweep_enable = 1'b1;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic int slot_of(input logic [VMID_W-1:0] vmid);
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      if (view.live[i] && (view.vmid[i] == vmid)) return i;
    end
    return -1;
  endfunction

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // The slot table's only slice: every pending slot is swept some cycles later
  always @(negedge clk) begin
    sweep_done[0] <= 1'b0;
    if (rst_n && sweep_enable && sweep_pending[0] != '0 && !sweep_done[0]) begin
      sweep_mask[0] <= sweep_pending[0];
      sweep_done[0] <= 1'b1;
    end
  end

  function automatic ist_core_req_t guest_req(input logic [VMID_W-1:0] vmid, input logic [63:0] va, input int tag);
    ist_core_req_t r;
    r = '0;
    r.tag = TAG_W'(tag);
    r.va = va;
    r.access = ACC_LOAD;
    r.priv = PRIV_S;
    r.virt = 1'b1;
    r.vsatp = {SATP_SV39, 16'h0005, 44'h00010};
    r.hgatp = {SATP_SV39, 2'b00, vmid, 44'h00020};
    return r;
  endfunction

  // Hand one request to the port
  task automatic send(input ist_core_req_t r);
    int c;
    req = r;
    req_valid = 1'b1;
    c = 0;
    #1;
    while (!req_ready && c < WAIT_LIMIT) begin
      step();
      #1;
      c++;
    end
    step();
    req_valid = 1'b0;
  endtask

  // Accept the next probe of any slice and return it
  task automatic take_probe(output ist_probe_t p, output bit got, output int waited);
    got = 1'b0;
    waited = 0;
    while (!got && waited < WAIT_LIMIT) begin
      #1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (!got && probe_req[s]) begin
          p = probe[s];
          probe_accept[s] = 1'b1;
          got = 1'b1;
        end
      end
      step();
      probe_accept = '0;
      if (!got) waited++;
    end
  endtask

  // Answer a probe with a leaf of its key
  task automatic answer(input ist_probe_t p, input logic [PPN_W-1:0] ppn);
    res = '0;
    res.port = '0;
    res.mq = p.mq;
    res.kind = RES_ENTRY;
    res.entry.vpn = p.key.vpn;
    res.entry.ppn = ppn;
    res.entry.size = SZ_4K;
    res.entry.leaf_size = SZ_4K;
    res.entry.stage = p.key.stage;
    res.entry.s_mode = p.key.s_mode;
    res.entry.g_mode = p.key.g_mode;
    res.entry.asid = p.key.asid;
    res.entry.vmid = p.key.vmid;
    res.entry.core = p.key.core;
    res.entry.perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b0, d: 1'b1};
    res.entry.gperm = '{r: 1'b1, w: 1'b1, x: 1'b0, d: 1'b1};
    res_valid = 1'b1;
    #1;
    while (!res_ready) begin
      step();
      #1;
    end
    step();
    res_valid = 1'b0;
  endtask

  task automatic expect_answer(input int tag, input logic [PPN_W-1:0] ppn, input string what);
    int c;
    c = 0;
    while (c < 50) begin
      #1;
      if (rsp_valid && rsp.tag == TAG_W'(tag)) begin
        if (rsp.fault || rsp.pa[PA_W-1:12] != ppn) fail($sformatf("%s: answer pa %h fault %0d", what, rsp.pa, rsp.fault));
        step();
        return;
      end
      step();
      c++;
    end
    fail($sformatf("%s: no answer", what));
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // A guest miss of a VMID without a slot asks for one, waits, and then probes with it.
  // The slot is held while the probe is out and the core keeps running it afterwards.
  task automatic test_port_request();
    ist_probe_t p;
    bit got;
    int waited;
    int first_wait;
    int slot;
    send(guest_req(14'd77, 64'h0000_0012_3456_7000, 1));
    take_probe(p, got, waited);
    first_wait = waited;
    slot = slot_of(14'd77);
    if (!got) fail("no probe for the guest miss");
    else if (slot < 0) fail("VMID 77 never mapped");
    else begin
      if (p.key.vmid != 14'd77) fail("probe carries another VMID");
      if (p.key.slot != SLOT_W'(slot)) fail($sformatf("probe carries slot %0d, VMID 77 has %0d", p.key.slot, slot));
      if (waited < 2) fail($sformatf("probe left %0d cycles after the request, before a slot could be mapped", waited));
      if (!slot_held[0][slot]) fail("issued probe's slot not held");
    end
    answer(p, 44'h0abcd);
    expect_answer(1, 44'h0abcd, "first guest miss");
    step(2);
    if (slot_held[0] != '0) fail("slot still held after the answer");
    if (!slot_running[0][slot]) fail("the core's own VMID is not running");
    // A second miss of the same VMID probes at once with the same slot
    send(guest_req(14'd77, 64'h0000_0012_3457_7000, 2));
    take_probe(p, got, waited);
    if (!got || p.key.slot != SLOT_W'(slot)) fail("second miss of the VMID did not use its slot");
    if (waited > 3) fail($sformatf("second miss waited %0d cycles for its probe", waited));
    answer(p, 44'h0abce);
    expect_answer(2, 44'h0abce, "second guest miss");
    $display("INFO first probe %0d cycles after the request, second %0d", first_wait, waited);
  endtask

  // A slot retired while the miss waits for its turn is not carried by the probe. The
  // entry asks again and probes with the VMID's new slot.
  task automatic test_port_retire_waiting();
    ist_probe_t p;
    bit got;
    int waited;
    int old_slot;
    int new_slot;
    // Map the VMID through port 1 first, so the port finds it live at lookup
    slot_req_valid[1] = 1'b1;
    slot_req_vmid[1] = 14'd90;
    step(2);
    slot_req_valid[1] = 1'b0;
    old_slot = slot_of(14'd90);
    if (old_slot < 0) fail("VMID 90 not mapped");
    // Keep every probe back, send the miss, then retire the slot by a fence. The sweep
    // is held, so the old slot cannot come back.
    sweep_enable = 1'b0;
    send(guest_req(14'd90, 64'h0000_0010_0000_0000, 3));
    step(3);
    fence_op = '0;
    fence_op.kind = FK_GVMA;
    fence_op.has_vmid = 1'b1;
    fence_op.vmid = 14'd90;
    fence_start = 1'b1;
    step();
    fence_start = 1'b0;
    if (slot_of(14'd90) >= 0) fail("fence left VMID 90 live");
    // The miss queue takes slot liveness from the previous cycle's view, so in the cycle
    // after the retirement it may still offer the probe with the old slot, which a slice
    // finds dead. That probe is not taken here; from the next cycle on the port must not
    // offer the old slot again.
    #1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (probe_req[s] && probe[s].key.slot != SLOT_W'(old_slot))
        fail($sformatf("probe carries slot %0d in the cycle after the retirement", probe[s].key.slot));
    end
    step();
    take_probe(p, got, waited);
    new_slot = slot_of(14'd90);
    if (!got) fail("no probe after the retirement");
    else if (new_slot < 0) fail("VMID 90 not mapped again");
    else if (p.key.slot != SLOT_W'(new_slot) || new_slot == old_slot)
      fail($sformatf("probe carries slot %0d, old slot %0d, new slot %0d", p.key.slot, old_slot, new_slot));
    answer(p, 44'h0f00d);
    expect_answer(3, 44'h0f00d, "miss after the retirement");
    sweep_enable = 1'b1;
  endtask

  // A slot retired while a probe that carries it is out stays retired until the result
  // has been consumed
  task automatic test_port_held();
    ist_probe_t p;
    bit got;
    int waited;
    int slot;
    send(guest_req(14'd55, 64'h0000_0011_0000_0000, 4));
    take_probe(p, got, waited);
    slot = slot_of(14'd55);
    if (!got || slot < 0) fail("no probe for VMID 55");
    fence_op = '0;
    fence_op.kind = FK_VVMA;
    fence_op.has_vmid = 1'b1;
    fence_op.vmid = 14'd55;
    fence_start = 1'b1;
    step();
    fence_start = 1'b0;
    step(20);
    if (u_slots.state_r[slot] != 2'd2) fail("slot left the retired state with its probe out");
    answer(p, 44'h0beef);
    expect_answer(4, 44'h0beef, "answer after the retirement");
    step(4);
    if (u_slots.state_r[slot] != 2'd0) fail("slot not freed after the result was consumed");
  endtask

  initial begin
    slot_req_valid[1] = 1'b0;
    slot_req_vmid[1] = '0;
    slot_held[1] = '0;
    slot_running[1] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "port_request";
    step(3);
    rst_n = 1'b1;
    step(5);
    slices_ready = 1'b1;
    pmp_done = 1'b1;
    step();
    pmp_done = 1'b0;
    while (init) step();
    case (test_name)
      "port_request": test_port_request();
      "port_retire_waiting": test_port_retire_waiting();
      "port_held": test_port_held();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    step(4);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
