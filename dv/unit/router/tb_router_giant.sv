// Giant-array stuck-bit testbench: the testbench plays the slices and ist_ras around
// ist_router_giant and holds one flop of the array at a stuck value
module tb_router_giant
  import ist_pkg::*;
#(
    parameter int NG = 16
);

  localparam int NS = 2;
  localparam int IDX_W = $clog2(NG);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  ist_key_t                 lookup_key  [NS];
  logic     [       NS-1:0] lookup_taken;
  logic     [       NS-1:0] touch_valid;
  logic     [  GIANT_W-1:0] touch_idx   [NS];
  logic     [       NS-1:0] lookup_hit;
  logic     [  GIANT_W-1:0] lookup_idx  [NS];
  logic     [GIANT_DATA_W-1:0] lookup_data [NS];
  logic     [GIANT_CHECK_W-1:0] lookup_check[NS];
  logic                     fill_valid;
  ist_entry_t               fill;
  logic                     fill_taken;
  logic                     fix_valid   [NS];
  ist_giant_fix_t           fix         [NS];
  logic                     fence_start;
  ist_fence_op_t            fence_op;
  logic                     fence_done;
  ist_retire_list_t         retire;
  ist_err_t                 err;
  ist_inj_t                 inj;
  logic                     inj_taken;

  always #5 clk = !clk;

  // Taken hits touch a cycle later, as the router's probe registers give them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_valid <= '0;
    end else begin
      touch_valid <= lookup_taken & lookup_hit;
    end
    touch_idx <= lookup_idx;
  end

  ist_router_giant #(
      .NUM_SLICES(NS),
      .GIANT_ENTRIES(NG)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_global_mode(1'b0),
      .i_ctrl_global_mode(1'b0),
      .i_lookup_key(lookup_key),
      .o_lookup_hit(lookup_hit),
      .o_lookup_idx(lookup_idx),
      .o_lookup_data(lookup_data),
      .o_lookup_check(lookup_check),
      .i_touch_valid(touch_valid),
      .i_touch_idx(touch_idx),
      .i_fill_valid(fill_valid),
      .i_fill(fill),
      .o_fill_taken(fill_taken),
      .i_fix_valid(fix_valid),
      .i_fix(fix),
      .i_fence_start(fence_start),
      .i_fence_op(fence_op),
      .o_fence_done(fence_done),
      .o_seen_count(),
      .i_retire(retire),
      .o_err(err),
      .i_inj(inj),
      .o_inj_taken(inj_taken)
  );

  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // Stuck flop, put back after every clock edge
  bit stuck_on = 0;
  int stuck_entry;
  int stuck_bit;
  bit stuck_value;

  always @(posedge clk) begin
    #1;
    if (stuck_on) u_dut.data_r[stuck_entry][stuck_bit] = stuck_value;
  end

  // Error reports and injections, sampled at the clock edge
  ist_err_t reports[$];
  int       injections = 0;

  always @(posedge clk) begin
    if (rst_n && err.valid) reports.push_back(err);
    if (rst_n && inj_taken) injections++;
  end

  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic idle_inputs();
    for (int s = 0; s < NS; s++) begin
      lookup_key[s] = '0;
      fix_valid[s] = 1'b0;
      fix[s] = '0;
    end
    lookup_taken = '0;
    fill_valid = 1'b0;
    fill = '0;
    fence_start = 1'b0;
    fence_op = '0;
    inj = '0;
  endtask

  // A 1 GiB leaf for region r, with a PPN bit pattern that differs from the stuck value
  function automatic ist_entry_t giant_entry(input int r);
    ist_entry_t e;
    e = '0;
    e.vpn = VPN_W'(38'h10_0000_0000 + (longint'(r) << 18));
    e.ppn = 44'(longint'(r + 1) << 21);
    e.size = SZ_1G;
    e.leaf_size = SZ_1G;
    e.stage = STG_S;
    e.asid = 16'h0042;
    e.perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b0, d: 1'b1};
    return e;
  endfunction

  function automatic ist_key_t key_of(input ist_entry_t e);
    ist_key_t k;
    k = '0;
    k.vpn = e.vpn | VPN_W'(18'h1_2345);
    k.stage = e.stage;
    k.s_mode = e.s_mode;
    k.asid = e.asid;
    return k;
  endfunction

  task automatic do_fill(input ist_entry_t e);
    @(negedge clk);
    fill_valid = 1'b1;
    fill = e;
    @(posedge clk);
    #1;
    while (!fill_taken) begin
      @(posedge clk);
      #1;
    end
    @(negedge clk);
    fill_valid = 1'b0;
  endtask

  // Lookup from slice 0; the testbench then plays the slice and sends the repair that
  // the slice rules give: a scrub for a corrected word that still matches
  task automatic do_lookup(input ist_key_t k, output bit hit, output int idx, output bit had_error);
    logic [GIANT_DATA_W-1:0] data;
    logic [GIANT_CHECK_W-1:0] check_bits;
    @(negedge clk);
    lookup_key[0] = k;
    lookup_taken = 2'b01;
    #1;
    hit = lookup_hit[0];
    idx = int'(lookup_idx[0]);
    data = lookup_data[0];
    check_bits = lookup_check[0];
    @(negedge clk);
    lookup_taken = '0;
    had_error = 0;
    if (hit) begin
      had_error = ecc_check(data) != check_bits;
      if (had_error) begin
        step(2);
        @(negedge clk);
        fix_valid[0] = 1'b1;
        fix[0].drop = 1'b0;
        fix[0].idx = GIANT_W'(idx);
        fix[0].syndrome = SYN_W'(ecc_check(data) ^ check_bits);
        @(negedge clk);
        fix_valid[0] = 1'b0;
      end
    end
    step(6);
  endtask

  // SEC-DED check bits from the code definition: data bit i sits at the i-th codeword
  // position that is not a power of two, and the top check bit is the overall parity
  function automatic logic [GIANT_CHECK_W-1:0] ecc_check(input logic [GIANT_DATA_W-1:0] d);
    logic [GIANT_CHECK_W-2:0] ham;
    int pos;
    int i;
    ham = '0;
    pos = 0;
    i = 0;
    while (i < GIANT_DATA_W) begin
      pos++;
      if ((pos & (pos - 1)) == 0) continue;
      if (d[i]) ham ^= (GIANT_CHECK_W - 1)'(pos);
      i++;
    end
    return {^{d, ham}, ham};
  endfunction

  task automatic play_ras(input ist_err_t e, input int slot);
    retire[slot].valid = 1'b1;
    retire[slot].inst = e.inst;
    retire[slot].index = e.index;
    retire[slot].way = e.way;
  endtask

  task automatic expect_reports(input int count, input bit last_stuck, input int index, input string what);
    if (reports.size() != count) begin
      check(0, $sformatf("%s: %0d reports, expected %0d", what, reports.size(), count));
    end else if (count > 0) begin
      ist_err_t e;
      e = reports[count-1];
      check(e.array == ARR_GIANT && e.corrected && e.stuck == last_stuck && int'(e.index) == index &&
            e.way == 3'd0 && e.inst == 4'd0, $sformatf(
            "%s: report array %0d index %0d corrected %0d stuck %0d, expected corrected, stuck %0d, index %0d",
            what, e.array, e.index, e.corrected, e.stuck, last_stuck, index));
    end
  endtask

  // A stuck flop: the corrected word is used and scrubbed, the error is still there
  // after the scrub, so the entry is dropped and reported stuck. Once listed, fills
  // skip it and lookups never return it. With the list full the entry keeps being
  // dropped and refilled.
  task automatic test_stuck();
    ist_entry_t g;
    ist_entry_t other;
    bit hit;
    bit had_error;
    int idx;
    int first_idx;
    g = giant_entry(0);
    do_fill(g);
    do_lookup(key_of(g), hit, first_idx, had_error);
    check(hit && !had_error, "clean fill hits");

    // PPN bit 20 of the entry sits at data bit 18 + 20 above pbmt, gperm, perm, core,
    // slot, vmid, glob, asid, s_mode, g_mode, stage, napot, leaf_size and size
    stuck_entry = first_idx;
    stuck_bit = 2 + 4 + 5 + 3 + 5 + 14 + 1 + 16 + 1 + 1 + 2 + 1 + 3 + 3 + 20;
    begin
      ist_entry_t probe_bit;
      probe_bit = '0;
      probe_bit.ppn[20] = 1'b1;
      check(probe_bit[stuck_bit], "stuck bit is PPN bit 20");
    end
    stuck_value = !u_dut.data_r[first_idx][stuck_bit];
    stuck_on = 1;
    step(2);

    do_lookup(key_of(g), hit, idx, had_error);
    check(hit && had_error && idx == first_idx, "stuck word still matches, with an error");
    step(4);
    expect_reports(2, 1'b1, first_idx, "error back after the scrub");
    if (reports.size() == 2) check(!reports[0].stuck && reports[0].corrected, "first report is a plain correction");

    // Playing ist_ras
    if (reports.size() > 0) play_ras(reports[reports.size()-1], 0);
    step(2);
    do_lookup(key_of(g), hit, idx, had_error);
    check(!hit, "stuck word dropped and retired");

    // Refill lands elsewhere and reads clean
    do_fill(g);
    do_lookup(key_of(g), hit, idx, had_error);
    check(hit && !had_error && idx != first_idx, "refill skips the retired entry");

    // Fill past the array size: no fill takes the retired entry, and it reports nothing
    for (int r = 1; r <= NG + 2; r++) begin
      other = giant_entry(r);
      do_fill(other);
      do_lookup(key_of(other), hit, idx, had_error);
      check(hit && idx != first_idx && !had_error, $sformatf("fill %0d placed outside the retired entry", r));
    end
    check(!u_dut.data_r[first_idx][GIANT_DATA_W-1], "retired entry stays invalid");
    fence_op = '0;
    fence_op.kind = FK_VMA;
    fence_op.has_asid = 1'b1;
    fence_op.asid = 16'h7777;
    @(negedge clk);
    fence_start = 1'b1;
    @(negedge clk);
    fence_start = 1'b0;
    step(4);
    expect_reports(2, 1'b1, first_idx, "retired entry through fills and a fence");

    // A full list: the entry is freed and keeps being dropped when its error returns
    retire = '0;
    for (int round = 0; round < 2; round++) begin
      int count;
      count = reports.size();
      // Clear everything, then fill the array from entry 0 so that the stuck entry is used
      fence_op = '0;
      @(negedge clk);
      fence_start = 1'b1;
      @(negedge clk);
      fence_start = 1'b0;
      step(4);
      for (int r = 0; r < NG; r++) begin
        other = giant_entry(100 + r);
        do_fill(other);
        do_lookup(key_of(other), hit, idx, had_error);
        if (idx == first_idx) begin
          check(hit && had_error, "refilled stuck entry reads with an error");
          step(4);
          check(reports.size() == count + 2, $sformatf("round %0d: %0d reports, expected 2", round,
                                                        reports.size() - count));
          if (reports.size() == count + 2) begin
            check(!reports[count].stuck && reports[count+1].stuck && reports[count+1].corrected,
                  "full list: correction, then stuck");
          end
          do_lookup(key_of(other), hit, idx, had_error);
          check(!hit, "full list: stuck entry dropped again");
          break;
        end
      end
    end
  endtask

  // Two corrected words are reported in one cycle, so the higher entry's report waits a
  // cycle. A drop of that entry lands while it waits, and a drop counts as UE, so the
  // report that leaves for it must say uncorrected.
  task automatic test_report_merge();
    ist_entry_t g[2];
    int idx[2];
    int low;
    int high;
    int dropped;
    bit hit;
    bit had_error;
    int flip;
    flip = 2 + 4 + 5 + 3 + 5 + 14 + 1 + 16 + 1 + 1 + 2 + 1 + 3 + 3 + 20;
    for (int i = 0; i < 2; i++) begin
      g[i] = giant_entry(10 + i);
      do_fill(g[i]);
      do_lookup(key_of(g[i]), hit, idx[i], had_error);
      check(hit && !had_error, "clean fill hits");
    end
    check(idx[0] != idx[1], "two fills take two entries");
    low  = idx[0] < idx[1] ? idx[0] : idx[1];
    high = idx[0] < idx[1] ? idx[1] : idx[0];
    dropped = idx[0] < idx[1] ? 1 : 0;

    // A PPN bit flipped in both words
    @(negedge clk);
    u_dut.data_r[low][flip]  = !u_dut.data_r[low][flip];
    u_dut.data_r[high][flip] = !u_dut.data_r[high][flip];
    reports.delete();

    // Both slices ask for a scrub in one cycle, then slice 0 drops the higher entry
    @(negedge clk);
    for (int s = 0; s < NS; s++) begin
      fix_valid[s] = 1'b1;
      fix[s].drop = 1'b0;
      fix[s].idx = GIANT_W'(s == 0 ? low : high);
      fix[s].syndrome = '1;
    end
    @(negedge clk);
    fix_valid[1] = 1'b0;
    fix[0].drop = 1'b1;
    fix[0].idx = GIANT_W'(high);
    @(negedge clk);
    fix_valid[0] = 1'b0;
    step(6);

    begin
      int low_ce;
      int high_ue;
      low_ce  = 0;
      high_ue = 0;
      foreach (reports[i]) begin
        if (int'(reports[i].index) == low && reports[i].corrected) low_ce++;
        if (int'(reports[i].index) == high && !reports[i].corrected) high_ue++;
      end
      check(low_ce == 1, $sformatf("lower entry: %0d corrected reports, expected 1", low_ce));
      check(high_ue == 1, $sformatf("dropped entry: %0d uncorrected reports, expected 1", high_ue));
    end
    do_lookup(key_of(g[dropped]), hit, idx[dropped], had_error);
    check(!hit, "dropped entry no longer hits");
  endtask

  // Every entry retired: a fill is taken and not written, and an armed injection waits
  task automatic test_all_retired();
    ist_entry_t g;
    bit hit;
    bit had_error;
    int idx;
    for (int e = 0; e < RETIRE_ENTRIES && e < NG; e++) begin
      retire[e].valid = 1'b1;
      retire[e].index = SET_W'(e);
    end
    inj.armed = 1'b1;
    inj.bit0 = 9'd3;
    g = giant_entry(5);
    do_fill(g);
    step(2);
    check(injections == 0, "injection not taken by an unwritten fill");
    do_lookup(key_of(g), hit, idx, had_error);
    check(!hit, "fill into a fully retired array is not written");
    for (int e = 0; e < NG; e++) check(!u_dut.data_r[e][GIANT_DATA_W-1], "every entry stays invalid");
    retire[1] = '0;
    do_fill(g);
    do_lookup(key_of(g), hit, idx, had_error);
    check(hit && idx == 1 && had_error, "the freed entry takes the fill and its injection");
    check(injections == 1, "injection taken once");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "stuck";
    idle_inputs();
    retire = '0;
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(2);
    case (test)
      "stuck": test_stuck();
      "report_merge": test_report_merge();
      "all_retired": begin
        if (NG <= RETIRE_ENTRIES) test_all_retired();
        else check(0, "all_retired needs at most four entries");
      end
      default: check(0, {"unknown test ", test});
    endcase
    step(4);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s (%0d errors)", test, errors);
    $finish;
  end

endmodule
