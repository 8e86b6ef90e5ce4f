// Core model: drives one port's request, fence and PMP channels and checks its responses.
// Requests come from the directed queue, the reissue queue after a reset, or random
// traffic over the core's page list. Every response is checked against the reference
// model, and every accepted request must be answered once within the answer bound.
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module ist_tb_core
  import ist_pkg::*;
  import ist_tb_pkg::*;
#(
    parameter int CORE = 0
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  longint unsigned i_cycle,
    output logic            o_req_valid,
    input  logic            i_req_ready,
    output ist_core_req_t   o_req,
    input  logic            i_rsp_valid,
    input  ist_core_rsp_t   i_rsp,
    input  logic            i_init,
    output logic            o_fence_valid,
    input  logic            i_fence_ready,
    output ist_core_fence_t o_fence,
    input  logic            i_fence_done,
    input  logic            i_pmp_resync,
    output logic            o_pmp_wr_valid,
    output ist_pmp_wr_t     o_pmp_wr,
    output logic            o_pmp_done
);

  typedef enum int {
    PMP_IDLE,
    PMP_SEND,
    PMP_DONE,
    PMP_WAIT
  } pmp_state_e;

  // Outstanding requests by tag
  bit              busy             [NUM_TAGS];
  bit              overdue          [NUM_TAGS];
  ist_core_req_t   held             [NUM_TAGS];
  longint unsigned accepted_at      [NUM_TAGS];
  bit              from_directed    [NUM_TAGS];
  bit              next_directed;
  ist_core_req_t   reissue_queue    [       $];

  // Fences between acceptance and done
  ist_core_fence_t fence_inflight   [       $];
  longint unsigned fence_accepted_at[       $];
  int              fence_record_at  [       $];
  bit              blocking_open;
  bit              holding_open;
  longint unsigned blocking_since;

  bit              in_reset;
  bit              init_q;
  int              cursor;
  pmp_state_e      pmp_state;
  int              pmp_index;
  int              pmp_wait;

  function automatic bit is_blocking(ist_fence_insn_e insn);
    return insn == FI_SFENCE_VMA || insn == FI_HFENCE_VVMA || insn == FI_HFENCE_GVMA;
  endfunction

  // Fences that hold the request channel until their done
  function automatic bit holds_requests(ist_fence_insn_e insn);
    return is_blocking(insn) || insn == FI_SFENCE_INVAL_IR;
  endfunction

  function automatic int free_tag();
    int start;
    start = draw_range(CORE, NUM_TAGS - 1);
    for (int i = 0; i < NUM_TAGS; i++) begin
      int t;
      t = (start + i) % NUM_TAGS;
      if (!busy[t]) return t;
    end
    return -1;
  endfunction

  function automatic ist_access_e random_access(int mix);
    ist_access_e options[$];
    if ((mix & MIX_FETCH) != 0) options.push_back(ACC_FETCH);
    if ((mix & MIX_LOAD) != 0) options.push_back(ACC_LOAD);
    if ((mix & MIX_STORE) != 0) options.push_back(ACC_STORE);
    if ((mix & MIX_AMO) != 0) options.push_back(ACC_AMO);
    if ((mix & MIX_HLVX) != 0) options.push_back(ACC_HLVX);
    if (options.size() == 0) return ACC_LOAD;
    return options[draw_range(CORE, options.size()-1)];
  endfunction

  // V=1 request to one of the core's guest pieces, from VS-mode or VU-mode
  function automatic ist_core_req_t random_guest_request();
    ist_core_req_t   req;
    guest_piece_t    piece;
    longint unsigned offset;
    core_cfg_t       cfg;
    cfg = core_cfg[CORE];
    piece = guest_pieces[CORE][draw_range(CORE, guest_pieces[CORE].size() - 1)];
    offset = {draw(CORE), draw(CORE)};
    req = '0;
    req.va = piece.va + (offset & (piece.span - 1) & ~64'h7);
    req.access = random_access(cfg.access_mix);
    req.priv = draw_range(CORE, 99) < cfg.user_pct ? PRIV_U : PRIV_S;
    req.virt = 1'b1;
    req.satp = cfg.satp;
    req.vsatp = piece.vsatp;
    req.hgatp = piece.hgatp;
    req.status = (cfg.status & ~cfg.status_random) | (8'(draw(CORE)) & cfg.status_random);
    return req;
  endfunction

  function automatic ist_core_req_t random_request();
    ist_core_req_t   req;
    int              index;
    int              count;
    longint unsigned span;
    longint unsigned offset;
    int              roll;
    core_cfg_t       cfg;
    cfg   = core_cfg[CORE];
    if (guest_pieces[CORE].size() > 0 && (pages[CORE].size() == 0 || draw_range(CORE, 99) < cfg.virt_pct))
      return random_guest_request();
    count = pages[CORE].size();
    if (cfg.cyclic) begin
      index  = cursor % count;
      cursor = index + 1;
    end else begin
      index = draw_range(CORE, count - 1);
    end
    span = page_span[CORE][index];
    offset = {draw(CORE), draw(CORE)};
    offset = offset & (span - 1) & ~64'h7;
    req = '0;
    req.va = pages[CORE][index] + offset;
    req.access = random_access(cfg.access_mix);
    roll = draw_range(CORE, 99);
    if (roll < cfg.machine_pct) req.priv = PRIV_M;
    else if (roll < cfg.machine_pct + cfg.user_pct) req.priv = PRIV_U;
    else req.priv = PRIV_S;
    req.satp   = cfg.satp;
    req.status = (cfg.status & ~cfg.status_random) | (8'(draw(CORE)) & cfg.status_random);
    return req;
  endfunction

  function automatic longint unsigned rand_offset();
    return {draw(CORE), draw(CORE)};
  endfunction

  function automatic ist_core_fence_t random_fence();
    ist_core_fence_t f;
    int              kinds [$];
    int              count;
    for (int k = 0; k < 8; k++) if (((core_cfg[CORE].fence_mix >> k) & 1) != 0) kinds.push_back(k);
    f = '0;
    if (kinds.size() == 0) return f;
    if (fence_deck_on) f.insn = ist_fence_insn_e'(deal_fence_kind(CORE, core_cfg[CORE].fence_mix));
    else f.insn = ist_fence_insn_e'(kinds[draw_range(CORE, kinds.size()-1)]);
    count = pages[CORE].size();
    f.has_addr = draw_range(CORE, 3) != 0 && count > 0;
    if (f.has_addr) f.addr = pages[CORE][draw_range(CORE, count-1)] + 64'({draw_range(CORE, 255), 12'h0});
    f.has_asid = draw_range(CORE, 1) == 1;
    f.asid = draw_range(CORE, 3) == 0 ? 16'(draw(CORE)) : core_cfg[CORE].satp[59:44];
    f.has_vmid = draw_range(CORE, 1) == 1;
    f.vmid = 14'(draw(CORE));

    // The H forms name the core's guests: a guest VA for the VVMA forms, a GPA for the GVMA forms
    if ((f.insn == FI_HFENCE_VVMA || f.insn == FI_HINVAL_VVMA) && guest_pieces[CORE].size() > 0) begin
      guest_piece_t piece;
      piece = guest_pieces[CORE][draw_range(CORE, guest_pieces[CORE].size() - 1)];
      f.has_addr = draw_range(CORE, 3) != 0;
      f.addr = piece.va + (rand_offset() & (piece.span - 1) & ~64'hfff);
      if (draw_range(CORE, 3) != 0) f.asid = piece.vsatp[59:44];
      if (draw_range(CORE, 3) != 0) f.vmid = piece.hgatp[57:44];
    end
    if ((f.insn == FI_HFENCE_GVMA || f.insn == FI_HINVAL_GVMA) && guest_gpas[CORE].size() > 0) begin
      guest_gpa_t target;
      target = guest_gpas[CORE][draw_range(CORE, guest_gpas[CORE].size() - 1)];
      f.has_addr = draw_range(CORE, 3) != 0;
      f.addr = target.gpa + (rand_offset() & (target.span - 1) & ~64'hfff);
      if (draw_range(CORE, 3) != 0) f.vmid = 14'(target.vmid);
    end
    return f;
  endfunction

  // Every SFENCE.VMA form, each covering the core's own pages
  function automatic ist_core_fence_t storm_fence();
    ist_core_fence_t f;
    int              count;
    int              form;
    f = '0;
    f.insn = FI_SFENCE_VMA;
    count = pages[CORE].size();
    form = draw_range(CORE, 9);
    f.has_addr = form >= 5 && count > 0;
    if (f.has_addr) f.addr = pages[CORE][draw_range(CORE, count-1)];
    f.has_asid = form >= 3 && form != 5 && form != 6;
    f.asid = core_cfg[CORE].satp[59:44];
    return f;
  endfunction

  // Per-cycle model
  always @(posedge i_clk) begin
    longint unsigned now;
    now = i_cycle;
    if (!i_rst_n) begin
      if (!in_reset) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (busy[t] && core_cfg[CORE].reissue) reissue_queue.push_back(held[t]);
          busy[t] = 1'b0;
        end
        fence_inflight.delete();
        fence_accepted_at.delete();
        fence_record_at.delete();
        blocking_open = 1'b0;
        holding_open = 1'b0;
        in_reset = 1'b1;
      end
      if (o_req_valid && i_req_ready) tb_error($sformatf("core %0d: request accepted in reset", CORE), "req_in_reset");
      o_fence_valid <= 1'b0;
      o_pmp_wr_valid <= 1'b0;
      o_pmp_done <= 1'b0;
      pmp_state = PMP_IDLE;
      init_q = 1'b1;
    end else begin
      in_reset = 1'b0;

      // Responses
      if (i_rsp_valid) begin
        int t;
        t = int'(i_rsp.tag);
        if (!busy[t]) begin
          tb_error($sformatf("core %0d: response for tag %0d that is not outstanding", CORE, t), "rsp_not_outstanding");
        end else begin
          ist_core_req_t req;
          int unsigned   latency;
          int            bad;
          req = held[t];
          latency = int'(now - accepted_at[t]);
          bad = ist_model_check_full(
            CORE,
            req.va,
            int'(req.access),
            int'(req.priv),
            int'(req.virt),
            req.satp,
            req.vsatp,
            req.hgatp,
            int'(req.status),
            accepted_at[t],
            now,
            int'(i_rsp.fault),
            int'(i_rsp.cause),
            64'(i_rsp.pa),
            int'(i_rsp.size),
            int'(i_rsp.pbmt),
            64'(i_rsp.gpa),
            int'(i_rsp.implicit_access),
            int'(i_rsp.implicit_write)
          );
          checked++;
          if (bad != 0 && allow_watchdog && i_rsp.fault && i_rsp.pa == '0 && i_rsp.cause == ist_access_cause(
                  req.access
              )) begin
            core_stats[CORE].watchdog_faults++;
            bad = 0;
          end
          if (bad != 0)
            tb_error(
                $sformatf(
                "core %0d tag %0d accepted %0d latency %0d: %s", CORE, t, accepted_at[t], latency, ist_model_message()
                ), "scoreboard");
          if (!req.virt && (i_rsp.gpa != '0 || i_rsp.implicit_access || i_rsp.implicit_write))
            tb_error($sformatf("core %0d tag %0d: guest fields not zero for a V=0 request", CORE, t),
                     "guest_fields_nonzero");
          if (latency < 2) tb_error($sformatf("core %0d tag %0d: answered after %0d cycles", CORE, t, latency),
                                    "rsp_too_early");
          core_stats[CORE].responses++;
          core_stats[CORE].latency_sum += latency;
          if (latency == 2) core_stats[CORE].hits++;
          if (latency > core_stats[CORE].latency_max) core_stats[CORE].latency_max = latency;
          if (i_rsp.fault) begin
            core_stats[CORE].faults++;
            core_stats[CORE].causes[i_rsp.cause]++;
          end else begin
            core_stats[CORE].sizes[i_rsp.size]++;
          end
          if (core_cfg[CORE].log_responses) begin
            rsp_log_t entry;
            entry.req = req;
            entry.rsp = i_rsp;
            entry.accept = accepted_at[t];
            entry.answer = now;
            rsp_log[CORE].push_back(entry);
          end
          if (from_directed[t]) directed_answered[CORE]++;
          busy[t] = 1'b0;
        end
      end

      // Ready rules
      if (i_init && i_req_ready) tb_error($sformatf("core %0d: ready while initializing", CORE), "ready_in_init");
      // A fence that holds the channel, open or accepted in this cycle, holds the request back
      if (init_q && !i_init && o_req_valid && !holding_open &&
          !(o_fence_valid && i_fence_ready && holds_requests(o_fence.insn))) begin
        if (i_req_ready) core_stats[CORE].first_cycle_accepts++;
        else tb_error($sformatf("core %0d: request in the first cycle after initialization refused (fence valid %0d ready %0d %s)",
                                CORE, o_fence_valid, i_fence_ready, o_fence.insn.name()), "first_cycle_refused");
      end
      init_q = i_init;

      // Acceptance
      if (o_req_valid && i_req_ready) begin
        int t;
        t = int'(o_req.tag);
        busy[t] = 1'b1;
        overdue[t] = 1'b0;
        held[t] = o_req;
        accepted_at[t] = now;
        from_directed[t] = next_directed;
        core_stats[CORE].accepted++;
        trace_event(CORE, now, o_req.va, {o_req.satp[59:44], o_req.tag, o_req.status, 4'(o_req.access), 2'(o_req.priv),
                                          o_req.virt});
      end

      // Fence acceptance and done
      if (o_fence_valid && i_fence_ready) begin
        fence_inflight.push_back(o_fence);
        fence_accepted_at.push_back(now);
        fence_record_at.push_back(fence_records.size());
        fence_records.push_back('{CORE, o_fence, now, 0});
        trace_event(CORE, now, o_fence.addr, {1'b1, o_fence.vmid, o_fence.asid, 4'(o_fence.insn), o_fence.has_addr,
                                              o_fence.has_asid, o_fence.has_vmid});
        void'(directed_fence[CORE].pop_front());
        if (is_blocking(o_fence.insn)) begin
          blocking_open  = 1'b1;
          blocking_since = now;
        end
        if (holds_requests(o_fence.insn)) holding_open = 1'b1;
      end
      if (i_fence_done) begin
        if (fence_inflight.size() == 0) begin
          tb_error($sformatf("core %0d: fence done with no fence outstanding", CORE), "fence_done_unexpected");
        end else begin
          ist_core_fence_t f;
          int unsigned     latency;
          f = fence_inflight.pop_front();
          latency = int'(now - fence_accepted_at.pop_front());
          fence_records[fence_record_at.pop_front()].done = now;
          core_stats[CORE].fence_latency_sum += latency;
          if (latency > core_stats[CORE].fence_latency_max) core_stats[CORE].fence_latency_max = latency;
          ist_model_fence_done_vmid(CORE, int'(f.insn), int'(f.has_addr), f.addr, int'(f.has_asid), int'(f.asid),
                                    int'(f.has_vmid), int'(f.vmid), now);
          core_stats[CORE].fences_done++;
          core_stats[CORE].fence_kinds[f.insn]++;
          // A fence may be accepted in the cycle of the previous one's done, so what is open
          // is taken from the fences still outstanding
          blocking_open = 1'b0;
          holding_open  = 1'b0;
          foreach (fence_inflight[i]) begin
            if (is_blocking(fence_inflight[i].insn)) blocking_open = 1'b1;
            if (holds_requests(fence_inflight[i].insn)) holding_open = 1'b1;
          end
        end
      end

      // Ready stays low from the cycle after a blocking fence is accepted until its done
      if (blocking_open && now > blocking_since && i_req_ready)
        tb_error($sformatf("core %0d: ready while a blocking fence is outstanding", CORE), "ready_during_fence");

      // Storm fences, back to back
      if (core_cfg[CORE].fence_storm && directed_fence[CORE].size() == 0) directed_fence[CORE].push_back(storm_fence());

      // Random fences
      if (core_cfg[CORE].fence_rate > 0 && directed_fence[CORE].size() < 2 && draw_range(CORE, 9999) < core_cfg[CORE].fence_rate)
        directed_fence[CORE].push_back(random_fence());

      // Next fence: one blocking fence at a time
      if (!(o_fence_valid && !i_fence_ready)) begin
        if (directed_fence[CORE].size() > 0 && !blocking_open && !(o_fence_valid && i_fence_ready && is_blocking(
                o_fence.insn
            ))) begin
          o_fence_valid <= 1'b1;
          o_fence <= directed_fence[CORE][0];
        end else begin
          o_fence_valid <= 1'b0;
        end
      end

      // PMP channel
      o_pmp_done <= 1'b0;
      o_pmp_wr_valid <= 1'b0;
      case (pmp_state)
        PMP_IDLE: begin
          if (i_pmp_resync) begin
            pmp_state = PMP_SEND;
            pmp_index = 0;
          end else if (pmp_write_queue[CORE].size() > 0) begin
            int index;
            index = pmp_write_queue[CORE].pop_front();
            o_pmp_wr_valid <= 1'b1;
            o_pmp_wr.index <= 4'(index);
            o_pmp_wr.cfg   <= pmp_cfg[CORE][index];
            o_pmp_wr.addr  <= 54'(pmp_addr[CORE][index]);
            ist_model_pmp_write(CORE, index, int'(pmp_cfg[CORE][index]), pmp_addr[CORE][index], now + 1);
          end
        end
        PMP_SEND: begin
          o_pmp_wr_valid <= 1'b1;
          o_pmp_wr.index <= 4'(pmp_index);
          o_pmp_wr.cfg   <= pmp_cfg[CORE][pmp_index];
          o_pmp_wr.addr  <= 54'(pmp_addr[CORE][pmp_index]);
          pmp_index++;
          if (pmp_index == 16) pmp_state = PMP_DONE;
        end
        PMP_DONE: begin
          o_pmp_done <= 1'b1;
          pmp_state = PMP_WAIT;
          pmp_wait  = 0;
        end
        default: begin
          pmp_wait++;
          if (!i_pmp_resync) pmp_state = PMP_IDLE;
          else if (pmp_wait == 9) tb_error($sformatf("core %0d: PMP resync still requested after done", CORE),
                                           "pmp_resync_stuck");
        end
      endcase

      // Answer bound
      if (now % 64 == 0) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (busy[t] && !overdue[t] && now - accepted_at[t] > answer_bound) begin
            tb_error($sformatf(
                     "core %0d tag %0d va %h accepted %0d: no response within %0d cycles",
                     CORE,
                     t,
                     held[t].va,
                     accepted_at[t],
                     answer_bound
                     ), "answer_bound");
            // The tag stays busy, because the port may still answer it and a reused tag
            // breaks the interface; the end-of-test drain then shows whether it was lost
            overdue[t] = 1'b1;
          end
        end
      end
    end

    // Next request, held while it waits for ready
    if (!(o_req_valid && !i_req_ready)) begin
      ist_core_req_t next;
      bit            have;
      int            tag;
      have = 1'b0;
      next_directed = 1'b0;
      tag  = free_tag();
      if (o_req_valid && i_req_ready && i_rst_n) begin
        // The accepted tag is busy now, so free_tag skipped it
      end
      if (tag >= 0 && i_rst_n) begin
        if (reissue_queue.size() > 0) begin
          next = reissue_queue.pop_front();
          core_stats[CORE].reissued++;
          have = 1'b1;
        end else if (directed_req[CORE].size() > 0) begin
          next = directed_req[CORE].pop_front();
          have = 1'b1;
          next_directed = 1'b1;
        end else if (core_cfg[CORE].traffic && (pages[CORE].size() > 0 || guest_pieces[CORE].size() > 0) &&
                     draw_range(CORE, 99) < core_cfg[CORE].rate) begin
          next = random_request();
          have = 1'b1;
        end
      end
      if (have) begin
        next.tag = TAG_W'(tag);
        o_req <= next;
      end
      o_req_valid <= have;
    end

    outstanding[CORE] = 0;
    for (int t = 0; t < NUM_TAGS; t++) if (busy[t]) outstanding[CORE]++;
    fences_pending[CORE] = fence_inflight.size() + directed_fence[CORE].size();
  end

  initial begin
    o_req_valid = 1'b0;
    o_req = '0;
    o_fence_valid = 1'b0;
    o_fence = '0;
    o_pmp_wr_valid = 1'b0;
    o_pmp_wr = '0;
    o_pmp_done = 1'b0;
    in_reset = 1'b0;
    init_q = 1'b1;
    cursor = 0;
    next_directed = 1'b0;
    pmp_state = PMP_IDLE;
  end

  // Protocol assertions
  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid && $stable(
        o_req
    );
  endproperty
  a_req_stable :
  assert property (p_req_stable);

  property p_fence_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_fence_valid && !i_fence_ready |=> o_fence_valid && $stable(
        o_fence
    );
  endproperty
  a_fence_stable :
  assert property (p_fence_stable);

  property p_no_response_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_init |-> !i_rsp_valid;
  endproperty
  a_no_response_in_init :
  assert property (p_no_response_in_init);


endmodule
