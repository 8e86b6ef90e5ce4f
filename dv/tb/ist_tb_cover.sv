// Cover points of the test plan, seen at the block's ports
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module ist_tb_cover
  import ist_pkg::*;
  import ist_tb_pkg::*;
#(
    parameter int NUM_CORES = ist_cfg_pkg::NUM_CORES
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input logic            core_req_valid   [NUM_CORES],
    input logic            core_req_ready   [NUM_CORES],
    input ist_core_req_t   core_req         [NUM_CORES],
    input logic            core_rsp_valid   [NUM_CORES],
    input ist_core_rsp_t   core_rsp         [NUM_CORES],
    input logic            core_init        [NUM_CORES],
    input logic            core_fence_valid [NUM_CORES],
    input logic            core_fence_ready [NUM_CORES],
    input ist_core_fence_t core_fence       [NUM_CORES],
    input logic            core_fence_done  [NUM_CORES],
    input logic            core_pmp_resync  [NUM_CORES],
    input logic            core_pmp_wr_valid[NUM_CORES],
    input logic            core_pmp_done    [NUM_CORES],

    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [  AXI_ID_W-1:0] axi_awid,
    input logic [      PA_W-1:0] axi_awaddr,
    input logic [           5:0] axi_awatop,
    input logic                  axi_wvalid,
    input logic                  axi_wready,
    input logic [          63:0] axi_wdata,
    input logic                  axi_wlast,
    input logic                  axi_bvalid,
    input logic                  axi_bready,
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic [           1:0] axi_bresp,
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic [          63:0] axi_rdata,
    input logic [           1:0] axi_rresp,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [          31:0] apb_pwdata,
    input logic [          31:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq_ras,
    input logic                  irq_shoot,

    input logic                    iommu_rst_n,
    input logic                    iommu_req_valid,
    input logic                    iommu_req_ready,
    input ist_iommu_req_t          iommu_req,
    input logic                    iommu_cpl_valid,
    input ist_iommu_status_e       iommu_cpl_status,
    input logic                    iommu_init
);

  localparam bit FULL = ist_cfg_pkg::FULL_BUILD;

  // Every loop here stays rolled (verilator unroll_disable): unrolled over the cores and
  // their tags, the sampling block of the full build became a single C++ function of
  // 26 MB, the longest compilation of the instrumented build.
  localparam int TAGS = 2 ** TAG_W;
  localparam int IDS = 2 ** AXI_ID_W;
  localparam int MISSQ = 16;
  localparam int ROOT_SETS = 4;

  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ADDR_LO = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ADDR_HI = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ID = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_CMD = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ISSUED = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_COMPLETED = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_CTRL = 12'h120;

  // Outcome and stage codes of the answer covergroups
  localparam int OUT_OK = 0;
  localparam int OUT_ACCESS = 1;
  localparam int OUT_PAGE = 2;
  localparam int OUT_GUEST = 3;

  typedef struct {
    bit              open;
    longint unsigned accept;
    ist_core_req_t   req;
    int              uncovering;
  } open_req_t;

  typedef struct {
    bit          blocking;
    bit          address;
    logic [63:0] addr;
  } fence_rec_t;

  open_req_t       open_r          [NUM_CORES][TAGS];
  fence_rec_t      fences          [NUM_CORES][$];
  int              open_count      [NUM_CORES];
  bit              fence_open      [NUM_CORES];
  bit              fence_addr_done [NUM_CORES];
  logic [63:0]     fence_addr_page [NUM_CORES];
  bit              resync_seen     [NUM_CORES];
  bit              init_r          [NUM_CORES];
  logic [31:0]     bcast_addr_lo;
  logic [31:0]     bcast_id;
  logic [31:0]     bcast_addr_hi;
  bit   [31:0]     bcast_issued;
  bit   [31:0]     bcast_completed;
  bit              rst_seen;
  int              ids_busy;
  bit              id_busy         [IDS];
  bit              id_atomic       [IDS];
  bit              id_r_seen       [IDS];
  bit              id_b_seen       [IDS];
  logic [63:0]     id_compare      [IDS];
  longint unsigned id_order        [IDS];
  longint unsigned issue_count;
  bit              w_first;
  logic [AXI_ID_W-1:0] w_id_q      [$];

  function automatic bit translated(ist_core_req_t req);
    if (req.priv == PRIV_M) return 1'b0;
    if (FULL && req.virt) return (req.vsatp[63:60] != SATP_BARE) || (req.hgatp[63:60] != SATP_BARE);
    return (req.satp[63:60] == SATP_SV39) || (req.satp[63:60] == SATP_SV48);
  endfunction

  function automatic int outcome_of(ist_core_rsp_t rsp);
    if (!rsp.fault) return OUT_OK;
    if (rsp.cause inside {CAUSE_FETCH_ACCESS, CAUSE_LOAD_ACCESS, CAUSE_STORE_ACCESS}) return OUT_ACCESS;
    if (rsp.cause inside {CAUSE_FETCH_PAGE, CAUSE_LOAD_PAGE, CAUSE_STORE_PAGE}) return OUT_PAGE;
    return OUT_GUEST;
  endfunction

  // Root pointers that a request holds at its port
  function automatic logic [63:0] root_key(ist_core_req_t req);
    return FULL ? req.satp ^ {req.vsatp[31:0], req.vsatp[63:32]} ^ {req.hgatp[15:0], req.hgatp[63:16]} : req.satp;
  endfunction

  // Leaf of a first-stage walk in the memory model: a superpage whose PPN is not aligned
  // to its size. The walk reads the model's memory as it is now, which is what a response
  // that just arrived was walked from unless the test changed the table meanwhile.
  function automatic bit misaligned_leaf(ist_core_req_t req);
    longint unsigned table_base;
    longint unsigned pte;
    int levels;
    levels = req.satp[63:60] == SATP_SV48 ? 4 : 3;
    table_base = {req.satp[43:0], 12'h000};
    /*verilator unroll_disable*/
    for (int level = levels - 1; level >= 0; level--) begin
      pte = ist_mem_peek(table_base + 8 * ((req.va >> (12 + 9 * level)) & 64'h1ff));
      if (!pte[0]) return 1'b0;
      if (pte[1] || pte[3]) return (level > 0) && ((pte[53:10] & ((64'd1 << (9 * level)) - 1)) != 0);
      table_base = {pte[53:10], 12'h000};
    end
    return 1'b0;
  endfunction

  // Answers of every build
  covergroup cg_answer with function sample (
      int access,
      int outcome,
      int priv,
      bit translated,
      int mode_size,
      int pbmt,
      int l1_hit
  );
    cp_access_outcome: coverpoint access * 4 + outcome iff (outcome != OUT_GUEST) {
      bins fetch_ok = {ACC_FETCH * 4 + OUT_OK};
      bins fetch_access_fault = {ACC_FETCH * 4 + OUT_ACCESS};
      bins fetch_page_fault = {ACC_FETCH * 4 + OUT_PAGE};
      bins load_ok = {ACC_LOAD * 4 + OUT_OK};
      bins load_access_fault = {ACC_LOAD * 4 + OUT_ACCESS};
      bins load_page_fault = {ACC_LOAD * 4 + OUT_PAGE};
      bins store_ok = {ACC_STORE * 4 + OUT_OK};
      bins store_access_fault = {ACC_STORE * 4 + OUT_ACCESS};
      bins store_page_fault = {ACC_STORE * 4 + OUT_PAGE};
      bins amo_ok = {ACC_AMO * 4 + OUT_OK};
      bins amo_access_fault = {ACC_AMO * 4 + OUT_ACCESS};
      bins amo_page_fault = {ACC_AMO * 4 + OUT_PAGE};
      bins hlvx_ok = {ACC_HLVX * 4 + OUT_OK};
      bins hlvx_access_fault = {ACC_HLVX * 4 + OUT_ACCESS};
      bins hlvx_page_fault = {ACC_HLVX * 4 + OUT_PAGE};
    }
    cp_priv: coverpoint priv iff (translated) {
      bins user = {PRIV_U};
      bins supervisor = {PRIV_S};
    }
    cp_untranslated: coverpoint priv * 4 + outcome iff (!translated) {
      bins machine_ok = {PRIV_M * 4 + OUT_OK};
      bins bare_ok = {PRIV_S * 4 + OUT_OK, PRIV_U * 4 + OUT_OK};
      bins high_va_fault = {PRIV_U * 4 + OUT_ACCESS, PRIV_S * 4 + OUT_ACCESS, PRIV_M * 4 + OUT_ACCESS};
    }
    cp_mode_size: coverpoint mode_size iff (translated && outcome == OUT_OK) {
      bins sv39_4k = {SZ_4K};
      bins sv39_64k = {SZ_64K};
      bins sv39_2m = {SZ_2M};
      bins sv39_1g = {SZ_1G};
      bins sv48_4k = {8 + SZ_4K};
      bins sv48_64k = {8 + SZ_64K};
      bins sv48_2m = {8 + SZ_2M};
      bins sv48_1g = {8 + SZ_1G};
      bins sv48_512g = {8 + SZ_512G};
    }
    cp_pbmt: coverpoint pbmt iff (translated && outcome == OUT_OK) {
      bins pma = {0};
      bins nc = {1};
      bins io = {2};
    }
    cp_l1_hit: coverpoint l1_hit {
      bins itlb = {1};
      bins dtlb = {2};
    }
  endgroup

  // Guest answers of the full build
  covergroup cg_guest with function sample (
      int stages,
      int outcome,
      int access,
      bit implicit_access,
      bit implicit_write,
      int size
  );
    cp_stages: coverpoint stages iff (outcome == OUT_OK) {
      bins vs39_gbare = {1 * 4 + 0};
      bins vs48_gbare = {2 * 4 + 0};
      bins vsbare_g39 = {0 * 4 + 1};
      bins vsbare_g48 = {0 * 4 + 2};
      bins vs39_g39 = {1 * 4 + 1};
      bins vs39_g48 = {1 * 4 + 2};
      bins vs48_g39 = {2 * 4 + 1};
      bins vs48_g48 = {2 * 4 + 2};
    }
    cp_guest_fault: coverpoint access iff (outcome == OUT_GUEST) {
      bins fetch = {ACC_FETCH};
      bins load = {ACC_LOAD};
      bins store = {ACC_STORE};
      bins amo = {ACC_AMO};
      bins hlvx = {ACC_HLVX};
    }
    cp_implicit: coverpoint implicit_access * 2 + implicit_write iff (outcome == OUT_GUEST) {
      bins final_gpa = {0};
      bins table_read = {2};
      bins table_write = {3};
    }
    cp_size: coverpoint size iff (outcome == OUT_OK) {
      bins page_4k = {SZ_4K};
      bins page_64k = {SZ_64K};
      bins page_2m = {SZ_2M};
      bins page_1g = {SZ_1G};
    }
  endgroup

  // Fences as the cores issue them
  covergroup cg_fence with function sample (int insn, bit has_addr, bit has_asid, bit has_vmid);
    cp_sfence: coverpoint has_addr * 2 + has_asid iff (insn == FI_SFENCE_VMA) {
      bins all = {0};
      bins asid = {1};
      bins addr = {2};
      bins addr_asid = {3};
    }
    cp_insn: coverpoint insn {
      bins sfence_vma = {FI_SFENCE_VMA};
      bins hfence_vvma = {FI_HFENCE_VVMA};
      bins hfence_gvma = {FI_HFENCE_GVMA};
      bins sinval_vma = {FI_SINVAL_VMA};
      bins hinval_vvma = {FI_HINVAL_VVMA};
      bins hinval_gvma = {FI_HINVAL_GVMA};
      bins sfence_w_inval = {FI_SFENCE_W_INVAL};
      bins sfence_inval_ir = {FI_SFENCE_INVAL_IR};
    }
  endgroup

  covergroup cg_fence_guest with function sample (int insn, bit has_addr, bit has_asid, bit has_vmid);
    cp_hfence_vvma: coverpoint has_vmid * 4 + has_addr * 2 + has_asid iff (insn == FI_HFENCE_VVMA) {
      bins all = {0};
      bins addr = {2};
      bins vmid = {4};
      bins vmid_asid = {5};
      bins vmid_addr = {6};
    }
    cp_hfence_gvma: coverpoint has_vmid * 2 + has_addr iff (insn == FI_HFENCE_GVMA) {
      bins all = {0};
      bins addr = {1};
      bins vmid = {2};
      bins vmid_addr = {3};
    }
  endgroup

  // Broadcast commands written to BCAST_CMD
  covergroup cg_bcast with function sample (logic [31:0] cmd, bit refused);
    cp_vma: coverpoint cmd[5:4] iff (!refused && cmd[1:0] == 2'd0) {
      bins all = {0};
      bins addr = {1};
      bins asid = {2};
      bins addr_asid = {3};
    }
    cp_irq: coverpoint cmd[8] iff (!refused) {
      bins irq = {1};
    }
    cp_refused: coverpoint refused {
      bins refused = {1};
    }
  endgroup

  covergroup cg_bcast_guest with function sample (logic [31:0] cmd, bit refused);
    cp_vvma: coverpoint {cmd[6], cmd[4]} iff (!refused && cmd[1:0] == 2'd1) {
      bins all = {0};
      bins addr = {1};
      bins vmid = {2};
      bins vmid_addr = {3};
    }
    cp_gvma: coverpoint {cmd[6], cmd[4]} iff (!refused && cmd[1:0] == 2'd2) {
      bins all = {0};
      bins addr = {1};
      bins vmid = {2};
      bins vmid_addr = {3};
    }
  endgroup

  cg_answer cg_answer_i = new();
  cg_fence cg_fence_i = new();
  cg_bcast cg_bcast_i = new();
  cg_guest cg_guest_i;
  cg_fence_guest cg_fence_guest_i;
  cg_bcast_guest cg_bcast_guest_i;

  initial begin
    if (FULL) begin
      cg_guest_i = new();
      cg_fence_guest_i = new();
      cg_bcast_guest_i = new();
    end
  end

  // Events of the cycle, for the cover properties below
  bit ev_reset_requests;
  bit ev_reset_fences;
  bit ev_reset_reads;
  bit ev_reset_bcast;
  bit ev_first_request;
  bit ev_missq_full;
  bit ev_fifth_root;
  bit ev_hit_under_miss;
  bit ev_two_fences;
  bit ev_fence_with_requests;
  bit ev_fence_then_request;
  bit ev_cmd_over_request;
  bit ev_long_answer;
  bit ev_answer_after_uncovering;
  bit ev_refused_sixteen_open;
  bit ev_gvma_addr_over_guest;
  bit ev_ids_full;
  bit ev_read_error_slverr;
  bit ev_read_error_decerr;
  bit ev_read_out_of_order;
  bit ev_read_stalled;
  bit ev_two_cores_one_page;
  bit ev_merge_kinds;
  bit ev_misaligned_superpage;
  bit ev_pmp_resync;
  bit ev_pmp_write;
  bit ev_global_set;
  bit ev_global_clear;
  bit ev_hold_set;
  bit ev_pslverr_other;
  bit ev_atomic_incr;
  bit ev_atomic_wrap;
  bit ev_atomic_b_first;
  bit ev_atomic_r_first;
  bit ev_atomic_together;
  bit ev_atomic_compare_fail;
  bit ev_atomic_slverr;
  bit ev_atomic_decerr;
  bit ev_merged_ld_st_fetch_update;
  bit irq_ras_r;
  bit irq_shoot_r;

  always @(posedge clk) begin
    bit apb_access;
    ev_reset_requests = 0;
    ev_reset_fences = 0;
    ev_reset_reads = 0;
    ev_reset_bcast = 0;
    ev_first_request = 0;
    ev_missq_full = 0;
    ev_fifth_root = 0;
    ev_hit_under_miss = 0;
    ev_two_fences = 0;
    ev_fence_with_requests = 0;
    ev_fence_then_request = 0;
    ev_cmd_over_request = 0;
    ev_long_answer = 0;
    ev_answer_after_uncovering = 0;
    ev_refused_sixteen_open = 0;
    ev_gvma_addr_over_guest = 0;
    ev_ids_full = 0;
    ev_read_error_slverr = 0;
    ev_read_error_decerr = 0;
    ev_read_out_of_order = 0;
    ev_read_stalled = 0;
    ev_two_cores_one_page = 0;
    ev_merge_kinds = 0;
    ev_misaligned_superpage = 0;
    ev_pmp_resync = 0;
    ev_pmp_write = 0;
    ev_global_set = 0;
    ev_global_clear = 0;
    ev_hold_set = 0;
    ev_pslverr_other = 0;
    ev_atomic_incr = 0;
    ev_atomic_wrap = 0;
    ev_atomic_b_first = 0;
    ev_atomic_r_first = 0;
    ev_atomic_together = 0;
    ev_atomic_compare_fail = 0;
    ev_atomic_slverr = 0;
    ev_atomic_decerr = 0;
    ev_merged_ld_st_fetch_update = 0;

    // Reset in mid-traffic, then forget everything open
    if (!rst_n) begin
      /*verilator unroll_disable*/
      for (int c = 0; c < NUM_CORES; c++) begin
        if (open_count[c] > 0) ev_reset_requests = 1;
        if (fences[c].size() > 0) ev_reset_fences = 1;
      end
      if (ids_busy > 0) ev_reset_reads = 1;
      if (bcast_issued != bcast_completed) ev_reset_bcast = 1;
      bcast_issued = '0;
      bcast_completed = '0;
      /*verilator unroll_disable*/
      for (int c = 0; c < NUM_CORES; c++) begin
        /*verilator unroll_disable*/
        for (int t = 0; t < TAGS; t++) open_r[c][t].open = 0;
        open_count[c] = 0;
        fences[c].delete();
        fence_open[c] = 0;
        fence_addr_done[c] = 0;
        resync_seen[c] = 0;
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < IDS; i++) begin
        id_busy[i] = 0;
        id_atomic[i] = 0;
      end
      ids_busy = 0;
      w_id_q.delete();
      w_first = 1;
      rst_seen = 1;

    // Nothing counts before the first reset, while the block still holds its random start
    end else if (rst_seen) begin
      apb_access = apb_psel && apb_penable && apb_pready;

      // Responses first, because a tag can be answered and reused in one cycle
      /*verilator unroll_disable*/
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_rsp_valid[c] && open_r[c][core_rsp[c].tag].open) begin
          open_req_t       o;
          int              outcome;
          int              mode_size;
          int              l1_hit;
          longint unsigned latency;
          o = open_r[c][core_rsp[c].tag];
          outcome = outcome_of(core_rsp[c]);
          latency = cycle - o.accept;
          mode_size = (o.req.satp[63:60] == SATP_SV48 ? 8 : 0) + int'(core_rsp[c].size);
          l1_hit = 0;
          if (translated(o.req) && !o.req.virt && outcome == OUT_OK && latency == 2) begin
            l1_hit = o.req.access == ACC_FETCH ? 1 : 2;
            /*verilator unroll_disable*/
            for (int t = 0; t < TAGS; t++) begin
              if (open_r[c][t].open && (cycle - open_r[c][t].accept > 10)) ev_hit_under_miss = 1;
            end
          end
          cg_answer_i.sample(int'(o.req.access), outcome, int'(o.req.priv), translated(o.req) && !o.req.virt,
                             (o.req.virt ? 16 : mode_size), int'(core_rsp[c].pbmt), l1_hit);
          if (FULL && o.req.virt) begin
            int vs_mode;
            int g_mode;
            vs_mode = o.req.vsatp[63:60] == SATP_SV39 ? 1 : o.req.vsatp[63:60] == SATP_SV48 ? 2 : 0;
            g_mode = o.req.hgatp[63:60] == SATP_SV39 ? 1 : o.req.hgatp[63:60] == SATP_SV48 ? 2 : 0;
            cg_guest_i.sample(vs_mode * 4 + g_mode, outcome, int'(o.req.access), core_rsp[c].implicit_access,
                              core_rsp[c].implicit_write, int'(core_rsp[c].size));
          end
          if (outcome == OUT_PAGE && translated(o.req) && !o.req.virt && misaligned_leaf(o.req)) begin
            ev_misaligned_superpage = 1;
          end
          if (latency > 1000) ev_long_answer = 1;
          if (o.uncovering >= 8) ev_answer_after_uncovering = 1;
          open_r[c][core_rsp[c].tag].open = 0;
          open_count[c]--;
        end
      end

      // Requests
      /*verilator unroll_disable*/
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_req_valid[c] && !core_req_ready[c] && !core_init[c] && !fence_open[c]) begin
          if (open_count[c] >= MISSQ) ev_missq_full = 1;
          if (translated(core_req[c])) begin
            logic [63:0] roots[$];
            bit          known;
            known = 0;
            /*verilator unroll_disable*/
            for (int t = 0; t < TAGS; t++) begin
              if (open_r[c][t].open && translated(open_r[c][t].req)) begin
                logic [63:0] root;
                bit          held;
                root = root_key(open_r[c][t].req);
                held = 0;
                foreach (roots[i]) held |= roots[i] == root;
                if (!held) roots.push_back(root);
              end
            end
            foreach (roots[i]) known |= roots[i] == root_key(core_req[c]);
            if (roots.size() >= ROOT_SETS && !known) ev_fifth_root = 1;
          end
        end
        if (core_req_valid[c] && core_req_ready[c]) begin
          if (init_r[c]) ev_first_request = 1;
          if (fence_addr_done[c] && (core_req[c].va[63:12] == fence_addr_page[c][63:12])) ev_fence_then_request = 1;

          // Other open requests of the core on the page, by access type
          begin
            bit kinds[5];
            foreach (kinds[k]) kinds[k] = 0;
            kinds[core_req[c].access] = 1;
            /*verilator unroll_disable*/
            for (int t = 0; t < TAGS; t++) begin
              if (open_r[c][t].open && (open_r[c][t].req.va[63:12] == core_req[c].va[63:12]) &&
                  (open_r[c][t].req.satp == core_req[c].satp) && (open_r[c][t].req.virt == core_req[c].virt)) begin
                kinds[open_r[c][t].req.access] = 1;
              end
            end
            if (kinds[ACC_FETCH] && kinds[ACC_LOAD] && kinds[ACC_STORE]) ev_merge_kinds = 1;
          end
          /*verilator unroll_disable*/
          for (int d = 0; d < c; d++) begin
            if (core_req_valid[d] && core_req_ready[d] && (core_req[d].va[63:12] == core_req[c].va[63:12]) &&
                (core_req[d].satp == core_req[c].satp) && translated(core_req[c])) begin
              ev_two_cores_one_page = 1;
            end
          end
          if (!open_r[c][core_req[c].tag].open) open_count[c]++;
          open_r[c][core_req[c].tag].open = 1;
          open_r[c][core_req[c].tag].accept = cycle;
          open_r[c][core_req[c].tag].req = core_req[c];
          open_r[c][core_req[c].tag].uncovering = 0;
        end
        init_r[c] = core_init[c];
      end

      // Fences, done in the order they were accepted
      /*verilator unroll_disable*/
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_fence_done[c] && fences[c].size() > 0) begin
          fence_rec_t done;
          done = fences[c].pop_front();
          if (done.blocking && done.address) begin
            fence_addr_done[c] = 1;
            fence_addr_page[c] = done.addr;
          end
        end
        if (core_fence_valid[c] && core_fence_ready[c]) begin
          fence_rec_t accepted;
          accepted.blocking = core_fence[c].insn inside {FI_SFENCE_VMA, FI_HFENCE_VVMA, FI_HFENCE_GVMA};
          accepted.address = (core_fence[c].insn == FI_SFENCE_VMA) && core_fence[c].has_addr;
          accepted.addr = core_fence[c].addr;
          fences[c].push_back(accepted);
          if (accepted.blocking && open_count[c] > 0) ev_fence_with_requests = 1;
          cg_fence_i.sample(int'(core_fence[c].insn), core_fence[c].has_addr, core_fence[c].has_asid,
                            core_fence[c].has_vmid);
          if (FULL) begin
            cg_fence_guest_i.sample(int'(core_fence[c].insn), core_fence[c].has_addr, core_fence[c].has_asid,
                                    core_fence[c].has_vmid);
          end
          /*verilator unroll_disable*/
          for (int d = 0; d < c; d++) begin
            if (core_fence_valid[d] && core_fence_ready[d]) ev_two_fences = 1;
          end
        end
        fence_open[c] = 0;
        foreach (fences[c][i]) fence_open[c] |= fences[c][i].blocking;
      end

      // PMP channel
      /*verilator unroll_disable*/
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_pmp_resync[c]) resync_seen[c] = 1;
        if (core_pmp_done[c] && resync_seen[c]) ev_pmp_resync = 1;
        if (core_pmp_wr_valid[c] && !core_pmp_resync[c] && !core_init[c]) ev_pmp_write = 1;
      end

      // AXI: reads and AtomicCompares share the IDs
      if (axi_rvalid && axi_rready && id_busy[axi_rid]) begin
        /*verilator unroll_disable*/
        for (int i = 0; i < IDS; i++) begin
          if (id_busy[i] && !id_atomic[i] && !id_atomic[axi_rid] && (id_order[i] < id_order[axi_rid])) begin
            ev_read_out_of_order = 1;
          end
        end
        if (id_atomic[axi_rid]) begin
          if (axi_rresp == 2'b10) ev_atomic_slverr = 1;
          if (axi_rresp == 2'b11) ev_atomic_decerr = 1;
          if (axi_rdata != id_compare[axi_rid]) ev_atomic_compare_fail = 1;
          if (id_b_seen[axi_rid]) ev_atomic_b_first = 1;
          if (axi_bvalid && axi_bready && axi_bid == axi_rid) ev_atomic_together = 1;
          id_r_seen[axi_rid] = 1;
        end else begin
          if (axi_rresp == 2'b10) ev_read_error_slverr = 1;
          if (axi_rresp == 2'b11) ev_read_error_decerr = 1;
          id_busy[axi_rid] = 0;
          ids_busy--;
        end
      end
      if (axi_bvalid && axi_bready && id_busy[axi_bid] && id_atomic[axi_bid]) begin
        if (axi_bresp == 2'b10) ev_atomic_slverr = 1;
        if (axi_bresp == 2'b11) ev_atomic_decerr = 1;
        if (id_r_seen[axi_bid] && !(axi_rvalid && axi_rready && axi_rid == axi_bid)) ev_atomic_r_first = 1;
        id_b_seen[axi_bid] = 1;
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < IDS; i++) begin
        if (id_busy[i] && id_atomic[i] && id_r_seen[i] && id_b_seen[i]) begin
          id_busy[i] = 0;
          id_atomic[i] = 0;
          ids_busy--;
        end
      end
      if (axi_arvalid && !axi_arready) ev_read_stalled = 1;
      if (axi_arvalid && axi_arready) begin
        id_busy[axi_arid] = 1;
        id_atomic[axi_arid] = 0;
        id_order[axi_arid] = issue_count++;
        ids_busy++;
      end
      if (axi_awvalid && axi_awready) begin
        id_busy[axi_awid] = 1;
        id_atomic[axi_awid] = 1;
        id_r_seen[axi_awid] = 0;
        id_b_seen[axi_awid] = 0;
        id_order[axi_awid] = issue_count++;
        ids_busy++;
        w_id_q.push_back(axi_awid);
        if (axi_awatop == 6'b110001) begin
          if (axi_awaddr[3]) ev_atomic_wrap = 1;
          else ev_atomic_incr = 1;
        end

        // An update while one core holds a load, a store and a fetch of one page
        /*verilator unroll_disable*/
        for (int c = 0; c < NUM_CORES; c++) begin
          /*verilator unroll_disable*/
          for (int t = 0; t < TAGS; t++) begin
            bit kinds[5];
            foreach (kinds[k]) kinds[k] = 0;
            if (!open_r[c][t].open || open_r[c][t].req.access != ACC_STORE) continue;
            /*verilator unroll_disable*/
            for (int u = 0; u < TAGS; u++) begin
              if (open_r[c][u].open && (open_r[c][u].req.va[63:12] == open_r[c][t].req.va[63:12])) begin
                kinds[open_r[c][u].req.access] = 1;
              end
            end
            if (kinds[ACC_LOAD] && kinds[ACC_FETCH]) ev_merged_ld_st_fetch_update = 1;
          end
        end
      end
      if (axi_wvalid && axi_wready && w_id_q.size() > 0) begin
        if (w_first) id_compare[w_id_q[0]] = axi_wdata;
        w_first = axi_wlast;
        if (axi_wlast) void'(w_id_q.pop_front());
      end
      if (ids_busy >= IDS) ev_ids_full = 1;

      // APB: broadcast commands, modes and refusals
      if (apb_access && apb_pwrite) begin
        if (apb_paddr == REG_BCAST_CMD) begin
          cg_bcast_i.sample(apb_pwdata, apb_pslverr);
          if (FULL) cg_bcast_guest_i.sample(apb_pwdata, apb_pslverr);
        end
        if (apb_paddr == REG_CTRL && !apb_pslverr) begin
          if (apb_pwdata[0]) ev_global_set = 1;
          else ev_global_clear = 1;
        end
        if (apb_paddr == REG_BCAST_CTRL && !apb_pslverr && apb_pwdata[0]) ev_hold_set = 1;
        if (apb_paddr == REG_BCAST_ADDR_LO && !apb_pslverr) bcast_addr_lo = apb_pwdata;
        if (apb_paddr == REG_BCAST_ADDR_HI && !apb_pslverr) bcast_addr_hi = apb_pwdata;

        if (apb_paddr == REG_BCAST_ID && !apb_pslverr) bcast_id = apb_pwdata;

        // Commands that cannot cover an open request: another page or ASID for a
        // first-stage request, FORM 0 or another VMID for a guest request. Whether a FORM 2
        // command with ADDR of the request's own VMID covers it depends on GPAs that the
        // ports never see.
        if (apb_paddr == REG_BCAST_CMD && apb_pslverr && open_count.sum() >= 16) ev_refused_sixteen_open = 1;
        if (apb_paddr == REG_BCAST_CMD && !apb_pslverr && apb_pwdata[1:0] != 2'd3) begin
          /*verilator unroll_disable*/
          for (int c = 0; c < NUM_CORES; c++) begin
            /*verilator unroll_disable*/
            for (int t = 0; t < TAGS; t++) begin
              ist_core_req_t r;
              bit            foreign;
              bit            same_vmid;
              if (!open_r[c][t].open) continue;
              r = open_r[c][t].req;
              same_vmid = !apb_pwdata[6] || bcast_id[29:16] == r.hgatp[57:44];
              if (!r.virt)
                foreign = apb_pwdata[1:0] != 2'd0 ||
                    (apb_pwdata[4] && r.va[49:12] != {bcast_addr_hi[17:0], bcast_addr_lo[31:12]}) ||
                    (apb_pwdata[5] && bcast_id[15:0] != r.satp[59:44]);
              else foreign = apb_pwdata[1:0] == 2'd0 || !same_vmid;
              if (foreign) open_r[c][t].uncovering++;
              if (r.virt && apb_pwdata[1:0] == 2'd2 && apb_pwdata[4] && same_vmid) ev_gvma_addr_over_guest = 1;
            end
          end
        end

        // A first-stage address command while a request of its page is open
        if (apb_paddr == REG_BCAST_CMD && !apb_pslverr && apb_pwdata[1:0] == 2'd0 && apb_pwdata[4]) begin
          /*verilator unroll_disable*/
          for (int c = 0; c < NUM_CORES; c++) begin
            /*verilator unroll_disable*/
            for (int t = 0; t < TAGS; t++) begin
              if (open_r[c][t].open && !open_r[c][t].req.virt &&
                  (open_r[c][t].req.va[49:12] == {bcast_addr_hi[17:0], bcast_addr_lo[31:12]})) begin
                ev_cmd_over_request = 1;
              end
            end
          end
        end
      end

      // Commands accepted and not yet seen complete, as software reads them
      if (apb_access && !apb_pwrite && !apb_pslverr) begin
        if (apb_paddr == REG_BCAST_ISSUED) bcast_issued = apb_prdata;
        if (apb_paddr == REG_BCAST_COMPLETED) bcast_completed = apb_prdata;
      end
      if (apb_access && apb_pslverr && !(apb_pwrite && apb_paddr == REG_BCAST_CMD)) ev_pslverr_other = 1;
    end
    irq_ras_r = irq_ras && rst_seen;
    irq_shoot_r = irq_shoot && rst_seen;
  end

  // Reset
  c_reset_with_requests_open :
  cover property (@(posedge clk) ev_reset_requests);
  c_reset_with_fence_open :
  cover property (@(posedge clk) ev_reset_fences);
  c_reset_with_reads_outstanding :
  cover property (@(posedge clk) ev_reset_reads);
  c_request_first_cycle_after_init :
  cover property (@(posedge clk) ev_first_request);
  c_reset_with_bcast_queued :
  cover property (@(posedge clk) ev_reset_bcast);

  // Core port limits and meeting requests
  c_missq_full_refuses :
  cover property (@(posedge clk) ev_missq_full);
  c_fifth_root_set_refused :
  cover property (@(posedge clk) ev_fifth_root);
  c_hit_under_miss :
  cover property (@(posedge clk) ev_hit_under_miss);
  c_two_cores_one_page :
  cover property (@(posedge clk) ev_two_cores_one_page);
  c_one_core_fetch_load_store_one_page :
  cover property (@(posedge clk) ev_merge_kinds);
  c_answer_after_1000_cycles :
  cover property (@(posedge clk) ev_long_answer);

  // Fences
  c_two_cores_fence_same_cycle :
  cover property (@(posedge clk) ev_two_fences);
  c_blocking_fence_with_requests_open :
  cover property (@(posedge clk) ev_fence_with_requests);
  c_request_after_address_fence_of_its_page :
  cover property (@(posedge clk) ev_fence_then_request);
  c_bcast_addr_over_open_request :
  cover property (@(posedge clk) ev_cmd_over_request);
  c_bcast_answer_after_eight_uncovering :
  cover property (@(posedge clk) ev_answer_after_uncovering);
  c_bcast_refused_sixteen_open :
  cover property (@(posedge clk) ev_refused_sixteen_open);
  c_bcast_irq :
  cover property (@(posedge clk) rst_n && rst_seen && irq_shoot && !irq_shoot_r);
  c_bcast_hold :
  cover property (@(posedge clk) ev_hold_set);
  c_global_mode_set :
  cover property (@(posedge clk) ev_global_set);
  c_global_mode_cleared :
  cover property (@(posedge clk) ev_global_clear);

  // Memory and errors
  c_axi_all_ids_busy :
  cover property (@(posedge clk) ev_ids_full);
  c_axi_read_out_of_order :
  cover property (@(posedge clk) ev_read_out_of_order);
  c_axi_read_stalled :
  cover property (@(posedge clk) ev_read_stalled);
  c_axi_read_slverr :
  cover property (@(posedge clk) ev_read_error_slverr);
  c_axi_read_decerr :
  cover property (@(posedge clk) ev_read_error_decerr);
  c_ras_irq :
  cover property (@(posedge clk) rst_n && rst_seen && irq_ras && !irq_ras_r);
  c_apb_pslverr :
  cover property (@(posedge clk) ev_pslverr_other);
  c_pmp_resync_answered :
  cover property (@(posedge clk) ev_pmp_resync);
  c_pmp_write_in_traffic :
  cover property (@(posedge clk) ev_pmp_write);

  // Corner case of the requirements: a misaligned superpage PPN
  c_corner_misaligned_superpage :
  cover property (@(posedge clk) ev_misaligned_superpage);

  // AtomicCompare, full build only
  if (FULL) begin : g_full
    c_bcast_gvma_addr_over_guest_request :
    cover property (@(posedge clk) ev_gvma_addr_over_guest);
    c_atomic_incr :
    cover property (@(posedge clk) ev_atomic_incr);
    c_atomic_wrap :
    cover property (@(posedge clk) ev_atomic_wrap);
    c_atomic_r_before_b :
    cover property (@(posedge clk) ev_atomic_r_first);
    c_atomic_b_before_r :
    cover property (@(posedge clk) ev_atomic_b_first);
    c_atomic_r_with_b :
    cover property (@(posedge clk) ev_atomic_together);
    c_atomic_compare_fails :
    cover property (@(posedge clk) ev_atomic_compare_fail);
    c_atomic_decerr :
    cover property (@(posedge clk) ev_atomic_decerr);

    // Corner cases of the requirements: SLVERR returned to an AtomicCompare, and merged
    // load, store and fetch requesters where only the store needs an update
    c_corner_atomic_slverr :
    cover property (@(posedge clk) ev_atomic_slverr);
    c_corner_merged_load_store_fetch_update :
    cover property (@(posedge clk) ev_merged_ld_st_fetch_update);
  end

  // IOMMU channel. The open count follows acceptances and completions and drops to zero
  // at either reset, which is what an IOMMU reset with requests open needs.
  covergroup cg_iommu with function sample (ist_iommu_req_t req);
    cp_form: coverpoint req.form {
      bins vma = {IOMMU_FORM_VMA};
      bins vvma = {IOMMU_FORM_VVMA};
      bins gvma = {IOMMU_FORM_GVMA};
      bins reserved = {IOMMU_FORM_RSVD};
    }
    cp_vma: coverpoint {req.has_addr, req.has_asid} iff (req.form == IOMMU_FORM_VMA) {
      bins all = {0};
      bins asid = {1};
      bins addr = {2};
      bins addr_asid = {3};
    }
  endgroup

  cg_iommu cg_iommu_i = new();

  int unsigned iommu_open;
  bit          iommu_rst_r;
  bit          iommu_init_r;
  bit          ev_iommu_suppressed;
  bit          ev_iommu_first_after_iommu_reset;
  bit          ev_iommu_first_after_init;

  always @(posedge clk) begin
    ev_iommu_suppressed = 0;
    ev_iommu_first_after_iommu_reset = 0;
    ev_iommu_first_after_init = 0;
    if (!rst_n) begin
      iommu_open = 0;
    end else begin
      if (!iommu_rst_n && iommu_rst_r && iommu_open > 0) ev_iommu_suppressed = 1;
      if (!iommu_rst_n) iommu_open = 0;
      if (iommu_cpl_valid && iommu_open > 0) iommu_open--;
      if (iommu_req_valid && iommu_req_ready) begin
        iommu_open++;
        cg_iommu_i.sample(iommu_req);
        if (iommu_rst_n && !iommu_rst_r) ev_iommu_first_after_iommu_reset = 1;
        if (!iommu_init && iommu_init_r) ev_iommu_first_after_init = 1;
      end
    end
    iommu_rst_r = iommu_rst_n;
    iommu_init_r = iommu_init;
  end

  c_iommu_accepted :
  cover property (@(posedge clk) rst_n && iommu_req_valid && iommu_req_ready);
  c_iommu_refused_full :
  cover property (@(posedge clk) rst_n && iommu_rst_n && !iommu_init && iommu_req_valid && !iommu_req_ready);
  c_iommu_refused_in_iommu_reset :
  cover property (@(posedge clk) rst_n && !iommu_rst_n && iommu_req_valid && !iommu_req_ready);
  c_iommu_reserved_form_completed :
  cover property (@(posedge clk) rst_n && iommu_cpl_valid && iommu_cpl_status == IOMMU_BAD_FORM);
  c_iommu_completion_suppressed :
  cover property (@(posedge clk) ev_iommu_suppressed);
  c_iommu_request_first_cycle_after_iommu_reset :
  cover property (@(posedge clk) ev_iommu_first_after_iommu_reset);
  c_iommu_request_first_cycle_after_init :
  cover property (@(posedge clk) ev_iommu_first_after_init);

endmodule

// Errors as the arrays report them to ist_ras. The error log shows only the first one,
// so the reports are taken at the unit's inputs.
module ist_tb_cover_ras
  import ist_pkg::*;
#(
    parameter int NUM_ERR_SRC = 26,
    parameter int NUM_WALKERS = 16
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input ist_err_t               i_err            [NUM_ERR_SRC],
    input logic [NUM_WALKERS-1:0] i_walk_active,
    input logic [NUM_WALKERS-1:0] o_watchdog_expire
);

  covergroup cg_error with function sample (int array, bit corrected, bit stuck);
    cp_uncorrectable: coverpoint array iff (!corrected) {
      bins itlb = {ARR_ITLB};
      bins dtlb = {ARR_DTLB};
      bins giant = {ARR_GIANT};
      bins slice = {ARR_SLICE};
      bins wc_s1 = {ARR_WC_S1};
    }
    // The L1s detect errors only, so they never correct one
    cp_corrected: coverpoint array iff (corrected && !stuck) {
      bins giant = {ARR_GIANT};
      bins slice = {ARR_SLICE};
      bins wc_s1 = {ARR_WC_S1};
    }
    cp_stuck: coverpoint array iff (stuck) {
      bins itlb = {ARR_ITLB};
      bins dtlb = {ARR_DTLB};
      bins giant = {ARR_GIANT};
      bins slice = {ARR_SLICE};
      bins wc_s1 = {ARR_WC_S1};
    }
  endgroup

  covergroup cg_error_guest with function sample (int array, bit corrected, bit stuck);
    cp_uncorrectable: coverpoint array iff (!corrected) {
      bins wc_g = {ARR_WC_G};
      bins wc_gpa = {ARR_WC_GPA};
    }
    cp_corrected: coverpoint array iff (corrected && !stuck) {
      bins wc_g = {ARR_WC_G};
      bins wc_gpa = {ARR_WC_GPA};
    }
    cp_stuck: coverpoint array iff (stuck) {
      bins wc_g = {ARR_WC_G};
      bins wc_gpa = {ARR_WC_GPA};
    }
  endgroup

  cg_error cg_error_i = new();
  cg_error_guest cg_error_guest_i;
  initial if (ist_cfg_pkg::FULL_BUILD) cg_error_guest_i = new();

  bit wc_ue_three_walks;
  bit rst_seen;
  always @(posedge i_clk) begin
    wc_ue_three_walks = 0;
    if (!i_rst_n) rst_seen = 1;
    if (i_rst_n && rst_seen) begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (i_err[s].valid) begin
          cg_error_i.sample(int'(i_err[s].array), i_err[s].corrected, i_err[s].stuck);
          if (ist_cfg_pkg::FULL_BUILD) cg_error_guest_i.sample(int'(i_err[s].array), i_err[s].corrected,
                                                               i_err[s].stuck);
          if (!i_err[s].corrected && (i_err[s].array inside {ARR_WC_S1, ARR_WC_G, ARR_WC_GPA}) &&
              ($countones(i_walk_active) >= 3)) begin
            wc_ue_three_walks = 1;
          end
        end
      end
    end
  end

  c_all_walkers_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_walk_active);
  c_watchdog_expiry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_watchdog_expire);

  // Corner case of the requirements: an uncorrectable error in a walk-cache entry while
  // three walks are live (the tests make them share the entry)
  c_corner_wc_ue_three_walks :
  cover property (@(posedge i_clk) wc_ue_three_walks);

endmodule

// Corner case of the requirements: a broadcast covers a nested walk while it waits on a
// G-stage read. Only the walker can tell which read a walk waits on.
module ist_tb_cover_walker
  import ist_pkg::*;
  import ist_walker_pkg::*;
#(
    parameter int NUM_WALKERS = 16
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input ist_walk_t walk_r[NUM_WALKERS]
);

  bit marked_in_g_read;
  always @(posedge i_clk) begin
    marked_in_g_read = 0;
    /*verilator unroll_disable*/
    for (int w = 0; w < NUM_WALKERS; w++) begin
      if (walk_r[w].marked && walk_r[w].gphase && (walk_r[w].state == WS_MEM_WAIT) &&
          (walk_r[w].key.stage == STG_VSG)) begin
        marked_in_g_read = 1;
      end
    end
  end

  if (ist_cfg_pkg::FULL_BUILD) begin : g_full
    c_corner_bcast_nested_g_read :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) marked_in_g_read);
  end

endmodule

bind ist_tb_top ist_tb_cover u_cover (.*);
bind ist_ras ist_tb_cover_ras #(
    .NUM_ERR_SRC(NUM_ERR_SRC),
    .NUM_WALKERS(NUM_WALKERS)
) u_cover (.*);
bind ist_walker_step ist_tb_cover_walker #(.NUM_WALKERS(NUM_WALKERS)) u_cover (.*);
