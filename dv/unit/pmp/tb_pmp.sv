// ist_pmp unit testbench
module tb_pmp;
  import ist_pkg::*;

  localparam int NUM_CORES = 8;
  localparam int PMP_ENTRIES = 16;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint unsigned SEED = 64'h5eed_0f_0a11_c0de;

  // PMA table of the native configuration, as the interface specification gives it
  localparam longint unsigned MEM_ATOMIC_END = 64'h80_0000_0000;
  localparam longint unsigned MEM_PLAIN_END = 64'hC0_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic wr_valid[NUM_CORES];
  ist_pmp_wr_t wr[NUM_CORES];
  logic req_valid;
  ist_pmp_req_t req;
  logic rsp_valid;
  ist_pmp_rsp_t rsp;

  always #5 clk = ~clk;

  ist_pmp #(
      .NUM_CORES  (NUM_CORES),
      .PMP_ENTRIES(PMP_ENTRIES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wr_valid(wr_valid),
      .i_wr(wr),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp)
  );

  // Random numbers (xorshift64*), so runs repeat on any simulator
  longint unsigned rng_state = SEED;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_below(int unsigned n);
    return int'(rand64() % longint'(n));
  endfunction

  // Reference model: the core's own CSR values
  logic [7:0] m_cfg[NUM_CORES][PMP_ENTRIES];
  longint unsigned m_addr[NUM_CORES][PMP_ENTRIES];

  function automatic bit entry_has_byte(int core, int e, longint unsigned a);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned size;
    longint unsigned base;
    int ones;
    case (m_cfg[core][e][4:3])
      2'd1: begin
        lo = (e == 0) ? 0 : (m_addr[core][e-1] << 2);
        hi = m_addr[core][e] << 2;
        return (a >= lo) && (a < hi);
      end
      2'd2: return (a >> 2) == m_addr[core][e];
      2'd3: begin
        ones = 0;
        while (ones < 54 && m_addr[core][e][ones]) ones++;
        size = 64'd8 << ones;
        base = (m_addr[core][e] << 2) & ~(size - 1);
        return (a >= base) && (a - base < size);
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit model_pmp(int core, longint unsigned addr, bit write);
    for (int e = 0; e < PMP_ENTRIES; e++) begin
      int hits;
      hits = 0;
      for (int b = 0; b < 8; b++) hits += int'(entry_has_byte(core, e, addr + longint'(b)));
      if (hits != 0) begin
        if (hits != 8) return 1'b0;
        return write ? m_cfg[core][e][1] : m_cfg[core][e][0];
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_pma(longint unsigned addr, bit write);
    if (addr + 8 <= MEM_ATOMIC_END) return 1'b1;
    if (addr >= MEM_ATOMIC_END && addr + 8 <= MEM_PLAIN_END) return !write;
    return 1'b0;
  endfunction

  function automatic bit model_ok(int core, longint unsigned addr, bit write);
    return model_pmp(core, addr, write) && model_pma(addr, write);
  endfunction

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  int checks = 0;
  string test_name = "";
  longint cycle = 0;

  task automatic check(bit cond, string what);
    checks++;
    if (!cond) begin
      errors++;
      if (errors <= 10) $display("  FAIL %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endtask

  // +test= runs one test alone
  function automatic bit chosen(input string name);
    string only;
    return !$value$plusargs("test=%s", only) || (only == name);
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    checks = 0;
  endtask

  task automatic end_test();
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", test_name, checks);
    end else begin
      failed++;
      $display("FAIL %s (%0d of %0d checks failed)", test_name, errors, checks);
    end
  endtask

  // Expected responses, two cycles behind the request
  typedef struct {
    bit valid;
    logic [WALK_W-1:0] walk;
    bit ok;
    string what;
  } expect_t;

  expect_t pipe[3];

  always @(posedge clk) cycle <= cycle + 1;

  // Compare outputs after each edge, then move the expectation pipeline
  task automatic tick();
    @(posedge clk);
    #1;
    check(rsp_valid == pipe[1].valid, $sformatf("rsp_valid %0b, expected %0b", rsp_valid, pipe[1].valid));
    if (pipe[1].valid && rsp_valid) begin
      check(rsp.walk == pipe[1].walk, $sformatf("walk %0d, expected %0d", rsp.walk, pipe[1].walk));
      check(rsp.ok == pipe[1].ok, $sformatf("%s: ok %0b, expected %0b", pipe[1].what, rsp.ok, pipe[1].ok));
    end
    pipe[1]   = pipe[0];
    pipe[0]   = '{valid: 1'b0, walk: '0, ok: 1'b0, what: ""};
    req_valid = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) wr_valid[c] = 1'b0;
  endtask

  // Drive one request in the coming cycle and expect the model's verdict
  task automatic send(int core, longint unsigned addr, bit write, string what = "");
    req_valid = 1'b1;
    req.walk = WALK_W'(rand_below(16));
    req.core = CORE_W'(core);
    req.addr = PA_W'(addr);
    req.write = write;
    pipe[0] = '{
        valid: 1'b1,
        walk: req.walk,
        ok: model_ok(core, addr, write),
        what: $sformatf("core %0d addr %h %s %s", core, addr, write ? "write" : "read", what)
    };
  endtask

  // Writes land in the model once the cycle has been sent
  task automatic write_entry(int core, int e, logic [7:0] cfg, longint unsigned addr);
    wr_valid[core] = 1'b1;
    wr[core].index = 4'(e);
    wr[core].cfg = cfg;
    wr[core].addr = 54'(addr);
    m_cfg[core][e] = cfg;
    m_addr[core][e] = addr & ((64'd1 << 54) - 1);
  endtask

  task automatic write_and_settle(int core, int e, logic [7:0] cfg, longint unsigned addr);
    write_entry(core, e, cfg, addr);
    tick();
  endtask

  task automatic clear_core(int core);
    for (int e = 0; e < PMP_ENTRIES; e++) write_and_settle(core, e, 8'h00, 0);
  endtask

  task automatic drain();
    repeat (3) tick();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CORES; c++)
      for (int e = 0; e < PMP_ENTRIES; e++) begin
        m_cfg[c][e]  = 8'h00;
        m_addr[c][e] = 0;
      end
  endtask

  function automatic logic [7:0] cfg_of(int mode, bit r, bit w, bit x = 0, bit l = 0);
    return {l, 2'b00, 2'(mode), x, w, r};
  endfunction

  localparam int OFF = 0;
  localparam int TOR = 1;
  localparam int NA4 = 2;
  localparam int NAPOT = 3;

  function automatic longint unsigned napot_addr(longint unsigned base, int log2_size);
    return (base >> 2) | ((64'd1 << (log2_size - 3)) - 1);
  endfunction

  // A random entry biased toward small regions near a chosen centre
  task automatic random_entry(int core, int e, longint unsigned centre);
    int mode;
    longint unsigned value;
    logic [7:0] cfg;
    mode = rand_below(4);
    case (rand_below(
        4
    ))
      0: value = rand64();
      1: value = (centre >> 2) + longint'(rand_below(64)) - 32;
      2: value = napot_addr(centre & ~((64'd1 << 12) - 1), 3 + rand_below(14));
      default: value = (centre >> 2) + longint'(rand_below(8)) - 4;
    endcase
    if (rand_below(20) == 0) value = (64'd1 << 54) - 1;
    cfg = {rand_below(2) == 0, 2'(rand_below(4)), 2'(mode), 3'(rand_below(8))};
    write_and_settle(core, e, cfg, value);
  endtask

  // Tests
  task automatic test_reset_off();
    begin_test("reset_off");
    do_reset();
    for (int i = 0; i < 200; i++) begin
      send(rand_below(NUM_CORES), rand64() & 64'h00FF_FFFF_FFFF_FFF8, rand_below(2) == 1, "after reset");
      check(pipe[0].ok == 1'b0, "model says every access fails with all entries off");
      tick();
    end
    drain();
    end_test();
  endtask

  task automatic test_directed();
    longint unsigned base;
    begin_test("directed_modes");
    do_reset();
    base = 64'h1000_0000;

    // NAPOT of 8 bytes covers one access exactly
    write_and_settle(0, 0, cfg_of(NAPOT, 1, 0), napot_addr(base, 3));
    send(0, base, 0, "napot8 read");
    tick();
    check(pipe[1].ok == 1, "napot8 read allowed by the model");
    send(0, base, 1, "napot8 write without W");
    tick();
    send(0, base + 8, 0, "next dword, no match");
    tick();
    send(0, base - 8, 0, "previous dword, no match");
    tick();
    drain();

    // NA4 matches half of the access, which fails even with R set
    write_and_settle(0, 0, cfg_of(NA4, 1, 1), (base + 4) >> 2);
    send(0, base, 0, "na4 upper half");
    tick();
    check(pipe[1].ok == 0, "partial match denies");
    write_and_settle(0, 0, cfg_of(NA4, 1, 1), base >> 2);
    send(0, base, 0, "na4 lower half");
    tick();
    drain();

    // TOR from zero in entry 0, top at base
    write_and_settle(0, 0, cfg_of(TOR, 1, 1), base >> 2);
    send(0, base - 8, 0, "tor0 last dword");
    tick();
    check(pipe[1].ok == 1, "last dword inside tor0");
    send(0, base, 0, "tor0 at top");
    tick();
    send(0, 0, 1, "tor0 at zero");
    tick();
    drain();

    // TOR top four bytes into an access gives a partial match
    write_and_settle(0, 0, cfg_of(TOR, 1, 1), (base + 4) >> 2);
    send(0, base, 0, "tor top splits the access");
    tick();
    check(pipe[1].ok == 0, "split access denied");
    drain();

    // TOR bottom four bytes into an access
    write_and_settle(0, 0, cfg_of(OFF, 0, 0), (base + 4) >> 2);
    write_and_settle(0, 1, cfg_of(TOR, 1, 1), (base + 64) >> 2);
    send(0, base, 0, "tor bottom splits the access");
    tick();
    send(0, base + 8, 0, "above the split");
    tick();
    send(0, base + 56, 0, "last dword below the top");
    tick();
    send(0, base + 64, 0, "at the top");
    tick();
    drain();

    // Bottom at or above the top matches nothing
    write_and_settle(0, 0, cfg_of(OFF, 0, 0), (base + 64) >> 2);
    write_and_settle(0, 1, cfg_of(TOR, 1, 1), (base + 64) >> 2);
    send(0, base + 56, 0, "empty tor");
    tick();
    send(0, base + 64, 0, "empty tor at bound");
    tick();
    write_and_settle(0, 0, cfg_of(OFF, 0, 0), (base + 72) >> 2);
    send(0, base + 64, 0, "inverted tor");
    tick();
    check(pipe[1].ok == 0, "inverted tor matches nothing");
    drain();

    // Lower entry decides over a later one
    clear_core(0);
    write_and_settle(0, 0, cfg_of(NAPOT, 0, 0), napot_addr(base, 12));
    write_and_settle(0, 1, cfg_of(NAPOT, 1, 1), napot_addr(0, 40));
    send(0, base + 16, 0, "lower entry denies");
    tick();
    check(pipe[1].ok == 0, "entry 0 without R decides");
    send(0, base + 4096, 0, "outside entry 0, inside entry 1");
    tick();
    check(pipe[1].ok == 1, "entry 1 allows");
    send(0, base + 4096, 1, "write via entry 1");
    tick();
    drain();

    // L and X do not change an S-mode check
    write_and_settle(0, 0, cfg_of(NAPOT, 1, 0, 1, 1), napot_addr(base, 12));
    send(0, base, 0, "locked read");
    tick();
    send(0, base, 1, "locked write without W");
    tick();
    check(pipe[1].ok == 0, "no W");
    write_and_settle(0, 0, cfg_of(NAPOT, 0, 0, 1, 0), napot_addr(base, 12));
    send(0, base, 0, "execute only");
    tick();
    check(pipe[1].ok == 0, "X alone does not allow a read");
    drain();

    // Whole address space
    clear_core(0);
    write_and_settle(0, 15, cfg_of(NAPOT, 1, 1), (64'd1 << 54) - 1);
    send(0, 64'h00FF_FFFF_FFFF_FFF8, 0, "all-ones napot, top of space (I/O)");
    tick();
    send(0, 64'h7F_FFFF_FFF8, 1, "all-ones napot, end of atomic memory");
    tick();
    check(pipe[1].ok == 1, "write allowed at the end of atomic memory");
    drain();

    // Write takes effect two cycles later
    clear_core(0);
    write_entry(0, 3, cfg_of(NAPOT, 1, 0), napot_addr(base, 12));
    tick();
    tick();
    send(0, base, 0, "two cycles after the write");
    tick();
    check(pipe[1].ok == 1, "new entry in effect");
    drain();
    end_test();
  endtask

  task automatic test_pma();
    longint unsigned addrs[$];
    begin_test("pma_regions");
    do_reset();
    write_and_settle(1, 0, cfg_of(NAPOT, 1, 1), (64'd1 << 54) - 1);
    addrs = '{
        0,
        64'h7F_FFFF_FFF8,
        64'h80_0000_0000,
        64'h80_0000_0008,
        64'hBF_FFFF_FFF8,
        64'hC0_0000_0000,
        64'hC0_0000_0008,
        64'h00FF_FFFF_FFFF_FFF8,
        64'h100_0000_0000
    };
    foreach (addrs[i]) begin
      send(1, addrs[i], 0, "pma read");
      tick();
      send(1, addrs[i], 1, "pma write");
      tick();
    end
    for (int i = 0; i < 300; i++) begin
      longint unsigned a;
      a = (rand_below(2) == 0) ? (rand64() & 64'hFF_FFFF_FFF8) : (rand64() & 64'h00FF_FFFF_FFFF_FFF8);
      send(1, a, rand_below(2) == 1, "pma random");
      tick();
    end
    drain();
    end_test();
  endtask

  task automatic test_cores_apart();
    longint unsigned base;
    begin_test("cores_apart");
    do_reset();
    base = 64'h2000_0000;
    for (int c = 0; c < NUM_CORES; c++) begin
      write_entry(c, 0, cfg_of(NAPOT, 1, (c % 2) == 1), napot_addr(base + 64'h1000 * c, 12));
    end
    tick();
    for (int i = 0; i < 400; i++) begin
      int c;
      c = rand_below(NUM_CORES);
      send(c, base + 64'h1000 * rand_below(NUM_CORES) + 8 * rand_below(512), rand_below(2) == 1, "per-core entries");
      tick();
    end
    drain();
    end_test();
  endtask

  task automatic test_random(int rounds);
    int allowed;
    int total;
    begin_test("random_entries");
    do_reset();
    allowed = 0;
    total   = 0;
    for (int round = 0; round < rounds; round++) begin
      longint unsigned centre;
      int core;
      core   = rand_below(NUM_CORES);
      centre = rand64() & 64'hFF_FFFF_FFF8;
      if (rand_below(3) == 0) centre = rand64() & 64'h00FF_FFFF_FFFF_FFF8;
      for (int e = 0; e < PMP_ENTRIES; e++) begin
        if (rand_below(3) == 0) random_entry(core, e, centre);
      end
      for (int i = 0; i < 48; i++) begin
        longint unsigned a;
        longint unsigned pick;
        pick = m_addr[core][rand_below(PMP_ENTRIES)] << 2;
        case (rand_below(
            4
        ))
          0: a = centre + 8 * longint'(rand_below(64)) - 256;
          1: a = pick + 8 * longint'(rand_below(4)) - 16;
          2: a = pick;
          default: a = rand64();
        endcase
        a = a & 64'h00FF_FFFF_FFFF_FFF8;
        send(core, a, rand_below(2) == 1, "random");
        allowed += int'(pipe[0].ok);
        total++;
        tick();
      end
    end
    drain();
    check(allowed > total / 20 && total - allowed > total / 20, $sformatf(
          "%0d of %0d random checks allowed", allowed, total));
    end_test();
  endtask

  // A reset in mid-traffic drops the requests in flight and turns every copy off, and a
  // write in the first cycle after reset is in effect two cycles later.
  task automatic test_reset_traffic();
    begin_test("reset_in_traffic");
    do_reset();
    write_and_settle(2, 0, cfg_of(NAPOT, 1, 1), napot_addr(0, 30));
    send(2, 64'h100, 0, "before reset");
    tick();
    send(2, 64'h108, 0, "in flight at reset");
    rst_n = 1'b0;
    pipe[0].valid = 1'b0;
    @(posedge clk);
    #1;
    check(rsp_valid == 1'b0, "no response during reset");
    pipe[1].valid = 1'b0;
    req_valid = 1'b0;
    tick();
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CORES; c++)
      for (int e = 0; e < PMP_ENTRIES; e++) begin
        m_cfg[c][e]  = 8'h00;
        m_addr[c][e] = 0;
      end
    write_entry(2, 0, cfg_of(NAPOT, 1, 1), napot_addr(0, 30));
    send(2, 64'h100, 0, "first cycle after reset, old copy gone");
    pipe[0].ok = 1'b0;
    tick();
    check(pipe[1].ok == 1'b0, "copy was cleared by reset");
    tick();
    send(2, 64'h100, 0, "write from the first cycle in effect");
    tick();
    check(pipe[1].ok == 1'b1, "post-reset write allowed");
    drain();
    end_test();
  endtask

  // Watchdog
  initial begin
    wait (cycle >= longint'(WATCHDOG_CYCLES));
    $display("FAIL watchdog: %s still running after %0d cycles", test_name, WATCHDOG_CYCLES);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    req_valid = 1'b0;
    req = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      wr_valid[c] = 1'b0;
      wr[c] = '0;
    end
    for (int i = 0; i < 3; i++) pipe[i] = '{valid: 1'b0, walk: '0, ok: 1'b0, what: ""};

    if (chosen("reset_off")) test_reset_off();
    if (chosen("directed_modes")) test_directed();
    if (chosen("pma_regions")) test_pma();
    if (chosen("cores_apart")) test_cores_apart();
    if (chosen("random_entries")) test_random(400);
    if (chosen("reset_in_traffic")) test_reset_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
