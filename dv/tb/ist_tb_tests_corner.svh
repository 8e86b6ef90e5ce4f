// APB access at the end of reset, and broadcasts against walks whose page size is not yet known

// Reset release and APB phases as the design samples them
longint unsigned reset_end_cycle = 0;
longint unsigned apb_setup_cycle = 0;
longint unsigned apb_access_cycle = 0;
logic [31:0] apb_access_rdata;
logic apb_access_err;
logic reset_seen_high = 1'b0;

localparam logic [31:0] WD_LIMIT_RESET = 32'h1000;

always @(posedge clk) begin
  if (rst_n === 1'b1 && reset_seen_high !== 1'b1) reset_end_cycle = cycle;
  reset_seen_high = rst_n;
  if (rst_n && apb_psel && !apb_penable) apb_setup_cycle = cycle;
  if (rst_n && apb_psel && apb_penable && apb_pready) begin
    apb_access_cycle = cycle;
    apb_access_rdata = apb_prdata;
    apb_access_err   = apb_pslverr;
  end
end

class ist_tb_tests_corner extends ist_tb_tests_cover;

// Reset

// Reset the block in mid-traffic and make one APB access whose setup phase (or, with
// in_reset, whose access phase) falls in the first cycle after reset
task automatic reset_with_access(bit write, bit in_reset, int unsigned addr, logic [31:0] wdata, string what,
                                 output logic [31:0] rdata);
  bit err;
  int waits;
  int unsigned open;
  open = total_outstanding();
  require(open > 0, $sformatf("%s: requests open when reset starts", what), "apb_first_reset_idle");
  rst_n <= 1'b0;
  tick(random_range(8, 2));
  if (in_reset) begin
    fork
      u_apb.transfer_now(write, addr, wdata, rdata, err, waits);
      begin
        tick(1);
        rst_n <= 1'b1;
        ist_model_block_reset(cycle);
      end
    join
  end else begin
    rst_n <= 1'b1;
    ist_model_block_reset(cycle);
    u_apb.transfer_now(write, addr, wdata, rdata, err, waits);
  end

  // The driver returns at the edge that ends the access phase, before the monitor has
  // recorded that edge
  #1;
  checked++;
  if (in_reset ? apb_access_cycle != reset_end_cycle :
      apb_setup_cycle != reset_end_cycle || apb_access_cycle != reset_end_cycle + 1)
    tb_error($sformatf("%s: reset ends in cycle %0d, setup phase in %0d, access phase in %0d", what, reset_end_cycle,
                       apb_setup_cycle, apb_access_cycle), "apb_first_cycle_timing");
  checked++;
  if (err || apb_access_err !== 1'b0 || waits != 0)
    tb_error($sformatf("%s: pslverr %0d, %0d wait states", what, err, waits), "apb_first_cycle_response");
  checked++;
  if (!write && apb_access_rdata !== rdata)
    tb_error($sformatf("%s: driver read %h, bus carried %h", what, rdata, apb_access_rdata), "apb_first_cycle_bus");
  wait_init();
endtask

// A read and a write in the first cycle after a block reset, each with its setup phase
// in that cycle and with its access phase in it. A read must give the register's reset
// value, so WD_LIMIT is set to something else before each reset.
task automatic test_apb_first_cycle();
  logic [31:0] old_limit;
  logic [31:0] value;
  logic [31:0] data;
  setup_random_pages(32, 0);
  u_axi.ready_pct = 80;
  u_axi.extra_delay_max = 60;
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].rate = 70;
  start_block();
  traffic(1'b1);
  for (int k = 0; k < 4; k++) begin
    bit    write;
    bit    in_reset;
    string what;
    write = k % 2 == 0;
    in_reset = k >= 2;
    what = $sformatf("%s with its %s phase in the first cycle after reset", write ? "write" : "read",
                     in_reset ? "access" : "setup");
    old_limit = 32'h2000 + random_range(32'hf_0000);
    value = 32'h2000 + random_range(32'hf_0000);
    reg_write(REG_WD_LIMIT, old_limit);
    tick(random_range(1200, 400));
    reset_with_access(write, in_reset, REG_WD_LIMIT, value, what, data);
    if (write) begin
      reg_expect(REG_WD_LIMIT, 32'hffff_ffff, value, {what, ", read back"}, "apb_first_write_lost");
    end else begin
      checked++;
      if (data !== WD_LIMIT_RESET)
        tb_error($sformatf("%s: WD_LIMIT reads %h, reset value %h, %h before reset", what, data, WD_LIMIT_RESET, old_limit),
                 "apb_first_read_value");
    end
    reg_expect(REG_ID, 32'hffff_ffff, 32'h4953_0100, {what, ", ID afterwards"}, "apb_first_id");
  end
  tick(1000);
  drain();
endtask

// Broadcasts that may cover a walk

// A walk reads the leaf of a large page and the read is held. The leaf then changes in
// memory, and a command for another 4 KiB page inside the same large page completes
// while the read is still out. The command does not cover the walk at 4 KiB, so only
// the leaf's size shows that it does. Once the read returns, the walk's requester, the
// other cores on the same table and the same core again must all get the new page.
task automatic region_round(int n);
  page_t           p;
  ist_size_e       size;
  int              c;
  int              levels;
  int              asid;
  longint unsigned root;
  longint unsigned walk_va;
  longint unsigned command_va;
  longint unsigned old_pte;
  longint unsigned done_at;
  int unsigned     reads_before;
  bit              seen;
  bit              has_asid;
  int              first;
  string           what;

  // Page, a walk address in it and a command address in another 4 KiB page of it
  case (n % 4)
    0: size = SZ_2M;
    1: size = SZ_1G;
    2: size = SZ_512G;
    default: size = random_range(1) ? SZ_2M : SZ_1G;
  endcase
  if (size == SZ_512G) begin
    c = random_range(NUM_CORES - 1, 4);
    levels = 4;
    root = root48;
    asid = 2;
    first = 4;
  end else begin
    c = random_range(3);
    levels = 3;
    root = root39;
    asid = 1;
    first = 0;
  end
  p = map_page(root, levels, size, LEAF_RWX, 0);
  walk_va = p.va + ((rand64() % p.span) & ~64'h7);
  do command_va = p.va + ((rand64() % p.span) & ~64'hfff); while (command_va >> 12 == walk_va >> 12);
  has_asid = random_range(1);
  what = $sformatf("round %0d, %s page %h, walk for %h, command for %h%s", n, size.name(), p.va, walk_va, command_va,
                   has_asid ? " in its ASID" : "");

  // Walk with its leaf read held
  core_cfg[c].log_responses = 1'b1;
  rsp_log[c].delete();
  reads_before = u_axi.reads_at(p.slot);
  u_axi.hold_addr[p.slot] = 1'b1;
  push_req(c, walk_va, ACC_LOAD);
  wait_leaf_read(p.slot, reads_before, 2000, seen);
  require(seen, {what, ": leaf read issued"}, "region_leaf_read");

  // New leaf, then the command completes with the read still out
  old_pte = p.pte;
  p.pte = pte_of(random_ppn(size), LEAF_RWX);
  rewrite_leaf(p, p.pte);
  vmid_command_wait(0, 1'b1, command_va, has_asid, asid, 1'b0, 0);
  done_at = cycle;
  require(rsp_log[c].size() == 0, {what, ": walk still waiting at completion"}, "region_walk_waiting");

  // The read returns
  u_axi.hold_addr.delete(p.slot);
  drain();
  checked++;
  if (rsp_log[c].size() != 1) begin
    tb_error($sformatf("%s: %0d answers for one request", what, rsp_log[c].size()), "region_answer_count");
  end else if (rsp_log[c][0].answer > done_at &&
               (rsp_log[c][0].rsp.fault || !same_leaf(rsp_log[c][0].rsp.pa, p.pte, size))) begin
    tb_error($sformatf("%s: answered after completion with fault %0d pa %h, old leaf %h, new leaf %h", what,
                       rsp_log[c][0].rsp.fault, rsp_log[c][0].rsp.pa, old_pte, p.pte), "region_stale_answer");
  end

  $display("%s: %0d leaf reads", what, u_axi.reads_at(p.slot) - reads_before);

  // Later requests, from the same core and the others on its table
  rsp_log[c].delete();
  for (int k = first; k < first + 4; k++) begin
    core_cfg[k].log_responses = 1'b1;
    if (k != c) rsp_log[k].delete();
    push_req(k, walk_va ^ 64'h8, ACC_LOAD);
    push_req(k, command_va, ACC_LOAD);
  end
  drain();
  for (int k = first; k < first + 4; k++) begin
    foreach (rsp_log[k][i]) begin
      checked++;
      if (rsp_log[k][i].rsp.fault || !same_leaf(rsp_log[k][i].rsp.pa, p.pte, size))
        tb_error($sformatf("%s: core %0d va %h got fault %0d pa %h after completion, new leaf %h", what, k,
                           rsp_log[k][i].req.va, rsp_log[k][i].rsp.fault, rsp_log[k][i].rsp.pa, p.pte),
                 "region_stale_after");
    end
    core_cfg[k].log_responses = 1'b0;
  end
endtask

function automatic bit same_leaf(longint unsigned pa, longint unsigned pte, ist_size_e size);
  longint unsigned leaf_base;
  int              shift;
  leaf_base  = ((pte >> 10) & ((64'd1 << 44) - 1)) << 12;
  shift = 12 + 9 * level_of(size);
  return pa >> shift == leaf_base >> shift;
endfunction

task automatic test_bcast_region_rule();
  setup_tables();
  start_block();
  for (int n = 0; n < 16; n++) region_round(n);
endtask

endclass
