// Broadcast queue seen through APB: register file and shoot engine with phase responders
module tb_regs_bcast;
  import ist_pkg::*;
  import ist_regs_pkg::*;

  localparam int NUM_CORES = 8;
  localparam int NUM_SLICES = 8;
  localparam int DEPTH = 8;
  localparam int WATCHDOG_CYCLES = 300000;

  // Offsets and fields as the register map gives them
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_LO = 12'h100;
  localparam logic [11:0] ADDR_HI = 12'h104;
  localparam logic [11:0] ID = 12'h108;
  localparam logic [11:0] CMD = 12'h10C;
  localparam logic [11:0] ISSUED = 12'h110;
  localparam logic [11:0] COMPLETED = 12'h114;
  localparam logic [11:0] STATUS = 12'h118;
  localparam logic [11:0] REFUSED = 12'h11C;
  localparam logic [11:0] CTRL = 12'h120;
  localparam logic [11:0] IOMMU_STATUS = 12'h124;
  localparam logic [11:0] IOMMU_ACCEPTED = 12'h128;
  localparam logic [11:0] IOMMU_ERRORS = 12'h12C;
  localparam logic [31:0] IRQ_BCAST = 32'h0001_0000;
  localparam logic [31:0] CMD_ADDR = 32'h10;
  localparam logic [31:0] CMD_ASID = 32'h20;
  localparam logic [31:0] CMD_VMID = 32'h40;
  localparam logic [31:0] CMD_IRQ = 32'h100;
  localparam logic [31:0] STATUS_FULL = 32'h100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic global_mode;
  ist_ras_cfg_t ras_cfg;
  ist_shoot_cfg_t shoot_cfg;
  ist_shoot_stat_t shoot_stat;
  logic irq_ras;
  logic irq_shoot;
  logic core_fence_valid[NUM_CORES];
  logic core_fence_ready[NUM_CORES];
  ist_core_fence_t core_fence[NUM_CORES];
  logic core_fence_done[NUM_CORES];
  logic [NUM_CORES-1:0] core_fence_busy;
  ist_fence_op_t fence_op;
  logic global_mode_unused;
  logic walk_start;
  logic array_start;
  logic port_start;
  logic walk_done = 1'b0;
  logic array_done = 1'b0;
  logic port_done = 1'b0;
  logic iommu_req_valid = 1'b0;
  logic iommu_req_ready;
  ist_iommu_req_t iommu_req = '0;
  logic iommu_cpl_valid;
  logic [IOMMU_ID_W-1:0] iommu_cpl_id;
  ist_iommu_status_e iommu_cpl_status;

  initial begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_fence_valid[c] = 1'b0;
      core_fence[c] = '0;
    end
  end

  ist_regs u_regs (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_apb_psel(psel),
      .i_apb_penable(penable),
      .i_apb_pwrite(pwrite),
      .i_apb_paddr(paddr),
      .i_apb_pwdata(pwdata),
      .i_apb_pstrb(pstrb),
      .i_apb_pprot(3'b000),
      .o_apb_prdata(prdata),
      .o_apb_pready(pready),
      .o_apb_pslverr(pslverr),
      .o_global_mode(global_mode),
      .o_ras_cfg(ras_cfg),
      .i_ras_stat('0),
      .o_shoot_cfg(shoot_cfg),
      .i_shoot_stat(shoot_stat),
      .o_irq_ras(irq_ras),
      .o_irq_shoot(irq_shoot)
  );

  ist_shoot #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_shoot (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_init(1'b0),
      .i_iommu_rst_n(1'b1),
      .i_iommu_req_valid(iommu_req_valid),
      .o_iommu_req_ready(iommu_req_ready),
      .i_iommu_req(iommu_req),
      .o_iommu_cpl_valid(iommu_cpl_valid),
      .o_iommu_cpl_id(iommu_cpl_id),
      .o_iommu_cpl_status(iommu_cpl_status),
      .i_core_fence_valid(core_fence_valid),
      .o_core_fence_ready(core_fence_ready),
      .i_core_fence(core_fence),
      .o_core_fence_done(core_fence_done),
      .o_core_fence_busy(core_fence_busy),
      .o_fence_op(fence_op),
      .o_walk_fence_start(walk_start),
      .i_walk_fence_done(walk_done),
      .i_wc_fence_done(walk_done),
      .o_array_fence_start(array_start),
      .i_giant_fence_done(array_done),
      .i_slice_fence_done({NUM_SLICES{array_done}}),
      .o_port_fence_start(port_start),
      .i_port_fence_done({NUM_CORES{port_done}}),
      .i_cfg(shoot_cfg),
      .o_stat(shoot_stat),
      .i_ctrl_global_mode(1'b0),
      .o_global_mode(global_mode_unused)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int test_errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      test_errors++;
      if (test_errors <= 10) $display("  FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check_eq(input logic [31:0] got, input logic [31:0] exp, input string what);
    check(got === exp, $sformatf("%s: got %08h, expected %08h", what, got, exp));
  endfunction

  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("  FAIL: testbench watchdog at cycle %0d", cycle);
    failed++;
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Phase responders, each done a random number of cycles after its start
  int max_delay = 1;
  int walk_due = -1;
  int array_due = -1;
  int port_due = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_due  <= -1;
      array_due <= -1;
      port_due  <= -1;
    end else begin
      if (walk_start) walk_due <= cycle + $urandom_range(1, max_delay);
      if (array_start) array_due <= cycle + $urandom_range(1, max_delay);
      if (port_start) port_due <= cycle + $urandom_range(1, max_delay);
    end
  end

  always @(negedge clk) begin
    walk_done  = rst_n && cycle == walk_due;
    array_done = rst_n && cycle == array_due;
    port_done  = rst_n && cycle == port_due;
  end

  // Commands as software queued them, checked against the operations that start
  typedef struct {
    logic [31:0] cmd;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [31:0] id;
    logic [31:0] seq;
  } command_t;

  command_t    accepted[$];
  logic [31:0] next_seq = 32'd1;
  logic [31:0] last_completed = '0;
  int          completed_cycle = -1;
  bit          completed_irq = 1'b0;
  bit          irq_was = 1'b0;
  bit          enable_shadow = 1'b0;
  bit          enable_before = 1'b0;

  function automatic ist_fence_op_t expected_op(input command_t c);
    ist_fence_op_t op;
    op = '0;
    op.kind = ist_fence_kind_e'(c.cmd[1:0]);
    op.has_addr = c.cmd[4];
    op.vpn = {c.addr_hi[17:0], c.addr_lo[31:12]};
    op.has_asid = c.cmd[5] && c.cmd[1:0] != 2'd2;
    op.asid = c.id[15:0];
    op.has_vmid = c.cmd[6] && c.cmd[1:0] != 2'd0;
    op.vmid = c.id[29:16];
    op.broadcast = 1'b1;
    return op;
  endfunction

  // IOMMU requests and completions as counted here, to compare with the registers
  bit          iommu_traffic = 1'b0;
  int          iommu_percent = 0;
  logic [31:0] iommu_accepts = '0;
  logic [31:0] iommu_cpls = '0;
  logic [31:0] iommu_bad_cpls = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      iommu_accepts <= '0;
      iommu_cpls <= '0;
      iommu_bad_cpls <= '0;
    end else begin
      if (iommu_req_valid && iommu_req_ready) iommu_accepts <= iommu_accepts + 1;
      if (iommu_cpl_valid) iommu_cpls <= iommu_cpls + 1;
      if (iommu_cpl_valid && iommu_cpl_status == IOMMU_BAD_FORM) iommu_bad_cpls <= iommu_bad_cpls + 1;
    end
  end

  always @(negedge clk) begin
    iommu_req_valid = rst_n && $urandom_range(0, 99) < iommu_percent;
    iommu_req = {$urandom, $urandom, $urandom, $urandom};
  end

  // Operations in order, completion steps by one, interrupt one cycle after completion
  always @(posedge clk) begin
    if (!rst_n) begin
      last_completed = '0;
      completed_cycle = -1;
      irq_was = 1'b0;
    end else begin
      if (walk_start) begin
        ist_fence_op_t got;
        got = fence_op;
        got.core = '0;
        check(fence_op.broadcast, "only broadcasts run here");
        if (iommu_traffic) ;
        else if (accepted.size() == 0) check(1'b0, "start with no command accepted");
        else check(got == expected_op(accepted[0]), $sformatf("operation of command %0d", accepted[0].seq));
      end
      if (shoot_stat.bcast_completed != last_completed) begin
        check(shoot_stat.bcast_completed == last_completed + 1, "completed steps by one");
        if (accepted.size() == 0) begin
          check(1'b0, "completion with no command accepted");
        end else begin
          check(shoot_stat.bcast_completed == accepted[0].seq, "completion in order");
          completed_irq = accepted[0].cmd[8];
          void'(accepted.pop_front());
        end
        last_completed  = shoot_stat.bcast_completed;
        completed_cycle = cycle;
      end
      // a rise while the enable was already set comes from a completion
      if (irq_shoot && !irq_was && enable_before) begin
        check(cycle == completed_cycle + 1 && completed_irq, "interrupt in the cycle after its completion");
      end
      irq_was = irq_shoot;
      enable_before = enable_shadow;
    end
  end

  // APB master, with the IOMMU counts of the access phase
  logic [31:0] held_at_read;
  logic [31:0] accepts_at_read;
  logic [31:0] errors_at_read;
  logic [31:0] last_rdata;
  logic        last_err;
  logic [31:0] shadow_addr_lo = '0;
  logic [31:0] shadow_addr_hi = '0;
  logic [31:0] shadow_id = '0;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #4;
    check(pready === 1'b1, "pready");
    last_rdata = prdata;
    last_err = pslverr;
    held_at_read = iommu_accepts - iommu_cpls - 32'(iommu_cpl_valid);
    accepts_at_read = iommu_accepts;
    errors_at_read = iommu_bad_cpls;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(input logic [11:0] addr);
    apb(1'b0, addr, '0);
    check(!last_err, $sformatf("read %03h accepted", addr));
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
    check(!last_err, $sformatf("write %03h accepted", addr));
    if (addr == ADDR_LO) shadow_addr_lo = data & 32'hFFFF_F000;
    if (addr == ADDR_HI) shadow_addr_hi = data & 32'h0003_FFFF;
    if (addr == ID) shadow_id = data & 32'h3FFF_FFFF;
    if (addr == IRQ_ENABLE) enable_shadow = data[16];
  endtask

  // A BCAST_CMD write expected to be taken, then the number it was given
  task automatic issue(input logic [31:0] cmd);
    command_t c;
    c.cmd = cmd;
    c.addr_lo = shadow_addr_lo;
    c.addr_hi = shadow_addr_hi;
    c.id = shadow_id;
    c.seq = next_seq;
    // the monitor may see the start before the write task returns
    accepted.push_back(c);
    apb(1'b1, CMD, cmd);
    check(!last_err, "command accepted");
    if (last_err) void'(accepted.pop_back());
    else next_seq++;
    rd(ISSUED);
    check_eq(last_rdata, next_seq - 1, "issued number");
  endtask

  function automatic logic [31:0] random_cmd();
    logic [31:0] cmd;
    cmd = $urandom & 32'h0000_0173;
    if (cmd[1:0] == 2'd3) cmd[1:0] = 2'($urandom_range(0, 2));
    return cmd;
  endfunction

  task automatic random_operands();
    wr(ADDR_LO, $urandom);
    wr(ADDR_HI, $urandom);
    wr(ID, $urandom);
  endtask

  task automatic wait_all_complete();
    int limit;
    limit = cycle + 5000;
    do begin
      rd(COMPLETED);
    end while (last_rdata != next_seq - 1 && cycle < limit);
    check_eq(last_rdata, next_seq - 1, "every command completed");
    rd(STATUS);
    check_eq(last_rdata, '0, "queue empty");
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    accepted.delete();
    next_seq = 32'd1;
    shadow_addr_lo = '0;
    shadow_addr_hi = '0;
    shadow_id = '0;
    enable_shadow = 1'b0;
  endtask

  // Tests

  // A command whose access phase is the first cycle after reset is taken and numbered one
  task automatic t_first_cycle_after_reset();
    command_t c;
    do_reset(3);
    c.cmd = 32'h0000_0100;
    c.addr_lo = '0;
    c.addr_hi = '0;
    c.id = '0;
    c.seq = 32'd1;
    accepted.push_back(c);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = CMD;
    pwdata = c.cmd;
    pstrb = 4'hF;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #4;
    check(pready === 1'b1 && pslverr === 1'b0, "command taken in the first cycle after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    next_seq = 32'd2;
    rd(ISSUED);
    check_eq(last_rdata, 32'd1, "first command is number one");
    wait_all_complete();

    // a read whose access phase is the first cycle after reset
    do_reset(2);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = COMPLETED;
    pstrb = 4'h0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #4;
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === 32'h0, "read in the first cycle after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Operand registers read back, and the reserved form is refused without a count
  task automatic t_operands();
    logic [31:0] refused_before;
    rd(REFUSED);
    refused_before = last_rdata;
    for (int i = 0; i < 20; i++) begin
      random_operands();
      rd(ADDR_LO);
      check_eq(last_rdata, shadow_addr_lo, "address low");
      rd(ADDR_HI);
      check_eq(last_rdata, shadow_addr_hi, "address high");
      rd(ID);
      check_eq(last_rdata, shadow_id, "ASID and VMID");
    end
    apb(1'b1, CMD, 32'h0000_0013);
    check(last_err, "FORM 3 refused");
    apb(1'b1, CMD, 32'h0000_0010, 4'h7);
    check(last_err, "partial write refused");
    rd(ISSUED);
    check_eq(last_rdata, next_seq - 1, "refused writes take no number");
    rd(REFUSED);
    check_eq(last_rdata, refused_before, "format errors are not counted");
    rd(CMD);
    check_eq(last_rdata, '0, "BCAST_CMD reads zero");
  endtask

  // Commands with random operands and delays complete in order with their operands
  task automatic t_sequence();
    for (int round = 0; round < 3; round++) begin
      max_delay = round == 0 ? 1 : (round == 1 ? 8 : 40);
      for (int i = 0; i < 60; i++) begin
        if ($urandom_range(0, 2) == 0) random_operands();
        rd(STATUS);
        if (last_rdata[3:0] < DEPTH) issue(random_cmd());
      end
      wait_all_complete();
    end
  endtask

  // A full queue refuses, counts and queues nothing; the held commands then complete
  task automatic t_queue_full();
    logic [31:0] refused_before;
    max_delay = 4;
    rd(REFUSED);
    refused_before = last_rdata;
    wr(CTRL, 1);
    for (int i = 0; i < DEPTH; i++) begin
      random_operands();
      issue(random_cmd());
    end
    rd(STATUS);
    check_eq(last_rdata, STATUS_FULL | DEPTH, "queue full");
    for (int i = 1; i <= 3; i++) begin
      apb(1'b1, CMD, random_cmd());
      check(last_err, "write to a full queue refused");
      rd(REFUSED);
      check_eq(last_rdata, refused_before + i, "refusal counted");
      rd(ISSUED);
      check_eq(last_rdata, next_seq - 1, "refused write takes no number");
    end
    apb(1'b1, CMD, random_cmd(), 4'h3);
    check(last_err, "partial write to a full queue refused");
    rd(REFUSED);
    check_eq(last_rdata, refused_before + 3, "partial write not counted");
    rd(COMPLETED);
    check_eq(last_rdata, next_seq - 1 - DEPTH, "nothing starts while held");
    wr(CTRL, 0);
    wait_all_complete();
    issue(random_cmd());
    wait_all_complete();
  endtask

  // Interrupt only for commands that ask, sticky until cleared, gated by the enable
  task automatic t_interrupt();
    max_delay = 3;
    wr(IRQ_STATUS, '1);
    wr(IRQ_ENABLE, IRQ_BCAST);
    issue(32'h0000_0000);
    wait_all_complete();
    rd(IRQ_STATUS);
    check_eq(last_rdata, '0, "no status without IRQ");
    check(!irq_shoot, "no interrupt without IRQ");
    issue(CMD_IRQ | CMD_ADDR);
    wait_all_complete();
    rd(IRQ_STATUS);
    check_eq(last_rdata, IRQ_BCAST, "status with IRQ");
    check(irq_shoot, "interrupt with IRQ");
    issue(32'h0000_0000);
    wait_all_complete();
    check(irq_shoot, "interrupt stays until cleared");
    wr(IRQ_ENABLE, 0);
    check(!irq_shoot, "interrupt low when disabled");
    wr(IRQ_ENABLE, IRQ_BCAST);
    check(irq_shoot, "interrupt high again when enabled");
    wr(IRQ_STATUS, 32'h0000_FFFF);
    check(irq_shoot, "other bits do not clear it");
    wr(IRQ_STATUS, IRQ_BCAST);
    check(!irq_shoot, "interrupt low after clear");
    rd(IRQ_STATUS);
    check_eq(last_rdata, '0, "status clear");

    // status set by a command that completes while disabled, seen once enabled
    wr(IRQ_ENABLE, 0);
    issue(CMD_IRQ | CMD_ASID);
    wait_all_complete();
    check(!irq_shoot, "no interrupt while disabled");
    wr(IRQ_ENABLE, IRQ_BCAST);
    check(irq_shoot, "pending status raises the interrupt");
    wr(IRQ_STATUS, IRQ_BCAST);
    wr(IRQ_ENABLE, 0);
  endtask

  // Reset with commands queued abandons them and returns every count to zero
  task automatic t_reset_queued();
    max_delay = 20;
    wr(IRQ_ENABLE, IRQ_BCAST);
    for (int i = 0; i < 5; i++) issue(random_cmd() | CMD_IRQ);
    wr(CTRL, 1);
    for (int i = 0; i < 3; i++) issue(random_cmd() | CMD_IRQ);
    do_reset(2);
    rst_n = 1'b1;
    check(!irq_shoot, "no interrupt after reset");
    rd(ISSUED);
    check_eq(last_rdata, '0, "issued after reset");
    rd(COMPLETED);
    check_eq(last_rdata, '0, "completed after reset");
    rd(STATUS);
    check_eq(last_rdata, '0, "queue empty after reset");
    rd(REFUSED);
    check_eq(last_rdata, '0, "refusals after reset");
    rd(CTRL);
    check_eq(last_rdata, '0, "hold after reset");
    rd(IRQ_STATUS);
    check_eq(last_rdata, '0, "status after reset");
    idle(100);
    check(walk_due < 0 && !irq_shoot, "nothing runs after reset");
    issue(CMD_ADDR);
    wait_all_complete();
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // The three IOMMU registers read through APB while requests stream in; a request
  // leaves IOMMU_STATUS in the cycle of its completion
  task automatic t_iommu_registers();
    int nonzero;
    int full;
    logic [31:0] held;
    nonzero = 0;
    full = 0;
    iommu_traffic = 1'b1;
    for (int round = 0; round < 3; round++) begin
      max_delay = round == 0 ? 1 : 15;
      iommu_percent = 30 + 30 * round;
      for (int i = 0; i < 150; i++) begin
        rd(IOMMU_STATUS);
        held = held_at_read;
        check_eq(last_rdata, held, "IOMMU_STATUS");
        if (last_rdata != 0) nonzero++;
        if (last_rdata == 4) full++;
        rd(IOMMU_ACCEPTED);
        check_eq(last_rdata, accepts_at_read, "IOMMU_ACCEPTED");
        rd(IOMMU_ERRORS);
        check_eq(last_rdata, errors_at_read, "IOMMU_ERRORS");
      end
    end
    iommu_percent = 0;
    idle(2000);
    rd(IOMMU_STATUS);
    check_eq(last_rdata, '0, "IOMMU_STATUS drained");
    check(nonzero > 100 && full > 20, $sformatf("requests held in %0d reads, four in %0d", nonzero, full));
    check(iommu_bad_cpls > 10, "error completions counted");
    for (int r = 0; r < 3; r++) begin
      apb(1'b1, IOMMU_STATUS + 12'(4 * r), '1);
      check(last_err, "write to a read-only IOMMU register refused");
    end

    // A block reset with requests held clears the three registers
    iommu_percent = 100;
    idle(30);
    do_reset(2);
    rst_n = 1'b1;
    iommu_percent = 0;
    rd(IOMMU_STATUS);
    check_eq(last_rdata, '0, "IOMMU_STATUS after reset");
    rd(IOMMU_ACCEPTED);
    check_eq(last_rdata, '0, "IOMMU_ACCEPTED after reset");
    rd(IOMMU_ERRORS);
    check_eq(last_rdata, '0, "IOMMU_ERRORS after reset");
    idle(100);
    iommu_traffic = 1'b0;
  endtask

  task automatic run(input string name);
    string only;
    if ($value$plusargs("test=%s", only) && only != name) return;
    test_errors = 0;
    case (name)
      "first_cycle_after_reset": t_first_cycle_after_reset();
      "operands": t_operands();
      "sequence": t_sequence();
      "queue_full": t_queue_full();
      "interrupt": t_interrupt();
      "reset_queued": t_reset_queued();
      "iommu_registers": t_iommu_registers();
      default: check(1'b0, {"unknown test ", name});
    endcase
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    do_reset(4);
    rst_n = 1'b1;
    run("first_cycle_after_reset");
    run("operands");
    run("sequence");
    run("queue_full");
    run("interrupt");
    run("reset_queued");
    run("iommu_registers");
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
