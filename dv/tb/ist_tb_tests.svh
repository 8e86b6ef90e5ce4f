// Test program of ist_tb_top: helpers, the tests and the test selection

typedef struct {
  longint unsigned va;
  longint unsigned span;
  ist_size_e       size;
  int              levels;
  longint unsigned root;
  longint unsigned slot;
  longint unsigned pte;
} page_t;

localparam int SV39 = 8;
localparam int SV48 = 9;
localparam logic [7:0] ST_SUM = 8'h80;
localparam logic [7:0] ST_MXR = 8'h40;
localparam logic [7:0] ST_PBMTE = 8'h08;

// Register offsets
localparam int unsigned REG_ID = 'h000;
localparam int unsigned REG_BUILD = 'h004;
localparam int unsigned REG_CTRL = 'h008;
localparam int unsigned REG_FENCE_COUNT = 'h00c;
localparam int unsigned REG_IRQ_STATUS = 'h010;
localparam int unsigned REG_IRQ_ENABLE = 'h014;
localparam int unsigned REG_WD_LIMIT = 'h020;
localparam int unsigned REG_WD_STATUS = 'h024;
localparam int unsigned REG_RAS_CLEAR = 'h028;
localparam int unsigned REG_LOG_STATUS = 'h030;
localparam int unsigned REG_LOG_LOCATION = 'h034;
localparam int unsigned REG_LOG_SYNDROME = 'h038;
localparam int unsigned REG_INJ_CTRL = 'h040;
localparam int unsigned REG_INJ_BITS = 'h044;
localparam int unsigned REG_INJ_PENDING = 'h048;
localparam int unsigned REG_THRESHOLD = 'h080;
localparam int unsigned REG_ERR_COUNT = 'h0a0;
localparam int unsigned REG_INJ_COUNT = 'h0c0;

page_t page_list[$];
bit va_used[longint unsigned];
longint unsigned root39;
longint unsigned root48;
int unsigned figures_failed;

// Whole-test cycle limit, which a long test may raise when no +max_cycles is given
longint unsigned cycle_limit = 400000;
bit cycle_limit_fixed = 1'b0;

function automatic void raise_cycle_limit(longint unsigned limit);
  if (!cycle_limit_fixed && limit > cycle_limit) cycle_limit = limit;
endfunction

// Where each core's cycles went: request accepted, refused while a fence blocks the
// core, refused for another reason, or no request offered
longint unsigned cycles_accepted[NUM_CORES] = '{default: 0};
longint unsigned cycles_fence_blocked[NUM_CORES] = '{default: 0};
longint unsigned cycles_refused[NUM_CORES] = '{default: 0};
longint unsigned cycles_idle[NUM_CORES] = '{default: 0};

always @(posedge clk) begin
  if (rst_n) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_req_valid[c] && core_req_ready[c]) cycles_accepted[c]++;
`ifndef IST_NETLIST
      else if (core_req_valid[c] && u_dut.u_shoot.busy_r[c]) cycles_fence_blocked[c]++;
`endif
      else if (core_req_valid[c]) cycles_refused[c]++;
      else cycles_idle[c]++;
    end
  end
end

// Fence sequencer occupancy, local and broadcast, by the slice operation that the
// operands call for: one address, a read-and-write sweep, or a blind clear
localparam int SEQ_ADDR = 0;
localparam int SEQ_SWEEP = 1;
localparam int SEQ_BLIND = 2;
longint unsigned seq_busy[2][3] = '{default: 0};
int unsigned seq_ops[2][3] = '{default: 0};
longint unsigned seq_started_at = 0;

`ifndef IST_NETLIST
always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.u_shoot.seq_start) seq_started_at = cycle;
    if (u_dut.u_shoot.seq_finish) begin
      ist_fence_op_t op;
      int            form;
      op = u_dut.u_shoot.op_r;
      form = op.has_addr && op.kind == FK_VMA ? SEQ_ADDR : !op.has_addr && !op.has_asid ? SEQ_BLIND : SEQ_SWEEP;
      seq_busy[op.broadcast][form] += cycle - seq_started_at + 1;
      seq_ops[op.broadcast][form]++;
    end
  end
end
`endif

// The helpers and tests are methods of classes, because Verilator inlines every module
// task into its caller and would compile each test as one huge function. Each test
// file's class extends the one included before it, so a test calls any earlier helper
// without a prefix. The classes hold no data but the random stream of their draws, and
// the test selection calls the tests through one object of the last class. A test that
// forks threads which draw gives each thread an object of its own stream.
class ist_tb_tests;

int stream = STREAM_TEST;

// Random draws
function automatic int unsigned random32();
  return draw(stream);
endfunction

