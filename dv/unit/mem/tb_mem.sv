// ist_mem unit testbench with an out-of-order AXI4 read slave
module tb_mem;
  import ist_pkg::*;

  localparam int NUM_WALKERS = 16;
  localparam int NUM_IDS = 16;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int ANSWER_BOUND = 2_000;
  localparam longint unsigned SEED = 64'h0a11_ce55_7e57_0042;

  // Read attributes that the block promises (see ist_mem): one 8-byte INCR beat,
  // write-back cacheable, privileged non-secure data
  localparam logic [7:0] EXP_LEN = 8'd0;
  localparam logic [2:0] EXP_SIZE = 3'd3;
  localparam logic [1:0] EXP_BURST = 2'b01;
  localparam logic [3:0] EXP_CACHE = 4'b1111;
  localparam logic [2:0] EXP_PROT = 3'b011;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic rd_valid;
  logic rd_ready;
  ist_mem_rd_t rd;
  logic amo_valid;
  logic amo_ready;
  ist_mem_amo_t amo;
  logic rsp_valid;
  ist_mem_rsp_t rsp;
  logic [NUM_WALKERS-1:0] busy;

  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [PA_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [5:0] awatop;
  logic wvalid;
  logic wready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [PA_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  always #5 clk = ~clk;

  ist_mem #(
      .NUM_WALKERS(NUM_WALKERS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rd_valid(rd_valid),
      .o_rd_ready(rd_ready),
      .i_rd(rd),
      .i_amo_valid(amo_valid),
      .o_amo_ready(amo_ready),
      .i_amo(amo),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .o_busy(busy),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid(awid),
      .o_axi_awaddr(awaddr),
      .o_axi_awlen(awlen),
      .o_axi_awsize(awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock(awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot(awprot),
      .o_axi_awatop(awatop),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(wready),
      .o_axi_wdata(wdata),
      .o_axi_wstrb(wstrb),
      .o_axi_wlast(wlast),
      .i_axi_bvalid(bvalid),
      .o_axi_bready(bready),
      .i_axi_bid(bid),
      .i_axi_bresp(bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid(arid),
      .o_axi_araddr(araddr),
      .o_axi_arlen(arlen),
      .o_axi_arsize(arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock(arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot(arprot),
      .i_axi_rvalid(rvalid),
      .o_axi_rready(rready),
      .i_axi_rid(rid),
      .i_axi_rdata(rdata),
      .i_axi_rresp(rresp),
      .i_axi_rlast(rlast)
  );

  // Random numbers (xorshift64*)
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

  // Memory contents are a fixed function of the address
  function automatic logic [63:0] mem_word(logic [PA_W-1:0] addr);
    logic [63:0] x;
    x = {8'h00, addr} * 64'h9E37_79B9_7F4A_7C15;
    return x ^ (x >> 29);
  endfunction

  // Bookkeeping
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

  // Scoreboard state
  typedef struct {
    logic [WALK_W-1:0] walk;
    logic [PA_W-1:0]   addr;
    longint            born;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    longint              due;
  } pending_t;

  typedef struct {
    logic [WALK_W-1:0] walk;
    logic [63:0]       data;
    bit                err;
  } answer_t;

  read_t not_issued[$];  // accepted, not yet seen on AR
  read_t in_flight[$];  // accepted, response not yet delivered on o_rsp
  pending_t slave_q[$];  // AR seen, R not yet sent
  answer_t answers[$];  // R sent, o_rsp not yet seen
  int walk_count[NUM_WALKERS];
  int axi_outstanding;  // accepted reads whose R beat has not been sent
  int accepted_total;
  int answered_total;
  int error_total;

  // Slave and driver knobs
  int arready_pct;
  int rvalid_pct;
  int latency_min;
  int latency_max;
  int err_pct;
  int req_pct;
  bit hold_responses;
  logic last_ar_stall;
  logic [AXI_ID_W-1:0] last_arid;
  logic [PA_W-1:0] last_araddr;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int find_in_flight(logic [WALK_W-1:0] walk, logic [PA_W-1:0] addr);
    foreach (in_flight[i]) begin
      if (in_flight[i].walk == walk && in_flight[i].addr == addr) return i;
    end
    return -1;
  endfunction

  function automatic bit addr_in_use(logic [PA_W-1:0] addr);
    foreach (in_flight[i]) begin
      if (in_flight[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [PA_W-1:0] fresh_addr();
    logic [PA_W-1:0] a;
    do a = PA_W'(rand64()) & ~PA_W'(7); while (addr_in_use(a));
    return a;
  endfunction

  // One clock cycle: sample handshakes, clock, check, drive the next cycle
  task automatic tick(bit drive_requests = 1'b1);
    bit rd_take;
    bit ar_take;
    bit r_sent;
    read_t taken_rd;
    logic [AXI_ID_W-1:0] ar_id;
    logic [PA_W-1:0] ar_addr;
    logic [AXI_ID_W-1:0] r_id;
    logic [63:0] r_data;
    logic [1:0] r_resp;

    // Handshakes of the ending cycle
    rd_take = rd_valid && rd_ready;
    taken_rd = '{walk: rd.walk, addr: rd.addr, born: cycle};
    ar_take = arvalid && arready;
    last_ar_stall = arvalid && !arready;
    last_arid = arid;
    last_araddr = araddr;
    ar_id = arid;
    ar_addr = araddr;
    r_sent = rvalid;
    r_id = rid;
    r_data = rdata;
    r_resp = rresp;

    @(posedge clk);
    #1;
    if (!rst_n) return;

    // Stability of a stalled AR
    if (last_ar_stall) begin
      check(arvalid, "arvalid dropped before arready");
      check(arid == last_arid && araddr == last_araddr, "AR payload changed while stalled");
    end

    if (rd_take) begin
      not_issued.push_back(taken_rd);
      in_flight.push_back(taken_rd);
      walk_count[taken_rd.walk]++;
      axi_outstanding++;
      accepted_total++;
    end

    if (ar_take) begin
      int hit;
      hit = -1;
      foreach (not_issued[i]) begin
        if (not_issued[i].addr == ar_addr && hit < 0) hit = i;
      end
      check(hit >= 0, $sformatf("AR address %h was never requested", ar_addr));
      if (hit >= 0) not_issued.delete(hit);
      foreach (slave_q[i]) check(slave_q[i].id != ar_id, $sformatf("AR ID %0d reused while outstanding", ar_id));
      check(ar_addr[2:0] == 3'b000, "AR address not 8-byte aligned");
      slave_q.push_back('{id: ar_id, addr: ar_addr,
                        due: cycle + longint'(latency_min + rand_below(latency_max - latency_min + 1))});
    end

    if (r_sent) begin
      int hit;
      hit = -1;
      foreach (slave_q[i]) begin
        if (slave_q[i].id == r_id) hit = i;
      end
      if (hit >= 0) begin
        int owner;
        owner = -1;
        foreach (in_flight[i]) begin
          if (in_flight[i].addr == slave_q[hit].addr && owner < 0) owner = i;
        end
        check(owner >= 0, "slave answered an address with no request");
        if (owner >= 0) begin
          answers.push_back('{walk: in_flight[owner].walk, data: r_data,
                            err: (r_resp == RESP_SLVERR) || (r_resp == RESP_DECERR)});
        end
        slave_q.delete(hit);
        axi_outstanding--;
      end
    end

    // Response toward the walker
    if (rsp_valid) begin
      int hit;
      hit = -1;
      foreach (answers[i]) begin
        if (hit < 0 && answers[i].walk == rsp.walk && answers[i].data == rsp.data && answers[i].err == rsp.err) hit = i;
      end
      check(hit >= 0, $sformatf("unexpected response walk %0d data %h err %0b", rsp.walk, rsp.data, rsp.err));
      check(rsp.amo == 1'b0, "read response flagged as AtomicCompare");
      if (hit >= 0) begin
        int owner;
        answers.delete(hit);
        error_total += int'(rsp.err);
        owner = -1;
        foreach (in_flight[i]) begin
          if (owner < 0 && in_flight[i].walk == rsp.walk && mem_word(in_flight[i].addr) == rsp.data) owner = i;
        end
        check(owner >= 0, "response data is not the word at any address in flight for that walk");
        if (owner >= 0) begin
          check(cycle - in_flight[owner].born < longint'(ANSWER_BOUND), "response later than the bound");
          in_flight.delete(owner);
        end
        answered_total++;
      end
    end

    // Busy covers a walk from acceptance until its last response has been shown
    for (int w = 0; w < NUM_WALKERS; w++) begin
      check(busy[w] == (walk_count[w] > 0), $sformatf("busy[%0d] %0b with %0d reads", w, busy[w], walk_count[w]));
    end
    if (rsp_valid) walk_count[rsp.walk]--;

    // Fixed signals
    check(rready == 1'b1, "rready low");
    check(!awvalid && !wvalid && bready, "write channels not idle");
    check(!amo_ready, "amo_ready high in the native build");
    if (arvalid) begin
      check(arlen == EXP_LEN && arsize == EXP_SIZE && arburst == EXP_BURST, "AR burst fields");
      check(arlock == 1'b0 && arcache == EXP_CACHE && arprot == EXP_PROT, "AR attribute fields");
    end
    if (axi_outstanding >= NUM_IDS) check(!rd_ready, "ready with every ID in use");

    // Drive the next cycle
    arready = rand_below(100) < arready_pct;

    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = RESP_OKAY;
    if (!hold_responses && rand_below(100) < rvalid_pct) begin
      int ready_idx[$];
      foreach (slave_q[i]) begin
        if (slave_q[i].due <= cycle) ready_idx.push_back(i);
      end
      if (ready_idx.size() > 0) begin
        int pick;
        int roll;
        pick = ready_idx[rand_below(ready_idx.size())];
        rvalid = 1'b1;
        rid = slave_q[pick].id;
        rdata = mem_word(slave_q[pick].addr);
        roll = rand_below(100);
        if (roll < err_pct / 2) rresp = RESP_SLVERR;
        else if (roll < err_pct) rresp = RESP_DECERR;
      end
    end
    rlast = 1'b1;

    // Hold a request that was not taken, else maybe offer a new one
    if (!(rd_valid && !rd_take)) begin
      rd_valid = 1'b0;
      if (drive_requests && rand_below(100) < req_pct) begin
        rd_valid = 1'b1;
        rd.walk  = WALK_W'(rand_below(NUM_WALKERS));
        rd.addr  = fresh_addr();
      end
    end
  endtask

  task automatic reset_models();
    not_issued.delete();
    in_flight.delete();
    slave_q.delete();
    answers.delete();
    for (int w = 0; w < NUM_WALKERS; w++) walk_count[w] = 0;
    axi_outstanding = 0;
    last_ar_stall   = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rd_valid = 1'b0;
    rvalid = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    reset_models();
    rst_n = 1'b1;
  endtask

  task automatic drain(int limit = 3000);
    int n;
    n = 0;
    while ((in_flight.size() > 0 || rd_valid) && n < limit) begin
      tick(1'b0);
      n++;
    end
    check(in_flight.size() == 0, $sformatf("%0d reads never answered", in_flight.size()));
    check(!rd_valid, "a request was never accepted");
    repeat (3) tick(1'b0);
  endtask

  task automatic set_knobs(int ar_pct, int r_pct, int lat_min, int lat_max, int err, int req);
    arready_pct = ar_pct;
    rvalid_pct = r_pct;
    latency_min = lat_min;
    latency_max = lat_max;
    err_pct = err;
    req_pct = req;
    hold_responses = 1'b0;
  endtask

  // Tests
  task automatic test_random(string name, int cycles, int ar_pct, int r_pct, int lat_min, int lat_max, int err,
                             int req);
    int start_total;
    begin_test(name);
    do_reset();
    set_knobs(ar_pct, r_pct, lat_min, lat_max, err, req);
    start_total = answered_total;
    repeat (cycles) tick();
    drain();
    check(answered_total - start_total > cycles / 20, $sformatf("only %0d answers", answered_total - start_total));
    end_test();
  endtask

  // Sixteen reads use every ID, the next waits until a response frees one
  task automatic test_exhaustion();
    int accepted;
    begin_test("id_exhaustion");
    do_reset();
    set_knobs(100, 100, 1, 1, 0, 100);
    hold_responses = 1'b1;
    accepted = accepted_total;
    repeat (40) tick();
    check(accepted_total - accepted == NUM_IDS, $sformatf(
          "%0d reads taken with responses held", accepted_total - accepted));
    check(rd_valid && !rd_ready, "seventeenth read must wait");
    check(busy != '0, "busy with reads held");
    hold_responses = 1'b0;
    rvalid_pct = 100;
    req_pct = 0;
    drain();
    check(busy == '0, "busy clear after every response");
    end_test();
  endtask

  // Sixteen reads are accepted back to back while the slave keeps up
  task automatic test_back_to_back();
    int streak;
    int best;
    begin_test("back_to_back");
    do_reset();
    set_knobs(100, 100, 60, 60, 0, 100);
    streak = 0;
    best   = 0;
    for (int i = 0; i < 40; i++) begin
      streak = (rd_valid && rd_ready) ? streak + 1 : 0;
      if (streak > best) best = streak;
      tick();
    end
    check(best >= NUM_IDS, $sformatf("longest run of accepted reads %0d", best));
    req_pct = 0;
    drain();
    end_test();
  endtask

  // Every response carries an error, which must reach the walker
  task automatic test_errors();
    int errors_before;
    int answers_before;
    begin_test("slverr_decerr");
    do_reset();
    errors_before  = error_total;
    answers_before = answered_total;
    set_knobs(70, 60, 2, 30, 100, 60);
    repeat (2000) tick();
    drain();
    check(error_total - errors_before == answered_total - answers_before && error_total > errors_before,
          "every response of an erroring slave flagged");
    set_knobs(70, 60, 2, 30, 50, 60);
    repeat (2000) tick();
    drain();
    end_test();
  endtask

  // One walk with several reads in flight keeps busy until its last response
  task automatic test_busy_one_walk();
    begin_test("busy_tracking");
    do_reset();
    set_knobs(100, 100, 5, 80, 10, 0);
    for (int i = 0; i < 6; i++) begin
      rd_valid = 1'b1;
      rd.walk  = 4'd9;
      rd.addr  = fresh_addr();
      tick(1'b0);
      while (rd_valid && !rd_ready) tick(1'b0);
    end
    drain();
    for (int w = 0; w < NUM_WALKERS; w++) check(!busy[w], "busy after drain");
    end_test();
  endtask

  // Reset in mid-traffic, with the slave reset alongside, then a read in the first cycle
  task automatic test_reset_traffic();
    begin_test("reset_in_traffic");
    do_reset();
    set_knobs(80, 50, 10, 60, 10, 70);
    repeat (300) tick();
    check(in_flight.size() > 0, "traffic in flight before reset");
    rst_n = 1'b0;
    rd_valid = 1'b0;
    rvalid = 1'b0;
    @(posedge clk);
    #1;
    check(!rsp_valid, "no response in reset");
    repeat (2) @(posedge clk);
    #1;
    reset_models();
    check(busy == '0 && !arvalid && !rsp_valid, "idle after reset");
    rst_n = 1'b1;
    check(rd_ready, "ready in the first cycle after reset");
    rd_valid = 1'b1;
    rd.walk  = 4'd3;
    rd.addr  = fresh_addr();
    set_knobs(100, 100, 3, 3, 0, 0);
    tick(1'b0);
    check(accepted_total > 0 && in_flight.size() == 1, "first read after reset taken");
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
    rd_valid = 1'b0;
    rd = '0;
    amo_valid = 1'b0;
    amo = '0;
    awready = 1'b1;
    wready = 1'b1;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b1;
    accepted_total = 0;
    answered_total = 0;
    error_total = 0;
    reset_models();

    test_random("random_fast", 5000, 90, 90, 1, 8, 5, 80);
    test_random("random_slow_out_of_order", 8000, 50, 40, 20, 200, 5, 60);
    test_random("random_ar_backpressure", 5000, 20, 80, 1, 40, 5, 90);
    test_exhaustion();
    test_back_to_back();
    test_errors();
    test_busy_one_walk();
    test_reset_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
