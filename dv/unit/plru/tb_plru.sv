// ist_plru unit testbench
module tb_plru;
  parameter int N = 48;
  localparam int IDX_W = $clog2(N);
  localparam int FILLS = 2000;
  localparam int RANDOM_CYCLES = 50000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             touch = 1'b0;
  logic [IDX_W-1:0] touch_idx = '0;
  logic             ahead_valid = 1'b0;
  logic [IDX_W-1:0] ahead_idx = '0;
  logic [IDX_W-1:0] victim;

  always #5 clk = ~clk;

  ist_plru #(
      .N(N)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_touch(touch),
      .i_touch_idx(touch_idx),
      .i_ahead_valid(ahead_valid),
      .i_ahead_idx(ahead_idx),
      .o_victim(victim)
  );

  int unsigned errors;
  int unsigned checks;

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR N=%0d: %s", N, what);
  endfunction

  // Inputs change one time unit after the clock edge and are read one unit later
  task automatic settle();
    #1;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic reset();
    rst_n = 1'b0;
    touch = 1'b0;
    ahead_valid = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
  endtask

  task automatic touch_one(int index);
    touch = 1'b1;
    touch_idx = IDX_W'(index);
    next_cycle();
    touch = 1'b0;
  endtask

  // Every N consecutive victims name each entry exactly once
  function automatic void check_windows(int chosen[$], string what);
    int count[N];
    int last_seen[N];
    foreach (last_seen[e]) last_seen[e] = -1;
    foreach (chosen[k]) begin
      checks++;
      if (chosen[k] < 0 || chosen[k] >= N) begin
        fail($sformatf("%s: victim %0d out of range at fill %0d", what, chosen[k], k));
        return;
      end
      if (last_seen[chosen[k]] >= 0 && k - last_seen[chosen[k]] != N) begin
        fail($sformatf("%s: entry %0d chosen at fills %0d and %0d", what, chosen[k], last_seen[chosen[k]], k));
      end
      last_seen[chosen[k]] = k;
      count[chosen[k]]++;
    end
    for (int e = 0; e < N; e++) begin
      checks++;
      if (count[e] < chosen.size() / N) begin
        fail($sformatf("%s: entry %0d chosen %0d times in %0d fills", what, e, count[e], chosen.size()));
      end
    end
  endfunction

  // Fills that each take the victim, one at a time or back to back with the one ahead
  task automatic victim_fills(bit pipelined, string what);
    int chosen[$];
    int ahead;
    ahead = -1;
    for (int k = 0; k < FILLS; k++) begin
      ahead_valid = pipelined && ahead >= 0;
      ahead_idx = IDX_W'(ahead >= 0 ? ahead : 0);
      touch = pipelined && ahead >= 0;
      touch_idx = ahead_idx;
      settle();
      if (pipelined) begin
        chosen.push_back(int'(victim));
        if (ahead >= 0 && int'(victim) == ahead) fail($sformatf("%s: fill %0d took the slot ahead", what, k));
        ahead = int'(victim);
        next_cycle();
      end else begin
        chosen.push_back(int'(victim));
        touch_one(int'(victim));
      end
    end
    touch = 1'b0;
    ahead_valid = 1'b0;
    check_windows(chosen, what);
  endtask

  task automatic test_victim_cycle();
    reset();
    for (int e = 0; e < N; e++) touch_one(e);
    victim_fills(1'b0, "after touching every entry in order");
    reset();
    for (int e = N - 1; e >= 0; e--) touch_one(e);
    victim_fills(1'b1, "back to back after touching every entry in reverse");
    reset();
    for (int k = 0; k < 10 * N; k++) touch_one($urandom_range(N - 1));
    victim_fills(1'b0, "after random touches");
    reset();
    for (int k = 0; k < 10 * N; k++) touch_one($urandom_range(N - 1));
    victim_fills(1'b1, "back to back after random touches");
  endtask

  // Random touches and fills ahead; the victim is never the entry touched last nor the one ahead
  task automatic test_last_touched();
    int last;
    reset();
    last = -1;
    for (int k = 0; k < RANDOM_CYCLES; k++) begin
      touch = $urandom_range(1);
      touch_idx = IDX_W'($urandom_range(N - 1));
      ahead_valid = $urandom_range(1);
      ahead_idx = ($urandom_range(3) == 0 && last >= 0) ? IDX_W'(last) : IDX_W'($urandom_range(N - 1));
      settle();
      checks++;
      if (int'(victim) >= N) fail($sformatf("cycle %0d: victim %0d out of range", k, victim));
      if (last >= 0 && int'(victim) == last) fail($sformatf("cycle %0d: victim %0d was touched last", k, victim));
      if (ahead_valid && victim == ahead_idx) fail($sformatf("cycle %0d: victim %0d is the fill ahead", k, victim));
      if (touch) last = int'(touch_idx);
      if ($urandom_range(999) == 0) begin
        reset();
        last = -1;
      end else begin
        next_cycle();
      end
    end
    touch = 1'b0;
    ahead_valid = 1'b0;
  endtask

  int passed = 0;
  int failed = 0;

  task automatic run_test(string name);
    errors = 0;
    checks = 0;
    if (name == "victim_cycle") test_victim_cycle();
    else test_last_touched();
    if (errors == 0 && checks > 0) begin
      $display("PASS %s N=%0d (%0d checks)", name, N, checks);
      passed++;
    end else begin
      $display("FAIL %s N=%0d (%0d errors)", name, N, errors);
      failed++;
    end
  endtask

  initial begin
    string name;
    int    seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "";
    if (name == "" || name == "victim_cycle") run_test("victim_cycle");
    if (name == "" || name == "last_touched") run_test("last_touched");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
