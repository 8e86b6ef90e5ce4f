// IOMMU model: drives the invalidation request channel and checks every completion
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module ist_tb_iommu
  import ist_pkg::*;
  import ist_tb_pkg::*;
#(
    parameter int QUEUE = ist_cfg_pkg::IOMMU_QUEUE
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  longint unsigned         i_cycle,
    output logic                    o_iommu_rst_n,
    output logic                    o_req_valid,
    input  logic                    i_req_ready,
    output ist_iommu_req_t          o_req,
    input  logic                    i_cpl_valid,
    input  logic [  IOMMU_ID_W-1:0] i_cpl_id,
    input  ist_iommu_status_e       i_cpl_status,
    input  logic                    i_init
);

  // Commands waiting to be sent, then accepted and waiting for their completion
  iommu_cmd_t      send_queue      [$];
  iommu_cmd_t      open            [$];
  iommu_cmd_t      done_log        [$];

  // Idle cycles between two requests, drawn for each request
  int unsigned     gap_min = 0;
  int unsigned     gap_max = 3;

  // Keep offering the head request during an IOMMU reset, which the block must refuse
  bit              offer_in_reset = 1'b0;

  // Totals and the events that the cover points and tests read
  int unsigned     accepted_total;
  int unsigned     accepted_since_reset;
  int unsigned     errors_since_reset;
  int unsigned     completed_total;
  int unsigned     error_total;
  int unsigned     suppressed_total;
  int unsigned     abandoned_total;
  int unsigned     refused_full;
  int unsigned     refused_in_reset;
  int unsigned     first_cycle_after_iommu_reset;
  int unsigned     first_cycle_after_block_reset;
  int unsigned     forms_done      [4] = '{default: 0};
  longint unsigned last_accept_cycle;
  longint unsigned iommu_reset_end;
  longint unsigned init_end;
  longint unsigned last_completed;

  // Requests accepted before an IOMMU reset whose invalidations may still be running.
  // They hold queue entries but never complete, so the queue checks count them only
  // until a later request completes, which orders every one of them before it.
  int unsigned     ghosts;

  int unsigned     gap_left;
  int unsigned     reset_left;
  bit              in_iommu_reset;
  bit              in_block_reset;
  bit              init_q;
  bit              iommu_rst_q;
  int              next_id;

  initial begin
    o_iommu_rst_n = 1'b1;
    o_req_valid = 1'b0;
    o_req = '0;
    gap_left = 0;
    reset_left = 0;
    next_id = 0;
    ghosts = 0;
    accepted_total = 0;
    accepted_since_reset = 0;
    errors_since_reset = 0;
    completed_total = 0;
    error_total = 0;
    suppressed_total = 0;
    abandoned_total = 0;
    refused_full = 0;
    refused_in_reset = 0;
    first_cycle_after_iommu_reset = 0;
    first_cycle_after_block_reset = 0;
    in_iommu_reset = 1'b0;
    in_block_reset = 1'b0;
    init_q = 1'b1;
    iommu_rst_q = 1'b1;
    iommu_reset_end = 0;
    init_end = 0;
    last_completed = 0;
  end

  // Test interface

  function automatic iommu_cmd_t make(int form, bit has_addr, longint unsigned addr, bit has_asid, int asid,
                                      bit has_vmid, int vmid);
    iommu_cmd_t c;
    c = '{default: 0};
    c.form = form;
    c.has_addr = has_addr;
    c.addr = addr;
    c.has_asid = has_asid;
    c.asid = asid & 16'hffff;
    c.has_vmid = has_vmid;
    c.vmid = vmid & 14'h3fff;
    c.id = next_id;
    next_id = (next_id + 1) % (2 ** IOMMU_ID_W);
    return c;
  endfunction

  function automatic void send(iommu_cmd_t c);
    send_queue.push_back(c);
  endfunction

  function automatic int unsigned in_flight();
    return send_queue.size() + open.size();
  endfunction

  function automatic ist_iommu_req_t request_of(iommu_cmd_t c);
    ist_iommu_req_t r;
    r = '0;
    r.form = ist_iommu_form_e'(c.form);
    r.has_addr = c.has_addr;
    r.vpn = VPN_W'(c.addr >> 12);
    r.has_asid = c.has_asid;
    r.asid = ASID_W'(c.asid);
    r.has_vmid = c.has_vmid;
    r.vmid = VMID_W'(c.vmid);
    r.id = IOMMU_ID_W'(c.id);
    return r;
  endfunction

  // An IOMMU reset of the given length. The request in flight and those given here are
  // offered again from the first cycle after the reset, and every accepted request loses
  // its completion.
  task automatic iommu_reset(int unsigned cycles, iommu_cmd_t offered[$]);
    @(posedge i_clk);
    reset_left = cycles;
    foreach (offered[i]) send_queue.push_back(offered[i]);
    while (reset_left > 0 || !o_iommu_rst_n) @(posedge i_clk);
  endtask

  // Random commands for the random tests, mostly one page of some core's list

  bit              random_on = 1'b0;
  int unsigned     random_gap_min = 150;
  int unsigned     random_gap_max = 600;
  int unsigned     random_sent = 0;
  int unsigned     random_wait = 0;

  function automatic iommu_cmd_t random_command(int stream = STREAM_IOMMU_COMMANDS);
    int              core;
    int              roll;
    int              asid;
    int              vmid;
    longint unsigned addr;
    core = draw_range(stream, ist_cfg_pkg::NUM_CORES - 1);
    asid = int'(core_cfg[core].satp[59:44]);
    vmid = draw_range(stream, 7);
    addr = {draw(stream), draw(stream)} & 64'h7f_ffff_f000;
    if (pages[core].size() > 0) begin
      int k;
      k = draw_range(stream, pages[core].size() - 1);
      addr = pages[core][k] + ({draw(stream), draw(stream)} & (page_span[core][k] - 1));
    end
    roll = draw_range(stream, 99);
    if (roll < 45) return make(0, 1'b1, addr, 1'b0, 0, 1'b0, 0);
    if (roll < 60) return make(0, 1'b1, addr, 1'b1, asid, 1'b0, 0);
    if (roll < 68) return make(0, 1'b0, 0, 1'b1, asid, 1'b0, 0);
    if (roll < 70) return make(0, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    if (roll < 82) begin
      if (guest_pieces[core].size() > 0) begin
        guest_piece_t piece;
        piece = guest_pieces[core][draw_range(stream, guest_pieces[core].size() - 1)];
        addr = piece.va + ({draw(stream), draw(stream)} & (piece.span - 1));
        asid = int'(piece.vsatp[59:44]);
        vmid = int'(piece.hgatp[57:44]);
      end
      return make(1, draw_range(stream, 1), addr, draw_range(stream, 1), asid, draw_range(stream, 3) != 0, vmid);
    end
    if (roll < 95) begin
      if (guest_gpas[core].size() > 0) begin
        guest_gpa_t target;
        target = guest_gpas[core][draw_range(stream, guest_gpas[core].size() - 1)];
        addr = target.gpa + ({draw(stream), draw(stream)} & (target.span - 1));
        vmid = target.vmid;
      end
      return make(2, draw_range(stream, 1), addr, 1'b0, 0, draw_range(stream, 3) != 0, vmid);
    end
    return make(3, draw_range(stream, 1), addr, draw_range(stream, 1), asid, draw_range(stream, 1), vmid);
  endfunction

  // Called by the driver, so that a command queued in a cycle is offered in the same cycle
  // in every build
  function automatic void random_step();
    if (random_on && i_rst_n) begin
      if (random_wait > 0) begin
        random_wait--;
      end else begin
        random_wait = draw_range(STREAM_IOMMU_COMMANDS, random_gap_max, random_gap_min);
        for (int k = (draw_range(STREAM_IOMMU_COMMANDS, 9) == 0 ? 4 : 1); k > 0 && in_flight() < QUEUE; k--) begin
          send(random_command());
          random_sent++;
        end
      end
    end
  endfunction

  // Monitor. It runs at the falling edge, where every input already shows what the next
  // rising edge samples, so a completion reaches the model before any response of the
  // same cycle is checked against it. i_cycle there already counts that rising edge.
  always @(negedge i_clk) begin
    longint unsigned now;
    int unsigned     held;
    bit              room;
    bit              completing;
    now = i_cycle;

    // Block reset: every accepted request is abandoned without a completion
    if (!i_rst_n) begin
      if (!in_block_reset) begin
        abandoned_total += open.size();
        open.delete();
        accepted_since_reset = 0;
        errors_since_reset = 0;
        ghosts = 0;
        in_block_reset = 1'b1;
      end
      checked++;
      if (i_init !== 1'b1) tb_error("o_iommu_init low in block reset", "iommu_init_in_reset");
      if (i_req_ready !== 1'b0) tb_error("request ready in block reset", "iommu_ready_in_reset");
      if (i_cpl_valid !== 1'b0) tb_error("completion in block reset", "iommu_cpl_in_reset");
      init_q = 1'b1;
    end else begin
      in_block_reset = 1'b0;

      // Reset and initialization edges
      if (init_q && i_init === 1'b0) init_end = now;
      if (!iommu_rst_q && o_iommu_rst_n) iommu_reset_end = now;

      // IOMMU reset: the completions of every accepted request are suppressed
      if (!o_iommu_rst_n) begin
        if (!in_iommu_reset) begin
          suppressed_total += open.size();
          ghosts += open.size();
          open.delete();
          in_iommu_reset = 1'b1;
        end
        if (o_req_valid) refused_in_reset++;
      end else begin
        in_iommu_reset = 1'b0;
      end

      // Completion
      completing = 1'b0;
      if (i_cpl_valid === 1'b1) begin
        checked++;
        if (!o_iommu_rst_n) begin
          tb_error($sformatf("completion of ID %0d during an IOMMU reset", i_cpl_id), "iommu_cpl_in_reset");
        end else if (open.size() == 0) begin
          tb_error($sformatf("completion of ID %0d with no request open", i_cpl_id), "iommu_cpl_unexpected");
        end else begin
          iommu_cmd_t c;
          int         status;
          c = open.pop_front();
          completing = 1'b1;
          ghosts = 0;
          status = ist_model_iommu_done(c.form, c.has_addr, c.addr, c.has_asid, c.asid, c.has_vmid, c.vmid,
                                        c.accepted, now);
          c.completed = now;
          c.status = int'(i_cpl_status);
          if (i_cpl_id !== IOMMU_ID_W'(c.id))
            tb_error($sformatf("completion carries ID %0d, the oldest open request is ID %0d (accepted %0d)",
                               i_cpl_id, c.id, c.accepted), "iommu_cpl_id");
          if (int'(i_cpl_status) != status)
            tb_error($sformatf("ID %0d FORM %0d completes with status %0d, expected %0d", c.id, c.form,
                               i_cpl_status, status), "iommu_cpl_status");

          // A reserved FORM completes two cycles after its acceptance, or one cycle after
          // the request ahead of it, whichever is later
          if (c.form == 3 && c.clean) begin
            longint unsigned due;
            due = c.accepted + 2;
            if (last_completed + 1 > due) due = last_completed + 1;
            checked++;
            if (now != due)
              tb_error($sformatf("ID %0d FORM 3 accepted %0d completes in cycle %0d, expected %0d", c.id, c.accepted,
                                 now, due), "iommu_bad_form_timing");
          end
          last_completed = now;
          completed_total++;
          if (i_cpl_status == IOMMU_BAD_FORM) begin
            error_total++;
            errors_since_reset++;
          end
          forms_done[c.form]++;
          done_log.push_back(c);
        end
      end

      // Ready is high exactly when neither reset is asserted, initialization is over and
      // fewer than QUEUE requests are held. A request leaves the count in the cycle of its
      // completion, and suppressed requests hold places that the checks cannot see. Ready
      // must not depend on valid, so a missing ready is only checked while a request is
      // offered, which leaves tests that never use the channel alone.
      held = open.size();
      room = o_iommu_rst_n && i_init === 1'b0 && held < QUEUE;
      if (i_req_ready === 1'b1 && !room) begin
        checked++;
        tb_error($sformatf("request ready with %0d requests held, IOMMU reset %0b, init %0b, completion %0b", held,
                           !o_iommu_rst_n, i_init, completing), "iommu_ready");
      end
      if (o_req_valid && ghosts == 0 && room) begin
        checked++;
        if (i_req_ready !== 1'b1)
          tb_error($sformatf("request refused with %0d requests held, completion %0b", held, completing),
                   "iommu_refused_not_full");
      end
      if (o_req_valid && o_iommu_rst_n && i_init === 1'b0) begin
        if (i_req_ready === 1'b1) begin
          iommu_cmd_t c;
          c = send_queue.pop_front();
          c.accepted = now;
          c.clean = ghosts == 0;
          open.push_back(c);
          accepted_total++;
          trace_event(TRACE_IOMMU, now, c.addr, {8'(c.id), 2'(c.form), c.has_addr, c.has_asid, 16'(c.asid), c.has_vmid,
                                                 14'(c.vmid)});
          accepted_since_reset++;
          last_accept_cycle = now;
          if (now == iommu_reset_end) first_cycle_after_iommu_reset++;
          if (now == init_end) first_cycle_after_block_reset++;
        end else begin
          refused_full++;
        end
      end
      init_q = i_init === 1'b1;
    end
    iommu_rst_q = o_iommu_rst_n;
  end

  // Driver: the head of the send queue after a random gap, held until accepted. The
  // monitor has already popped an accepted request, so the next one starts here.
  always @(posedge i_clk) begin
    random_step();
    if (reset_left > 0) begin
      o_iommu_rst_n <= 1'b0;
      o_req_valid <= offer_in_reset && send_queue.size() > 0;
      if (send_queue.size() > 0) o_req <= request_of(send_queue[0]);
      reset_left--;
      gap_left = 0;
    end else begin
      o_iommu_rst_n <= 1'b1;
      if (o_req_valid && !(o_iommu_rst_n && i_rst_n && i_init === 1'b0 && i_req_ready === 1'b1)) begin
        o_req_valid <= 1'b1;
      end else begin
        if (o_req_valid) gap_left = draw_range(STREAM_IOMMU_DRIVER, gap_max, gap_min);
        if (gap_left > 0) begin
          gap_left--;
          o_req_valid <= 1'b0;
        end else if (send_queue.size() > 0) begin
          o_req_valid <= 1'b1;
          o_req <= request_of(send_queue[0]);
        end else begin
          o_req_valid <= 1'b0;
        end
      end
    end
  end

endmodule
