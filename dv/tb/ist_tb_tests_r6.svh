// Flipped VMID and ASID bits in the flop arrays, against fences that compare stored bits

// VMID field of the walk-cache words, as codeword bits (interface specification, walk
// caches). The specification gives no field positions for ist_entry_t, so the phase of
// the L1 and the giant array sweeps every bit of their codewords. Each step of that
// phase fills a 1 GiB page into the giant array and the DTLB at once, with the same bit
// armed in both.
localparam int WC_S1_VMID_LSB = 49;
localparam int WC_G_VMID_LSB = 49;
localparam int WC_GPA_VMID_LSB = 57;
localparam int WC_S1_ASID_LSB = 63;
localparam int VMID_BITS = 14;
localparam int ASID_BITS = 16;
localparam longint unsigned TABLE_G_FLAGS = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D;

localparam int FLIP_GVMA = 0;
localparam int FLIP_VVMA = 1;

// 1 GiB pages of the sweeps, first from the VA regions that pick_va never uses
int flip_giant_next = 256;

// 2 MiB VA regions that hold one page of a phase
bit flip_region_used[longint unsigned];

// ASIDs that a phase has used with its own tables, the common tables' included
bit asid_taken[int] = '{1: 1'b1, 2: 1'b1};

// Host page of the neighbours' own level-1 table, by the GPA of the owner's
longint unsigned own_level1[longint unsigned];

class ist_tb_tests_r6 extends ist_tb_tests_open;