function automatic int unsigned random_range(int unsigned max, int unsigned min = 0);
  return draw_range(stream, max, min);
endfunction

// Basic steps

task automatic tick(int unsigned n);
  repeat (n) @(posedge clk);
endtask

function automatic longint unsigned rand64();
  return {random32(), random32()};
endfunction

function automatic longint unsigned canonical(longint unsigned va, int levels);
  int              sign;
  longint unsigned low_mask;
  sign = 12 + 9 * levels - 1;
  low_mask = (64'd1 << (sign + 1)) - 1;
  if (va[sign]) return va | ~low_mask;
  return va & low_mask;
endfunction

function automatic bit any_init();
  for (int c = 0; c < NUM_CORES; c++) if (core_init[c] !== 1'b0) return 1'b1;
  return 1'b0;
endfunction

task automatic wait_init();
  int unsigned n;
  n = 0;
  while (any_init() && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (any_init()) tb_error("initialization did not end within 5000 cycles", "init_timeout");
endtask

task automatic reset_block(int unsigned cycles);
  rst_n <= 1'b0;
  tick(cycles);
  rst_n <= 1'b1;
  ist_model_block_reset(cycle);
  @(posedge clk);
endtask

// Plusargs that override a test's memory and traffic settings, to narrow down a failure
function automatic void apply_overrides();
  int value;
  if ($value$plusargs("axi_ready=%d", value)) u_axi.ready_pct = value;
  if ($value$plusargs("axi_delay=%d", value)) u_axi.extra_delay_max = value;
  if ($value$plusargs("fence_rate=%d", value)) for (int c = 0; c < NUM_CORES; c++) core_cfg[c].fence_rate = value;
  if ($value$plusargs("fence_mix=%d", value)) for (int c = 0; c < NUM_CORES; c++) core_cfg[c].fence_mix = value;
  if ($value$plusargs("cores=%d", value))
    for (int c = value; c < NUM_CORES; c++) begin
      pages[c].delete();
      page_span[c].delete();
      guest_pieces[c].delete();
      guest_gpas[c].delete();
      core_cfg[c].fence_rate = 0;
    end
  if ($value$plusargs("virt_pct=%d", value)) for (int c = 0; c < NUM_CORES; c++) core_cfg[c].virt_pct = value;
endfunction

task automatic start_block();
  apply_overrides();
  reset_block(20);
  wait_init();
endtask

function automatic bit all_idle();
  for (int c = 0; c < NUM_CORES; c++) begin
    if (outstanding[c] != 0 || fences_pending[c] != 0 || directed_req[c].size() != 0) return 1'b0;
    if (core_req_valid[c]) return 1'b0;
  end
  if (u_iommu.in_flight() != 0) return 1'b0;
  return 1'b1;
endfunction

// IOMMU commands beside the random traffic, checked once they have all completed
function automatic void iommu_random(bit on);
  u_iommu.random_on = on;
  if (!on) begin
    $display("IOMMU commands %0d, completed %0d, errors %0d", u_iommu.random_sent, u_iommu.completed_total,
             u_iommu.error_total);
    require(u_iommu.random_sent > 0, "IOMMU commands beside the traffic", "iommu_random_sent");
  end
endfunction

task automatic traffic(bit on);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c].traffic = on && pages[c].size() > 0;
    if (!on) core_cfg[c].fence_rate = 0;
  end
endtask

task automatic print_core_stats();
  for (int c = 0; c < NUM_CORES; c++) begin
    $write("core %0d: %0d answers, %0d hits, latency mean %0d max %0d, ", c, core_stats[c].responses,
           core_stats[c].hits, core_stats[c].responses ? core_stats[c].latency_sum / core_stats[c].responses : 0,
           core_stats[c].latency_max);
    $write("%0d fences (latency mean %0d max %0d), ", core_stats[c].fences_done,
           core_stats[c].fences_done ? core_stats[c].fence_latency_sum / core_stats[c].fences_done : 0,
           core_stats[c].fence_latency_max);
    $display("cycles accepting %0d, fence-blocked %0d, refused %0d, idle %0d", cycles_accepted[c],
             cycles_fence_blocked[c], cycles_refused[c], cycles_idle[c]);
  end
endtask

task automatic print_sequencer_stats();
  longint unsigned busy;
  busy = 0;
  for (int b = 0; b < 2; b++) begin
    for (int f = 0; f < 3; f++) begin
      busy += seq_busy[b][f];
      $display("sequencer: %s %s operations %0d, mean %0d cycles", b ? "broadcast" : "local",
               f == SEQ_ADDR ? "address" : f == SEQ_SWEEP ? "sweep" : "blind", seq_ops[b][f],
               seq_ops[b][f] ? seq_busy[b][f] / seq_ops[b][f] : 0);
    end
  end
  $display("sequencer: busy %0d of %0d cycles", busy, cycle);
endtask

// State of the fence sequencer, the walk pool and the miss queues, printed when a test hangs
`define IST_DUMP_PORT(C) \
  for (int i = 0; i < ist_cfg_pkg::MISSQ_ENTRIES; i++) \
  if (u_dut.g_port[C].u_port.u_missq.valid_r[i]) \
    $display("  port %0d mq %0d: tag %0d va %h issued %0d drop %0d no_fill %0d force %0d", C, i, \
             u_dut.g_port[C].u_port.u_missq.tag_r[i], u_dut.g_port[C].u_port.u_missq.va_r[i], \
             u_dut.g_port[C].u_port.u_missq.issued_r[i], u_dut.g_port[C].u_port.u_missq.marked[i], \
             u_dut.g_port[C].u_port.u_missq.no_fill_r[i], u_dut.g_port[C].u_port.u_missq.force_r[i]);
`define IST_DUMP_SLICE(S) \
  $display("  slice %0d: fence hold %0d active %0d idx %0d fill state %0d", S, \
           u_dut.g_slice[S].u_slice.u_fence.fence_hold_r, u_dut.g_slice[S].u_slice.u_fence.fence_active_r, \
           u_dut.g_slice[S].u_slice.u_fence.fence_idx_r, u_dut.g_slice[S].u_slice.fill_state_r);

task automatic dump_stuck();
`ifdef IST_NETLIST
  $display("design state is not visible in a netlist");
`else
  $display("shoot: state %0d op %p seen walk %0d wc %0d giant %0d slices %b ports %b", u_dut.u_shoot.state_r,
           u_dut.u_shoot.op_r, u_dut.u_shoot.walk_seen_r, u_dut.u_shoot.wc_seen_r, u_dut.u_shoot.giant_seen_r,
           u_dut.u_shoot.slice_seen_r, u_dut.u_shoot.port_seen_r);
  $display("shoot: %0d local fences done, broadcast issued %0d completed %0d", u_dut.u_shoot.fences_done_r,
           u_dut.u_shoot.issued_r, u_dut.u_shoot.completed_r);
  $display("shoot: core busy %b queue valid %b ir wait %b", u_dut.u_shoot.busy_r, u_dut.u_shoot.queue_valid,
           u_dut.u_shoot.ir_wait_r);
  $display("walker: fence busy %0d wait %0d, fill valid %0d shown %0d walk %0d, fill wait %b, router fill idle %0d",
           u_dut.u_walker.u_step.fence_busy_r, u_dut.u_walker.u_step.fence_wait_r, u_dut.u_walker.u_step.fill_valid_r,
           u_dut.u_walker.u_step.fill_shown_r, u_dut.u_walker.u_step.fill_walk_r, u_dut.u_walker.u_step.fill_wait_r,
           u_dut.fill_idle);
  for (int w = 0; w < ist_cfg_pkg::NUM_WALKERS; w++)
  if (u_dut.u_walker.u_step.walk_r[w].state != 0)
    $display("  walk %0d: state %0d marked %0d no_fill %0d decided %0d outcome %0d stage %0d vpn %h core %0d",
             w, u_dut.u_walker.u_step.walk_r[w].state, u_dut.u_walker.u_step.walk_r[w].marked,
             u_dut.u_walker.u_step.walk_r[w].no_fill, u_dut.u_walker.u_step.walk_r[w].decided,
             u_dut.u_walker.u_step.walk_r[w].outcome, u_dut.u_walker.u_step.walk_r[w].key.stage,
             u_dut.u_walker.u_step.walk_r[w].key.vpn, u_dut.u_walker.u_step.walk_r[w].key.core);
  for (int k = 0; k < NUM_CORES * ist_cfg_pkg::MISSQ_ENTRIES; k++)
  if (u_dut.u_walker.u_req.slot_state_r[k] != 0)
    $display("  slot %0d (port %0d mq %0d): state %0d walk %0d", k, k / ist_cfg_pkg::MISSQ_ENTRIES, k % ist_cfg_pkg::MISSQ_ENTRIES,
             u_dut.u_walker.u_req.slot_state_r[k], u_dut.u_walker.u_req.slot_walk_r[k]);
  `IST_DUMP_PORT(0)
  `IST_DUMP_PORT(1)
  `IST_DUMP_PORT(2)
  `IST_DUMP_PORT(3)
  `IST_DUMP_PORT(4)
  `IST_DUMP_PORT(5)
  `IST_DUMP_PORT(6)
  `IST_DUMP_PORT(7)
  `IST_DUMP_SLICE(0)
  `IST_DUMP_SLICE(1)
  `IST_DUMP_SLICE(2)
  `IST_DUMP_SLICE(3)
  `IST_DUMP_SLICE(4)
  `IST_DUMP_SLICE(5)
  `IST_DUMP_SLICE(6)
  `IST_DUMP_SLICE(7)
`endif
endtask

`undef IST_DUMP_PORT
`undef IST_DUMP_SLICE

task automatic drain(int unsigned limit = 40000);
  int unsigned n;
  traffic(1'b0);
  n = 0;
  while (!all_idle() && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (!all_idle()) begin
    tb_error($sformatf("requests or fences still outstanding after %0d cycles", limit), "drain_timeout");
    dump_stuck();
  end
  tick(4);
endtask

// Registers

task automatic reg_write(int unsigned addr, logic [31:0] data);
  bit err;
  u_apb.write(addr, data, err);
  if (err) tb_error($sformatf("APB write to %h raised pslverr", addr), "apb_write_error");
endtask

task automatic reg_read(int unsigned addr, output logic [31:0] data);
  bit err;
  u_apb.read(addr, data, err);
  if (err) tb_error($sformatf("APB read of %h raised pslverr", addr), "apb_read_error");
endtask

task automatic reg_expect(int unsigned addr, logic [31:0] mask, logic [31:0] value, string what, string tag);
  logic [31:0] data;
  reg_read(addr, data);
  checked++;
  if ((data & mask) !== (value & mask))
    tb_error($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask), tag);
endtask

// Cores, PMP and page tables

function automatic void core_defaults();
  for (int c = 0; c < NUM_CORES; c++) begin
    core_cfg[c] = '{default: 0};
    core_cfg[c].rate = 50;
    core_cfg[c].access_mix = MIX_LOAD | MIX_STORE | MIX_FETCH;
    core_cfg[c].status = ST_PBMTE;
    core_cfg[c].reissue = 1'b1;
    pages[c].delete();
    page_span[c].delete();
    for (int i = 0; i < 16; i++) begin
      pmp_cfg[c][i]  = 8'h0;
      pmp_addr[c][i] = 0;
    end
  end
endfunction

// Entry 0 as NAPOT over all of memory with R, W and X. Before reset the block gets
// it through the resynchronization, afterwards as a CSR write.
function automatic void pmp_set(int c, int index, logic [7:0] cfg, longint unsigned addr, bit send);
  pmp_cfg[c][index]  = cfg;
  pmp_addr[c][index] = addr & ((64'd1 << 54) - 1);
  if (send) pmp_write_queue[c].push_back(index);
  else ist_model_pmp_write(c, index, int'(cfg), pmp_addr[c][index], cycle);
endfunction

function automatic void pmp_allow_all(int c, bit send);
  pmp_set(c, 0, 8'h1f, (64'd1 << 54) - 1, send);
endfunction

function automatic bit va_free(longint unsigned va, longint unsigned span);
  for (longint unsigned off = 0; off < span && off < 64'h10000; off += 4096)
  if (va_used.exists((va + off) >> 12)) return 1'b0;
  return 1'b1;
endfunction

function automatic longint unsigned pick_va(int levels, ist_size_e size);
  for (int tries = 0; tries < 100000; tries++) begin
    longint unsigned vpn3;
    longint unsigned vpn2;
    longint unsigned vpn1;
    longint unsigned vpn0;
    longint unsigned va;
    longint unsigned span;
    vpn3 = (levels == 4 && random_range(1) == 1) ? 511 : 0;
    vpn1 = random_range(511);
    vpn0 = random_range(511);
    span = 4096;
    case (size)
      SZ_2M: begin
        vpn2 = random_range(127, 64);
        vpn0 = 0;
        span = 64'h20_0000;
      end
      SZ_1G: begin
        vpn2 = random_range(255, 128);
        vpn1 = 0;
        vpn0 = 0;
        span = 64'h4000_0000;
      end
      SZ_512G: begin
        vpn3 = random_range(255, 1);
        vpn2 = 0;
        vpn1 = 0;
        vpn0 = 0;
        span = 64'h80_0000_0000;
      end
      default: begin
        vpn2 = random_range(1) == 1 ? random_range(63, 1) : random_range(511, 448);
        if (size == SZ_64K) begin
          vpn0 = vpn0 & ~64'hf;
          span = 64'h1_0000;
        end
      end
    endcase
    va = canonical((vpn3 << 39) | (vpn2 << 30) | (vpn1 << 21) | (vpn0 << 12), levels);
    if (va_free(va, span)) begin
      for (longint unsigned off = 0; off < span && off < 64'h10000; off += 4096) va_used[(va+off)>>12] = 1'b1;
      return va;
    end
  end
  tb_error("no free virtual address left", "va_exhausted");
  return 0;
endfunction

function automatic int level_of(ist_size_e size);
  case (size)
    SZ_2M:   return 1;
    SZ_1G:   return 2;
    SZ_512G: return 3;
    default: return 0;
  endcase
endfunction

function automatic longint unsigned span_of(ist_size_e size);
  case (size)
    SZ_64K:  return 64'h1_0000;
    SZ_2M:   return 64'h20_0000;
    SZ_1G:   return 64'h4000_0000;
    SZ_512G: return 64'h80_0000_0000;
    default: return 64'h1000;
  endcase
endfunction

function automatic longint unsigned random_ppn(ist_size_e size);
  longint unsigned ppn;
  ppn = rand64() & ((64'd1 << 40) - 1);
  case (size)
    SZ_64K:  ppn = (ppn & ~64'hf) | 64'h8;
    SZ_2M:   ppn = ppn & ~64'h1ff;
    SZ_1G:   ppn = ppn & ~64'h3ffff;
    SZ_512G: ppn = ppn & ~64'h7ff_ffff;
    default: ;
  endcase
  return ppn;
endfunction

// Leaf of a page at va. A NAPOT page writes all sixteen PTEs alike.
function automatic page_t map_at(longint unsigned root, int levels, longint unsigned va, ist_size_e size,
                                 longint unsigned flags, int pbmt);
  page_t p;
  p.va = va;
  p.span = span_of(size);
  p.size = size;
  p.levels = levels;
  p.root = root;
  p.pte = pte_of(random_ppn(size), flags) | (longint'(pbmt) << 61) | (size == SZ_64K ? PTE_N : 0);
  if (size == SZ_64K) begin
    for (int j = 15; j >= 0; j--) p.slot = ist_pt_map(root, levels, va + 64'(j) * 4096, 0, p.pte, cycle);
  end else begin
    p.slot = ist_pt_map(root, levels, va, level_of(size), p.pte, cycle);
  end
  page_list.push_back(p);
  return p;
endfunction

function automatic page_t map_page(longint unsigned root, int levels, ist_size_e size, longint unsigned flags,
                                   int pbmt);
  return map_at(root, levels, pick_va(levels, size), size, flags, pbmt);
endfunction

// Rewrite a leaf, all sixteen PTEs of a NAPOT page
function automatic void rewrite_leaf(page_t p, longint unsigned pte);
  if (p.size == SZ_64K) begin
    for (int j = 0; j < 16; j++)
    ist_mem_write(ist_pt_slot(p.root, p.levels, p.va + 64'(j) * 4096, 0, cycle), pte, cycle);
  end else begin
    ist_mem_write(p.slot, pte, cycle);
  end
endfunction

function automatic void give_page(int c, page_t p);
  pages[c].push_back(p.va);
  page_span[c].push_back(p.span);
endfunction

function automatic void shuffle_pages(int c);
  for (int i = pages[c].size() - 1; i > 0; i--) begin
    int              j;
    longint unsigned t;
    j = random_range(i);
    t = pages[c][i];
    pages[c][i] = pages[c][j];
    pages[c][j] = t;
    t = page_span[c][i];
    page_span[c][i] = page_span[c][j];
    page_span[c][j] = t;
  end
endfunction

function automatic longint unsigned random_flags(bit always_ok);
  longint unsigned f;
  f = PTE_V | PTE_R | PTE_A;
  if (always_ok) return LEAF_RWX | (random_range(3) == 0 ? PTE_G : 0);
  if (random_range(3) != 0) f |= PTE_W;
  if (random_range(1) == 1) f |= PTE_X;
  if (random_range(3) != 0) f |= PTE_D;
  if (random_range(3) == 0) f |= PTE_U;
  if (random_range(3) == 0) f |= PTE_G;
  if (random_range(15) == 0) f &= ~PTE_A;
  if (random_range(15) == 0) f &= ~PTE_V;
  return f;
endfunction

function automatic ist_core_req_t make_req(int c, longint unsigned va, ist_access_e access, ist_priv_e priv,
                                           logic [7:0] status);
  ist_core_req_t r;
  r = '0;
  r.va = va;
  r.access = access;
  r.priv = priv;
  r.satp = core_cfg[c].satp;
  r.status = status;
  return r;
endfunction

function automatic void push_req(int c, longint unsigned va, ist_access_e access);
  directed_req[c].push_back(make_req(c, va, access, PRIV_S, core_cfg[c].status));
endfunction

function automatic ist_core_fence_t make_fence(ist_fence_insn_e insn, bit has_addr, longint unsigned addr, bit has_asid,
                                               int asid);
  ist_core_fence_t f;
  f = '0;
  f.insn = insn;
  f.has_addr = has_addr;
  f.addr = addr;
  f.has_asid = has_asid;
  f.asid = 16'(asid);
  return f;
endfunction

task automatic fence_all_cores();
  for (int c = 0; c < NUM_CORES; c++) directed_fence[c].push_back(make_fence(FI_SFENCE_VMA, 0, 0, 0, 0));
  drain();
endtask

// Totals over the cores
function automatic int unsigned total_responses();
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) n += core_stats[c].responses;
  return n;
endfunction

function automatic int unsigned total_outstanding();
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) n += outstanding[c];
  return n;
endfunction

function automatic int unsigned total_cause(int cause);
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) n += core_stats[c].causes[cause];
  return n;
endfunction

function automatic int unsigned total_size(ist_size_e size);
  int unsigned n;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) n += core_stats[c].sizes[size];
  return n;
endfunction

function automatic void require(bit condition, string what, string tag);
  checked++;
  if (!condition) tb_error($sformatf("coverage: %s", what), tag);
endfunction

function automatic void figure(string name, real value, real target, bit at_least, string unit);
  bit ok;
  ok = at_least ? value >= target : value <= target;
  $display("FIGURE %s = %0.2f %s (target %s %0.2f) measured by make test: %s", name, value, unit,
           at_least ? ">=" : "<=", target, ok ? "met" : "MISSED");
  checked++;
  if (!ok) begin
    figures_failed++;
    tb_error($sformatf("%s missed its target", name), name);
  end
endfunction

function automatic void report_figure(string name, real value, string unit);
  $display("FIGURE %s = %0.2f %s (reported, no target) measured by make test", name, value, unit);
endfunction

// Common setup: one Sv39 and one Sv48 table, every core allowed by PMP

task automatic setup_tables();
  root39 = ist_pt_alloc(0);
  root48 = ist_pt_alloc(0);
  for (int c = 0; c < NUM_CORES; c++) begin
    pmp_allow_all(c, 1'b0);
    core_cfg[c].satp = c < 4 ? satp_of(SV39, 1, root39) : satp_of(SV48, 2, root48);
  end
endtask

endclass

`include "ist_tb_tests_basic.svh"
`include "ist_tb_tests_stress.svh"
`include "ist_tb_tests_ras.svh"
`include "ist_tb_tests_fence.svh"
`include "ist_tb_tests_bcast.svh"
`include "ist_tb_tests_full.svh"
`include "ist_tb_tests_campaign.svh"
`include "ist_tb_tests_review.svh"
`include "ist_tb_tests_stuck.svh"
`include "ist_tb_tests_errors.svh"
`include "ist_tb_tests_svadu.svh"
`include "ist_tb_tests_vmid.svh"
`include "ist_tb_tests_open.svh"
`include "ist_tb_tests_r6.svh"
`include "ist_tb_tests_answer.svh"
`include "ist_tb_tests_cover.svh"
`include "ist_tb_tests_corner.svh"
`include "ist_tb_tests_stream.svh"
`include "ist_tb_tests_iommu.svh"
`include "ist_tb_tests_directed.svh"

// Every test, for the test selection
class ist_tb_program extends ist_tb_tests_directed;
endclass

ist_tb_program test_program = new;

// Test selection, one initial block for each test

bit test_go = 1'b0;
bit test_known = 1'b0;

// Logged answers and fences for the L1 event trace
function automatic void print_l1_trace_log();
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (pages[c][k]) $display("PAGET %0d %0d %0h %0h", c, k, pages[c][k], page_span[c][k]);
    foreach (rsp_log[c][i]) begin
      rsp_log_t e;
      e = rsp_log[c][i];
      $display("RSPT %0d %0d %0h %0d %0d %0d %0h %0h %0h %0h %0d %0d %0d %0d %0d %0h", c, i, e.req.va, e.req.access,
               e.req.priv, e.req.virt, e.req.satp, e.req.vsatp, e.req.hgatp, e.req.status, e.accept, e.answer,
               e.rsp.fault, e.rsp.cause, e.rsp.size, e.rsp.pa);
    end
  end
  foreach (fence_records[f])
  $display("FENT %0d %0d %0d %0d %0d %0h %0d %0h %0d %0h", fence_records[f].core, fence_records[f].fence.insn,
           fence_records[f].accepted, fence_records[f].done, fence_records[f].fence.has_addr,
           fence_records[f].fence.addr, fence_records[f].fence.has_asid, fence_records[f].fence.asid,
           fence_records[f].fence.has_vmid, fence_records[f].fence.vmid);
endfunction

// Same seed, same traffic: this line must match between runs and builds
function automatic void print_trace_checksum();
  $display("trace checksum %08h over %0d requests, fences and IOMMU requests", trace_checksum(), trace_total());
endfunction

task automatic end_test();
  int unsigned total;
  if ($test$plusargs("l1_trace")) print_l1_trace_log();
  total = test_program.total_responses();
  $display("responses %0d, checks %0d, AXI reads %0d, APB transfers %0d", total, checked, u_axi.reads, u_apb.transfers);
  print_trace_checksum();
  if (checked == 0) tb_error("the test checked nothing", "checked_nothing");
  if (errors == 0) $display("RESULT %s seed %0d PASS", test_name, seed);
  else $display("RESULT %s seed %0d FAIL (%0d errors)", test_name, seed, errors);
  $finish;
endtask

initial begin
  string name;
  int unsigned limit;
  rst_n = 1'b0;
  errors = 0;
  allow_watchdog = 1'b0;
  checked = 0;
  figures_failed = 0;
  if (!$value$plusargs("test=%s", name)) name = "smoke";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if ($value$plusargs("error_limit=%d", limit)) error_limit = limit;
  test_name = name;
  void'($urandom(seed));
  ist_model_clear();
  test_program.core_defaults();
  $display("TEST %s seed %0d", name, seed);
  test_go = 1'b1;
  #1;
  if (!test_known) begin
    tb_error($sformatf("unknown test %s", name), "unknown_test");
    end_test();
  end
end

`define IST_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      test_program.CALL; \
      end_test(); \
    end \
  end

`IST_TEST("smoke", test_smoke())
`IST_TEST("sizes", test_sizes())
`IST_TEST("faults", test_faults())
`IST_TEST("access_faults", test_access_faults())
`IST_TEST("merge", test_merge())
`IST_TEST("hit_under_miss", test_hit_under_miss())
`IST_TEST("ctx_many", test_ctx_many())
`IST_TEST("l1_evict", test_l1_evict())
`IST_TEST("dtlb_capacity", test_dtlb_capacity())
`IST_TEST("slice_evict", test_slice_evict())
`IST_TEST("hart_local", test_hart_local())
`IST_TEST("global_mode", test_global_mode())
`IST_TEST("global_switch", test_global_switch())
`IST_TEST("global_switch_traffic", test_global_switch_traffic())
`IST_TEST("global_clear", test_global_clear())
`IST_TEST("random", test_random(0))
`IST_TEST("fence_race", test_random(1))
`IST_TEST("random_fast", test_random_fast())
`IST_TEST("fence_stale", test_fence_stale())
`IST_TEST("fence_storm", test_fence_storm())
`IST_TEST("bcast_latency_addr", test_bcast_latency(0))
`IST_TEST("bcast_latency_all", test_bcast_latency(1))
`IST_TEST("bcast_queue_full", test_bcast_queue_full())
`IST_TEST("bcast_random", test_bcast_random())
`IST_TEST("reset_traffic", test_reset_traffic())
`IST_TEST("reset_fences", test_reset_fences())
`IST_TEST("regs", test_regs())
`IST_TEST("watchdog", test_watchdog())
`IST_TEST("inject", test_inject())
`IST_TEST("inject_random", test_inject_random())
`IST_TEST("inject_l1", test_inject_l1())
`IST_TEST("campaign", test_campaign())
`IST_TEST("campaign_fence", test_campaign_fence())
`IST_TEST("perf_latency", test_perf_latency())
`IST_TEST("perf_tput_4k", test_perf_tput(0))
`IST_TEST("perf_tput_mix", test_perf_tput(1))
`IST_TEST("two_stage_smoke", test_two_stage_smoke())
`IST_TEST("two_stage_sizes", test_two_stage_sizes())
`IST_TEST("guest_faults", test_guest_faults())
`IST_TEST("two_stage_random", test_two_stage_random())
`IST_TEST("r1_merge", test_r1_merge())
`IST_TEST("split_superpage", test_split_superpage())
`IST_TEST("fence_stream_unrelated", test_fence_stream(0))
`IST_TEST("fence_stream_covering", test_fence_stream(1))
`IST_TEST("stuck_bit_retire", test_stuck_bit_retire())
`IST_TEST("napot_fence_every_region", test_napot_fence_every_region())
`IST_TEST("bcast_during_gstage_read", test_bcast_during_gstage_read())
`IST_TEST("bcast_irq_reset", test_bcast_irq_reset())
`IST_TEST("svadu_two_stage_random", test_svadu_two_stage_random())
`IST_TEST("svadu_r2_gstage_wp", test_svadu_r2_gstage_wp())
`IST_TEST("svadu_r2_d_both", test_svadu_r2_d_both())
`IST_TEST("svadu_merged_load_store", test_svadu_merged_load_store())
`IST_TEST("svadu_compare_fail", test_svadu_compare_fail())
`IST_TEST("svadu_atomic_slverr", test_svadu_atomic_error(RESP_SLVERR))
`IST_TEST("svadu_atomic_decerr", test_svadu_atomic_error(RESP_DECERR))
`IST_TEST("svadu_no_atomic_region", test_svadu_no_atomic_region())
`IST_TEST("svadu_off", test_svadu_off())
`IST_TEST("svadu_store_under_loads", test_svadu_store_under_loads())
`IST_TEST("no_aw_native", test_no_aw_native())
`IST_TEST("vmid_many", test_vmid_many())
`IST_TEST("vmid_late_fill", test_vmid_late_fill())
`IST_TEST("bcast_latency_gvma_addr", test_bcast_latency_nested(0))
`IST_TEST("bcast_latency_vvma_addr", test_bcast_latency_nested(1))
`IST_TEST("bcast_latency_vmid", test_bcast_latency_nested(2))
`IST_TEST("bcast_latency_nested", test_bcast_latency_nested(3))
`IST_TEST("local_fence_latency", test_local_fence_latency())
`IST_TEST("stuck_slice_word", test_stuck_slice_word())
`IST_TEST("stuck_giant_word", test_stuck_giant_word())
`IST_TEST("error_log", test_error_log())
`IST_TEST("ce_threshold", test_ce_threshold())
`IST_TEST("bus_error_levels", test_bus_error_levels())
`IST_TEST("watchdog_late", test_watchdog_late())
`IST_TEST("bcast_gvma_vs_leaf", test_bcast_gvma_vs_leaf())
`IST_TEST("mxr_table_page", test_mxr_table_page())
`IST_TEST("wc_ue_shared_s1", test_wc_ue_shared(ARR_WC_S1))
`IST_TEST("wc_ue_shared_g", test_wc_ue_shared(ARR_WC_G))
`IST_TEST("wc_ue_shared_gpa", test_wc_ue_shared(ARR_WC_GPA))
`IST_TEST("r6_vmid_flip", test_r6_vmid_flip())
`IST_TEST("r6_asid_flip", test_r6_asid_flip())
`IST_TEST("bcast_answer_kept", test_bcast_answer_kept())
`IST_TEST("bcast_answer_stream", test_bcast_answer_stream())
`IST_TEST("bcast_answer_spaced", test_bcast_answer_spaced())
`IST_TEST("stuck_walk_cache_word", test_stuck_walk_cache_word())
`IST_TEST("svadu_b_late", test_svadu_b_late())
`IST_TEST("svadu_b_late_random", test_svadu_two_stage_random(24))
`IST_TEST("apb_first_cycle", test_apb_first_cycle())
`IST_TEST("bcast_region_rule", test_bcast_region_rule())
`IST_TEST("bcast_stream_uncovered", test_bcast_stream_uncovered())
`IST_TEST("bcast_stream_walkers", test_bcast_stream_walkers())
`IST_TEST("bcast_stream_gvma_pages", test_bcast_stream_gvma_pages())
`IST_TEST("gvma_addr_cover", test_gvma_addr_cover())
`IST_TEST("bcast_latency_forms", test_bcast_latency_forms())
`IST_TEST("iommu_forms", test_iommu_forms())
`IST_TEST("iommu_queue", test_iommu_queue())
`IST_TEST("iommu_reset", test_iommu_reset())
`IST_TEST("iommu_latency", test_iommu_latency())
`IST_TEST("iommu_stream", test_iommu_stream())
`IST_TEST("iommu_race", test_iommu_race())
`IST_TEST("iommu_nested", test_iommu_nested())
`IST_TEST("g_only_wide_va", test_g_only_wide_va())
`IST_TEST("native_guest_form_latency", test_native_guest_form_latency())
`IST_TEST("global_pbmte", test_global_pbmte())
`IST_TEST("merged_load_failed_update", test_merged_load_failed_update())
`IST_TEST("load_in_store_stream", test_load_in_store_stream())
`IST_TEST("park_local_fence", test_park_local_fence())

`undef IST_TEST

// Whole-test watchdog
initial begin
  longint unsigned limit;
  if ($value$plusargs("max_cycles=%d", limit)) begin
    cycle_limit = limit;
    cycle_limit_fixed = 1'b1;
  end
  wait (cycle >= cycle_limit);
  tb_error($sformatf("test did not finish within %0d cycles", cycle_limit), "test_watchdog");
  print_trace_checksum();
  $display("RESULT %s seed %0d FAIL (%0d errors)", test_name, seed, errors);
  $finish;
end
