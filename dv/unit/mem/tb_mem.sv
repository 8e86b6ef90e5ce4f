// ist_mem unit testbench with an out-of-order AXI slave for reads and AtomicCompare
module tb_mem;
  import ist_pkg::*;

  localparam bit FULL = ist_cfg_pkg::FULL_BUILD;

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

  // AtomicCompare: AWATOP 110001, INCR from the lower half of the 16-byte container, WRAP
  // from the upper half
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam logic [1:0] BURST_WRAP = 2'b10;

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
    bit                amo;
    logic [PA_W-1:0]   addr;
  } answer_t;

  typedef struct {
    logic [WALK_W-1:0] walk;
    logic [PA_W-1:0]   addr;
    logic [63:0]       compare;
    logic [63:0]       swap;
    longint            born;
  } amo_t;

  // An AtomicCompare that the slave has carried out, with its R and B still to send
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [WALK_W-1:0]   walk;
    logic [PA_W-1:0]     addr;
    logic [63:0]         old;
    bit                  r_err;
    bit                  b_err;
    bit                  r_sent;
    bit                  b_sent;
    longint              r_due;
    longint              b_due;
    longint              r_cycle;
  } slave_amo_t;

  read_t not_issued[$];  // accepted, not yet seen on AR
  read_t in_flight[$];  // accepted, response not yet delivered on o_rsp
  pending_t slave_q[$];  // AR seen, R not yet sent
  answer_t answers[$];  // every response sent, o_rsp not yet seen
  amo_t amo_not_issued[$];  // accepted, not yet carried out by the slave
  amo_t amo_in_flight[$];  // accepted, response not yet delivered on o_rsp
  pending_t aw_q[$];  // AW seen, waiting for its two W beats
  logic [63:0] w_q[$];  // W beats not yet matched to an AW
  bit w_last_q[$];
  slave_amo_t slave_amo[$];
  logic [63:0] mem_written[logic [PA_W-1:0]];
  bit id_out[NUM_IDS];  // ID seen on AR or AW and some response still unsent
  int walk_count[NUM_WALKERS];
  int axi_outstanding;  // accepted transactions whose responses have not all been sent
  int accepted_total;
  int answered_total;
  int error_total;
  int amo_answered_total;
  bit stall_due;  // a B completed an atomic whose R came earlier, so R and B wait one cycle

  // Slave and driver knobs
  int arready_pct;
  int rvalid_pct;
  int latency_min;
  int latency_max;
  int err_pct;
  int req_pct;
  int amo_pct;
  int awready_pct;
  int wready_pct;
  int bvalid_pct;
  int amo_r_min;
  int amo_r_max;
  int amo_b_min;
  int amo_b_max;
  int amo_match_pct;
  int force_r_resp;  // response code for every atomic R beat, or -1
  int force_b_resp;
  bit hold_responses;
  bit hold_b;
  logic last_ar_stall;
  logic [AXI_ID_W-1:0] last_arid;
  logic [PA_W-1:0] last_araddr;
  logic last_aw_stall;
  logic [AXI_ID_W-1:0] last_awid;
  logic [PA_W-1:0] last_awaddr;
  logic last_w_stall;
  logic [63:0] last_wdata;
  logic last_wlast;
  longint last_r_amo_cycle;
  longint last_b_cycle;
  longint last_amo_rsp_cycle;
  logic [AXI_ID_W-1:0] last_aw_id;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [63:0] mem_value(logic [PA_W-1:0] addr);
    if (mem_written.exists(addr)) return mem_written[addr];
    return mem_word(addr);
  endfunction

  function automatic bit addr_in_use(logic [PA_W-1:0] addr);
    foreach (in_flight[i]) begin
      if (in_flight[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reads stay below the atomic pool, so atomics never change what a read returns
  function automatic logic [PA_W-1:0] fresh_addr();
    logic [PA_W-1:0] a;
    do begin
      a = PA_W'(rand64()) & ~PA_W'(7);
      a[PA_W-1] = 1'b0;
    end while (addr_in_use(a));
    return a;
  endfunction

  localparam logic [PA_W-1:0] AMO_POOL = {1'b1, 55'h0};
  localparam int AMO_POOL_WORDS = 32;

  function automatic bit amo_addr_in_use(logic [PA_W-1:0] addr);
    foreach (amo_in_flight[i]) begin
      if (amo_in_flight[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find_slave_amo(logic [AXI_ID_W-1:0] id);
    foreach (slave_amo[i]) begin
      if (slave_amo[i].id == id) return i;
    end
    return -1;
  endfunction

  function automatic bit resp_err(logic [1:0] resp);
    return (resp == RESP_SLVERR) || (resp == RESP_DECERR);
  endfunction

  function automatic logic [1:0] roll_resp();
    int roll;
    roll = rand_below(100);
    if (roll < err_pct / 2) return RESP_SLVERR;
    if (roll < err_pct) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // Both responses of an atomic have been sent
  task automatic amo_complete(int k);
    answers.push_back('{walk: slave_amo[k].walk, data: slave_amo[k].old, err: slave_amo[k].r_err || slave_amo[k].b_err,
                      amo: 1'b1, addr: slave_amo[k].addr});
    id_out[slave_amo[k].id] = 1'b0;
    slave_amo.delete(k);
    axi_outstanding--;
  endtask

  // One clock cycle: sample handshakes, clock, check, drive the next cycle
  task automatic tick(bit drive_requests = 1'b1);
    bit rd_take;
    bit amo_take;
    bit ar_take;
    bit aw_take;
    bit w_take;
    bit r_sent;
    bit b_sent;
    bit r_held;
    bit b_held;
    read_t taken_rd;
    amo_t taken_amo;
    logic [AXI_ID_W-1:0] ar_id;
    logic [PA_W-1:0] ar_addr;
    logic [AXI_ID_W-1:0] aw_id;
    logic [PA_W-1:0] aw_addr;
    logic [7:0] aw_len;
    logic [2:0] aw_size;
    logic [1:0] aw_burst;
    logic [5:0] aw_atop;
    logic aw_lock;
    logic [3:0] aw_cache;
    logic [2:0] aw_prot;
    logic [63:0] w_data;
    logic [7:0] w_strb;
    logic w_last;
    logic [AXI_ID_W-1:0] r_id;
    logic [63:0] r_data;
    logic [1:0] r_resp;
    logic [AXI_ID_W-1:0] b_id;
    logic [1:0] b_resp;
    bit stall_now;

    // Handshakes of the ending cycle, sampled once the ready signals have settled on this
    // cycle's requests
    #2;
    rd_take = rd_valid && rd_ready;
    amo_take = amo_valid && amo_ready;
    taken_rd = '{walk: rd.walk, addr: rd.addr, born: cycle};
    taken_amo = '{walk: amo.walk, addr: amo.addr, compare: amo.compare, swap: amo.swap, born: cycle};
    ar_take = arvalid && arready;
    last_ar_stall = arvalid && !arready;
    last_arid = arid;
    last_araddr = araddr;
    ar_id = arid;
    ar_addr = araddr;
    aw_take = awvalid && awready;
    last_aw_stall = awvalid && !awready;
    last_awid = awid;
    last_awaddr = awaddr;
    aw_id = awid;
    aw_addr = awaddr;
    aw_len = awlen;
    aw_size = awsize;
    aw_burst = awburst;
    aw_atop = awatop;
    aw_lock = awlock;
    aw_cache = awcache;
    aw_prot = awprot;
    w_take = wvalid && wready;
    last_w_stall = wvalid && !wready;
    last_wdata = wdata;
    last_wlast = wlast;
    w_data = wdata;
    w_strb = wstrb;
    w_last = wlast;
    r_sent = rvalid && rready;
    r_held = rvalid && !rready;
    r_id = rid;
    r_data = rdata;
    r_resp = rresp;
    b_sent = bvalid && bready;
    b_held = bvalid && !bready;
    b_id = bid;
    b_resp = bresp;
    stall_now = stall_due;

    @(posedge clk);
    #1;
    if (!rst_n) return;

    // Stability of stalled address and data beats
    if (last_ar_stall) begin
      check(arvalid, "arvalid dropped before arready");
      check(arid == last_arid && araddr == last_araddr, "AR payload changed while stalled");
    end
    if (last_aw_stall) begin
      check(awvalid, "awvalid dropped before awready");
      check(awid == last_awid && awaddr == last_awaddr, "AW payload changed while stalled");
    end
    if (last_w_stall) begin
      check(wvalid, "wvalid dropped before wready");
      check(wdata == last_wdata && wlast == last_wlast, "W payload changed while stalled");
    end

    if (stall_now) check(!r_sent && !b_sent, "response taken in the held cycle");
    stall_due = 1'b0;

    if (rd_take) begin
      not_issued.push_back(taken_rd);
      in_flight.push_back(taken_rd);
      walk_count[taken_rd.walk]++;
      axi_outstanding++;
      accepted_total++;
    end
    if (amo_take) begin
      check(FULL, "atomic accepted in the native build");
      amo_not_issued.push_back(taken_amo);
      amo_in_flight.push_back(taken_amo);
      walk_count[taken_amo.walk]++;
      axi_outstanding++;
      accepted_total++;
    end
    check(!(rd_take && amo_take), "read and atomic accepted in one cycle");

    if (ar_take) begin
      int hit;
      hit = -1;
      foreach (not_issued[i]) begin
        if (not_issued[i].addr == ar_addr && hit < 0) hit = i;
      end
      check(hit >= 0, $sformatf("AR address %h was never requested", ar_addr));
      if (hit >= 0) not_issued.delete(hit);
      check(!id_out[ar_id], $sformatf("AR ID %0d reused while outstanding", ar_id));
      id_out[ar_id] = 1'b1;
      check(ar_addr[2:0] == 3'b000, "AR address not 8-byte aligned");
      slave_q.push_back('{id: ar_id, addr: ar_addr,
                        due: cycle + longint'(latency_min + rand_below(latency_max - latency_min + 1))});
    end

    if (aw_take) begin
      check(!id_out[aw_id], $sformatf("AW ID %0d reused while outstanding", aw_id));
      id_out[aw_id] = 1'b1;
      last_aw_id = aw_id;
      check(aw_len == 8'd1 && aw_size == 3'd3, "AtomicCompare must be two 8-byte beats");
      check(aw_atop == ATOP_COMPARE, $sformatf("awatop %b", aw_atop));
      check(aw_burst == (aw_addr[3] ? BURST_WRAP : EXP_BURST), $sformatf(
            "awburst %b for address %h", aw_burst, aw_addr));
      check(aw_lock == 1'b0 && aw_cache == EXP_CACHE && aw_prot == EXP_PROT, "AW attribute fields");
      aw_q.push_back('{id: aw_id, addr: aw_addr, due: 0});
    end

    if (w_take) begin
      check(w_strb == 8'hFF, "W strobes");
      w_q.push_back(w_data);
      w_last_q.push_back(w_last);
    end

    // The slave carries out an atomic once its address and both data beats are in
    if (aw_q.size() > 0 && w_q.size() >= 2) begin
      pending_t head;
      int hit;
      slave_amo_t op;
      head = aw_q.pop_front();
      check(!w_last_q[0] && w_last_q[1], "wlast must mark the second beat only");
      hit = -1;
      foreach (amo_not_issued[i]) begin
        if (hit < 0 && amo_not_issued[i].addr == head.addr) hit = i;
      end
      check(hit >= 0, $sformatf("AW address %h was never requested", head.addr));
      op.id = head.id;
      op.addr = head.addr;
      op.old = mem_value(head.addr);
      op.r_err = force_r_resp >= 0 ? resp_err(2'(force_r_resp)) : resp_err(roll_resp());
      op.b_err = force_b_resp >= 0 ? resp_err(2'(force_b_resp)) : resp_err(roll_resp());
      op.r_sent = 1'b0;
      op.b_sent = 1'b0;
      op.r_due = cycle + longint'(amo_r_min + rand_below(amo_r_max - amo_r_min + 1));
      op.b_due = cycle + longint'(amo_b_min + rand_below(amo_b_max - amo_b_min + 1));
      op.r_cycle = 0;
      op.walk = '0;
      if (hit >= 0) begin
        check(w_q[0] == amo_not_issued[hit].compare, "first beat is not the compare value");
        check(w_q[1] == amo_not_issued[hit].swap, "second beat is not the swap value");
        op.walk = amo_not_issued[hit].walk;
        // An erroring slave leaves memory alone
        if (!op.r_err && !op.b_err && op.old == w_q[0]) mem_written[head.addr] = w_q[1];
        amo_not_issued.delete(hit);
      end
      void'(w_q.pop_front());
      void'(w_q.pop_front());
      void'(w_last_q.pop_front());
      void'(w_last_q.pop_front());
      slave_amo.push_back(op);
    end

    if (r_sent) begin
      int hit;
      int k;
      hit = -1;
      foreach (slave_q[i]) begin
        if (slave_q[i].id == r_id) hit = i;
      end
      k = find_slave_amo(r_id);
      if (hit >= 0) begin
        int owner;
        owner = -1;
        foreach (in_flight[i]) begin
          if (in_flight[i].addr == slave_q[hit].addr && owner < 0) owner = i;
        end
        check(owner >= 0, "slave answered an address with no request");
        if (owner >= 0) begin
          answers.push_back('{walk: in_flight[owner].walk, data: r_data, err: resp_err(r_resp), amo: 1'b0,
                            addr: in_flight[owner].addr});
        end
        slave_q.delete(hit);
        id_out[r_id] = 1'b0;
        axi_outstanding--;
      end else if (k >= 0) begin
        slave_amo[k].r_sent = 1'b1;
        slave_amo[k].r_cycle = cycle;
        last_r_amo_cycle = cycle;
      end
    end

    if (b_sent) begin
      int k;
      k = find_slave_amo(b_id);
      check(k >= 0, "B sent for no atomic");
      last_b_cycle = cycle;
      if (k >= 0) begin
        slave_amo[k].b_sent = 1'b1;
        if (slave_amo[k].r_sent && slave_amo[k].r_cycle != cycle) stall_due = 1'b1;
      end
    end

    // R and B wait exactly in the cycle after a B that completes an atomic whose R came first
    check(rready == !stall_due && bready == !stall_due, $sformatf(
          "rready %0b bready %0b, expected %0b", rready, bready, !stall_due));

    // An atomic whose R and B have both been sent is due on o_rsp
    for (int k = slave_amo.size() - 1; k >= 0; k--) begin
      if (slave_amo[k].r_sent && slave_amo[k].b_sent) amo_complete(k);
    end

    // Response toward the walker
    if (rsp_valid) begin
      int hit;
      hit = -1;
      foreach (answers[i]) begin
        if (hit < 0 && answers[i].walk == rsp.walk && answers[i].data == rsp.data && answers[i].err == rsp.err &&
            answers[i].amo == rsp.amo)
          hit = i;
      end
      check(hit >= 0, $sformatf(
            "unexpected response walk %0d data %h err %0b amo %0b", rsp.walk, rsp.data, rsp.err, rsp.amo));
      if (hit >= 0) begin
        int owner;
        owner = -1;
        error_total += int'(rsp.err);
        if (answers[hit].amo) begin
          foreach (amo_in_flight[i]) begin
            if (owner < 0 && amo_in_flight[i].addr == answers[hit].addr) owner = i;
          end
          check(owner >= 0, "atomic response for no atomic in flight");
          if (owner >= 0) begin
            check(cycle - amo_in_flight[owner].born < longint'(ANSWER_BOUND), "response later than the bound");
            amo_in_flight.delete(owner);
          end
          amo_answered_total++;
          last_amo_rsp_cycle = cycle;
        end else begin
          foreach (in_flight[i]) begin
            if (owner < 0 && in_flight[i].walk == rsp.walk && mem_word(in_flight[i].addr) == rsp.data) owner = i;
          end
          check(owner >= 0, "response data is not the word at any address in flight for that walk");
          if (owner >= 0) begin
            check(cycle - in_flight[owner].born < longint'(ANSWER_BOUND), "response later than the bound");
            in_flight.delete(owner);
          end
        end
        answers.delete(hit);
        answered_total++;
      end
    end

    // Busy covers a walk from acceptance until its last response has been shown
    for (int w = 0; w < NUM_WALKERS; w++) begin
      check(busy[w] == (walk_count[w] > 0), $sformatf("busy[%0d] %0b with %0d transactions", w, busy[w], walk_count[w]));
    end
    if (rsp_valid) walk_count[rsp.walk]--;

    // Fixed signals
    if (!FULL) begin
      check(!awvalid && !wvalid, "write channels not idle");
      check(!amo_ready, "amo_ready high in the native build");
    end
    if (arvalid) begin
      check(arlen == EXP_LEN && arsize == EXP_SIZE && arburst == EXP_BURST, "AR burst fields");
      check(arlock == 1'b0 && arcache == EXP_CACHE && arprot == EXP_PROT, "AR attribute fields");
    end
    if (axi_outstanding >= NUM_IDS) check(!rd_ready && !amo_ready, "ready with every ID in use");

    // Drive the next cycle
    arready = rand_below(100) < arready_pct;
    awready = rand_below(100) < awready_pct;
    wready  = rand_below(100) < wready_pct;

    if (!r_held) begin
      rvalid = 1'b0;
      rid = '0;
      rdata = '0;
      rresp = RESP_OKAY;
      if (!hold_responses && rand_below(100) < rvalid_pct) begin
        int ready_idx[$];
        int amo_idx[$];
        foreach (slave_q[i]) begin
          if (slave_q[i].due <= cycle) ready_idx.push_back(i);
        end
        foreach (slave_amo[i]) begin
          if (!slave_amo[i].r_sent && slave_amo[i].r_due <= cycle) amo_idx.push_back(i);
        end
        if (ready_idx.size() + amo_idx.size() > 0) begin
          int pick;
          pick = rand_below(ready_idx.size() + amo_idx.size());
          rvalid = 1'b1;
          if (pick < ready_idx.size()) begin
            rid = slave_q[ready_idx[pick]].id;
            rdata = mem_word(slave_q[ready_idx[pick]].addr);
            rresp = roll_resp();
          end else begin
            int k;
            k = amo_idx[pick-ready_idx.size()];
            rid = slave_amo[k].id;
            rdata = slave_amo[k].old;
            rresp = slave_amo[k].r_err ? (force_r_resp >= 0 ? 2'(force_r_resp) : RESP_SLVERR) : RESP_OKAY;
          end
        end
      end
    end
    rlast = 1'b1;

    if (!b_held) begin
      bvalid = 1'b0;
      bid = '0;
      bresp = RESP_OKAY;
      if (!hold_b && rand_below(100) < bvalid_pct) begin
        int amo_idx[$];
        foreach (slave_amo[i]) begin
          if (!slave_amo[i].b_sent && slave_amo[i].b_due <= cycle) amo_idx.push_back(i);
        end
        if (amo_idx.size() > 0) begin
          int k;
          k = amo_idx[rand_below(amo_idx.size())];
          bvalid = 1'b1;
          bid = slave_amo[k].id;
          bresp = slave_amo[k].b_err ? (force_b_resp >= 0 ? 2'(force_b_resp) : RESP_DECERR) : RESP_OKAY;
        end
      end
    end

    // Hold a request that was not taken, else maybe offer a new one
    if (!(rd_valid && !rd_take)) begin
      rd_valid = 1'b0;
      if (drive_requests && rand_below(100) < req_pct) begin
        rd_valid = 1'b1;
        rd.walk  = WALK_W'(rand_below(NUM_WALKERS));
        rd.addr  = fresh_addr();
      end
    end
    if (!(amo_valid && !amo_take)) begin
      amo_valid = 1'b0;
      if (FULL && drive_requests && rand_below(100) < amo_pct) begin
        logic [PA_W-1:0] a;
        a = AMO_POOL + PA_W'(8 * rand_below(AMO_POOL_WORDS));
        if (!amo_addr_in_use(a)) begin
          amo_valid = 1'b1;
          amo.walk = WALK_W'(rand_below(NUM_WALKERS));
          amo.addr = a;
          amo.compare = rand_below(100) < amo_match_pct ? mem_value(a) : rand64();
          amo.swap = rand64();
        end
      end
    end
  endtask

  task automatic reset_models();
    not_issued.delete();
    in_flight.delete();
    slave_q.delete();
    answers.delete();
    amo_not_issued.delete();
    amo_in_flight.delete();
    aw_q.delete();
    w_q.delete();
    w_last_q.delete();
    slave_amo.delete();
    for (int i = 0; i < NUM_IDS; i++) id_out[i] = 1'b0;
    for (int w = 0; w < NUM_WALKERS; w++) walk_count[w] = 0;
    axi_outstanding = 0;
    last_ar_stall = 1'b0;
    last_aw_stall = 1'b0;
    last_w_stall = 1'b0;
    stall_due = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rd_valid = 1'b0;
    amo_valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    reset_models();
    rst_n = 1'b1;
  endtask

  task automatic drain(int limit = 3000);
    int n;
    n = 0;
    while ((in_flight.size() > 0 || amo_in_flight.size() > 0 || rd_valid || amo_valid) && n < limit) begin
      tick(1'b0);
      n++;
    end
    check(in_flight.size() == 0, $sformatf("%0d reads never answered", in_flight.size()));
    check(amo_in_flight.size() == 0, $sformatf("%0d atomics never answered", amo_in_flight.size()));
    check(!rd_valid && !amo_valid, "a request was never accepted");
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
    hold_b = 1'b0;
    amo_pct = 0;
    awready_pct = 100;
    wready_pct = 100;
    bvalid_pct = 100;
    amo_r_min = lat_min;
    amo_r_max = lat_max;
    amo_b_min = lat_min;
    amo_b_max = lat_max;
    amo_match_pct = 50;
    force_r_resp = -1;
    force_b_resp = -1;
  endtask

  task automatic set_amo_knobs(int amo, int aw_pct, int w_pct, int b_pct, int r_min, int r_max, int b_min, int b_max);
    amo_pct = amo;
    awready_pct = aw_pct;
    wready_pct = w_pct;
    bvalid_pct = b_pct;
    amo_r_min = r_min;
    amo_r_max = r_max;
    amo_b_min = b_min;
    amo_b_max = b_max;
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
    bvalid = 1'b0;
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

  // One atomic with fixed R and B latencies; it is answered only after both responses
  task automatic one_amo(logic [WALK_W-1:0] walk, logic [PA_W-1:0] addr, bit equal, int r_lat, int b_lat,
                         int r_resp, int b_resp, bit expect_err);
    logic [63:0] old_value;
    logic [63:0] swap;
    int amo_before;
    int errors_before;
    old_value = mem_value(addr);
    swap = rand64();
    amo_before = amo_answered_total;
    errors_before = error_total;
    set_amo_knobs(0, 100, 100, 100, r_lat, r_lat, b_lat, b_lat);
    force_r_resp = r_resp;
    force_b_resp = b_resp;
    amo_valid = 1'b1;
    amo.walk = walk;
    amo.addr = addr;
    amo.compare = equal ? old_value : ~old_value;
    amo.swap = swap;
    tick(1'b0);
    while (amo_valid && !amo_ready) tick(1'b0);
    drain();
    check(amo_answered_total == amo_before + 1, "atomic answered once");
    check(error_total - errors_before == int'(expect_err), $sformatf(
          "error flag %0d, expected %0b", error_total - errors_before, expect_err));
    check(last_amo_rsp_cycle >= last_b_cycle && last_amo_rsp_cycle >= last_r_amo_cycle,
          "atomic answered before both responses");
    check(mem_value(addr) == ((equal && !expect_err) ? swap : old_value), "memory after the compare");
    check(!busy[walk], "walk busy after its atomic");
    force_r_resp = -1;
    force_b_resp = -1;
  endtask

  task automatic test_amo_order();
    begin_test("amo_r_before_b");
    do_reset();
    set_knobs(100, 100, 1, 1, 0, 0);
    one_amo(4'd2, AMO_POOL, 1'b1, 2, 12, 0, 0, 1'b0);
    one_amo(4'd2, AMO_POOL + 8, 1'b0, 3, 30, 0, 0, 1'b0);
    one_amo(4'd5, AMO_POOL + 16, 1'b1, 1, 2, 0, 0, 1'b0);
    end_test();

    begin_test("amo_b_before_r");
    do_reset();
    set_knobs(100, 100, 1, 1, 0, 0);
    one_amo(4'd7, AMO_POOL + 24, 1'b1, 14, 2, 0, 0, 1'b0);
    one_amo(4'd7, AMO_POOL + 32, 1'b0, 25, 1, 0, 0, 1'b0);
    one_amo(4'd1, AMO_POOL + 40, 1'b1, 2, 1, 0, 0, 1'b0);
    end_test();

    begin_test("amo_r_and_b_together");
    do_reset();
    set_knobs(100, 100, 1, 1, 0, 0);
    one_amo(4'd3, AMO_POOL + 48, 1'b1, 4, 4, 0, 0, 1'b0);
    one_amo(4'd3, AMO_POOL + 56, 1'b0, 9, 9, 0, 0, 1'b0);
    end_test();
  endtask

  // SLVERR or DECERR on either channel, in either order, flags the atomic
  task automatic test_amo_errors();
    begin_test("amo_errors");
    do_reset();
    set_knobs(100, 100, 1, 1, 0, 0);
    one_amo(4'd4, AMO_POOL + 64, 1'b1, 2, 10, int'(RESP_SLVERR), 0, 1'b1);
    one_amo(4'd4, AMO_POOL + 72, 1'b1, 10, 2, int'(RESP_DECERR), 0, 1'b1);
    one_amo(4'd4, AMO_POOL + 80, 1'b1, 2, 10, 0, int'(RESP_SLVERR), 1'b1);
    one_amo(4'd4, AMO_POOL + 88, 1'b1, 10, 2, 0, int'(RESP_DECERR), 1'b1);
    one_amo(4'd4, AMO_POOL + 96, 1'b1, 5, 5, int'(RESP_SLVERR), int'(RESP_DECERR), 1'b1);
    one_amo(4'd4, AMO_POOL + 104, 1'b1, 5, 5, 0, 0, 1'b0);
    end_test();
  endtask

  // An atomic whose B is held keeps its ID and its walk busy while reads use the other
  // fifteen IDs; once B arrives the ID goes back to the pool
  task automatic test_amo_id_reuse();
    logic [AXI_ID_W-1:0] held_id;
    int seen_reuse;
    int max_reads;
    begin_test("amo_id_reuse");
    do_reset();
    set_knobs(100, 100, 1, 4, 0, 0);
    set_amo_knobs(0, 100, 100, 100, 1, 1, 1, 1);
    hold_b = 1'b1;
    amo_valid = 1'b1;
    amo.walk = 4'd6;
    amo.addr = AMO_POOL + 8;
    amo.compare = mem_value(AMO_POOL + 8);
    amo.swap = rand64();
    tick(1'b0);
    repeat (10) tick(1'b0);
    held_id = last_aw_id;
    check(slave_amo.size() == 1 && slave_amo[0].r_sent, "atomic R sent, B held");
    req_pct = 100;
    max_reads = 0;
    for (int i = 0; i < 600; i++) begin
      // Read responses stop for a while so that the reads fill every free ID
      hold_responses = (i % 200) < 60;
      tick();
      if (in_flight.size() > max_reads) max_reads = in_flight.size();
      if (arvalid && arid == held_id) check(1'b0, "held atomic ID sent on AR");
      check(busy[6], "walk of the held atomic not busy");
    end
    hold_responses = 1'b0;
    check(max_reads == NUM_IDS - 1, $sformatf("%0d reads in flight beside the held atomic", max_reads));
    check(amo_in_flight.size() == 1, "atomic answered without its B");
    hold_b = 1'b0;
    seen_reuse = 0;
    for (int i = 0; i < 300; i++) begin
      tick();
      if (arvalid && arready && arid == held_id) seen_reuse++;
    end
    check(amo_in_flight.size() == 0, "atomic not answered after its B");
    check(seen_reuse > 0, "ID of the finished atomic never used again");
    req_pct = 0;
    drain();
    end_test();
  endtask

  // Reads and atomics at random with backpressure on every channel and errors
  task automatic test_amo_random(string name, int cycles, int amo, int ready_pct, int lat_max, int err);
    int start_total;
    int amo_start;
    begin_test(name);
    do_reset();
    set_knobs(ready_pct, 70, 1, lat_max, err, 60);
    set_amo_knobs(amo, ready_pct, ready_pct, 70, 1, lat_max, 1, lat_max);
    start_total = answered_total;
    amo_start = amo_answered_total;
    repeat (cycles) tick();
    drain();
    check(answered_total - start_total > cycles / 20, $sformatf("only %0d answers", answered_total - start_total));
    check(amo_answered_total - amo_start > cycles / 200, $sformatf(
          "only %0d atomics answered", amo_answered_total - amo_start));
    end_test();
  endtask

  // Reset with atomics in flight, then an atomic in the first cycle after reset
  task automatic test_amo_reset();
    begin_test("amo_reset_in_traffic");
    do_reset();
    set_knobs(80, 50, 10, 60, 10, 40);
    set_amo_knobs(30, 70, 70, 60, 5, 60, 5, 60);
    repeat (300) tick();
    check(amo_in_flight.size() > 0 || slave_amo.size() > 0, "atomics in flight old_value reset");
    rst_n = 1'b0;
    rd_valid = 1'b0;
    amo_valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    @(posedge clk);
    #1;
    check(!rsp_valid && !awvalid && !wvalid, "quiet in reset");
    repeat (2) @(posedge clk);
    #1;
    reset_models();
    check(busy == '0 && !awvalid && !wvalid && !rsp_valid, "idle after reset");
    rst_n = 1'b1;
    check(amo_ready, "atomic ready in the first cycle after reset");
    set_knobs(100, 100, 3, 3, 0, 0);
    amo_valid = 1'b1;
    amo.walk = 4'd9;
    amo.addr = AMO_POOL + 120;
    amo.compare = mem_value(AMO_POOL + 120);
    amo.swap = rand64();
    tick(1'b0);
    check(amo_in_flight.size() == 1, "first atomic after reset taken");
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
    amo_answered_total = 0;
    last_r_amo_cycle = 0;
    last_b_cycle = 0;
    last_amo_rsp_cycle = 0;
    last_aw_id = '0;
    set_knobs(100, 100, 1, 1, 0, 0);
    reset_models();

    if (chosen("random_fast")) test_random("random_fast", 5000, 90, 90, 1, 8, 5, 80);
    if (chosen("random_slow_out_of_order")) test_random("random_slow_out_of_order", 8000, 50, 40, 20, 200, 5, 60);
    if (chosen("random_ar_backpressure")) test_random("random_ar_backpressure", 5000, 20, 80, 1, 40, 5, 90);
    if (chosen("id_exhaustion")) test_exhaustion();
    if (chosen("back_to_back")) test_back_to_back();
    if (chosen("slverr_decerr")) test_errors();
    if (chosen("busy_tracking")) test_busy_one_walk();
    if (chosen("reset_in_traffic")) test_reset_traffic();
    if (FULL) begin
      if (chosen("amo_r_before_b") || chosen("amo_b_before_r") || chosen("amo_r_and_b_together")) test_amo_order();
      if (chosen("amo_errors")) test_amo_errors();
      if (chosen("amo_id_reuse")) test_amo_id_reuse();
      if (chosen("amo_random_fast")) test_amo_random("amo_random_fast", 8000, 20, 90, 8, 5);
      if (chosen("amo_random_slow_backpressure")) test_amo_random("amo_random_slow_backpressure", 10000, 30, 40, 120, 10);
      if (chosen("amo_reset_in_traffic")) test_amo_reset();
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
