// Core port: ITLB, DTLB, miss queue and the single answer slot of one core.
// A request is looked up in two cycles (compare, then check and answer), so an L1 hit is
// answered two cycles after it was accepted. A miss waits in the miss queue for its probe
// and result, and every result is checked against the requester before it answers the core
// and fills the L1. Router results wait in a two-entry buffer and take any answer slot
// that the lookup path leaves free. A result that has waited two cycles, or sits in a full
// buffer, makes the port refuse one request, which frees a slot two cycles later. A request
// that needs translation takes a use of its root context in the miss queue's context table
// when it is accepted, and a request with a new context is refused while the table is full.
module ist_core_port
  import ist_pkg::*;
#(
    parameter int NUM_SLICES = ist_cfg_pkg::NUM_SLICES,
    parameter int ITLB_ENTRIES = ist_cfg_pkg::ITLB_ENTRIES,
    parameter int DTLB_ENTRIES = ist_cfg_pkg::DTLB_ENTRIES,
    parameter int MISSQ_ENTRIES = ist_cfg_pkg::MISSQ_ENTRIES,
    parameter int CTX_ENTRIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port_id,
    input logic i_global_mode,
    input logic i_slices_ready,
    input logic i_fence_busy,

    // Core translation channel
    input  logic          i_req_valid,
    output logic          o_req_ready,
    input  ist_core_req_t i_req,
    output logic          o_rsp_valid,
    output ist_core_rsp_t o_rsp,
    output logic          o_init,

    // PMP resynchronization
    output logic o_pmp_resync,
    input  logic i_pmp_done,

    // Probes and results
    output logic        [NUM_SLICES-1:0] o_probe_req,
    output ist_probe_t  [NUM_SLICES-1:0] o_probe,
    input  logic        [NUM_SLICES-1:0] i_probe_accept,
    input  logic                         i_res_valid,
    input  ist_result_t                  i_res,
    output logic                         o_res_ready,

    // Context read by the walker pool
    input  logic     [MQ_W-1:0] i_ctx_mq,
    output ist_ctx_t            o_ctx,

    // Fences
    input  logic          i_fence_start,
    input  ist_fence_op_t i_fence_op,
    output logic          o_fence_done,

    // Errors, retire lists and injection
    output ist_err_t         o_itlb_err,
    output ist_err_t         o_dtlb_err,
    input  ist_retire_list_t i_itlb_retire,
    input  ist_retire_list_t i_dtlb_retire,
    input  ist_inj_t         i_itlb_inj,
    input  ist_inj_t         i_dtlb_inj,
    output logic             o_itlb_inj_taken,
    output logic             o_dtlb_inj_taken,

    // VMID slots: live mappings, slot requests, and the slots that this core uses
    input  ist_slot_view_t                      i_slot_view,
    output logic                                o_slot_req_valid,
    output logic           [        VMID_W-1:0] o_slot_req_vmid,
    output logic           [NUM_VMID_SLOTS-1:0] o_slot_held,
    output logic           [NUM_VMID_SLOTS-1:0] o_slot_running
);

  localparam bit FULL = ist_cfg_pkg::FULL_BUILD;
  localparam int MQ_CNT_W = $clog2(MISSQ_ENTRIES + 1);
  localparam int CTX_W = CTX_ENTRIES > 1 ? $clog2(CTX_ENTRIES) : 1;
  localparam int BUF_DEPTH = 2;
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int SUM_W = MQ_CNT_W + 2;
  localparam int WAIT_W = 3;
  localparam int WAIT_LIMIT = 2;
  localparam int WAIT_BOUND = WAIT_LIMIT + 2;

  // Translation modes
  function automatic logic mode_on(input logic [3:0] mode);
    return (mode == SATP_SV39) || (mode == SATP_SV48);
  endfunction

  // Upper address bits must copy the top bit of the mode's address
  function automatic logic va_canonical(input logic [63:38] upper, input logic sv48);
    if (sv48) return (upper[63:47] == '0) || (upper[63:47] == '1);
    return (upper == '0) || (upper == '1);
  endfunction

  // Start-up
  logic                          init_r;
  logic                          pmp_pending_r;

  // Context of the offered request
  logic                          req_virt;
  logic                          req_translate;
  logic                          ctx_room;
  logic          [    CTX_W-1:0] ctx_take_idx;
  logic                          ctx_take;
  logic                          ctx_release;

  // Cycle 1 (compare)
  logic                          accept;
  logic                          s1_ctx_held_r;
  logic          [    CTX_W-1:0] s1_ctx_idx_r;
  logic                          s1_valid_r;
  ist_core_req_t                 s1_req_r;
  logic                          s1_virt;
  ist_stage_e                    s1_stage;
  logic                          s1_translate;
  logic                          s1_canonical;
  logic                          s1_lookup;
  ist_key_t                      s1_key;
  ist_req_attr_t                 s1_attr;
  ist_core_rsp_t                 s1_direct;
  // A miss without a live slot is looked up again in the miss queue
  /* verilator lint_off UNUSEDSIGNAL */
  ist_slot_find_t                s1_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cycle 2 (check and answer)
  logic                          s2_valid_r;
  logic                          s2_lookup_r;
  logic                          s2_itlb_r;
  logic          [    TAG_W-1:0] s2_tag_r;
  ist_req_attr_t                 s2_attr_r;
  ist_key_t                      s2_key_r;
  logic          [     XLEN-1:0] s2_va_r;
  logic                          s2_ctx_held_r;
  logic          [    CTX_W-1:0] s2_ctx_idx_r;
  ist_core_rsp_t                 s2_direct_r;
  logic                          l1_hit;
  ist_entry_t                    l1_entry;
  ist_pc_t                       hit_pc;
  logic                          hit_ok;
  logic                          answer_lookup;
  logic                          alloc;
  ist_core_rsp_t                 hit_rsp;

  // L1s
  logic                          itlb_hit;
  ist_entry_t                    itlb_entry;
  logic                          dtlb_hit;
  ist_entry_t                    dtlb_entry;
  logic                          fill_valid;
  logic                          fence_target;

  // Response buffer
  logic                          buf_valid;
  // The port field of a buffered result is checked when it arrives
  /* verilator lint_off UNUSEDSIGNAL */
  ist_result_t                   buf_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [BUF_CNT_W-1:0] buf_count;
  logic                          buf_push_ready;
  logic                          buf_push;
  logic          [BUF_CNT_W-1:0] buf_count_nxt;
  logic          [BUF_DEPTH-1:0] in_buf;
  logic          [BUF_DEPTH-1:0] wants_slot;
  logic          [BUF_DEPTH-1:0] asked_r;
  logic          [BUF_DEPTH-1:0] asked_now;
  logic          [BUF_DEPTH-1:0] asked_nxt;
  logic          [   WAIT_W-1:0] wait_r         [BUF_DEPTH];
  logic          [   WAIT_W-1:0] wait_nxt       [BUF_DEPTH];
  logic                          hold_slot;
  logic          [     XLEN-1:0] head_va;
  logic          [    TAG_W-1:0] head_tag;
  ist_req_attr_t                 head_attr;
  logic                          head_issued;
  logic                          head_drop;
  logic                          head_no_fill;
  ist_pc_t                       head_pc;
  logic                          head_entry;
  logic                          head_fault;
  logic                          head_walk;
  logic                          head_answers;
  logic                          consume;
  logic                          buf_answer;
  ist_core_rsp_t                 buf_rsp;

  // Miss queue room
  logic          [ MQ_CNT_W-1:0] mq_used;
  logic          [    SUM_W-1:0] pending;
  logic                          mq_room;
  logic                          fence_done_r;

  // Guest context that the core runs
  logic                          guest_r;
  logic          [   SLOT_W-1:0] guest_slot_r;
  logic          [   VMID_W-1:0] guest_vmid_r;
  logic          [NUM_VMID_SLOTS-1:0] slot_held;

  // Start-up: wait for the slices and for the core to resend its PMP entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      pmp_pending_r <= 1'b1;
    end else begin
      if (i_pmp_done) pmp_pending_r <= 1'b0;
      if (i_slices_ready && !pmp_pending_r) init_r <= 1'b0;
    end
  end

  assign o_init = init_r || !i_rst_n;
  assign o_pmp_resync = pmp_pending_r || !i_rst_n;

  // Requests that translate hold a context from acceptance until they hit or their miss is freed
  always_comb begin
    req_virt = FULL && i_req.virt;
    if (i_req.priv == PRIV_M) req_translate = 1'b0;
    else if (req_virt) req_translate = mode_on(i_req.vsatp[63:60]) || mode_on(i_req.hgatp[63:60]);
    else req_translate = mode_on(i_req.satp[63:60]);
  end

  // Request channel
  // Ready looks at the offered request's context, which the core holds stable while it waits.
  assign pending = SUM_W'(s1_valid_r && s1_lookup) + SUM_W'(s2_valid_r && s2_lookup_r);
  assign mq_room = SUM_W'(mq_used) + pending < SUM_W'(MISSQ_ENTRIES);
  assign hold_slot = wants_slot != '0;
  assign o_req_ready = i_rst_n && !init_r && !i_fence_busy && mq_room && !hold_slot && (ctx_room || !req_translate);
  assign accept = i_req_valid && o_req_ready;
  assign ctx_take = accept && req_translate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_ctx_held_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
      s1_ctx_held_r <= ctx_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_req_r <= i_req;
      s1_ctx_idx_r <= ctx_take_idx;
    end
  end

  // Cycle 1: classify the request and build its key
  always_comb begin
    s1_virt  = FULL && s1_req_r.virt;
    s1_stage = FULL ? ist_stage_of(s1_virt, s1_req_r.vsatp, s1_req_r.hgatp) : STG_S;

    if (s1_req_r.priv == PRIV_M) s1_translate = 1'b0;
    else if (s1_virt) s1_translate = mode_on(s1_req_r.vsatp[63:60]) || mode_on(s1_req_r.hgatp[63:60]);
    else s1_translate = mode_on(s1_req_r.satp[63:60]);

    s1_key = '0;
    s1_key.vpn = s1_req_r.va[49:12];
    s1_key.stage = s1_stage;
    s1_key.s_mode = (s1_stage == STG_S) ? (s1_req_r.satp[63:60] == SATP_SV48) : (s1_req_r.vsatp[63:60] == SATP_SV48);
    s1_key.g_mode = FULL && (s1_stage != STG_S) && (s1_req_r.hgatp[63:60] == SATP_SV48);
    s1_key.asid = (s1_stage == STG_S) ? s1_req_r.satp[59:44] : s1_req_r.vsatp[59:44];
    s1_key.vmid = (s1_stage == STG_S) ? '0 : s1_req_r.hgatp[57:44];
    s1_slot = ist_slot_find(i_slot_view, s1_key.vmid);
    s1_key.slot = FULL ? s1_slot.slot : '0;
    s1_key.core = CORE_W'(i_port_id);

    // A guest physical address of a G-only request must fit the G-stage mode
    if (s1_stage == STG_G) begin
      s1_canonical = s1_key.g_mode ? (s1_req_r.va[63:50] == '0) : (s1_req_r.va[63:41] == '0);
    end else begin
      s1_canonical = va_canonical(s1_req_r.va[63:38], s1_key.s_mode);
    end
    s1_lookup = s1_translate && s1_canonical;

    s1_attr.access = s1_req_r.access;
    s1_attr.priv = s1_req_r.priv;
    s1_attr.virt = s1_virt;
    s1_attr.status = s1_req_r.status;

    // Answers that need no lookup
    s1_direct = '0;
    s1_direct.tag = s1_req_r.tag;
    s1_direct.size = SZ_4K;
    if (!s1_translate) begin
      if (s1_req_r.va[63:56] == '0) begin
        s1_direct.pa = s1_req_r.va[PA_W-1:0];
      end else begin
        s1_direct.fault = 1'b1;
        s1_direct.cause = ist_access_cause(s1_req_r.access);
      end
    end else if (!s1_canonical) begin
      s1_direct.fault = 1'b1;
      // gpa stays zero, because the low bits of a wide address name another guest page
      if (s1_stage == STG_G) begin
        s1_direct.cause = ist_guest_cause(s1_req_r.access);
      end else begin
        s1_direct.cause = ist_page_cause(s1_req_r.access);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_lookup_r <= 1'b0;
      s2_ctx_held_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_lookup_r <= s1_valid_r && s1_lookup;
      s2_ctx_held_r <= s1_valid_r && s1_ctx_held_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_itlb_r <= s1_req_r.access == ACC_FETCH;
      s2_tag_r <= s1_req_r.tag;
      s2_attr_r <= s1_attr;
      s2_key_r <= s1_key;
      s2_va_r <= s1_req_r.va;
      s2_ctx_idx_r <= s1_ctx_idx_r;
      s2_direct_r <= s1_direct;
    end
  end

  // L1 arrays
  assign fence_target = i_fence_start && (i_fence_op.broadcast || (i_fence_op.core == CORE_W'(i_port_id)));

  ist_core_port_l1 #(
      .ENTRIES(ITLB_ENTRIES),
      .ARRAY  (ARR_ITLB)
  ) u_itlb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_inst(INST_W'(i_port_id)),
      .i_global_mode(i_global_mode),
      .i_lookup_valid(s1_valid_r && s1_lookup && (s1_req_r.access == ACC_FETCH)),
      .i_lookup_key(s1_key),
      .o_hit(itlb_hit),
      .o_hit_entry(itlb_entry),
      .i_fill_valid(fill_valid && (head_attr.access == ACC_FETCH)),
      .i_fill(buf_head.entry),
      .i_fence_start(fence_target),
      .i_fence_op(i_fence_op),
      .i_retire(i_itlb_retire),
      .o_err(o_itlb_err),
      .i_inj(i_itlb_inj),
      .o_inj_taken(o_itlb_inj_taken)
  );

  ist_core_port_l1 #(
      .ENTRIES(DTLB_ENTRIES),
      .ARRAY  (ARR_DTLB)
  ) u_dtlb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_inst(INST_W'(i_port_id)),
      .i_global_mode(i_global_mode),
      .i_lookup_valid(s1_valid_r && s1_lookup && (s1_req_r.access != ACC_FETCH)),
      .i_lookup_key(s1_key),
      .o_hit(dtlb_hit),
      .o_hit_entry(dtlb_entry),
      .i_fill_valid(fill_valid && (head_attr.access != ACC_FETCH)),
      .i_fill(buf_head.entry),
      .i_fence_start(fence_target),
      .i_fence_op(i_fence_op),
      .i_retire(i_dtlb_retire),
      .o_err(o_dtlb_err),
      .i_inj(i_dtlb_inj),
      .o_inj_taken(o_dtlb_inj_taken)
  );

  // Cycle 2: permission check of a hit
  assign l1_hit = s2_itlb_r ? itlb_hit : dtlb_hit;
  assign l1_entry = s2_itlb_r ? itlb_entry : dtlb_entry;
  assign hit_pc = ist_check_perm(l1_entry, s2_attr_r, FULL);
  assign hit_ok = l1_hit && (hit_pc.verdict != PC_WALK);
  assign answer_lookup = s2_valid_r && (!s2_lookup_r || hit_ok);
  assign alloc = s2_valid_r && s2_lookup_r && !hit_ok;
  assign ctx_release = s2_valid_r && s2_ctx_held_r && !alloc;

  always_comb begin
    hit_rsp = '0;
    hit_rsp.tag = s2_tag_r;
    hit_rsp.size = SZ_4K;
    if (hit_pc.verdict == PC_FAULT) begin
      hit_rsp.fault = 1'b1;
      hit_rsp.cause = hit_pc.cause;
    end else begin
      hit_rsp.pa   = ist_entry_pa(l1_entry, s2_va_r);
      hit_rsp.size = l1_entry.size;
      hit_rsp.pbmt = l1_entry.pbmt;
    end
  end

  // Response buffer
  ist_fifo #(
      .WIDTH($bits(ist_result_t)),
      .DEPTH(BUF_DEPTH)
  ) u_res_buf (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_res_valid && i_rst_n),
      .o_push_ready(buf_push_ready),
      .i_push_data(i_res),
      .o_pop_valid(buf_valid),
      .i_pop_ready(consume),
      .o_pop_data(buf_head),
      .o_count(buf_count)
  );

  assign o_res_ready = buf_push_ready && i_rst_n;

  // Slot requests of buffered results. Each result refuses at most one request, once it has
  // waited two cycles or the buffer is full. The oldest result without a request asks first,
  // and freed slots are used in buffer order, so every result answers within four cycles.
  assign buf_push = i_res_valid && buf_push_ready;
  assign buf_count_nxt = buf_count + BUF_CNT_W'(buf_push) - BUF_CNT_W'(consume);

  always_comb begin
    for (int p = 0; p < BUF_DEPTH; p++) begin
      in_buf[p] = 32'(buf_count) > p;
      wants_slot[p] = in_buf[p] && !asked_r[p] &&
          ((32'(wait_r[p]) >= WAIT_LIMIT) || (buf_count == BUF_CNT_W'(BUF_DEPTH)));
    end
    asked_now = asked_r;
    if (wants_slot[0]) asked_now[0] = 1'b1;
    else if (wants_slot[BUF_DEPTH-1]) asked_now[BUF_DEPTH-1] = 1'b1;
  end

  // Ages move up with the buffer
  always_comb begin
    for (int p = 0; p < BUF_DEPTH; p++) begin
      wait_nxt[p]  = wait_r[p];
      asked_nxt[p] = asked_now[p];
      if (consume && (p < BUF_DEPTH - 1)) begin
        wait_nxt[p]  = wait_r[p+1];
        asked_nxt[p] = asked_now[p+1];
      end
      if (wait_nxt[p] != '1) wait_nxt[p] = wait_nxt[p] + 1'b1;
      if (buf_push && (buf_count - BUF_CNT_W'(consume) == BUF_CNT_W'(p))) begin
        wait_nxt[p]  = '0;
        asked_nxt[p] = 1'b0;
      end
      if (32'(buf_count_nxt) <= p) begin
        wait_nxt[p]  = '0;
        asked_nxt[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asked_r <= '0;
      for (int p = 0; p < BUF_DEPTH; p++) wait_r[p] <= '0;
    end else begin
      asked_r <= asked_nxt;
      wait_r  <= wait_nxt;
    end
  end

  // Result at the head of the buffer
  assign head_pc = ist_check_perm(buf_head.entry, head_attr, FULL);
  assign head_entry = buf_head.kind == RES_ENTRY;
  assign head_fault = buf_head.kind == RES_FAULT;
  assign head_walk = head_entry && (head_pc.verdict == PC_WALK);
  assign head_answers = !head_drop && (head_fault || (head_entry && !head_walk));
  assign consume = buf_valid && (!head_answers || !answer_lookup);
  assign buf_answer = consume && head_answers;
  assign fill_valid = buf_answer && head_entry && !head_no_fill;

  always_comb begin
    buf_rsp = '0;
    buf_rsp.tag = head_tag;
    buf_rsp.size = SZ_4K;
    if (head_fault) begin
      buf_rsp.fault = 1'b1;
      buf_rsp.cause = buf_head.cause;
      buf_rsp.gpa = buf_head.gpa;
      buf_rsp.implicit_access = buf_head.implicit_access;
      buf_rsp.implicit_write = buf_head.implicit_write;
    end else if (head_pc.verdict == PC_FAULT) begin
      buf_rsp.fault = 1'b1;
      buf_rsp.cause = head_pc.cause;
    end else begin
      buf_rsp.pa   = ist_entry_pa(buf_head.entry, head_va);
      buf_rsp.size = buf_head.entry.size;
      buf_rsp.pbmt = buf_head.entry.pbmt;
    end
  end

  // Answer slot
  assign o_rsp_valid = i_rst_n && (answer_lookup || buf_answer);
  assign o_rsp = answer_lookup ? (s2_lookup_r ? hit_rsp : s2_direct_r) : buf_rsp;

  // Miss queue
  ist_core_port_missq #(
      .NUM_SLICES(NUM_SLICES),
      .MISSQ_ENTRIES(MISSQ_ENTRIES),
      .CTX_ENTRIES(CTX_ENTRIES)
  ) u_missq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_port_id(i_port_id),
      .i_alloc_valid(alloc),
      .i_alloc_tag(s2_tag_r),
      .i_alloc_attr(s2_attr_r),
      .i_alloc_key(s2_key_r),
      .i_alloc_force_walk(l1_hit),
      .i_alloc_va(s2_va_r),
      .i_alloc_ctx(s2_ctx_idx_r),
      .o_used(mq_used),
      .i_ctx_take(ctx_take),
      .i_ctx_satp(i_req.satp),
      .i_ctx_vsatp(FULL ? i_req.vsatp : '0),
      .i_ctx_hgatp(FULL ? i_req.hgatp : '0),
      .o_ctx_room(ctx_room),
      .o_ctx_take_idx(ctx_take_idx),
      .i_ctx_release(ctx_release),
      .i_ctx_release_idx(s2_ctx_idx_r),
      .o_probe_req(o_probe_req),
      .o_probe(o_probe),
      .i_probe_accept(i_probe_accept),
      .i_look_mq(buf_head.mq),
      .o_look_va(head_va),
      .o_look_tag(head_tag),
      .o_look_attr(head_attr),
      .o_look_issued(head_issued),
      .i_look_valid(buf_valid),
      .i_look_size(buf_head.entry.leaf_size),
      .i_look_seen(buf_head.seen),
      .o_look_drop(head_drop),
      .o_look_no_fill(head_no_fill),
      .i_done_valid(consume),
      .i_done_mq(buf_head.mq),
      .i_done_free(head_answers),
      .i_done_force_walk(!head_drop && head_walk),
      .i_fence_start(fence_target),
      .i_fence_op(i_fence_op),
      .i_ctx_mq(i_ctx_mq),
      .o_ctx(o_ctx),
      .i_slot_view(i_slot_view),
      .o_slot_req_valid(o_slot_req_valid),
      .o_slot_req_vmid(o_slot_req_vmid),
      .o_slot_held(slot_held)
  );

  // The core runs the VMID of its latest translated request while that was a guest one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guest_r <= 1'b0;
      guest_slot_r <= '0;
      guest_vmid_r <= '0;
    end else if (s2_valid_r && s2_lookup_r) begin
      guest_r <= FULL && (s2_key_r.stage != STG_S);
      guest_slot_r <= s2_key_r.slot;
      guest_vmid_r <= s2_key_r.vmid;
    end
  end

  assign o_slot_held = slot_held;

  always_comb begin
    o_slot_running = '0;
    if (guest_r && ist_slot_alive(i_slot_view, guest_slot_r, guest_vmid_r)) o_slot_running[guest_slot_r] = 1'b1;
  end

  // Fences finish in the cycle after they start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fence_done_r <= 1'b0;
    else fence_done_r <= i_fence_start;
  end

  assign o_fence_done = fence_done_r;

  // Assertions
  a_port_id_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_port_id));
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(answer_lookup && buf_answer));
  a_no_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init |-> !o_req_ready);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid && !o_res_ready |=> i_res_valid && $stable(
      i_res
  ));
  a_res_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid |-> (i_res.port == i_port_id) && (32'(i_res.mq) < MISSQ_ENTRIES));
  a_head_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_valid |-> head_issued);
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> 32'(mq_used) < MISSQ_ENTRIES);
  a_alloc_holds_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> s2_ctx_held_r);
  for (genvar p = 0; p < BUF_DEPTH; p++) begin : g_buf_check
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_buf[p] |-> 32'(wait_r[p]) <= WAIT_BOUND);
    a_asked_in_buf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) asked_r[p] |-> in_buf[p]);
  end
  // A refused request leaves the slot free two cycles later
  a_refused_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_req_ready |-> ##2 !s2_valid_r);
  a_fence_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_done |-> $past(i_fence_start));
  a_fault_no_pa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && o_rsp.fault |-> o_rsp.pa == '0);

`ifndef SYNTHESIS
  // Every tag answered at most once and only after it was accepted
  logic [(1<<TAG_W)-1:0] open_tags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_tags_r <= '0;
    end else begin
      if (o_rsp_valid) open_tags_r[o_rsp.tag] <= 1'b0;
      if (accept) open_tags_r[i_req.tag] <= 1'b1;
    end
  end

  a_tag_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> !open_tags_r[i_req.tag] || (o_rsp_valid && (o_rsp.tag == i_req.tag)));
  a_tag_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> open_tags_r[o_rsp.tag]);
`endif

endmodule
