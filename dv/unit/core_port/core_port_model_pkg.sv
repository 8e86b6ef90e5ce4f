// Reference model for the core port testbench: sparse memory, Sv39/Sv48 page tables and walks
package core_port_model_pkg;
  import ist_pkg::*;

  // PTE fields
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;
  localparam int PTE_N = 63;

  // Page-table reads above this address leave memory and take an access fault
  localparam logic [63:0] MEM_LIMIT = 64'h00C0_0000_0000;

  typedef enum int {
    WALK_OK,
    WALK_PAGE_FAULT,
    WALK_ACCESS_FAULT
  } walk_kind_e;

  typedef struct {
    walk_kind_e  kind;
    logic [63:0] pte;
    int          level;
  } walk_t;

  logic [63:0] mem[longint unsigned];
  longint unsigned next_table;

  function automatic void mem_reset();
    mem.delete();
    next_table = 64'h0000_0100_0000 >> 12;
  endfunction

  function automatic logic [63:0] mem_read(input logic [63:0] pa);
    longint unsigned key = longint'(pa >> 3);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void mem_write(input logic [63:0] pa, input logic [63:0] value);
    mem[longint'(pa>>3)] = value;
  endfunction

  function automatic logic [43:0] new_table();
    logic [43:0] ppn = 44'(next_table);
    next_table++;
    return ppn;
  endfunction

  function automatic logic [63:0] make_satp(input logic sv48, input logic [15:0] asid, input logic [43:0] root);
    return {sv48 ? SATP_SV48 : SATP_SV39, asid, root};
  endfunction

  function automatic logic [8:0] vpn_part(input logic [63:0] va, input int level);
    return va[12+9*level+:9];
  endfunction

  // Pointer PTE to a table
  function automatic logic [63:0] table_pte(input logic [43:0] ppn);
    return {10'b0, ppn, 10'b1};
  endfunction

  // Leaf PTE
  function automatic logic [63:0] leaf_pte(input logic [43:0] ppn, input logic r, input logic w, input logic x,
                                           input logic u, input logic g, input logic a, input logic d,
                                           input logic [1:0] pbmt, input logic napot);
    logic [63:0] pte = '0;
    pte[PTE_V] = 1'b1;
    pte[PTE_R] = r;
    pte[PTE_W] = w;
    pte[PTE_X] = x;
    pte[PTE_U] = u;
    pte[PTE_G] = g;
    pte[PTE_A] = a;
    pte[PTE_D] = d;
    pte[53:10] = ppn;
    pte[62:61] = pbmt;
    pte[PTE_N] = napot;
    return pte;
  endfunction

  // Write a leaf at a level, building the tables above it; a NAPOT leaf fills its 16 slots
  function automatic void map(input logic [63:0] satp, input logic [63:0] va, input int level, input logic [63:0] pte);
    int top = (satp[63:60] == SATP_SV48) ? 3 : 2;
    logic [43:0] table_ppn = satp[43:0];
    logic [63:0] entry;
    logic [63:0] addr;
    for (int i = top; i > level; i--) begin
      addr  = {8'b0, table_ppn, 12'b0} + 64'(vpn_part(va, i)) * 8;
      entry = mem_read(addr);
      if (!entry[PTE_V]) begin
        entry = table_pte(new_table());
        mem_write(addr, entry);
      end
      if (entry[PTE_R] || entry[PTE_X]) $fatal(1, "model: mapping %h runs into a leaf", va);
      table_ppn = entry[53:10];
    end
    if (pte[PTE_N]) begin
      for (int k = 0; k < 16; k++) begin
        addr = {8'b0, table_ppn, 12'b0} + 64'({vpn_part(va, level)} & 9'h1f0 | 9'(k)) * 8;
        mem_write(addr, pte);
      end
    end else begin
      mem_write({8'b0, table_ppn, 12'b0} + 64'(vpn_part(va, level)) * 8, pte);
    end
  endfunction

  // Walk of the privileged specification, without the requester's permission check
  function automatic walk_t walk(input logic [63:0] satp, input logic [63:0] va, input logic pbmte);
    walk_t res;
    int i = (satp[63:60] == SATP_SV48) ? 3 : 2;
    logic [63:0] a = {8'b0, satp[43:0], 12'b0};
    logic [63:0] pte;
    logic [63:0] addr;
    res.kind  = WALK_PAGE_FAULT;
    res.pte   = '0;
    res.level = 0;
    forever begin
      addr = a + 64'(vpn_part(va, i)) * 8;
      if (addr >= MEM_LIMIT) begin
        res.kind = WALK_ACCESS_FAULT;
        return res;
      end
      pte = mem_read(addr);
      res.pte = pte;
      res.level = i;
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || (pte[60:54] != 0) || (pte[62:61] == 2'd3)) return res;
      if ((pte[62:61] != 0) && !pbmte) return res;
      if (pte[PTE_R] || pte[PTE_X]) break;
      if (pte[PTE_D] || pte[PTE_A] || pte[PTE_U] || pte[PTE_N] || (pte[62:61] != 0)) return res;
      i--;
      if (i < 0) return res;
      a = {8'b0, pte[53:10], 12'b0};
    end
    if (pte[PTE_N] && ((i != 0) || (pte[13:10] != 4'b1000))) return res;
    if ((i > 0) && ((pte[53:10] & ((44'd1 << (9 * i)) - 1)) != 0)) return res;
    if (!pte[PTE_A]) return res;
    res.kind = WALK_OK;
    return res;
  endfunction

  // Leaf permission check for one requester (Svade)
  function automatic logic leaf_allows(input logic [63:0] pte, input ist_access_e access, input ist_priv_e priv,
                                       input logic sum, input logic mxr);
    logic store = (access == ACC_STORE) || (access == ACC_AMO);
    if (priv == PRIV_U && !pte[PTE_U]) return 1'b0;
    if (priv == PRIV_S && pte[PTE_U] && (access == ACC_FETCH || !sum)) return 1'b0;
    case (access)
      ACC_FETCH, ACC_HLVX: if (!pte[PTE_X]) return 1'b0;
      ACC_LOAD: if (!(pte[PTE_R] || (pte[PTE_X] && mxr))) return 1'b0;
      default: if (!pte[PTE_W]) return 1'b0;
    endcase
    if (store && !pte[PTE_D]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [4:0] cause_of(input ist_access_e access, input logic access_fault);
    logic store = (access == ACC_STORE) || (access == ACC_AMO);
    if (access == ACC_FETCH) return access_fault ? 5'd1 : 5'd12;
    if (store) return access_fault ? 5'd7 : 5'd15;
    return access_fault ? 5'd5 : 5'd13;
  endfunction

  function automatic ist_size_e level_size(input int level);
    case (level)
      0: return SZ_4K;
      1: return SZ_2M;
      2: return SZ_1G;
      default: return SZ_512G;
    endcase
  endfunction

  // Page size and number of offset bits of a leaf
  function automatic ist_size_e leaf_size(input walk_t w);
    if (w.pte[PTE_N]) return SZ_64K;
    case (w.level)
      0: return SZ_4K;
      1: return SZ_2M;
      2: return SZ_1G;
      default: return SZ_512G;
    endcase
  endfunction

  function automatic int offset_bits(input walk_t w);
    if (w.pte[PTE_N]) return 16;
    return 12 + 9 * w.level;
  endfunction

  function automatic logic mode_on(input logic [63:0] atp);
    return (atp[63:60] == SATP_SV39) || (atp[63:60] == SATP_SV48);
  endfunction

  // V = 1 counts only in the full build
  function automatic logic guest(input ist_core_req_t req);
    return ist_cfg_pkg::FULL_BUILD && req.virt;
  endfunction

  function automatic logic translated(input ist_core_req_t req);
    if (req.priv == PRIV_M) return 1'b0;
    if (guest(req)) return mode_on(req.vsatp) || mode_on(req.hgatp);
    return mode_on(req.satp);
  endfunction

  // A G-only request (vsatp Bare) needs a GPA that fits the G stage: bits above 40
  // (Sv39x4) or 49 (Sv48x4) clear. Otherwise the VA is canonical for its first stage.
  function automatic logic canonical(input ist_core_req_t req);
    logic [63:0] atp = guest(req) ? req.vsatp : req.satp;
    int top = (atp[63:60] == SATP_SV48) ? 47 : 38;
    if (guest(req) && !mode_on(req.vsatp)) return (req.va >> ((req.hgatp[63:60] == SATP_SV48) ? 50 : 41)) == 0;
    for (int b = top + 1; b < 64; b++) if (req.va[b] != req.va[top]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [4:0] guest_cause_of(input ist_access_e access);
    if (access == ACC_FETCH) return 5'd20;
    if ((access == ACC_STORE) || (access == ACC_AMO)) return 5'd23;
    return 5'd21;
  endfunction

  // A guest request in range, against a G stage whose root table holds no valid PTE and
  // a VS stage that is Bare or Sv39/Sv48. A G-only request faults on its own GPA, and a
  // VS and G request on the implicit read of its VS root PTE.
  function automatic ist_core_rsp_t expect_guest_rsp(input ist_core_req_t req);
    ist_core_rsp_t rsp = '0;
    int top = (req.vsatp[63:60] == SATP_SV48) ? 3 : 2;
    rsp.tag = req.tag;
    rsp.size = SZ_4K;
    if (!mode_on(req.hgatp)) $fatal(1, "model: V = 1 with hgatp Bare is not modelled");
    rsp.fault = 1'b1;
    rsp.cause = guest_cause_of(req.access);
    if (mode_on(req.vsatp)) begin
      rsp.gpa = 56'({8'b0, req.vsatp[43:0], 12'b0} + 64'(vpn_part(req.va, top)) * 8);
      rsp.implicit_access = 1'b1;
    end else begin
      rsp.gpa = req.va[55:0];
    end
    return rsp;
  endfunction

  // Expected response for a request against memory as it stands
  function automatic ist_core_rsp_t expect_rsp(input ist_core_req_t req);
    ist_core_rsp_t rsp = '0;
    walk_t w;
    logic [63:0] page_mask;
    rsp.tag  = req.tag;
    rsp.size = SZ_4K;
    if (!translated(req)) begin
      if (req.va[63:56] != 0) begin
        rsp.fault = 1'b1;
        rsp.cause = cause_of(req.access, 1'b1);
      end else begin
        rsp.pa = req.va[55:0];
      end
      return rsp;
    end
    if (!canonical(req)) begin
      rsp.fault = 1'b1;
      rsp.cause = (guest(req) && !mode_on(req.vsatp)) ? guest_cause_of(req.access) : cause_of(req.access, 1'b0);
      return rsp;
    end
    if (guest(req)) return expect_guest_rsp(req);
    w = walk(req.satp, req.va, req.status.m_pbmte);
    if (w.kind != WALK_OK || !leaf_allows(w.pte, req.access, req.priv, req.status.sum, req.status.mxr)) begin
      rsp.fault = 1'b1;
      rsp.cause = cause_of(req.access, w.kind == WALK_ACCESS_FAULT);
      return rsp;
    end
    page_mask = (64'd1 << offset_bits(w)) - 1;
    rsp.pa = 56'((({8'b0, w.pte[53:10], 12'b0}) & ~page_mask) | (req.va & page_mask));
    rsp.size = leaf_size(w);
    rsp.pbmt = w.pte[62:61];
    return rsp;
  endfunction

  // Entry that a slice or walker would return for a successful walk
  function automatic ist_entry_t make_entry(input logic [63:0] satp, input logic [63:0] va, input walk_t w,
                                            input int core);
    ist_entry_t e = '0;
    logic [43:0] low;
    low = (44'd1 << (offset_bits(w) - 12)) - 1;
    e.vpn = va[49:12];
    e.ppn = w.pte[53:10] & ~low;
    e.size = leaf_size(w);
    e.leaf_size = e.size;
    e.napot = w.pte[PTE_N];
    e.stage = STG_S;
    e.s_mode = satp[63:60] == SATP_SV48;
    e.asid = satp[59:44];
    e.glob = w.pte[PTE_G];
    e.core = CORE_W'(core);
    e.perm.r = w.pte[PTE_R];
    e.perm.w = w.pte[PTE_W];
    e.perm.x = w.pte[PTE_X];
    e.perm.u = w.pte[PTE_U];
    e.perm.d = w.pte[PTE_D];
    e.pbmt = w.pte[62:61];
    return e;
  endfunction

  function automatic logic rsp_equal(input ist_core_rsp_t a, input ist_core_rsp_t b);
    if (a.fault != b.fault) return 1'b0;
    if (a.fault)
      return (a.cause == b.cause) && (a.pa == '0) && (b.pa == '0) && (a.gpa == b.gpa) &&
          (a.implicit_access == b.implicit_access) && (a.implicit_write == b.implicit_write);
    return (a.pa == b.pa) && (a.size == b.size) && (a.pbmt == b.pbmt) && (a.gpa == '0) &&
        !a.implicit_access && !a.implicit_write;
  endfunction

endpackage
