// Self-test of the testbench parts against each other, without the design: an AXI read
// driver against the memory model, and a core model against a responder built on the
// reference model. With +corrupt=N the responder falsifies every Nth answer, and the
// test passes only if the scoreboard catches each one.
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
`timescale 1ns / 1ps

module ist_tb_selftest
  import ist_pkg::*;
  import ist_tb_pkg::*;
;

  logic                           clk;
  logic                           rst_n;
  longint unsigned                cycle;

  // AXI read channels
  logic                           arvalid;
  logic                           arready;
  logic            [AXI_ID_W-1:0] arid;
  logic            [    PA_W-1:0] araddr;
  logic                           rvalid;
  logic            [AXI_ID_W-1:0] rid;
  logic            [        63:0] rdata;
  logic            [         1:0] rresp;
  logic                           rlast;
  logic                           awready;
  logic                           wready;
  logic                           bvalid;
  logic            [AXI_ID_W-1:0] bid;
  logic            [         1:0] bresp;

  // Core channels
  logic                           req_valid;
  logic                           req_ready;
  ist_core_req_t                  req;
  logic                           rsp_valid;
  ist_core_rsp_t                  rsp;
  logic                           init;
  logic                           fence_valid;
  logic                           fence_ready;
  ist_core_fence_t                fence;
  logic                           fence_done;
  logic                           pmp_resync;
  logic                           pmp_wr_valid;
  ist_pmp_wr_t                    pmp_wr;
  logic                           pmp_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    cycle_now = cycle;
  end

  ist_tb_axi #(
      .NATIVE(1'b1)
  ) u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_awvalid(1'b0),
      .o_awready(awready),
      .i_awid   ('0),
      .i_awaddr ('0),
      .i_awlen  ('0),
      .i_awsize ('0),
      .i_awburst('0),
      .i_awlock (1'b0),
      .i_awcache('0),
      .i_awprot ('0),
      .i_awatop ('0),
      .i_wvalid (1'b0),
      .o_wready (wready),
      .i_wdata  ('0),
      .i_wstrb  ('0),
      .i_wlast  (1'b0),
      .o_bvalid (bvalid),
      .i_bready (1'b1),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (8'h0),
      .i_arsize (3'h3),
      .i_arburst(2'b01),
      .i_arlock (1'b0),
      .i_arprot (3'b011),
      .i_arcache(4'b1111),
      .o_rvalid (rvalid),
      .i_rready (1'b1),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  ist_tb_core #(
      .CORE(0)
  ) u_core (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (cycle),
      .o_req_valid   (req_valid),
      .i_req_ready   (req_ready && rst_n),
      .o_req         (req),
      .i_rsp_valid   (rsp_valid),
      .i_rsp         (rsp),
      .i_init        (init),
      .o_fence_valid (fence_valid),
      .i_fence_ready (fence_ready),
      .o_fence       (fence),
      .i_fence_done  (fence_done),
      .i_pmp_resync  (pmp_resync),
      .o_pmp_wr_valid(pmp_wr_valid),
      .o_pmp_wr      (pmp_wr),
      .o_pmp_done    (pmp_done)
  );

  // AXI read driver: random IDs and addresses, each read checked on return
  typedef struct {
    longint unsigned addr;
    longint unsigned data;
    int              resp;
    longint unsigned issued;
  } expect_t;

  expect_t         axi_expect        [16];
  bit              axi_busy          [16];
  bit              axi_on;
  int unsigned     axi_returned;
  int unsigned     axi_reordered;
  longint unsigned last_issue_of_rid;
  longint unsigned error_addr        [ $];

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      for (int i = 0; i < 16; i++) axi_busy[i] = 1'b0;
    end else begin
      if (rvalid) begin
        if (!axi_busy[rid]) begin
          tb_error($sformatf("selftest AXI: data for idle ID %0d", rid), "selftest_axi_idle_id");
        end else begin
          expect_t e;
          e = axi_expect[rid];
          if (rdata != e.data || int'(rresp) != e.resp || !rlast)
            tb_error($sformatf(
                     "selftest AXI: ID %0d addr %h data %h resp %0d, expected %h resp %0d",
                     rid,
                     e.addr,
                     rdata,
                     rresp,
                     e.data,
                     e.resp
                     ), "selftest_axi_data");
          if (cycle - e.issued < MEM_LATENCY)
            tb_error($sformatf("selftest AXI: ID %0d answered after %0d cycles", rid, cycle - e.issued),
                     "selftest_axi_latency");
          if (e.issued < last_issue_of_rid) axi_reordered++;
          last_issue_of_rid = e.issued;
          axi_busy[rid] = 1'b0;
          axi_returned++;
        end
      end
      if (arvalid && arready) begin
        expect_t e;
        longint unsigned data;
        e.addr = 64'(araddr);
        e.resp = ist_mem_read(e.addr, data);
        e.data = data;
        e.issued = cycle;
        axi_expect[arid] = e;
        axi_busy[arid] = 1'b1;
      end
      if (!(arvalid && !arready)) begin
        int id;
        id = $urandom_range(15);
        if (axi_on && !axi_busy[id] && !(arvalid && arid == 4'(id)) && $urandom_range(3) != 0) begin
          arvalid <= 1'b1;
          arid <= 4'(id);
          araddr <= $urandom_range(
              3
          ) == 0 ? PA_W'(error_addr[$urandom_range(
              error_addr.size()-1
          )]) : PA_W'({$urandom_range(
              255
          ), 3'h0});
        end else begin
          arvalid <= 1'b0;
        end
      end
    end
  end

  // Responder: accepts requests, answers each from the model after a random delay
  typedef struct {
    ist_core_req_t   req;
    longint unsigned due;
  } job_t;

  job_t            jobs             [$];
  int unsigned     corrupt_every;
  int unsigned     corrupted;
  int unsigned     drop_every;
  int unsigned     dropped;
  int unsigned     answered;
  int unsigned     init_left;
  bit              resync_seen_done;
  longint unsigned fence_due        [$];
  bit              fence_blocks     [$];
  int              blocking;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs.delete();
      fence_due.delete();
      fence_blocks.delete();
      blocking = 0;
      dropped  = 0;
      init <= 1'b1;
      req_ready <= 1'b0;
      rsp_valid <= 1'b0;
      fence_ready <= 1'b0;
      fence_done <= 1'b0;
      pmp_resync <= 1'b1;
      init_left = 40;
      resync_seen_done = 1'b0;
    end else begin
      if (pmp_done) begin
        pmp_resync <= 1'b0;
        resync_seen_done = 1'b1;
      end
      if (init_left > 0) init_left--;
      init <= !(init_left == 0 && resync_seen_done);

      if (req_valid && req_ready) begin
        job_t j;
        j.req = req;
        j.due = cycle + $urandom_range(30, 2);
        jobs.push_back(j);
      end
      req_ready <= init_left == 0 && resync_seen_done && jobs.size() < 40 && ($urandom_range(
          4
      ) != 0 || init) && blocking == 0 &&
          !(fence_valid && fence_ready && fence.insn inside {FI_SFENCE_VMA, FI_HFENCE_VVMA, FI_HFENCE_GVMA});

      rsp_valid <= 1'b0;
      for (int i = 0; i < jobs.size(); i++) begin
        if (jobs[i].due <= cycle) begin
          model_result_t r;
          ist_core_rsp_t out;
          ist_model_translate(0, jobs[i].req.va, int'(jobs[i].req.access), int'(jobs[i].req.priv), jobs[i].req.satp,
                              int'(jobs[i].req.status), cycle + 1, r);
          out = '0;
          out.tag = jobs[i].req.tag;
          out.fault = r.fault != 0;
          out.cause = 5'(r.cause);
          out.pa = PA_W'(r.pa);
          out.size = ist_size_e'(r.size);
          out.pbmt = 2'(r.pbmt);
          answered++;
          if (drop_every != 0 && answered % drop_every == 0) begin
            dropped++;
            jobs.delete(i);
            break;
          end
          if (corrupt_every != 0 && answered % corrupt_every == 0) begin
            if (out.fault) out.cause = out.cause ^ 5'h2;
            else out.pa = out.pa ^ PA_W'(64'h1000);
            corrupted++;
          end
          rsp_valid <= 1'b1;
          rsp <= out;
          jobs.delete(i);
          break;
        end
      end

      // Fences: accepted at once, done a few cycles later in order
      fence_done <= 1'b0;
      if (fence_valid && fence_ready) begin
        fence_due.push_back(cycle + $urandom_range(12, 3));
        fence_blocks.push_back(fence.insn inside {FI_SFENCE_VMA, FI_HFENCE_VVMA, FI_HFENCE_GVMA});
        if (fence_blocks[$]) blocking++;
      end
      if (fence_due.size() > 0 && fence_due[0] <= cycle) begin
        fence_done <= 1'b1;
        void'(fence_due.pop_front());
        if (fence_blocks.pop_front()) blocking--;
      end
      fence_ready <= !init && $urandom_range(1) == 1;
    end
  end

  // Test
  initial begin
    longint unsigned root;
    rst_n = 1'b0;
    errors = 0;
    checked = 0;
    axi_on = 1'b0;
    axi_returned = 0;
    axi_reordered = 0;
    last_issue_of_rid = 0;
    corrupted = 0;
    answered = 0;
    if (!$value$plusargs("corrupt=%d", corrupt_every)) corrupt_every = 0;
    if (!$value$plusargs("drop=%d", drop_every)) drop_every = 0;
    dropped = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ist_model_clear();
    test_name = "selftest";

    // Memory image with two error words
    for (int i = 0; i < 256; i++) ist_mem_write(64'(i) * 8, rand64(), 0);
    error_addr.push_back(64'h100);
    error_addr.push_back(64'h7f8);
    ist_mem_set_err(64'h100, 2, 0);
    ist_mem_set_err(64'h7f8, 3, 0);

    // Tables for the core: 32 pages of mixed sizes, PMP open
    for (int c = 0; c < 8; c++) core_cfg[c] = '{default: 0};
    root = ist_pt_alloc(0);
    ist_model_pmp_write(0, 0, 'h1f, (64'd1 << 54) - 1, 0);
    pmp_cfg[0][0]  = 8'h1f;
    pmp_addr[0][0] = (64'd1 << 54) - 1;
    for (int i = 0; i < 32; i++) begin
      longint unsigned va;
      va = 64'h4000_0000 + 64'(i) * 64'h20_0000 + 64'($urandom_range(511)) * 4096;
      if (i % 4 == 3) begin
        va = va & ~64'h1f_ffff;
        void'(ist_pt_map(root, 3, va, 1, pte_of(64'h200 * 64'(i + 1), LEAF_RWX), 0));
        pages[0].push_back(va);
        page_span[0].push_back(64'h20_0000);
      end else begin
        void'(ist_pt_map(root, 3, va, 0, pte_of(64'(i) + 64'h100, i % 5 == 0 ? (PTE_V | PTE_R | PTE_A) : LEAF_RWX), 0));
        pages[0].push_back(va);
        page_span[0].push_back(64'h1000);
      end
    end
    core_cfg[0].satp = satp_of(8, 3, root);
    core_cfg[0].rate = 70;
    core_cfg[0].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH | MIX_AMO | MIX_HLVX;
    core_cfg[0].user_pct = 20;
    core_cfg[0].machine_pct = 5;
    core_cfg[0].status = 8'h08;
    core_cfg[0].status_random = 8'hc0;
    core_cfg[0].fence_rate = 100;
    core_cfg[0].fence_mix = 8'hff;
    core_cfg[0].reissue = 1'b1;

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    ist_model_block_reset(cycle);
    axi_on = 1'b1;
    u_axi.extra_delay_max = 60;
    core_cfg[0].traffic = 1'b1;
    repeat (6000) @(posedge clk);

    // Reset in the middle: outstanding requests are reissued
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ist_model_block_reset(cycle);
    repeat (4000) @(posedge clk);
    core_cfg[0].traffic = 1'b0;
    core_cfg[0].fence_rate = 0;
    axi_on = 1'b0;
    repeat (300) @(posedge clk);
    if (drop_every != 0) repeat (ANSWER_BOUND + 200) @(posedge clk);

    $display(
        "selftest: %0d AXI reads returned, %0d out of issue order, %0d responses checked, %0d reissued, %0d fences",
        axi_returned, axi_reordered, core_stats[0].responses, core_stats[0].reissued, core_stats[0].fences_done);
    if (axi_returned < 500 || axi_reordered == 0) tb_error("selftest: AXI model not exercised", "selftest_axi_unused");
    if (core_stats[0].responses < 1000 || core_stats[0].reissued == 0) tb_error("selftest: core model not exercised",
                                                                                "selftest_core_unused");
    if (drop_every != 0) begin
      // Every dropped answer must trip the answer bound and stay outstanding
      $display("selftest: %0d answers dropped, %0d errors reported, %0d still outstanding", dropped, errors,
               outstanding[0]);
      if (dropped > 0 && errors == dropped && outstanding[0] == dropped)
        $display("RESULT selftest_drop seed %0d PASS", seed);
      else $display("RESULT selftest_drop seed %0d FAIL", seed);
    end else if (outstanding[0] != 0) begin
      tb_error("selftest: requests left unanswered", "selftest_unanswered");
      $display("RESULT %s seed %0d FAIL", corrupt_every != 0 ? "selftest_corrupt" : "selftest", seed);
    end else if (corrupt_every != 0) begin
      // Every falsified answer must have been caught, and nothing else
      $display("selftest: %0d answers falsified, %0d errors reported", corrupted, errors);
      if (corrupted > 0 && errors == corrupted) $display("RESULT selftest_corrupt seed %0d PASS", seed);
      else $display("RESULT selftest_corrupt seed %0d FAIL", seed);
    end else begin
      if (errors == 0) $display("RESULT selftest seed %0d PASS", seed);
      else $display("RESULT selftest seed %0d FAIL (%0d errors)", seed, errors);
    end
    $finish;
  end

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

endmodule
