// Walker pool internal types
package ist_walker_pkg;
  import ist_pkg::*;

  // Requester slot states. A REJOIN slot lost its walk to a broadcast and waits for its
  // turn to enter the waiting queue again.
  typedef enum logic [3:0] {
    SLOT_FREE   = 4'd0,
    SLOT_WAIT   = 4'd1,
    SLOT_MERGED = 4'd2,
    SLOT_PARKED = 4'd3,
    SLOT_RETRY  = 4'd4,
    SLOT_ABORT  = 4'd5,
    SLOT_BADVA  = 4'd6,
    SLOT_BADGPA = 4'd7,
    SLOT_REJOIN = 4'd8
  } ist_slot_state_e;

  // Walk context states. The GPA and AMO states are reached only in the full build.
  typedef enum logic [3:0] {
    WS_IDLE     = 4'd0,
    WS_WC_REQ   = 4'd1,
    WS_WC_WAIT  = 4'd2,
    WS_PMP_REQ  = 4'd3,
    WS_PMP_WAIT = 4'd4,
    WS_MEM_REQ  = 4'd5,
    WS_MEM_WAIT = 4'd6,
    WS_FILL     = 4'd7,
    WS_ANSWER   = 4'd8,
    WS_DRAIN    = 4'd9,
    WS_GPA_REQ  = 4'd10,
    WS_GPA_WAIT = 4'd11,
    WS_AMO_REQ  = 4'd12,
    WS_AMO_WAIT = 4'd13
  } ist_walk_state_e;

  typedef enum logic [1:0] {
    OUT_LEAF   = 2'd0,
    OUT_PAGE   = 2'd1,
    OUT_ACCESS = 2'd2,
    OUT_GUEST  = 2'd3
  } ist_walk_outcome_e;

  // Merge key of a walk
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    ist_stage_e        stage;
    logic              s_mode;
    logic              g_mode;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [CORE_W-1:0] core;
  } ist_walk_key_t;

  // Walk start, from the requester table
  typedef struct packed {
    ist_walk_key_t    key;
    logic [PPN_W-1:0] root_ppn;
    logic [PPN_W-1:0] g_root_ppn;
    logic             pbmte;
    logic             g_pbmte;
    ist_req_attr_t    own;  // request that started the walk
  } ist_walk_start_t;

  // G-stage translations that a nested walk has used for its VS table pages, one per
  // VS level, each as the GPA page and the G-stage leaf size
  localparam int G_USES = 4;

  typedef struct packed {
    logic             valid;
    logic [VPN_W-1:0] page;
    ist_size_e        size;
  } ist_g_use_t;

  // One walk context
  typedef struct packed {
    ist_walk_state_e    state;
    logic               marked;    // broadcast: no fill, no answer, restart
    logic               suspect;   // broadcast that covers the walk only for a page of suspect_size or more
    ist_size_e          suspect_size;
    logic               suspect_global;  // one of those broadcasts also covers a global leaf
    logic               no_fill;   // local fence: answer but fill nothing
    ist_seen_t          seen;      // pool count, kept current while the walk is neither marked nor suspect
    logic               decided;
    ist_walk_outcome_e  outcome;
    ist_walk_key_t      key;
    logic [PPN_W-1:0]   root_ppn;
    logic [PPN_W-1:0]   g_root_ppn;
    logic               pbmte;
    logic               g_pbmte;
    logic [LEVEL_W-1:0] level;
    logic [PPN_W-1:0]   table_ppn;
    logic               glob;
    logic [PPN_W-1:0]   leaf_ppn;   // first-stage leaf, then the entry's PPN once decided
    ist_size_e          leaf_size;
    ist_size_e          size;
    logic               napot;
    ist_perm_t          perm;
    logic [1:0]         pbmt;
    logic               pbmt_first;  // first-stage leaf had PBMT not zero
    logic               pbmt_g;      // a G-stage leaf used so far had PBMT not zero
    // G-stage translation of gpa, either a VS table address or the final GPA
    logic               gphase;
    logic               gfinal;
    logic [PA_W-1:0]    gpa;
    logic [PA_W-1:0]    read_addr;
    logic [LEVEL_W-1:0] g_level;
    logic [PPN_W-1:0]   g_table_ppn;
    logic               g_hit;
    logic [PPN_W-1:0]   g_leaf_ppn;
    ist_size_e          g_size;
    logic               g_napot;
    ist_gperm_t         gperm;
    logic [1:0]         g_pbmt;
    logic               implicit;
    // G-stage translations used, for FORM 2 commands with an address
    ist_g_use_t [G_USES-1:0] g_used;
    logic               g_known;   // G-stage leaf of gpa known and used
    logic               g_suspect; // a G-stage read or lookup in flight may return a covered leaf
    ist_size_e          g_suspect_size;
    // Hardware A/D updating
    ist_req_attr_t      own;
    logic [63:0]        pte;        // PTE as read, the compare value
    logic               amo;        // the PMP check and memory step are an AtomicCompare
    logic               amo_a;
    logic               amo_d;
    logic               tbl_write;  // G stage of the VS leaf's table page, as an implicit store
    logic               leaf_a;     // A of the first-stage leaf as last read
    logic               vs_seen;    // first-stage leaf recorded in perm
    logic               amo_pend;
    logic               wc_pend;
    logic               gc_pend;
    logic               gpa_pend;
    logic               pmp_pend;
    logic               mem_pend;
  } ist_walk_t;

  // A/D update that a walk's fault came from, where the walk took that step for the
  // update alone. The first-stage leaf's update includes the implicit store of a nested
  // walk and the second read of its VS leaf.
  typedef struct packed {
    logic first;  // first-stage leaf
    logic g;      // G-stage leaf of the final GPA
    logic a;      // the update sets A, which every access needs
  } ist_ad_fault_t;

  // What the answer path reads from a walk
  typedef struct packed {
    ist_walk_outcome_e outcome;
    ist_entry_t        entry;
    logic [PA_W-1:0]   gpa;       // faulting GPA, or the final GPA page of a leaf
    logic              implicit;
    logic              implicit_write;
    logic              vs_leaf;   // decided after the first-stage leaf was read
    ist_ad_fault_t     ad_fault;
    ist_seen_t         seen;
  } ist_walk_answer_t;

  // Does a probe key ask for the page that a walk translates. Slice words keep a VMID
  // slot, but walks compare the VMID itself, so the key's slot field is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ist_walk_key_match(input ist_walk_key_t w, input ist_key_t k, input logic global_mode);
    logic asid_ok;
    logic vmid_ok;
    logic mode_ok;
    asid_ok = (w.stage == STG_G) || (w.asid == k.asid);
    vmid_ok = (w.stage == STG_S) || (w.vmid == k.vmid);
    mode_ok = ((w.stage == STG_G) || (w.s_mode == k.s_mode)) &&
        ((w.stage == STG_S) || (w.stage == STG_VS) || (w.g_mode == k.g_mode));
    return (w.vpn == k.vpn) && (w.stage == k.stage) && asid_ok && vmid_ok && mode_ok &&
        (global_mode || (w.core == k.core));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Does a first-stage leaf permit this store or AMO
  function automatic logic ist_write_ok(input ist_perm_t perm, input ist_req_attr_t a);
    logic user_ok;
    if (a.priv == PRIV_U) user_ok = perm.u;
    else user_ok = !perm.u || (a.virt ? a.status.vsum : a.status.sum);
    return ((a.access == ACC_STORE) || (a.access == ACC_AMO)) && perm.w && user_ok;
  endfunction

  // ADUE of the first stage and of the G stage for a request
  function automatic logic ist_adue_first(input ist_req_attr_t a);
    return ist_cfg_pkg::FULL_BUILD && (a.virt ? a.status.h_adue : a.status.m_adue);
  endfunction

  function automatic logic ist_adue_g(input ist_req_attr_t a);
    return ist_cfg_pkg::FULL_BUILD && a.status.m_adue;
  endfunction

  // May a request join the walk that own started. A walk sets D for its own access alone,
  // so a store under hardware updating joins only a store's walk with the same privilege,
  // V and status. A load's walk would send it back for D, and loads that keep missing on
  // the page could do so without end.
  function automatic logic ist_may_join(input ist_req_attr_t own, input ist_req_attr_t a);
    logic a_store;
    logic own_store;
    a_store = (a.access == ACC_STORE) || (a.access == ACC_AMO);
    own_store = (own.access == ACC_STORE) || (own.access == ACC_AMO);
    if (!a_store || !(ist_adue_first(a) || ist_adue_g(a))) return 1'b1;
    return own_store && (own.priv == a.priv) && (own.virt == a.virt) && (own.status == a.status);
  endfunction

  // Do two requests have the same PBMT enables in the stages of a walk. The walk checks
  // every PTE with the enables of its own request, so a request with other enables would
  // get the wrong answer from it.
  function automatic logic ist_same_pbmte(input ist_stage_e stage, input ist_req_attr_t own, input ist_req_attr_t a);
    logic first_same;
    logic g_same;
    first_same = (stage == STG_G) || ((stage == STG_S) ? (own.status.m_pbmte == a.status.m_pbmte) :
                                      (own.status.h_pbmte == a.status.h_pbmte));
    g_same = ((stage != STG_G) && (stage != STG_VSG)) || (own.status.m_pbmte == a.status.m_pbmte);
    return first_same && g_same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ist_ad_fault_t ist_ad_fault_of(input ist_walk_t w);
    ist_ad_fault_t f;
    f.first = w.tbl_write || (w.amo && !w.gphase);
    f.g = w.amo && w.gphase && w.gfinal;
    f.a = f.g ? w.amo_a : !w.leaf_a;
    return f;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Page size that a leaf at a level maps
  function automatic ist_size_e ist_level_size(input logic [LEVEL_W-1:0] level);
    case (level)
      2'd0: return SZ_4K;
      2'd1: return SZ_2M;
      2'd2: return SZ_1G;
      default: return SZ_512G;
    endcase
  endfunction

  // Address of the PTE for a VPN in a table at a level
  function automatic logic [PA_W-1:0] ist_pte_addr(input logic [PPN_W-1:0] table_ppn, input logic [35:0] vpn,
                                                   input logic [LEVEL_W-1:0] level);
    logic [8:0] index;
    case (level)
      2'd0: index = vpn[8:0];
      2'd1: index = vpn[17:9];
      2'd2: index = vpn[26:18];
      default: index = vpn[35:27];
    endcase
    return {table_ppn, index, 3'b000};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Address of a G-stage PTE. The root table of Sv39x4 and Sv48x4 is four pages with
  // an 11-bit index, so its PPN is taken as 16 KiB aligned.
  function automatic logic [PA_W-1:0] ist_g_pte_addr(input logic [PPN_W-1:0] table_ppn, input logic [PA_W-1:0] gpa,
                                                     input logic [LEVEL_W-1:0] level, input logic root);
    logic [10:0] index;
    case (level)
      2'd0: index = {2'b00, gpa[20:12]};
      2'd1: index = {2'b00, gpa[29:21]};
      2'd2: index = root ? gpa[40:30] : {2'b00, gpa[38:30]};
      default: index = root ? gpa[49:39] : {2'b00, gpa[47:39]};
    endcase
    if (root) return {table_ppn[PPN_W-1:2], index, 3'b000};
    return {table_ppn, index[8:0], 3'b000};
  endfunction

  // Does a GPA fit the G-stage mode
  function automatic logic ist_gpa_ok(input logic [PA_W-1:0] gpa, input logic g_mode);
    return g_mode ? (gpa[PA_W-1:50] == '0) : (gpa[PA_W-1:41] == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
