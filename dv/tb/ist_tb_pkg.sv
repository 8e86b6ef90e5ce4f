// Testbench shared declarations: DPI imports, counters and constants
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package ist_tb_pkg;

  // Reference model and memory image
  import "DPI-C" function void ist_model_clear();
  import "DPI-C" function void ist_mem_write(
    longint unsigned addr,
    longint unsigned data,
    longint unsigned time_now
  );
  import "DPI-C" function void ist_mem_set_err(
    longint unsigned addr,
    int resp,
    longint unsigned time_now
  );
  import "DPI-C" function int ist_mem_read(
    longint unsigned addr,
    output longint unsigned data
  );
  import "DPI-C" function longint unsigned ist_mem_peek(longint unsigned addr);
  import "DPI-C" function void ist_model_pmp_write(
    int core,
    int index,
    int cfg,
    longint unsigned addr,
    longint unsigned time_now
  );
  import "DPI-C" function void ist_model_fence_done(
    int core,
    int insn,
    int has_addr,
    longint unsigned addr,
    int has_asid,
    int asid,
    longint unsigned time_now
  );
  import "DPI-C" function void ist_model_broadcast_done(
    int has_addr,
    longint unsigned addr,
    int has_asid,
    int asid,
    longint unsigned time_now
  );
  import "DPI-C" function void ist_model_broadcast(
    int form,
    int has_addr,
    longint unsigned addr,
    int has_asid,
    int asid,
    longint unsigned issued,
    longint unsigned completed
  );
  import "DPI-C" function void ist_model_broadcast_vmid(
    int form,
    int has_addr,
    longint unsigned addr,
    int has_asid,
    int asid,
    int has_vmid,
    int vmid,
    longint unsigned issued,
    longint unsigned completed
  );
  import "DPI-C" function int ist_model_iommu_done(
    int form,
    int has_addr,
    longint unsigned addr,
    int has_asid,
    int asid,
    int has_vmid,
    int vmid,
    longint unsigned accepted,
    longint unsigned completed
  );
  import "DPI-C" function void ist_model_block_reset(longint unsigned time_now);
  import "DPI-C" function int ist_model_check(
    int core,
    longint unsigned va,
    int access,
    int priv,
    longint unsigned satp,
    int status,
    longint unsigned accept,
    longint unsigned resp,
    int fault,
    int cause,
    longint unsigned pa,
    int size,
    int pbmt
  );
  import "DPI-C" function string ist_model_message();
  import "DPI-C" function void ist_model_expect(
    int core,
    longint unsigned va,
    int access,
    int priv,
    longint unsigned satp,
    int status,
    longint unsigned time_now,
    output int fault,
    output int cause,
    output longint unsigned pa,
    output int size,
    output int pbmt
  );
  import "DPI-C" function void ist_pt_set_pool(
    longint unsigned base,
    longint unsigned limit
  );
  import "DPI-C" function longint unsigned ist_pt_alloc(longint unsigned time_now);
  import "DPI-C" function longint unsigned ist_pt_map(
    longint unsigned root,
    int levels,
    longint unsigned va,
    int leaf_level,
    longint unsigned pte,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_pt_slot(
    longint unsigned root,
    int levels,
    longint unsigned va,
    int level,
    longint unsigned time_now
  );

  // Two-stage translation in the model, and guest page tables
  import "DPI-C" function int ist_model_check_full(
    int core,
    longint unsigned va,
    int access,
    int priv,
    int virt,
    longint unsigned satp,
    longint unsigned vsatp,
    longint unsigned hgatp,
    int status,
    longint unsigned accept,
    longint unsigned resp,
    int fault,
    int cause,
    longint unsigned pa,
    int size,
    int pbmt,
    longint unsigned gpa,
    int implicit_access,
    int implicit_write
  );
  import "DPI-C" function void ist_model_expect_full(
    int core,
    longint unsigned va,
    int access,
    int priv,
    int virt,
    longint unsigned satp,
    longint unsigned vsatp,
    longint unsigned hgatp,
    int status,
    longint unsigned time_now,
    output int fault,
    output int cause,
    output longint unsigned pa,
    output int size,
    output int pbmt,
    output longint unsigned gpa,
    output int implicit_access,
    output int implicit_write
  );
  import "DPI-C" function void ist_model_fence_done_vmid(
    int core,
    int insn,
    int has_addr,
    longint unsigned addr,
    int has_asid,
    int asid,
    int has_vmid,
    int vmid,
    longint unsigned time_now
  );
  import "DPI-C" function void ist_model_set_svadu(int enable);
  import "DPI-C" function int ist_model_ad_count();
  import "DPI-C" function void ist_model_ad_fields(
    int index,
    output longint unsigned addr,
    output longint unsigned old_pte,
    output longint unsigned new_pte
  );
  import "DPI-C" function void ist_mem_set_atomic_err(
    longint unsigned addr,
    int resp
  );
  import "DPI-C" function int ist_mem_atomic_err(longint unsigned addr);
  import "DPI-C" function int ist_mem_held(
    longint unsigned addr,
    longint unsigned data,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_pt_alloc_root(
    int x4,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_gpt_slot(
    longint unsigned groot,
    int glevels,
    longint unsigned gpa,
    int level,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_gpt_map(
    longint unsigned groot,
    int glevels,
    longint unsigned gpa,
    int leaf_level,
    longint unsigned pte,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_gpa_to_hpa(
    longint unsigned groot,
    int glevels,
    longint unsigned gpa
  );
  import "DPI-C" function longint unsigned ist_guest_alloc(
    longint unsigned groot,
    int glevels,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_vpt_slot(
    longint unsigned vroot,
    int vlevels,
    longint unsigned groot,
    int glevels,
    longint unsigned va,
    int level,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_vpt_map(
    longint unsigned vroot,
    int vlevels,
    longint unsigned groot,
    int glevels,
    longint unsigned va,
    int leaf_level,
    longint unsigned pte,
    longint unsigned time_now
  );
  import "DPI-C" function longint unsigned ist_vpt_table_gpa(
    longint unsigned vroot,
    int vlevels,
    longint unsigned groot,
    int glevels,
    longint unsigned va,
    int level
  );

  // Bounds from the interface specification
  localparam int unsigned ANSWER_BOUND = 20000;
  int unsigned answer_bound = ANSWER_BOUND;
  localparam int unsigned MEM_LATENCY = 40;
  localparam int NUM_TAGS = 64;

  // PTE bits
  localparam longint unsigned PTE_V = 64'h1;
  localparam longint unsigned PTE_R = 64'h2;
  localparam longint unsigned PTE_W = 64'h4;
  localparam longint unsigned PTE_X = 64'h8;
  localparam longint unsigned PTE_U = 64'h10;
  localparam longint unsigned PTE_G = 64'h20;
  localparam longint unsigned PTE_A = 64'h40;
  localparam longint unsigned PTE_D = 64'h80;
  localparam longint unsigned PTE_N = 64'h8000_0000_0000_0000;
  localparam longint unsigned LEAF_RWX = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;


  // Per-core knobs, written by the tests and read by the core models every cycle
  typedef struct {
    bit              traffic;
    int              rate;           // percent of cycles that start a random request
    int              access_mix;     // MIX_ bits
    int              user_pct;       // percent of U-mode requests
    int              machine_pct;    // percent of M-mode requests
    longint unsigned satp;
    logic [7:0]      status;         // fixed status bits
    logic [7:0]      status_random;  // status bits drawn per request
    bit              cyclic;         // visit the pages in order, so the L1 always misses
    int              fence_rate;     // fences per 10,000 cycles
    int              fence_mix;      // one bit per ist_fence_insn_e
    bit              fence_storm;    // a blocking SFENCE.VMA queued whenever none waits
    bit              reissue;        // reissue abandoned requests after a reset
    bit              log_responses;
    int              virt_pct;       // percent of random requests with V=1, from guest_pieces
  } core_cfg_t;

  typedef struct {
    int unsigned     accepted;
    int unsigned     responses;
    int unsigned     hits;                 // answered two cycles after acceptance
    longint unsigned latency_sum;
    int unsigned     latency_max;
    int unsigned     faults;
    int unsigned     causes[32];
    int unsigned     sizes[8];
    int unsigned     fences_done;
    int unsigned     fence_kinds[8];
    int unsigned     reissued;
    int unsigned     first_cycle_accepts;
    int unsigned     watchdog_faults;
    longint unsigned fence_latency_sum;
    int unsigned     fence_latency_max;
  } core_stats_t;

  typedef struct {
    ist_pkg::ist_core_req_t req;
    ist_pkg::ist_core_rsp_t rsp;
    longint unsigned        accept;
    longint unsigned        answer;
  } rsp_log_t;

  // Every accepted fence with its done cycle (zero while outstanding)
  typedef struct {
    int                      core;
    ist_pkg::ist_core_fence_t fence;
    longint unsigned         accepted;
    longint unsigned         done;
  } fence_record_t;

  core_cfg_t core_cfg[8];
  core_stats_t core_stats[8];
  fence_record_t fence_records[$];
  longint unsigned pages[8][$];

  // Guest pages that a core's V=1 traffic touches, each with its own context, and the
  // GPAs that its random HFENCE.GVMA names
  typedef struct {
    longint unsigned va;
    longint unsigned span;
    longint unsigned vsatp;
    longint unsigned hgatp;
  } guest_piece_t;

  typedef struct {
    longint unsigned gpa;
    longint unsigned span;
    int              vmid;
  } guest_gpa_t;

  // Random streams. Each core model, agent and test thread draws from its own splitmix64
  // stream, seeded from the test seed and the stream number. One shared generator would
  // hand out its numbers in the simulator's process order, which differs between builds.
  localparam int STREAM_AXI = 8;
  localparam int STREAM_IOMMU_DRIVER = 9;
  localparam int STREAM_IOMMU_COMMANDS = 10;
  localparam int STREAM_APB = 11;
  localparam int STREAM_TEST = 16;
  localparam int STREAMS = 32;
  localparam longint unsigned GOLDEN_GAMMA = 64'h9e37_79b9_7f4a_7c15;

  longint unsigned stream_state[STREAMS];
  longint unsigned deck_seed;
  bit streams_seeded = 1'b0;

  function automatic longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic void seed_streams(int unsigned test_seed);
    for (int s = 0; s < STREAMS; s++) stream_state[s] = mix64({32'(test_seed), 32'(s)});
    deck_seed = mix64({32'(test_seed), 32'(STREAMS)});
    streams_seeded = 1'b1;
  endfunction

  // Seeded on first use, so that no process has to run before the others
  function automatic void need_streams();
    int unsigned test_seed;
    if (streams_seeded) return;
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    seed_streams(test_seed);
  endfunction

  function automatic int unsigned draw(int stream);
    need_streams();
    stream_state[stream] += GOLDEN_GAMMA;
    return 32'(mix64(stream_state[stream]) >> 32);
  endfunction

  // Same bounds as $urandom_range: max and min in either order, both included
  function automatic int unsigned draw_range(int stream, int unsigned max, int unsigned min = 0);
    longint unsigned span;
    if (max < min) begin
      int unsigned t;
      t = max;
      max = min;
      min = t;
    end
    span = 64'(max) - 64'(min) + 1;
    return min + 32'((64'(draw(stream)) * span) >> 32);
  endfunction

  // Trace checksum: a CRC-32 of every accepted core request and fence and every accepted
  // IOMMU request, kept per source because the sources are visited in process order
  localparam int TRACE_SOURCES = 10;
  localparam int TRACE_IOMMU = 8;
  int unsigned trace_crc[TRACE_SOURCES] = '{default: 32'hffff_ffff};
  int unsigned trace_events[TRACE_SOURCES] = '{default: 0};

  function automatic void trace_word(int source, longint unsigned word);
    int unsigned crc;
    crc = trace_crc[source];
    for (int b = 0; b < 64; b++) begin
      bit feedback;
      feedback = crc[0] ^ word[b];
      crc = crc >> 1;
      if (feedback) crc ^= 32'hedb8_8320;
    end
    trace_crc[source] = crc;
  endfunction

  function automatic void trace_event(int source, longint unsigned cycle, longint unsigned address,
                                      longint unsigned kind);
    trace_word(source, cycle);
    trace_word(source, address);
    trace_word(source, kind);
    trace_events[source]++;
    if ($test$plusargs("trace_requests"))
      $display("TRACE %0d %0d %h %h", source, cycle, address, kind);
  endfunction

  function automatic int unsigned trace_checksum();
    int unsigned crc;
    crc = 32'hffff_ffff;
    for (int s = 0; s < TRACE_SOURCES; s++) begin
      for (int b = 0; b < 32; b++) begin
        bit feedback;
        feedback = crc[0] ^ trace_crc[s][b];
        crc = crc >> 1;
        if (feedback) crc ^= 32'hedb8_8320;
      end
    end
    return ~crc;
  endfunction

  function automatic int unsigned trace_total();
    int unsigned total;
    total = 0;
    foreach (trace_events[s]) total += trace_events[s];
    return total;
  endfunction

  // Fence kinds for the random fences of every core. A test that sets fence_deck_on gets
  // each kind of the mix once per round of a deck that the seed shuffles, so that a short
  // run still carries out every kind. Core c deals from position c onwards, and each round
  // is shuffled from the seed and its number alone, so no core's kinds depend on when the
  // others deal.
  bit fence_deck_on = 1'b0;
  int unsigned fence_dealt[8] = '{default: 0};

  function automatic int deal_fence_kind(int core, int mix);
    int              kinds[$];
    int unsigned     position;
    longint unsigned state;
    for (int k = 0; k < 8; k++) if (((mix >> k) & 1) != 0) kinds.push_back(k);
    if (kinds.size() == 0) return 0;
    position = core + fence_dealt[core];
    fence_dealt[core]++;
    need_streams();
    state = mix64(deck_seed ^ 64'(position / kinds.size()));
    for (int i = kinds.size() - 1; i > 0; i--) begin
      int j;
      int t;
      state += GOLDEN_GAMMA;
      j = int'((64'(mix64(state) >> 32) * 64'(i + 1)) >> 32);
      t = kinds[i];
      kinds[i] = kinds[j];
      kinds[j] = t;
    end
    return kinds[position % kinds.size()];
  endfunction

  guest_piece_t guest_pieces[8][$];
  guest_gpa_t guest_gpas[8][$];
  longint unsigned page_span[8][$];
  ist_pkg::ist_core_req_t directed_req[8][$];
  ist_pkg::ist_core_fence_t directed_fence[8][$];
  rsp_log_t rsp_log[8][$];
  logic [7:0] pmp_cfg[8][16];
  longint unsigned pmp_addr[8][16];
  int pmp_write_queue[8][$];
  int unsigned outstanding[8];
  int unsigned directed_answered[8];
  int unsigned fences_pending[8];

  // One AtomicCompare as the AXI memory model carried it out
  typedef struct {
    logic [ist_pkg::AXI_ID_W-1:0] id;
    longint unsigned              addr;
    longint unsigned              compare;
    longint unsigned              swap;
    longint unsigned              original;
    logic [1:0]                   rresp;
    logic [1:0]                   bresp;
    bit                           written;
    longint unsigned              aw_cycle;
    longint unsigned              done_cycle;
  } axi_atomic_t;

  // One IOMMU invalidation request, from the test to its completion
  typedef struct {
    int              form;
    bit              has_addr;
    longint unsigned addr;
    bit              has_asid;
    int              asid;
    bit              has_vmid;
    int              vmid;
    int              id;
    longint unsigned accepted;
    longint unsigned completed;
    int              status;
    bit              clean;      // accepted with no suppressed request ahead
  } iommu_cmd_t;

  // Access faults that a walk watchdog may give while memory is stalled
  bit allow_watchdog = 1'b0;

  // Scoreboard totals over every unit of the testbench
  int unsigned errors;
  int unsigned checked;
  longint unsigned cycle_now;
  string test_name;
  int unsigned seed;

  // Access mix bits for the core models
  localparam int MIX_FETCH = 1;
  localparam int MIX_LOAD = 2;
  localparam int MIX_STORE = 4;
  localparam int MIX_AMO = 8;
  localparam int MIX_HLVX = 16;

  // Model's walk of memory as it stands now, for test setup and the self-test
  typedef struct {
    int              fault;
    int              cause;
    longint unsigned pa;
    int              size;
    int              pbmt;
  } model_result_t;

  function automatic void ist_model_translate(int core, longint unsigned va, int access, int priv,
                                              longint unsigned satp, int status, longint unsigned time_now,
                                              output model_result_t r);
    ist_model_expect(core, va, access, priv, satp, status, time_now, r.fault, r.cause, r.pa, r.size, r.pbmt);
  endfunction

  // Messages printed in full up to +error_limit=N. Every error still prints its tag line,
  // because the known-failure check counts them against the total.
  int unsigned error_limit = 40;

  function automatic void tb_error(string msg, string tag);
    errors++;
    if (errors <= error_limit) $display("CHECK-FAIL %s: cycle %0d: %s", tag, cycle_now, msg);
    else $display("CHECK-FAIL %s: cycle %0d", tag, cycle_now);
  endfunction

  function automatic longint unsigned pte_of(longint unsigned ppn, longint unsigned flags);
    return (ppn << 10) | flags;
  endfunction

  function automatic longint unsigned satp_of(int mode, int asid, longint unsigned root);
    return (longint'(mode) << 60) | (longint'(asid) << 44) | (root >> 12);
  endfunction

endpackage
