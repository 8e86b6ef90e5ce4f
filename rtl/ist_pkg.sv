// Isiolo-TLB shared types, entry formats and helper functions
package ist_pkg;

  // Widths
  localparam int XLEN = 64;
  localparam int PA_W = 56;
  localparam int PPN_W = 44;
  localparam int VPN_W = 38;  // input page number, address bits 49:12
  localparam int ASID_W = 16;
  localparam int VMID_W = 14;
  localparam int SLOT_W = 5;
  localparam int CORE_W = 3;
  localparam int PORT_W = 3;
  localparam int INST_W = 4;  // array instance: port or slice number
  localparam int TAG_W = 6;
  localparam int MQ_W = 4;
  localparam int WALK_W = 4;
  localparam int GIANT_W = 4;
  localparam int SET_W = 8;
  localparam int AXI_ID_W = 4;
  localparam int APB_ADDR_W = 12;
  localparam int SYN_W = 10;
  localparam int INJ_BIT_W = 9;
  localparam int LEVEL_W = 2;

  // SEC-DED check width for a data width (Hamming bits plus overall parity)
  function automatic int ist_ecc_check_w(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Access, privilege and page size
  typedef enum logic [2:0] {
    ACC_FETCH = 3'd0,
    ACC_LOAD  = 3'd1,
    ACC_STORE = 3'd2,
    ACC_AMO   = 3'd3,
    ACC_HLVX  = 3'd4
  } ist_access_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } ist_priv_e;

  typedef enum logic [2:0] {
    SZ_4K   = 3'd0,
    SZ_64K  = 3'd1,
    SZ_2M   = 3'd2,
    SZ_1G   = 3'd3,
    SZ_512G = 3'd4
  } ist_size_e;

  // Which stages produced an entry
  typedef enum logic [1:0] {
    STG_S   = 2'd0,  // V=0, satp
    STG_VS  = 2'd1,  // V=1, hgatp Bare
    STG_G   = 2'd2,  // V=1, vsatp Bare
    STG_VSG = 2'd3   // V=1, both stages
  } ist_stage_e;

  // Exception codes
  localparam logic [4:0] CAUSE_FETCH_ACCESS = 5'd1;
  localparam logic [4:0] CAUSE_LOAD_ACCESS = 5'd5;
  localparam logic [4:0] CAUSE_STORE_ACCESS = 5'd7;
  localparam logic [4:0] CAUSE_FETCH_PAGE = 5'd12;
  localparam logic [4:0] CAUSE_LOAD_PAGE = 5'd13;
  localparam logic [4:0] CAUSE_STORE_PAGE = 5'd15;
  localparam logic [4:0] CAUSE_FETCH_GUEST = 5'd20;
  localparam logic [4:0] CAUSE_LOAD_GUEST = 5'd21;
  localparam logic [4:0] CAUSE_STORE_GUEST = 5'd23;

  // satp and hgatp modes
  localparam logic [3:0] SATP_BARE = 4'd0;
  localparam logic [3:0] SATP_SV39 = 4'd8;
  localparam logic [3:0] SATP_SV48 = 4'd9;

  // Status bits that translation reads
  typedef struct packed {
    logic sum;      // sstatus.SUM
    logic mxr;      // sstatus.MXR (mstatus.MXR), both stages
    logic vsum;     // vsstatus.SUM
    logic vmxr;     // vsstatus.MXR
    logic m_pbmte;  // menvcfg.PBMTE
    logic h_pbmte;  // henvcfg.PBMTE
    logic m_adue;   // menvcfg.ADUE
    logic h_adue;   // henvcfg.ADUE
  } ist_status_t;

  // Core request channel
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [XLEN-1:0]  va;
    ist_access_e      access;
    ist_priv_e        priv;
    logic             virt;
    logic [XLEN-1:0]  satp;
    logic [XLEN-1:0]  vsatp;
    logic [XLEN-1:0]  hgatp;
    ist_status_t      status;
  } ist_core_req_t;

  // Core response channel
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             fault;
    logic [4:0]       cause;
    logic [PA_W-1:0]  pa;
    ist_size_e        size;
    logic [1:0]       pbmt;
    logic [PA_W-1:0]  gpa;             // guest-page faults
    logic             implicit_access; // guest-page fault of an implicit VS-stage access
    logic             implicit_write;
  } ist_core_rsp_t;

  // Core fence channel
  typedef enum logic [2:0] {
    FI_SFENCE_VMA    = 3'd0,
    FI_HFENCE_VVMA   = 3'd1,
    FI_HFENCE_GVMA   = 3'd2,
    FI_SINVAL_VMA    = 3'd3,
    FI_HINVAL_VVMA   = 3'd4,
    FI_HINVAL_GVMA   = 3'd5,
    FI_SFENCE_W_INVAL  = 3'd6,
    FI_SFENCE_INVAL_IR = 3'd7
  } ist_fence_insn_e;

  typedef struct packed {
    ist_fence_insn_e   insn;
    logic              has_addr;
    logic [XLEN-1:0]   addr;   // VA, or the GPA itself (not shifted) for the G forms
    logic              has_asid;
    logic [ASID_W-1:0] asid;
    logic              has_vmid;
    logic [VMID_W-1:0] vmid;   // hgatp.VMID for the VVMA forms
  } ist_core_fence_t;

  // Core PMP channel
  typedef struct packed {
    logic [3:0]  index;
    logic [7:0]  cfg;
    logic [53:0] addr;  // pmpaddr, physical address bits 55:2
  } ist_pmp_wr_t;

  // Attributes of one request that the walker and the port check against
  typedef struct packed {
    ist_access_e access;
    ist_priv_e   priv;
    logic        virt;
    ist_status_t status;
  } ist_req_attr_t;

  // First-stage and G-stage leaf permissions (A is always set in a cached leaf)
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } ist_perm_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic d;
  } ist_gperm_t;

  // One cached translation. The two PBMT flags sit above vpn, so the fields below keep
  // their codeword bit numbers.
  typedef struct packed {
    logic              pbmt_first; // first-stage leaf had PBMT not zero
    logic              pbmt_g;     // a G-stage leaf that the walk used had PBMT not zero
    logic [VPN_W-1:0]  vpn;        // input page number as requested
    logic [PPN_W-1:0]  ppn;        // page base, zero below the page size
    ist_size_e         size;       // effective size, used by lookups
    ist_size_e         leaf_size;  // first-stage leaf size (G leaf for STG_G), used by address fences
    logic              napot;
    ist_stage_e        stage;
    logic              s_mode;     // 0 Sv39, 1 Sv48
    logic              g_mode;     // 0 Sv39x4, 1 Sv48x4
    logic [ASID_W-1:0] asid;
    logic              glob;
    logic [VMID_W-1:0] vmid;
    logic [SLOT_W-1:0] slot;
    logic [CORE_W-1:0] core;       // core whose request caused the walk
    ist_perm_t         perm;
    ist_gperm_t        gperm;
    logic [1:0]        pbmt;       // effective PBMT
  } ist_entry_t;

  localparam int ENTRY_W = $bits(ist_entry_t);

  // Lookup key carried by a probe
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    ist_stage_e        stage;
    logic              s_mode;
    logic              g_mode;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [SLOT_W-1:0] slot;
    logic [CORE_W-1:0] core;
  } ist_key_t;

  // Probe from a port miss-queue entry
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [MQ_W-1:0]   mq;
    ist_key_t          key;
    logic              force_walk;  // skip the slice lookup and walk
    ist_req_attr_t     attr;        // carried for the walker, not compared
  } ist_probe_t;


  // Broadcast counts. Every unit counts broadcasts modulo 2**SEEN_W, and each result
  // carries the count of the state it was read from. A walk that outlives
  // SEEN_WALK_LIMIT broadcasts gives too_old results, which count as older than any
  // broadcast, and a port mark stops comparing after SEEN_MARK_LIMIT broadcasts.
  localparam int SEEN_W = 6;
  localparam int SEEN_WALK_LIMIT = 8;
  localparam int SEEN_MARK_LIMIT = 24;

  typedef struct packed {
    logic              too_old;
    logic [SEEN_W-1:0] count;
  } ist_seen_t;

  // Is count a older than count b, both within half the count range of each other
  function automatic logic ist_seen_older(input logic [SEEN_W-1:0] a, input logic [SEEN_W-1:0] b);
    logic [SEEN_W-1:0] diff;
    diff = a - b;
    return diff[SEEN_W-1];
  endfunction

  // Giant-array word: valid and entry, with SEC-DED check bits
  localparam int GIANT_DATA_W = ENTRY_W + 1;
  localparam int GIANT_CHECK_W = ist_ecc_check_w(GIANT_DATA_W);

  // Probe as a slice receives it, with any giant-array match
  typedef struct packed {
    ist_probe_t         probe;
    logic               giant_hit;
    logic [GIANT_W-1:0] giant_idx;
    logic [GIANT_DATA_W-1:0] giant_data;  // stored bits, not yet corrected
    logic [GIANT_CHECK_W-1:0] giant_check;
    ist_seen_t          seen;         // giant-array count at the lookup, then the older slice count
  } ist_slice_probe_t;

  // Repair of a giant entry, found by a slice in S2 and S3
  typedef struct packed {
    logic               drop;   // uncorrectable or mismatch: invalidate
    logic [GIANT_W-1:0] idx;
    logic [SYN_W-1:0]   syndrome;
  } ist_giant_fix_t;

  // Result returned toward a port
  typedef enum logic [1:0] {
    RES_ENTRY = 2'd0,
    RES_FAULT = 2'd1,
    RES_RETRY = 2'd2
  } ist_result_kind_e;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [MQ_W-1:0]   mq;
    ist_result_kind_e  kind;
    ist_entry_t        entry;
    logic [4:0]        cause;
    logic [PA_W-1:0]   gpa;
    logic              implicit_access;
    logic              implicit_write;
    ist_seen_t         seen;
  } ist_result_t;

  // Full request context, read by the walker from the port when a walk starts
  typedef struct packed {
    logic [XLEN-1:0] va;
    logic [XLEN-1:0] satp;
    logic [XLEN-1:0] vsatp;
    logic [XLEN-1:0] hgatp;
  } ist_ctx_t;

  // Fence operation as the shoot engine sends it to every unit
  typedef enum logic [1:0] {
    FK_VMA  = 2'd0,  // first stage of V=0 (SFENCE.VMA, SINVAL.VMA)
    FK_VVMA = 2'd1,  // VS stage of one VMID (HFENCE.VVMA, HINVAL.VVMA)
    FK_GVMA = 2'd2,  // G stage (HFENCE.GVMA, HINVAL.GVMA)
    FK_ALL  = 2'd3   // every translation of every stage, run before global mode takes effect
  } ist_fence_kind_e;

  typedef struct packed {
    ist_fence_kind_e   kind;
    logic              has_addr;
    logic [VPN_W-1:0]  vpn;       // address bits 49:12 (GPA bits for FK_GVMA)
    logic              has_asid;
    logic [ASID_W-1:0] asid;
    logic              has_vmid;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;      // issuing core
    logic [2**CORE_W-1:0] cores;  // cores whose fences the operation carries
    logic              by_core;   // hart-local local fence, removes only entries of its cores
    logic              broadcast; // every L1, not only the issuing core's
  } ist_fence_op_t;

  // IOMMU invalidation channel. A request carries the operands of a broadcast command
  // and an ID that its completion returns.
  localparam int IOMMU_ID_W = 8;

  typedef enum logic [1:0] {
    IOMMU_FORM_VMA  = 2'd0,  // SFENCE.VMA
    IOMMU_FORM_VVMA = 2'd1,  // HFENCE.VVMA
    IOMMU_FORM_GVMA = 2'd2,  // HFENCE.GVMA
    IOMMU_FORM_RSVD = 2'd3   // reserved, completes with an error status
  } ist_iommu_form_e;

  typedef struct packed {
    ist_iommu_form_e       form;
    logic                  has_addr;
    logic [VPN_W-1:0]      vpn;       // address bits 49:12, a GPA for FORM 2
    logic                  has_asid;
    logic [ASID_W-1:0]     asid;
    logic                  has_vmid;
    logic [VMID_W-1:0]     vmid;
    logic [IOMMU_ID_W-1:0] id;
  } ist_iommu_req_t;

  typedef enum logic [1:0] {
    IOMMU_OK       = 2'd0,
    IOMMU_BAD_FORM = 2'd1
  } ist_iommu_status_e;

  // VMID slots. A live slot maps one VMID, and a slice word of a guest translation is
  // alive only while its slot is live and still maps the word's VMID. A guest fence
  // retires slots, the slices sweep retired slots in the background, and a slot is free
  // again once every slice has swept it.
  localparam int NUM_VMID_SLOTS = 2 ** SLOT_W;

  typedef struct packed {
    logic [NUM_VMID_SLOTS-1:0]             live;
    logic [NUM_VMID_SLOTS-1:0][VMID_W-1:0] vmid;
  } ist_slot_view_t;

  typedef struct packed {
    logic              found;
    logic [SLOT_W-1:0] slot;
  } ist_slot_find_t;

  // Guest fences retire slots in the slices instead of reading them: the VMID's own slot,
  // or every live slot when no VMID is named. Only guest words carry a slot, so host
  // words survive. An address never narrows the retirement, because a VS superpage over
  // smaller G-stage pages is kept as pieces in the sets of other addresses.
  function automatic logic ist_fence_by_slot(input ist_fence_op_t f);
    return (f.kind == FK_VVMA) || (f.kind == FK_GVMA);
  endfunction

  function automatic logic ist_slot_alive(input ist_slot_view_t view, input logic [SLOT_W-1:0] slot,
                                          input logic [VMID_W-1:0] vmid);
    return view.live[slot] && (view.vmid[slot] == vmid);
  endfunction

  // Live slot of a VMID. Live VMIDs are unique, so the matches are ORed.
  function automatic ist_slot_find_t ist_slot_find(input ist_slot_view_t view, input logic [VMID_W-1:0] vmid);
    ist_slot_find_t res;
    res = '0;
    for (int i = 0; i < NUM_VMID_SLOTS; i++) begin
      if (view.live[i] && (view.vmid[i] == vmid)) begin
        res.found = 1'b1;
        res.slot  = res.slot | SLOT_W'(i);
      end
    end
    return res;
  endfunction

  // Walker to memory
  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic [PA_W-1:0]   addr;
  } ist_mem_rd_t;

  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic [PA_W-1:0]   addr;
    logic [63:0]       compare;
    logic [63:0]       swap;
  } ist_mem_amo_t;

  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic              amo;   // response to an AtomicCompare, data is the old value
    logic [63:0]       data;
    logic              err;   // SLVERR or DECERR
  } ist_mem_rsp_t;

  // Walker to PMP and PMA
  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic [CORE_W-1:0] core;
    logic [PA_W-1:0]   addr;
    logic              write;
  } ist_pmp_req_t;

  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic              ok;
  } ist_pmp_rsp_t;

  // Walker to the first-stage non-leaf cache
  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic [VPN_W-1:0]  vpn;
    ist_stage_e        stage;
    logic              s_mode;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
  } ist_wc_lookup_t;

  typedef struct packed {
    logic [WALK_W-1:0]  walk;
    logic               hit;
    logic [LEVEL_W-1:0] level;  // level of the table that ppn points to
    logic [PPN_W-1:0]   ppn;
  } ist_wc_result_t;

  typedef struct packed {
    logic [VPN_W-1:0]   vpn;
    ist_stage_e         stage;
    logic               s_mode;
    logic [ASID_W-1:0]  asid;
    logic               glob;
    logic [VMID_W-1:0]  vmid;
    logic [CORE_W-1:0]  core;
    logic [LEVEL_W-1:0] level;  // level of the table that ppn points to
    logic [PPN_W-1:0]   ppn;
  } ist_wc_fill_t;

  // Walker to the G-stage non-leaf cache and the GPA-to-HPA cache (full build). Both
  // take the guest physical page number, GPA bits 49:12 (Sv48x4 uses all 38 bits).
  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic [VPN_W-1:0]  gvpn;
    logic              g_mode;  // 0 Sv39x4, 1 Sv48x4
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
  } ist_wcg_lookup_t;

  typedef struct packed {
    logic [VPN_W-1:0]   gvpn;
    logic               g_mode;
    logic [VMID_W-1:0]  vmid;
    logic [CORE_W-1:0]  core;
    logic [LEVEL_W-1:0] level;  // level of the G-stage table that ppn points to
    logic [PPN_W-1:0]   ppn;
  } ist_wcg_fill_t;

  // GPA-to-HPA entry: one G-stage leaf with U and A set
  typedef struct packed {
    logic [WALK_W-1:0] walk;
    logic              hit;
    logic [PPN_W-1:0]  ppn;    // leaf base, zero below its size
    ist_size_e         size;
    logic              napot;
    ist_gperm_t        gperm;
    logic [1:0]        pbmt;
  } ist_gpa_result_t;

  typedef struct packed {
    logic [VPN_W-1:0]  gvpn;
    logic              g_mode;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
    logic [PPN_W-1:0]  ppn;
    ist_size_e         size;
    logic              napot;
    ist_gperm_t        gperm;
    logic [1:0]        pbmt;
  } ist_gpa_fill_t;

  // RAS: error reports and injection
  typedef enum logic [2:0] {
    ARR_ITLB   = 3'd0,
    ARR_DTLB   = 3'd1,
    ARR_GIANT  = 3'd2,
    ARR_SLICE  = 3'd3,
    ARR_WC_S1  = 3'd4,
    ARR_WC_G   = 3'd5,
    ARR_WC_GPA = 3'd6
  } ist_array_e;

  localparam int NUM_ARRAYS = 7;

  typedef struct packed {
    logic             valid;
    ist_array_e       array;
    logic [INST_W-1:0] inst;
    logic [SET_W-1:0] index;
    logic [2:0]       way;
    logic             corrected;
    logic [SYN_W-1:0] syndrome;
    logic             stuck;      // corrected again after its scrub: retire the word
  } ist_err_t;

  typedef struct packed {
    logic                 armed;
    logic [INST_W-1:0]    inst;
    logic                 two;   // flip bit1 as well
    logic [INJ_BIT_W-1:0] bit0;  // codeword bit: data bits first, then check bits
    logic [INJ_BIT_W-1:0] bit1;
  } ist_inj_t;

  // Retire list of one array kind, kept by ist_ras and read by every instance
  localparam int RETIRE_ENTRIES = 4;

  typedef struct packed {
    logic             valid;
    logic [INST_W-1:0] inst;
    logic [SET_W-1:0] index;
    logic [2:0]       way;
  } ist_retire_t;

  typedef ist_retire_t [RETIRE_ENTRIES-1:0] ist_retire_list_t;

  function automatic logic ist_retired(input ist_retire_list_t list, input logic [INST_W-1:0] inst,
                                       input logic [SET_W-1:0] index, input logic [2:0] way);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < RETIRE_ENTRIES; i++) begin
      if (list[i].valid && (list[i].inst == inst) && (list[i].index == index) && (list[i].way == way)) hit = 1'b1;
    end
    return hit;
  endfunction

  // Permission check verdict
  typedef enum logic [1:0] {
    PC_OK    = 2'd0,
    PC_FAULT = 2'd1,
    PC_WALK  = 2'd2  // needs a walk: hardware A/D update, or a guest-page fault that must report its GPA
  } ist_pc_e;

  typedef struct packed {
    ist_pc_e    verdict;
    logic [4:0] cause;
  } ist_pc_t;

  // Low VPN bits ignored by a page of the given size
  // Lowest set bit of a vector of up to PICK_MAX bits, as a one-hot vector, and the index
  // of a one-hot vector. The OR of the lower bits is a prefix tree of log2(PICK_MAX)
  // levels, because the carry of an increment maps to a chain as long as the vector.
  localparam int PICK_MAX = 64;
  localparam int PICK_W = 6;

  function automatic logic [PICK_MAX-1:0] ist_lowest(input logic [PICK_MAX-1:0] vec);
    logic [PICK_MAX-1:0] below;
    below = vec << 1;
    for (int d = 1; d < PICK_MAX; d = d * 2) below = below | (below << d);
    return vec & ~below;
  endfunction

  function automatic logic [PICK_W-1:0] ist_onehot_index(input logic [PICK_MAX-1:0] onehot);
    logic [PICK_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < PICK_MAX; i++) begin
      if (onehot[i]) idx = idx | PICK_W'(i);
    end
    return idx;
  endfunction

  function automatic logic [VPN_W-1:0] ist_size_mask(input ist_size_e size);
    case (size)
      SZ_4K:   return {VPN_W{1'b1}};
      SZ_64K:  return {{(VPN_W - 4) {1'b1}}, 4'h0};
      SZ_2M:   return {{(VPN_W - 9) {1'b1}}, 9'h0};
      SZ_1G:   return {{(VPN_W - 18) {1'b1}}, 18'h0};
      SZ_512G: return {{(VPN_W - 27) {1'b1}}, 27'h0};
      default: return {VPN_W{1'b1}};
    endcase
  endfunction

  // Physical address of va in an entry
  function automatic logic [PA_W-1:0] ist_entry_pa(input ist_entry_t e, input logic [XLEN-1:0] va);
    logic [VPN_W-1:0] mask;
    logic [PPN_W-1:0] ppn;
    mask = ist_size_mask(e.size);
    ppn = (e.ppn & {{(PPN_W - VPN_W) {1'b1}}, mask}) | {{(PPN_W - VPN_W) {1'b0}}, va[49:12] & ~mask};
    return {ppn, va[11:0]};
  endfunction

  // Key match, shared by the L1s, slices and giant array
  function automatic logic ist_key_match(input ist_entry_t e, input ist_key_t k, input logic global_mode,
                                         input logic by_slot);
    logic vpn_ok;
    logic asid_ok;
    logic vmid_ok;
    logic core_ok;
    vpn_ok = ((e.vpn ^ k.vpn) & ist_size_mask(e.size)) == '0;
    asid_ok = e.glob || (e.stage == STG_G) || (e.asid == k.asid);
    if (e.stage == STG_S) vmid_ok = 1'b1;
    else vmid_ok = (e.vmid == k.vmid) && (!by_slot || (e.slot == k.slot));
    core_ok = global_mode || (e.core == k.core);
    return vpn_ok && asid_ok && vmid_ok && core_ok && (e.stage == k.stage) &&
        ((e.stage == STG_G) || (e.s_mode == k.s_mode)) && ((e.stage == STG_S) || (e.stage == STG_VS) ||
        (e.g_mode == k.g_mode));
  endfunction

  // May a requester use a cached translation under its own PBMT enables. menvcfg.PBMTE
  // governs the first stage of V=0 and every G-stage leaf, henvcfg.PBMTE the VS stage.
  // In global mode another core's walk may have filled the entry, so a requester whose
  // enable is clear takes it as a miss and walks to take its own fault.
  function automatic logic ist_pbmt_usable(input ist_entry_t e, input ist_status_t st);
    logic first_on;
    first_on = (e.stage == STG_S) ? st.m_pbmte : st.h_pbmte;
    return !(e.pbmt_first && !first_on) && !(e.pbmt_g && !st.m_pbmte);
  endfunction

  // Does a fence cover an entry (over-invalidation is allowed, under-invalidation never)
  function automatic logic ist_fence_covers(input ist_entry_t e, input ist_fence_op_t f);
    logic addr_ok;
    logic asid_ok;
    logic vmid_ok;
    if (f.by_core && !f.cores[e.core]) return 1'b0;
    addr_ok = !f.has_addr || (((e.vpn ^ f.vpn) & ist_size_mask(e.leaf_size)) == '0);
    asid_ok = !f.has_asid || (!e.glob && (e.asid == f.asid));
    vmid_ok = !f.has_vmid || (e.vmid == f.vmid);
    case (f.kind)
      FK_VMA:  return (e.stage == STG_S) && addr_ok && asid_ok;
      FK_VVMA: return ((e.stage == STG_VS) || (e.stage == STG_VSG)) && vmid_ok && addr_ok && asid_ok;
      // Two-stage entries carry no GPA, so an address never narrows them
      FK_GVMA: return ((e.stage == STG_G) && vmid_ok && addr_ok) || ((e.stage == STG_VSG) && vmid_ok);
      default: return 1'b1;
    endcase
  endfunction

  // Page fault cause for an access type
  function automatic logic [4:0] ist_page_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return CAUSE_FETCH_PAGE;
      ACC_STORE, ACC_AMO: return CAUSE_STORE_PAGE;
      default: return CAUSE_LOAD_PAGE;
    endcase
  endfunction

  function automatic logic [4:0] ist_guest_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return CAUSE_FETCH_GUEST;
      ACC_STORE, ACC_AMO: return CAUSE_STORE_GUEST;
      default: return CAUSE_LOAD_GUEST;
    endcase
  endfunction

  function automatic logic [4:0] ist_access_cause(input ist_access_e a);
    case (a)
      ACC_FETCH: return CAUSE_FETCH_ACCESS;
      ACC_STORE, ACC_AMO: return CAUSE_STORE_ACCESS;
      default: return CAUSE_LOAD_ACCESS;
    endcase
  endfunction

  // Permission check of a leaf for one requester, shared by the ports and the walker.
  // svadu is set in the full build. A G-stage failure answers PC_WALK, because the
  // guest-page fault must report a GPA that a cached entry does not hold.
  function automatic ist_pc_t ist_check_perm(input ist_entry_t e, input ist_req_attr_t a, input logic svadu);
    ist_pc_t res;
    logic is_store;
    logic first;
    logic second;
    logic sum;
    logic mxr;
    logic user_ok;
    logic ok;
    logic ad_hw;
    is_store = (a.access == ACC_STORE) || (a.access == ACC_AMO);
    first = (e.stage != STG_G);
    second = (e.stage == STG_G) || (e.stage == STG_VSG);
    res.verdict = PC_OK;
    res.cause = 5'd0;

    // First stage
    if (first) begin
      sum = a.virt ? a.status.vsum : a.status.sum;
      mxr = a.status.mxr || (a.virt && a.status.vmxr);
      if (a.priv == PRIV_U) user_ok = e.perm.u;
      else if (a.access == ACC_FETCH) user_ok = !e.perm.u;
      else user_ok = !e.perm.u || sum;
      case (a.access)
        ACC_FETCH: ok = e.perm.x;
        ACC_LOAD:  ok = e.perm.r || (e.perm.x && mxr);
        ACC_HLVX:  ok = e.perm.x;
        default:   ok = e.perm.w;
      endcase
      ad_hw = svadu && (a.virt ? a.status.h_adue : a.status.m_adue);
      if (!(ok && user_ok)) begin
        res.verdict = PC_FAULT;
        res.cause = ist_page_cause(a.access);
        return res;
      end
      if (is_store && !e.perm.d) begin
        res.verdict = ad_hw ? PC_WALK : PC_FAULT;
        res.cause = ist_page_cause(a.access);
        return res;
      end
    end

    // G stage, checked as a user access
    if (second) begin
      case (a.access)
        ACC_FETCH: ok = e.gperm.x;
        ACC_LOAD:  ok = e.gperm.r || (e.gperm.x && a.status.mxr);
        ACC_HLVX:  ok = e.gperm.x;
        default:   ok = e.gperm.w;
      endcase
      if (!ok || (is_store && !e.gperm.d)) begin
        res.verdict = PC_WALK;
        res.cause = ist_guest_cause(a.access);
        return res;
      end
    end
    return res;
  endfunction

  // Stage kind and modes of a request, from its V bit and CSRs
  function automatic ist_stage_e ist_stage_of(input logic virt, input logic [XLEN-1:0] vsatp,
                                              input logic [XLEN-1:0] hgatp);
    logic vs_on;
    logic g_on;
    vs_on = vsatp[63:60] != SATP_BARE;
    g_on = hgatp[63:60] != SATP_BARE;
    if (!virt) return STG_S;
    if (vs_on && g_on) return STG_VSG;
    if (vs_on) return STG_VS;
    return STG_G;
  endfunction

  // Interleave and set hashes. Every function takes the input page number.
  // Slice: XOR fold of the 2 MiB region number A[49:21] to three bits.
  function automatic logic [2:0] ist_slice_hash(input logic [VPN_W-1:0] vpn);
    logic [28:0] region;
    logic [2:0] h;
    region = vpn[37:9];
    h = '0;
    for (int i = 0; i < 29; i++) h[i%3] ^= region[i];
    return h;
  endfunction

  // Way group that holds the 2 MiB entries of a region (its 4 KiB entries use the other group)
  function automatic logic ist_group_hash(input logic [VPN_W-1:0] vpn);
    logic [28:0] region;
    logic g;
    region = vpn[37:9];
    g = 1'b0;
    for (int i = 0; i < 29; i += 2) g ^= region[i];
    return g;
  endfunction

  function automatic logic [SET_W-1:0] ist_set_2m(input logic [VPN_W-1:0] vpn);
    logic [28:0] region;
    region = vpn[37:9];
    return region[7:0] ^ region[15:8] ^ region[23:16] ^ {3'b000, region[28:24]};
  endfunction

  function automatic logic [SET_W-1:0] ist_set_4k(input logic [VPN_W-1:0] vpn);
    logic [28:0] region;
    region = vpn[37:9];
    return vpn[7:0] ^ {vpn[8], region[6:0]} ^ region[14:7] ^ region[22:15] ^ {2'b00, region[28:23]};
  endfunction

endpackage