function automatic longint unsigned flip_giant_va();
  while (flip_giant_next < 512 + 256) begin
    longint unsigned va;
    va = canonical(64'(flip_giant_next % 512) << 30, 3);
    flip_giant_next++;
    if (flip_giant_next == 448) flip_giant_next = 512 + 128;
    if (va_free(va, 64'h4000_0000)) begin
      va_used[va>>12] = 1'b1;
      return va;
    end
  end
  tb_error("no free 1 GiB VA region left", "r6_va_exhausted");
  return 0;
endfunction

// A page in a 2 MiB region of its own, inside the 1 GiB region of anchor_va
function automatic longint unsigned fresh_region_va(longint unsigned anchor_va);
  for (int tries = 0; tries < 2000; tries++) begin
    longint unsigned va;
    va = (anchor_va & ~64'h3fff_ffff) | (64'(random_range(511)) << 21) | (64'(random_range(511)) << 12);
    if (flip_region_used.exists(va >> 21) || !va_free(va, 4096)) continue;
    flip_region_used[va>>21] = 1'b1;
    va_used[va>>12] = 1'b1;
    return va;
  end
  tb_error("no fresh 2 MiB VA region left", "r6_va_exhausted");
  return anchor_va;
endfunction

// An ASID whose neighbours one bit away are all unused as well
function automatic bit [15:0] flip_asid();
  bit [15:0] asid;
  bit        free;
  do begin
    asid = 16'(random_range(65535, 1));
    free = !asid_taken.exists(asid);
    for (int k = 0; k < ASID_BITS; k++) if (asid_taken.exists(asid ^ (16'd1 << k))) free = 1'b0;
  end while (!free);
  asid_taken[asid] = 1'b1;
  for (int k = 0; k < ASID_BITS; k++) asid_taken[asid^(16'd1<<k)] = 1'b1;
  return asid;
endfunction

function automatic bit vmid_family_free(int vmid);
  if (vmid_taken.exists(vmid)) return 1'b0;
  for (int k = 0; k < VMID_BITS; k++) if (vmid_taken.exists(vmid ^ (1 << k))) return 1'b0;
  return 1'b1;
endfunction

// Guests and G-stage tables

// Guest A and its fourteen neighbours, whose VMIDs differ from A's in one bit each. The
// neighbours share one G-stage table and A's vsatp, so their walks read A's VS tables at
// the same GPAs and probe A's cached words, but end in host pages of their own.
task automatic flip_guests(output int a, output int neighbours[$]);
  int vmid;
  int first;
  do vmid = random_range(16383, 1); while (!vmid_family_free(vmid));
  vmid_taken[vmid] = 1'b1;
  a = new_guest(3, 3, vmid, random_range(255, 1));
  neighbours.delete();
  for (int k = 0; k < VMID_BITS; k++) begin
    int gi;
    vmid_taken[vmid^(1<<k)] = 1'b1;
    gi = new_guest(3, 3, vmid ^ (1 << k), guests[a].asid, k == 0 ? -1 : first);
    if (k == 0) first = gi;
    guests[gi].vroot = guests[a].vroot;
    guests[gi].vsatp = guests[a].vsatp;
    neighbours.push_back(gi);
  end
endtask

// The neighbours' G stage maps a VS table GPA of A onto A's host page
function automatic void mirror_table(int a, int b, longint unsigned table_gpa);
  longint unsigned hpa;
  hpa = ist_gpa_to_hpa(guests[a].groot, 3, table_gpa);
  void'(ist_gpt_map(guests[b].groot, 3, table_gpa & ~64'hfff, 0, pte_of(hpa >> 12, TABLE_G_FLAGS), cycle));
endfunction

function automatic void mirror_tables(int a, int b, longint unsigned va, int leaf_level);
  for (int level = 2; level >= leaf_level; level--)
  mirror_table(a, b, ist_vpt_table_gpa(guests[a].vroot, 3, guests[a].groot, 3, va, level));
endfunction

// A new VS leaf table for va, holding a leaf to a new GPA with a new host page, and the
// level-1 PTE pointed at it. The old table keeps the old leaf.
function automatic void move_leaf_table(int a, longint unsigned va);
  longint unsigned table_gpa;
  longint unsigned table_hpa;
  longint unsigned gpa;
  table_gpa = ist_guest_alloc(guests[a].groot, 3, cycle);
  table_hpa = ist_gpa_to_hpa(guests[a].groot, 3, table_gpa);
  gpa = alloc_gpa(a, 64'h1000);
  g_write(a, gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
  ist_mem_write(table_hpa + ((va >> 12) & 64'h1ff) * 8, vs_pte_of(gpa, SZ_4K, LEAF_RWX, 0), cycle);
  ist_mem_write(ist_vpt_slot(guests[a].vroot, 3, guests[a].groot, 3, va, 1, cycle), pte_of(table_gpa >> 12, PTE_V),
                cycle);
endfunction

// A new G level-0 table for the 2 MiB GPA region of gpa, mapping gpa to a new host
// page. The old table keeps the old leaf.
function automatic void move_g_table(int a, longint unsigned gpa);
  longint unsigned leaf_table;
  leaf_table = ist_pt_alloc(cycle);
  ist_mem_write(leaf_table + ((gpa >> 12) & 64'h1ff) * 8, g_pte_of(SZ_4K, G_LEAF, 0), cycle);
  ist_mem_write(ist_gpt_slot(guests[a].groot, 3, gpa, 1, cycle), pte_of(leaf_table >> 12, PTE_V), cycle);
endfunction

// Fences

// A pushed fence counts as pending only from the next clock edge, so settle() right after
// the push can return before the core has even sent it. Wait for the queue to drain and the
// fence to complete instead.
task automatic local_fence(int c, ist_core_fence_t fence, string what);
  int unsigned n;
  directed_fence[c].push_back(fence);
  n = 0;
  while ((directed_fence[c].size() != 0 || fences_pending[c] != 0) && n < 40000) begin
    @(posedge clk);
    n++;
  end
  if (directed_fence[c].size() != 0 || fences_pending[c] != 0)
    tb_error($sformatf("%s: local fence on core %0d not done after %0d cycles", what, c, n), "r6_fence_timeout");
  settle();
endtask

task automatic flip_guest_fence(int c, int a, int kind, bit broadcast, bit has_addr, longint unsigned va,
                                longint unsigned gpa);
  longint unsigned addr;
  addr = kind == FLIP_GVMA ? gpa : va;
  if (broadcast) begin
    vmid_command_wait(kind == FLIP_GVMA ? 2 : 1, has_addr, addr, 1'b0, 0, 1'b1, guests[a].vmid);
  end else begin
    local_fence(c, make_hfence(kind == FLIP_GVMA ? FI_HFENCE_GVMA : FI_HFENCE_VVMA, has_addr, addr, 1'b0, 0, 1'b1,
                               guests[a].vmid), "local HFENCE");
  end
endtask

// Answer checks over the core's log since it was cleared

function automatic void expect_not_old(int c, longint unsigned old_pa, string what);
  foreach (rsp_log[c][i]) begin
    checked++;
    if (!rsp_log[c][i].rsp.fault && rsp_log[c][i].rsp.pa >> 12 == old_pa >> 12)
      tb_error($sformatf("%s: core %0d va %h satp %h hgatp %h got the flipped entry's page %h", what, c,
                         rsp_log[c][i].req.va, rsp_log[c][i].req.satp, rsp_log[c][i].req.hgatp, old_pa),
               "r6_neighbour_hit");
  end
endfunction

function automatic void expect_new(int c, longint unsigned new_pa, longint unsigned old_pa, int count, string what);
  checked++;
  if (rsp_log[c].size() != count)
    tb_error($sformatf("%s: %0d answers for %0d requests", what, rsp_log[c].size(), count), "r6_answer_count");
  foreach (rsp_log[c][i]) begin
    checked++;
    if (rsp_log[c][i].rsp.fault || rsp_log[c][i].rsp.pa >> 12 != new_pa >> 12)
      tb_error($sformatf("%s: core %0d va %h access %0d got fault %0d pa %h after the fence, new page %h, old %h",
                         what, c, rsp_log[c][i].req.va, rsp_log[c][i].req.access, rsp_log[c][i].rsp.fault,
                         rsp_log[c][i].rsp.pa, new_pa, old_pa), "r6_stale_after_fence");
  end
endfunction

// A fence drops every giant and walk-cache word that shows an error, covered or not, so
// no lookup after it can find the flipped word. The L1s have no such sweep.
task automatic error_count(int array, output logic [31:0] count);
  reg_read(REG_ERR_COUNT + 4 * array, count);
endtask

task automatic expect_no_error_since(int array, logic [31:0] count, string what);
  reg_expect(REG_ERR_COUNT + 4 * array, 32'hffff_ffff, count, $sformatf("%s: %s error found after the fence", what,
             ARRAY_NAMES[array]), "r6_error_after_fence");
endtask

// The giant phase arms the DTLB of the core as well, up to the top of its codeword
function automatic bit with_dtlb(int array, int bit_index);
  return array == ARR_GIANT && bit_index < L1_CODEWORD_BITS;
endfunction

task automatic arm_flip(int array, int c, int bit_index);
  arm_injection(array, 0, 1'b0, bit_index, 0);
  if (with_dtlb(array, bit_index)) arm_injection(ARR_DTLB, c, 1'b0, bit_index, 0);
endtask

task automatic injection_taken(int array, int bit_index, string what);
  logic [31:0] arrays;
  arrays = 32'h1 << array;
  if (with_dtlb(array, bit_index)) arrays |= 32'h1 << ARR_DTLB;
  reg_expect(REG_INJ_PENDING, arrays, 32'h0, $sformatf("%s: injection taken by the fill", what), "r6_injection_taken");
endtask

task automatic phase_end(int array, int unsigned steps, string what);
  logic [31:0] count;
  reg_read(REG_ERR_COUNT + 4 * array, count);
  $display("%s, %s: %0d flipped fills, CE %0d UE %0d reported", what, ARRAY_NAMES[array], steps, count[15:0],
           count[31:16]);
  reg_expect(REG_INJ_COUNT + 4 * array, 32'hffff, steps, $sformatf("%s: every %s injection taken", what,
             ARRAY_NAMES[array]), "r6_injection_count");
endtask

task automatic phase_ends(int array, int unsigned steps, string what);
  phase_end(array, steps, what);
  if (array == ARR_GIANT) phase_end(ARR_DTLB, 2 * L1_CODEWORD_BITS, what);
endtask

// Full build: one phase per array

// A page of guest A filled on core c with the flip. The neighbours read A's VS tables
// and map the final GPA to pages of their own. In the first-stage walk-cache phase they
// share only A's root: their G stage maps A's level-1 table GPA to a table of their own,
// which names a leaf table at another GPA, whose leaf names another GPA again. A
// neighbour that used A's cached level-1 word would read A's leaf-table GPA, which its G
// stage does not map. For the walk caches a warm page is walked first, so that the
// target's own word is the next one filled.
task automatic flip_fill(int array, int c, int a, int neighbours[$], int bit_index, longint unsigned anchor_va,
                         string what, output longint unsigned va, output longint unsigned gpa);
  ist_size_e       size;
  longint unsigned warm_va;
  int              page;
  size = array == ARR_GIANT ? SZ_1G : SZ_4K;
  warm_va = 0;
  case (array)
    ARR_GIANT: va = flip_giant_va();
    ARR_WC_S1: begin
      warm_va = fresh_region_va(anchor_va);
      va = fresh_region_va(anchor_va);
    end
    default: begin
      warm_va = near_va(anchor_va, 1 + bit_index % 5);
      va = near_va(anchor_va, 1 + (bit_index + 2) % 5);
    end
  endcase
  if (warm_va != 0) void'(map_guest_page(a, SZ_4K, SZ_4K, LEAF_RWX, G_LEAF, 0, 0, 1, warm_va));
  if (array == ARR_WC_G) guests[a].next_gpa = (guests[a].next_gpa + 64'h1f_ffff) & ~64'h1f_ffff;
  page = map_guest_page(a, size, size, LEAF_RWX, G_LEAF, 0, 0, 1, va);
  gpa = guest_pages[page].gpa;

  if (array == ARR_WC_S1) begin
    longint unsigned level1_gpa;
    longint unsigned leaf_table_gpa;
    longint unsigned leaf_table;
    longint unsigned other_gpa;
    mirror_tables(a, neighbours[0], va, 2);

    // The neighbours' own level-1 table, mapped before any of their walks reads it
    level1_gpa = ist_vpt_table_gpa(guests[a].vroot, 3, guests[a].groot, 3, va, 1);
    if (!own_level1.exists(level1_gpa)) begin
      own_level1[level1_gpa] = ist_pt_alloc(cycle);
      void'(ist_gpt_map(guests[neighbours[0]].groot, 3, level1_gpa, 0, pte_of(own_level1[level1_gpa] >> 12,
                                                                              TABLE_G_FLAGS), cycle));
    end

    // Their leaf table at a GPA of its own, with a leaf to another GPA
    leaf_table_gpa = alloc_gpa(a, 64'h1000);
    leaf_table = ist_pt_alloc(cycle);
    other_gpa = alloc_gpa(a, 64'h1000);
    ist_mem_write(own_level1[level1_gpa] + ((va >> 21) & 64'h1ff) * 8, pte_of(leaf_table_gpa >> 12, PTE_V), cycle);
    void'(ist_gpt_map(guests[neighbours[0]].groot, 3, leaf_table_gpa, 0, pte_of(leaf_table >> 12, TABLE_G_FLAGS),
                      cycle));
    ist_mem_write(leaf_table + ((va >> 12) & 64'h1ff) * 8, vs_pte_of(other_gpa, SZ_4K, LEAF_RWX, 0), cycle);
    g_write(neighbours[0], other_gpa, SZ_4K, g_pte_of(SZ_4K, G_LEAF, 0));
  end else begin
    mirror_tables(a, neighbours[0], va, size == SZ_1G ? 2 : 0);
  end
  g_write(neighbours[0], gpa, size, g_pte_of(size, G_LEAF, 0));

  if (warm_va != 0) begin
    push_vreq(c, a, warm_va, ACC_LOAD);
    settle();
  end
  arm_flip(array, c, bit_index);
  push_vreq(c, a, va, ACC_LOAD);
  settle();
  injection_taken(array, bit_index, what);
endtask

// Neighbours ask for the page: every VMID one bit away when the bit's field is not
// known, else the one VMID that the flip makes
task automatic neighbour_round(int array, int c, int neighbours[$], int bit_index, longint unsigned va,
                               longint unsigned old_pa, string what);
  int lsb;
  rsp_log[c].delete();
  if (array == ARR_GIANT) begin
    foreach (neighbours[i]) push_vreq(c, neighbours[i], va + 8, ACC_LOAD);
  end else begin
    lsb = array == ARR_WC_GPA ? WC_GPA_VMID_LSB : array == ARR_WC_G ? WC_G_VMID_LSB : WC_S1_VMID_LSB;
    push_vreq(c, neighbours[bit_index-lsb], va + 8, ACC_LOAD);
  end
  settle();
  expect_not_old(c, old_pa, what);
endtask

// One bit of guest A on core c, in two fills. The neighbours ask for the first page
// while its flipped word is in place. The second page's mapping then changes in memory
// and a fence of A's VMID completes, and the neighbours and then A ask for it. The
// neighbours go first, so that a word which a neighbour's lookup corrected in place
// would reach A's request.
task automatic vmid_flip_step(int array, int c, int a, int neighbours[$], int bit_index, int step,
                             longint unsigned anchor_va);
  int              kind;
  bit              broadcast;
  bit              has_addr;
  ist_size_e       size;
  longint unsigned va;
  longint unsigned gpa;
  full_result_t    old_result;
  full_result_t    new_result;
  logic [31:0]     fenced_count;
  string           what;

  // Fence kind, and whether the fence names an address, by step
  size = array == ARR_GIANT ? SZ_1G : SZ_4K;
  case (array)
    ARR_WC_G: begin
      kind = FLIP_GVMA;
      broadcast = step % 2;
      has_addr = 1'b0;
    end
    ARR_WC_GPA: begin
      kind = FLIP_GVMA;
      broadcast = step % 2;
      has_addr = (step / 2) % 2;
    end
    ARR_WC_S1: begin
      kind = FLIP_VVMA;
      broadcast = step % 2;
      has_addr = 1'b0;
    end
    default: begin
      kind = step % 2;
      broadcast = (step / 2) % 2;
      has_addr = (step / 4) % 2;
    end
  endcase
  what = $sformatf("%s bit %0d, %s %s%s", ARRAY_NAMES[array], bit_index, broadcast ? "broadcast" : "local",
                   kind == FLIP_GVMA ? "HFENCE.GVMA" : "HFENCE.VVMA", has_addr ? " with address" : "");

  // Neighbours against the flipped word
  flip_fill(array, c, a, neighbours, bit_index, anchor_va, what, va, gpa);
  old_result = model_now(c, make_vreq(c, a, va, ACC_LOAD, PRIV_S, ST_GUEST));
  neighbour_round(array, c, neighbours, bit_index, va, old_result.pa, {what, ", before any fence"});

  // New mapping in memory, and the fence
  flip_fill(array, c, a, neighbours, bit_index, anchor_va, what, va, gpa);
  old_result = model_now(c, make_vreq(c, a, va, ACC_LOAD, PRIV_S, ST_GUEST));
  case (array)
    ARR_WC_G: move_g_table(a, gpa);
    ARR_WC_S1: move_leaf_table(a, va);
    default: begin
      if (kind == FLIP_GVMA) begin
        g_write(a, gpa, size, g_pte_of(size, G_LEAF, 0));
      end else begin
        longint unsigned moved;
        moved = alloc_gpa(a, span_of(size));
        g_write(a, moved, size, g_pte_of(size, G_LEAF, 0));
        g_write(neighbours[0], moved, size, g_pte_of(size, G_LEAF, 0));
        vs_write(a, va, size, vs_pte_of(moved, size, LEAF_RWX, 0));
      end
    end
  endcase
  new_result = model_now(c, make_vreq(c, a, va, ACC_LOAD, PRIV_S, ST_GUEST));
  require(!old_result.fault && !new_result.fault && old_result.pa >> 12 != new_result.pa >> 12, $sformatf(
          "%s: the mapping changes (old pa %h, new pa %h)", what, old_result.pa, new_result.pa), "r6_mapping_changed");
  flip_guest_fence(c, a, kind, broadcast, has_addr, va, gpa);
  error_count(array, fenced_count);

  // Neighbours, then guest A
  neighbour_round(array, c, neighbours, bit_index, va, old_result.pa, {what, ", after the fence"});
  rsp_log[c].delete();
  push_vreq(c, a, va + 16, ACC_LOAD);
  push_vreq(c, a, va + 24, ACC_STORE);
  push_vreq(c, a, va + 32, ACC_FETCH);
  settle();
  expect_new(c, new_result.pa, old_result.pa, 3, what);
  expect_no_error_since(array, fenced_count, what);
endtask

task automatic vmid_flip_phase(int array);
  int              a;
  int              neighbours[$];
  int              c;
  int              first;
  int              last;
  longint unsigned anchor_va;
  string           what;
  c = random_range(NUM_CORES - 1);
  flip_guests(a, neighbours);
  mirror_table(a, neighbours[0], guests[a].vroot);
  core_cfg[c].log_responses = 1'b1;
  reg_write(REG_RAS_CLEAR, 32'h037f_7f7f);
  what = $sformatf("%s phase, core %0d, VMID %0d", ARRAY_NAMES[array], c, guests[a].vmid);
  case (array)
    ARR_WC_S1: first = WC_S1_VMID_LSB;
    ARR_WC_G: first = WC_G_VMID_LSB;
    ARR_WC_GPA: first = WC_GPA_VMID_LSB;
    default: first = 0;
  endcase
  last = array == ARR_GIANT ? codeword_bits(array) - 1 : first + VMID_BITS - 1;
  anchor_va = pick_va(3, SZ_4K);
  for (int b = first; b <= last; b++) vmid_flip_step(array, c, a, neighbours, b, b - first, anchor_va);
  phase_ends(array, 2 * (last - first + 1), what);
endtask

// Every flop array that holds a VMID, the L1 and giant arrays bit by bit
task automatic test_r6_vmid_flip();
  full_setup();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].log_responses = 1'b0;
  raise_cycle_limit(4000000);
  start_block();
  vmid_flip_phase(ARR_WC_GPA);
  vmid_flip_phase(ARR_WC_G);
  vmid_flip_phase(ARR_WC_S1);
  vmid_flip_phase(ARR_GIANT);
endtask

// Native build: ASIDs in the L1 and the giant array

// A 1 GiB page of ASID A filled on core c with the flip, and the same VA in the
// neighbours' table
task automatic asid_fill(int c, longint unsigned root_a, longint unsigned root_b, bit [15:0] asid, int bit_index,
                         string what, output page_t p);
  ist_core_req_t r;
  p = map_at(root_a, 3, flip_giant_va(), SZ_1G, LEAF_RWX, 0);
  void'(map_at(root_b, 3, p.va, SZ_1G, LEAF_RWX, 0));
  arm_flip(ARR_GIANT, c, bit_index);
  r = make_req(c, p.va, ACC_LOAD, PRIV_S, core_cfg[c].status);
  r.satp = satp_of(SV39, asid, root_a);
  directed_req[c].push_back(r);
  settle();
  injection_taken(ARR_GIANT, bit_index, what);
endtask

// Every ASID one bit away asks for the page
task automatic asid_neighbour_round(int c, longint unsigned root_b, bit [15:0] asid, longint unsigned va,
                                    longint unsigned old_pa, string what);
  ist_core_req_t r;
  rsp_log[c].delete();
  for (int k = 0; k < ASID_BITS; k++) begin
    r = make_req(c, va + 8, ACC_LOAD, PRIV_S, core_cfg[c].status);
    r.satp = satp_of(SV39, asid ^ (16'd1 << k), root_b);
    directed_req[c].push_back(r);
  end
  settle();
  expect_not_old(c, old_pa, what);
endtask

// One bit in two fills, as in the full build's steps, with SFENCE.VMA of ASID A
task automatic asid_flip_step(int c, longint unsigned root_a, longint unsigned root_b, bit [15:0] asid,
                              int bit_index);
  bit              broadcast;
  bit              has_addr;
  longint unsigned satp_a;
  page_t           p;
  ist_core_req_t   r;
  model_result_t   old_result;
  model_result_t   new_result;
  logic [31:0]     fenced_count;
  string           what;
  broadcast = bit_index % 2;
  has_addr = (bit_index / 2) % 2;
  what = $sformatf("bit %0d, %s SFENCE.VMA of ASID %0d%s", bit_index, broadcast ? "broadcast" : "local", asid,
                   has_addr ? " with address" : "");
  satp_a = satp_of(SV39, asid, root_a);

  // Neighbours against the flipped word
  asid_fill(c, root_a, root_b, asid, bit_index, what, p);
  ist_model_translate(c, p.va, ACC_LOAD, PRIV_S, satp_a, core_cfg[c].status, cycle + 4, old_result);
  asid_neighbour_round(c, root_b, asid, p.va, old_result.pa, {what, ", before any fence"});

  // New leaf, and the fence
  asid_fill(c, root_a, root_b, asid, bit_index, what, p);
  ist_model_translate(c, p.va, ACC_LOAD, PRIV_S, satp_a, core_cfg[c].status, cycle + 4, old_result);
  p.pte = pte_of(random_ppn(SZ_1G), LEAF_RWX);
  rewrite_leaf(p, p.pte);
  ist_model_translate(c, p.va, ACC_LOAD, PRIV_S, satp_a, core_cfg[c].status, cycle + 4, new_result);
  require(!old_result.fault && !new_result.fault && old_result.pa >> 12 != new_result.pa >> 12, $sformatf(
          "%s: the mapping changes (old pa %h, new pa %h)", what, old_result.pa, new_result.pa), "r6_mapping_changed");
  if (broadcast) begin
    vmid_command_wait(0, has_addr, p.va, 1'b1, asid, 1'b0, 0);
  end else begin
    local_fence(c, make_fence(FI_SFENCE_VMA, has_addr, p.va, 1'b1, asid), what);
  end
  error_count(ARR_GIANT, fenced_count);

  // Neighbours, then ASID A
  asid_neighbour_round(c, root_b, asid, p.va, old_result.pa, {what, ", after the fence"});
  rsp_log[c].delete();
  for (int i = 0; i < 3; i++) begin
    r = make_req(c, p.va + 16 + 8 * i, i == 0 ? ACC_LOAD : i == 1 ? ACC_STORE : ACC_FETCH, PRIV_S,
                 core_cfg[c].status);
    r.satp = satp_a;
    directed_req[c].push_back(r);
  end
  settle();
  expect_new(c, new_result.pa, old_result.pa, 3, what);
  expect_no_error_since(ARR_GIANT, fenced_count, what);
endtask

// First-stage walk cache: the ASID bits of its words. The neighbours walk tables of
// their own from root_b, so a neighbour that used the owner's flipped level-1 word would
// read the owner's leaf table. A warm page in the same 1 GiB region is walked first, so
// that the target's level-1 word is the next one filled.
task automatic asid_wc_fill(int c, longint unsigned root_a, longint unsigned root_b, bit [15:0] asid, int bit_index,
                            longint unsigned anchor_va, string what, output longint unsigned va);
  longint unsigned warm_va;
  ist_core_req_t   r;
  warm_va = fresh_region_va(anchor_va);
  va = fresh_region_va(anchor_va);
  void'(map_at(root_a, 3, warm_va, SZ_4K, LEAF_RWX, 0));
  void'(map_at(root_a, 3, va, SZ_4K, LEAF_RWX, 0));
  void'(map_at(root_b, 3, va, SZ_4K, LEAF_RWX, 0));
  r = make_req(c, warm_va, ACC_LOAD, PRIV_S, core_cfg[c].status);
  r.satp = satp_of(SV39, asid, root_a);
  directed_req[c].push_back(r);
  settle();
  arm_flip(ARR_WC_S1, c, bit_index);
  r.va = va;
  directed_req[c].push_back(r);
  settle();
  injection_taken(ARR_WC_S1, bit_index, what);
endtask

task automatic asid_wc_neighbour(int c, longint unsigned root_b, bit [15:0] asid, longint unsigned va,
                                 longint unsigned old_pa, string what);
  ist_core_req_t r;
  rsp_log[c].delete();
  r = make_req(c, va + 8, ACC_LOAD, PRIV_S, core_cfg[c].status);
  r.satp = satp_of(SV39, asid, root_b);
  directed_req[c].push_back(r);
  settle();
  expect_not_old(c, old_pa, what);
endtask

// One ASID bit in two fills. Before the second fence the owner's leaf table moves, which
// only a fence without address covers.
task automatic asid_wc_step(int c, longint unsigned root_a, longint unsigned root_b, bit [15:0] asid, int bit_index,
                            longint unsigned anchor_va);
  bit              broadcast;
  bit [15:0]       neighbour;
  longint unsigned satp_a;
  longint unsigned va;
  longint unsigned leaf_table;
  ist_core_req_t   r;
  model_result_t   old_result;
  model_result_t   new_result;
  logic [31:0]     fenced_count;
  string           what;
  broadcast = bit_index % 2;
  neighbour = asid ^ (16'd1 << (bit_index - WC_S1_ASID_LSB));
  what = $sformatf("%s bit %0d, %s SFENCE.VMA of ASID %0d", ARRAY_NAMES[ARR_WC_S1], bit_index,
                   broadcast ? "broadcast" : "local", asid);
  satp_a = satp_of(SV39, asid, root_a);

  // The neighbour against the flipped word
  asid_wc_fill(c, root_a, root_b, asid, bit_index, anchor_va, what, va);
  ist_model_translate(c, va, ACC_LOAD, PRIV_S, satp_a, core_cfg[c].status, cycle + 4, old_result);
  asid_wc_neighbour(c, root_b, neighbour, va, old_result.pa, {what, ", before any fence"});

  // New leaf table, and the fence
  asid_wc_fill(c, root_a, root_b, asid, bit_index, anchor_va, what, va);
  ist_model_translate(c, va, ACC_LOAD, PRIV_S, satp_a, core_cfg[c].status, cycle + 4, old_result);
  leaf_table = ist_pt_alloc(cycle);
  ist_mem_write(leaf_table + ((va >> 12) & 64'h1ff) * 8, pte_of(random_ppn(SZ_4K), LEAF_RWX), cycle);
  ist_mem_write(ist_pt_slot(root_a, 3, va, 1, cycle), pte_of(leaf_table >> 12, PTE_V), cycle);
  ist_model_translate(c, va, ACC_LOAD, PRIV_S, satp_a, core_cfg[c].status, cycle + 4, new_result);
  require(!old_result.fault && !new_result.fault && old_result.pa >> 12 != new_result.pa >> 12, $sformatf(
          "%s: the mapping changes (old pa %h, new pa %h)", what, old_result.pa, new_result.pa), "r6_mapping_changed");
  if (broadcast) vmid_command_wait(0, 1'b0, 0, 1'b1, asid, 1'b0, 0);
  else local_fence(c, make_fence(FI_SFENCE_VMA, 1'b0, 0, 1'b1, asid), what);
  error_count(ARR_WC_S1, fenced_count);

  // The neighbour, then ASID A
  asid_wc_neighbour(c, root_b, neighbour, va, old_result.pa, {what, ", after the fence"});
  rsp_log[c].delete();
  for (int i = 0; i < 3; i++) begin
    r = make_req(c, va + 16 + 8 * i, i == 0 ? ACC_LOAD : i == 1 ? ACC_STORE : ACC_FETCH, PRIV_S, core_cfg[c].status);
    r.satp = satp_a;
    directed_req[c].push_back(r);
  end
  settle();
  expect_new(c, new_result.pa, old_result.pa, 3, what);
  expect_no_error_since(ARR_WC_S1, fenced_count, what);
endtask

// The giant array and the DTLB bit by bit, on 1 GiB pages, then the ASID bits of the
// first-stage walk cache
task automatic test_r6_asid_flip();
  int              c;
  bit [15:0]       asid;
  longint unsigned root_a;
  longint unsigned root_b;
  longint unsigned anchor_va;
  setup_tables();
  raise_cycle_limit(4000000);
  start_block();
  c = random_range(NUM_CORES - 1);
  asid = flip_asid();
  root_a = ist_pt_alloc(cycle);
  root_b = ist_pt_alloc(cycle);
  core_cfg[c].log_responses = 1'b1;
  reg_write(REG_RAS_CLEAR, 32'h037f_7f7f);
  for (int b = 0; b < GIANT_CODEWORD_BITS; b++) asid_flip_step(c, root_a, root_b, asid, b);
  phase_ends(ARR_GIANT, 2 * GIANT_CODEWORD_BITS, $sformatf("core %0d, ASID %0d", c, asid));

  anchor_va = pick_va(3, SZ_4K);
  for (int b = WC_S1_ASID_LSB; b < WC_S1_ASID_LSB + ASID_BITS; b++)
    asid_wc_step(c, root_a, root_b, asid, b, anchor_va);
  phase_end(ARR_WC_S1, 2 * ASID_BITS, $sformatf("core %0d, ASID %0d", c, asid));
endtask

endclass
