// RAS unit testbench: ist_ras behind ist_regs, driven by error reports and APB accesses
module tb_ras
  import ist_pkg::*;
  import ist_regs_pkg::*;
;

  localparam int NUM_CORES = 8;
  localparam int NUM_SLICES = 8;
  localparam int NUM_WALKERS = 16;
  localparam int NUM_ERR_SRC = 2 * NUM_CORES + NUM_SLICES + 2;
  localparam int SRC_GIANT = 2 * NUM_CORES;
  localparam int SRC_SLICE0 = 2 * NUM_CORES + 1;
  localparam int SRC_WC = 2 * NUM_CORES + NUM_SLICES + 1;

  // Register map, as the register chapter gives it
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] RAS_CLEAR = 12'h028;
  localparam logic [11:0] LOG_STATUS = 12'h030;
  localparam logic [11:0] LOG_LOCATION = 12'h034;
  localparam logic [11:0] LOG_SYNDROME = 12'h038;
  localparam logic [11:0] RETIRE_STATUS = 12'h300;

  function automatic logic [11:0] threshold_reg(input int a);
    return 12'(12'h080 + 4 * a);
  endfunction

  function automatic logic [11:0] err_count_reg(input int a);
    return 12'(12'h0A0 + 4 * a);
  endfunction

  function automatic logic [11:0] retire_reg(input int a, input int i);
    return 12'(12'h380 + 16 * a + 4 * i);
  endfunction

  // DUT connections
  logic                               clk = 1'b0;
  logic                               rst_n;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic             [           11:0] paddr;
  logic             [           31:0] pwdata;
  logic             [           31:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               global_mode;
  logic                               irq_ras;
  logic                               irq_shoot;
  ist_ras_cfg_t                       ras_cfg;
  ist_ras_stat_t                      ras_stat;
  ist_shoot_cfg_t                     shoot_cfg;
  ist_shoot_stat_t                    shoot_stat;
  ist_err_t                           err         [NUM_ERR_SRC];
  ist_retire_list_t                   retire      [ NUM_ARRAYS];
  ist_inj_t                           inj         [ NUM_ARRAYS];
  logic             [ NUM_WALKERS-1:0] watchdog_expire;

  always #5 clk = !clk;

  ist_regs #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_regs (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_apb_psel(psel),
      .i_apb_penable(penable),
      .i_apb_pwrite(pwrite),
      .i_apb_paddr(paddr),
      .i_apb_pwdata(pwdata),
      .i_apb_pstrb(4'hF),
      .i_apb_pprot(3'b000),
      .o_apb_prdata(prdata),
      .o_apb_pready(pready),
      .o_apb_pslverr(pslverr),
      .o_global_mode(global_mode),
      .o_ras_cfg(ras_cfg),
      .i_ras_stat(ras_stat),
      .o_shoot_cfg(shoot_cfg),
      .i_shoot_stat(shoot_stat),
      .o_irq_ras(irq_ras),
      .o_irq_shoot(irq_shoot)
  );

  ist_ras #(
      .NUM_ERR_SRC(NUM_ERR_SRC),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_ras (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_err(err),
      .o_retire(retire),
      .o_inj(inj),
      .i_inj_taken('0),
      .i_walk_active('0),
      .i_walk_restart('0),
      .o_watchdog_expire(watchdog_expire),
      .i_cfg(ras_cfg),
      .o_stat(ras_stat)
  );

  assign shoot_stat = '0;

  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    check(got === want, $sformatf("%s: read %08h, expected %08h", what, got, want));
  endtask

  // APB master: setup phase in one cycle, access phase in the next
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err_seen);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #4;
    rdata = prdata;
    err_seen = pslverr;
    check(pready === 1'b1, "pready in the access phase");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err_seen;
    apb(1'b1, addr, data, unused, err_seen);
    check(!err_seen, $sformatf("write %03h answered PSLVERR", addr));
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    bit err_seen;
    apb(1'b0, addr, '0, data, err_seen);
    check(!err_seen, $sformatf("read %03h answered PSLVERR", addr));
    check_eq(data, want, what);
  endtask

  task automatic rd_masked(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] want,
                           input string what);
    logic [31:0] data;
    bit err_seen;
    apb(1'b0, addr, '0, data, err_seen);
    check(!err_seen, $sformatf("read %03h answered PSLVERR", addr));
    check_eq(data & mask, want, what);
  endtask

  task automatic rd_fault(input logic [11:0] addr);
    logic [31:0] data;
    bit err_seen;
    apb(1'b0, addr, '0, data, err_seen);
    check(err_seen, $sformatf("read %03h must answer PSLVERR", addr));
  endtask

  // Error reports for one cycle, at the falling edge
  typedef struct {
    int         src;
    ist_array_e array;
    int         inst;
    int         index;
    int         way;
    bit         corrected;
    bit         stuck;
    int         syndrome;
  } report_t;

  function automatic report_t mk(input int src, input ist_array_e array, input int inst, input int index,
                                 input int way, input bit corrected, input bit stuck);
    report_t r;
    r.src = src;
    r.array = array;
    r.inst = inst;
    r.index = index;
    r.way = way;
    r.corrected = corrected;
    r.stuck = stuck;
    r.syndrome = 1 + ((index * 7 + way) % 500);
    return r;
  endfunction

  function automatic report_t slice_stuck(input int slice, input int set, input int way);
    return mk(SRC_SLICE0 + slice, ARR_SLICE, slice, set, way, 1'b1, 1'b1);
  endfunction

  task automatic report(input report_t list[$]);
    @(negedge clk);
    foreach (list[i]) begin
      err[list[i].src].valid = 1'b1;
      err[list[i].src].array = list[i].array;
      err[list[i].src].inst = 4'(list[i].inst);
      err[list[i].src].index = SET_W'(list[i].index);
      err[list[i].src].way = 3'(list[i].way);
      err[list[i].src].corrected = list[i].corrected;
      err[list[i].src].stuck = list[i].stuck;
      err[list[i].src].syndrome = SYN_W'(list[i].syndrome);
    end
    @(negedge clk);
    for (int s = 0; s < NUM_ERR_SRC; s++) err[s] = '0;
  endtask

  task automatic report_one(input report_t r);
    report_t list[$];
    list.push_back(r);
    report(list);
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Expected register values, from the register chapter
  function automatic logic [31:0] location_of(input report_t r);
    return {8'h0, 8'(r.index), 5'h0, 3'(r.way), 4'(r.inst), 1'b0, 3'(r.array)};
  endfunction

  function automatic logic [31:0] retire_word(input bit valid, input int inst, input int index, input int way);
    return {valid, 7'h0, 8'(index), 5'h0, 3'(way), 4'(inst), 4'h0};
  endfunction

  task automatic expect_list_entry(input int a, input int i, input bit valid, input int inst, input int index,
                                   input int way, input string what);
    logic [31:0] want;
    want = retire_word(valid, inst, index, way);
    rd_expect(retire_reg(a, i), want, $sformatf("%s: RETIRE[%0d][%0d]", what, a, i));
    check(retire[a][i].valid === valid, $sformatf("%s: o_retire[%0d][%0d].valid", what, a, i));
    if (valid) begin
      check(retire[a][i].inst == 4'(inst) && retire[a][i].index == SET_W'(index) && retire[a][i].way == 3'(way),
            $sformatf("%s: o_retire[%0d][%0d] names the word", what, a, i));
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(1);
  endtask

  // ---------------------------------------------------------------------------
  // First-error capture and overflow

  task automatic t_log();
    report_t a;
    report_t b;
    report_t c;
    report_t both[$];
    rd_expect(LOG_STATUS, 32'h0, "log empty after reset");

    a = mk(SRC_SLICE0 + 2, ARR_SLICE, 2, 8'h5a, 6, 1'b1, 1'b0);
    report_one(a);
    idle(2);
    rd_expect(LOG_STATUS, 32'h5, "first error: VALID and CORRECTED");
    rd_expect(LOG_LOCATION, location_of(a), "first error location");
    rd_expect(LOG_SYNDROME, 32'(a.syndrome), "first error syndrome");

    // A later error keeps the first one and sets OVERFLOW
    b = mk(SRC_GIANT, ARR_GIANT, 0, 4'h3, 0, 1'b0, 1'b0);
    report_one(b);
    idle(2);
    rd_expect(LOG_STATUS, 32'h7, "second error sets OVERFLOW");
    rd_expect(LOG_LOCATION, location_of(a), "second error leaves the log");

    wr(RAS_CLEAR, 32'h0100_0000);
    idle(1);
    rd_expect(LOG_STATUS, 32'h0, "log cleared: VALID, OVERFLOW and CORRECTED");
    rd_expect(LOG_LOCATION, 32'h0, "log cleared: location");
    rd_expect(LOG_SYNDROME, 32'h0, "log cleared: syndrome");

    // Two errors in one cycle: the lower-numbered source is logged, with OVERFLOW
    c = mk(1, ARR_ITLB, 1, 8'h11, 0, 1'b0, 1'b0);
    both.push_back(b);
    both.push_back(c);
    report(both);
    idle(2);
    rd_expect(LOG_STATUS, 32'h3, "two errors in one cycle: VALID, OVERFLOW, not corrected");
    rd_expect(LOG_LOCATION, location_of(c), "two errors in one cycle: the lowest source");
    wr(RAS_CLEAR, 32'h0100_0000);
  endtask

  // ---------------------------------------------------------------------------
  // Counters and the threshold interrupt

  task automatic t_counters();
    for (int n = 0; n < 5; n++) report_one(mk(SRC_WC, ARR_WC_S1, 0, n, 0, 1'b1, 1'b0));
    for (int n = 0; n < 2; n++) report_one(mk(SRC_WC, ARR_WC_S1, 0, n, 0, 1'b0, 1'b0));
    // Reports from eight slices in one cycle all count
    begin
      report_t many[$];
      for (int s = 0; s < NUM_SLICES; s++) many.push_back(mk(SRC_SLICE0 + s, ARR_SLICE, s, 9, 1, 1'b1, 1'b0));
      report(many);
    end
    idle(3);
    rd_expect(err_count_reg(ARR_WC_S1), {16'd2, 16'd5}, "walk-cache counts");
    rd_expect(err_count_reg(ARR_SLICE), {16'd0, 16'd8}, "eight slice reports in one cycle");
    rd_expect(err_count_reg(ARR_GIANT), 32'h0, "other arrays untouched");

    wr(RAS_CLEAR, 32'h0000_0010);
    idle(1);
    rd_expect(err_count_reg(ARR_WC_S1), {16'd2, 16'd0}, "CE count of the walk cache cleared alone");
    wr(RAS_CLEAR, 32'h0000_1008);
    idle(1);
    rd_expect(err_count_reg(ARR_WC_S1), 32'h0, "UE count cleared");
    rd_expect(err_count_reg(ARR_SLICE), 32'h0, "slice CE count cleared");
  endtask

  task automatic t_threshold();
    logic [31:0] irq_bit;
    irq_bit = 32'h1 << ARR_SLICE;
    wr(threshold_reg(ARR_SLICE), 32'd3);
    wr(IRQ_ENABLE, irq_bit);
    report_one(mk(SRC_SLICE0, ARR_SLICE, 0, 1, 1, 1'b1, 1'b0));
    report_one(mk(SRC_SLICE0, ARR_SLICE, 0, 2, 1, 1'b1, 1'b0));
    // Uncorrectable errors do not count toward the threshold
    report_one(mk(SRC_SLICE0, ARR_SLICE, 0, 3, 1, 1'b0, 1'b0));
    idle(4);
    rd_expect(IRQ_STATUS, 32'h0, "two corrected errors stay below the threshold");
    check(irq_ras === 1'b0, "no interrupt below the threshold");
    report_one(mk(SRC_SLICE0, ARR_SLICE, 0, 4, 1, 1'b1, 1'b0));
    idle(4);
    rd_expect(IRQ_STATUS, irq_bit, "third corrected error sets THRESHOLD[slice]");
    check(irq_ras === 1'b1, "interrupt at the threshold");
    // The threshold only interrupts: the log, counts and retire lists are left as they are
    rd_expect(err_count_reg(ARR_SLICE), {16'd1, 16'd3}, "counts kept at the threshold");
    rd_expect(RETIRE_STATUS, 32'h0, "threshold retires nothing");
    for (int i = 0; i < RETIRE_ENTRIES; i++) expect_list_entry(ARR_SLICE, i, 1'b0, 0, 0, 0, "threshold");
    // More errors above the threshold do not raise it again once cleared
    wr(IRQ_STATUS, irq_bit);
    idle(1);
    check(irq_ras === 1'b0, "interrupt lowered by W1C");
    report_one(mk(SRC_SLICE0, ARR_SLICE, 0, 5, 1, 1'b1, 1'b0));
    idle(4);
    rd_expect(IRQ_STATUS, 32'h0, "count above the threshold raises nothing again");
    // Clearing the count arms it again
    wr(RAS_CLEAR, 32'h0000_0808);
    for (int n = 0; n < 3; n++) report_one(mk(SRC_SLICE0, ARR_SLICE, 0, 6 + n, 1, 1'b1, 1'b0));
    idle(4);
    rd_expect(IRQ_STATUS, irq_bit, "threshold armed again by the clear");
    wr(IRQ_STATUS, irq_bit);
    wr(threshold_reg(ARR_SLICE), 32'd0);
    wr(IRQ_ENABLE, 32'h0);
    wr(RAS_CLEAR, 32'h0100_0808);
  endtask

  // ---------------------------------------------------------------------------
  // Retire lists

  // Entries fill from the lowest, a listed word is not listed again, and the list
  // reaches the arrays two cycles after the report
  task automatic t_retire_fill();
    report_t r;
    r = slice_stuck(5, 8'h21, 3);
    report_one(r);
    // report_one returns at the falling edge that ends the report cycle
    #1;
    check(!retire[ARR_SLICE][0].valid, "list entry not yet there one cycle after the report");
    @(posedge clk);
    #1;
    check(retire[ARR_SLICE][0].valid, "list entry there two cycles after the report");
    expect_list_entry(ARR_SLICE, 0, 1'b1, 5, 8'h21, 3, "first stuck word");
    for (int i = 1; i < RETIRE_ENTRIES; i++) expect_list_entry(ARR_SLICE, i, 1'b0, 0, 0, 0, "first stuck word");

    // The same word again takes no second entry
    report_one(r);
    idle(2);
    expect_list_entry(ARR_SLICE, 1, 1'b0, 0, 0, 0, "same word reported again");

    // Same set and way in another slice, and another way of the same set, are new words
    report_one(slice_stuck(6, 8'h21, 3));
    report_one(slice_stuck(5, 8'h21, 4));
    idle(2);
    expect_list_entry(ARR_SLICE, 1, 1'b1, 6, 8'h21, 3, "same location in another slice");
    expect_list_entry(ARR_SLICE, 2, 1'b1, 5, 8'h21, 4, "another way of the set");

    // A corrected report that is not stuck retires nothing
    report_one(mk(SRC_SLICE0 + 1, ARR_SLICE, 1, 8'h40, 0, 1'b1, 1'b0));
    idle(2);
    expect_list_entry(ARR_SLICE, 3, 1'b0, 0, 0, 0, "plain corrected error");
    // Each array has its own list
    report_one(mk(SRC_GIANT, ARR_GIANT, 0, 7, 0, 1'b1, 1'b1));
    idle(2);
    expect_list_entry(ARR_GIANT, 0, 1'b1, 0, 7, 0, "giant list");
    expect_list_entry(ARR_SLICE, 3, 1'b0, 0, 0, 0, "giant word stays out of the slice list");
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      if (a == ARR_GIANT || a == ARR_SLICE) continue;
      for (int i = 0; i < RETIRE_ENTRIES; i++) check(!retire[a][i].valid, $sformatf("list %0d stays empty", a));
    end
    rd_expect(RETIRE_STATUS, 32'h0, "no overflow yet");
  endtask

  // A full list sets OVERFLOW and keeps its entries; W1C clears entries and the flag
  task automatic t_retire_full();
    logic [31:0] slice_bit;
    slice_bit = 32'h1 << ARR_SLICE;
    for (int i = 0; i < RETIRE_ENTRIES; i++) report_one(slice_stuck(i, 8'h80 + i, i));
    idle(2);
    rd_expect(RETIRE_STATUS, 32'h0, "four words fill the list without overflow");
    for (int i = 0; i < RETIRE_ENTRIES; i++) expect_list_entry(ARR_SLICE, i, 1'b1, i, 8'h80 + i, i, "full list");

    // A word already listed does not overflow a full list
    report_one(slice_stuck(2, 8'h82, 2));
    idle(2);
    rd_expect(RETIRE_STATUS, 32'h0, "listed word against a full list");

    report_one(slice_stuck(7, 8'hF0, 7));
    #1;
    @(posedge clk);
    #1;
    check(ras_stat.retire_overflow[ARR_SLICE], "OVERFLOW two cycles after the report");
    rd_expect(RETIRE_STATUS, slice_bit, "fifth word sets OVERFLOW[slice]");
    for (int i = 0; i < RETIRE_ENTRIES; i++) expect_list_entry(ARR_SLICE, i, 1'b1, i, 8'h80 + i, i, "after overflow");

    // Writing zero leaves the flag, writing one clears it
    wr(RETIRE_STATUS, 32'h0);
    rd_expect(RETIRE_STATUS, slice_bit, "zero leaves OVERFLOW");
    wr(RETIRE_STATUS, slice_bit);
    rd_expect(RETIRE_STATUS, 32'h0, "OVERFLOW cleared");

    // Free entry 1: writes with VALID clear change nothing, VALID set frees it
    wr(retire_reg(ARR_SLICE, 1), 32'h7fff_ffff);
    expect_list_entry(ARR_SLICE, 1, 1'b1, 1, 8'h81, 1, "write without VALID");
    wr(retire_reg(ARR_SLICE, 1), 32'h8000_0000);
    rd_expect(retire_reg(ARR_SLICE, 1), retire_word(1'b0, 1, 8'h81, 1), "freed entry keeps its fields");
    check(!retire[ARR_SLICE][1].valid, "freed entry leaves o_retire");

    // The next stuck word takes the freed entry, the lowest free one
    report_one(slice_stuck(7, 8'hF0, 7));
    idle(2);
    expect_list_entry(ARR_SLICE, 1, 1'b1, 7, 8'hF0, 7, "freed entry reused");
    rd_expect(RETIRE_STATUS, 32'h0, "no overflow into a freed entry");

    // Free everything
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      for (int i = 0; i < RETIRE_ENTRIES; i++) wr(retire_reg(a, i), 32'h8000_0000);
    end
    for (int i = 0; i < RETIRE_ENTRIES; i++) check(!retire[ARR_SLICE][i].valid, "every entry freed");
  endtask

  // Stuck reports of one array in one cycle list one word; other arrays list theirs
  task automatic t_retire_same_cycle();
    report_t list[$];
    list.push_back(slice_stuck(3, 8'h33, 1));
    list.push_back(slice_stuck(6, 8'h66, 2));
    list.push_back(mk(SRC_GIANT, ARR_GIANT, 0, 9, 0, 1'b1, 1'b1));
    report(list);
    idle(2);
    expect_list_entry(ARR_SLICE, 0, 1'b1, 3, 8'h33, 1, "lowest source of the cycle");
    expect_list_entry(ARR_SLICE, 1, 1'b0, 0, 0, 0, "one slice word per cycle");
    expect_list_entry(ARR_GIANT, 0, 1'b1, 0, 9, 0, "giant word of the same cycle");
    rd_expect(RETIRE_STATUS, 32'h0, "no overflow for a lost word");
    // The losing word is listed when it is found again
    report_one(slice_stuck(6, 8'h66, 2));
    idle(2);
    expect_list_entry(ARR_SLICE, 1, 1'b1, 6, 8'h66, 2, "losing word listed later");
  endtask

  // Unmapped offsets around the retire bank
  task automatic t_retire_map();
    rd_fault(12'h304);
    rd_fault(12'h37C);
    rd_fault(12'h3F0);
    rd_fault(12'h3FC);
    rd_fault(12'h381);
    rd_expect(retire_reg(6, 3), 32'h0, "last mapped entry");
  endtask

  // Reset empties every list and the flags
  task automatic t_retire_reset();
    for (int i = 0; i <= RETIRE_ENTRIES; i++) report_one(slice_stuck(0, 8'h10 + i, 0));
    idle(2);
    rd_expect(RETIRE_STATUS, 32'h1 << ARR_SLICE, "overflow before reset");
    do_reset();
    rd_expect(RETIRE_STATUS, 32'h0, "overflow after reset");
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      for (int i = 0; i < RETIRE_ENTRIES; i++) expect_list_entry(a, i, 1'b0, 0, 0, 0, "after reset");
    end
  endtask

  // Random stuck reports and clears against a list model
  typedef struct {
    bit valid;
    int inst;
    int index;
    int way;
  } entry_t;

  task automatic t_retire_random();
    entry_t model[NUM_ARRAYS][RETIRE_ENTRIES];
    bit overflow[NUM_ARRAYS];
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      overflow[a] = 0;
      for (int i = 0; i < RETIRE_ENTRIES; i++) model[a][i].valid = 0;
    end
    for (int n = 0; n < 400; n++) begin
      int a;
      int pick;
      a = (($urandom_range(0, 1) == 0) ? ARR_SLICE : $urandom_range(0, NUM_ARRAYS - 1));
      pick = $urandom_range(0, 9);
      if (pick < 6) begin
        report_t r;
        int src;
        bit listed;
        int free;
        case (a)
          ARR_ITLB: src = $urandom_range(0, NUM_CORES - 1);
          ARR_DTLB: src = NUM_CORES + $urandom_range(0, NUM_CORES - 1);
          ARR_GIANT: src = SRC_GIANT;
          ARR_SLICE: src = SRC_SLICE0 + $urandom_range(0, NUM_SLICES - 1);
          default: src = SRC_WC;
        endcase
        r = mk(src, ist_array_e'(a), $urandom_range(0, 3), $urandom_range(0, 5), $urandom_range(0, 2), 1'b1, 1'b1);
        report_one(r);
        listed = 0;
        free = -1;
        for (int i = RETIRE_ENTRIES - 1; i >= 0; i--) begin
          if (model[a][i].valid && model[a][i].inst == r.inst && model[a][i].index == r.index &&
              model[a][i].way == r.way)
            listed = 1;
          if (!model[a][i].valid) free = i;
        end
        if (!listed && free >= 0) model[a][free] = '{1, r.inst, r.index, r.way};
        else if (!listed) overflow[a] = 1;
      end else if (pick < 9) begin
        int i;
        i = $urandom_range(0, RETIRE_ENTRIES - 1);
        wr(retire_reg(a, i), 32'h8000_0000);
        model[a][i].valid = 0;
      end else begin
        wr(RETIRE_STATUS, 32'h1 << a);
        overflow[a] = 0;
      end
      idle(2);
      if (n % 20 == 19) begin
        logic [31:0] flags;
        flags = '0;
        for (int b = 0; b < NUM_ARRAYS; b++) flags[b] = overflow[b];
        rd_expect(RETIRE_STATUS, flags, "random: overflow flags");
        for (int b = 0; b < NUM_ARRAYS; b++) begin
          for (int i = 0; i < RETIRE_ENTRIES; i++) begin
            check(retire[b][i].valid == model[b][i].valid, $sformatf("random: list %0d entry %0d valid", b, i));
            if (model[b][i].valid) begin
              expect_list_entry(b, i, 1'b1, model[b][i].inst, model[b][i].index, model[b][i].way, "random");
            end
          end
        end
      end
    end
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) err[s] = '0;
    do_reset();
    case (test)
      "log": t_log();
      "counters": t_counters();
      "threshold": t_threshold();
      "retire_fill": t_retire_fill();
      "retire_full": t_retire_full();
      "retire_same_cycle": t_retire_same_cycle();
      "retire_map": t_retire_map();
      "retire_reset": t_retire_reset();
      "retire_random": t_retire_random();
      default: check(0, {"unknown test ", test});
    endcase
    idle(4);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s (%0d errors)", test, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL timeout");
    $finish;
  end

endmodule
