// Register file and RAS unit testbench, checked against a model of the register map
module tb_regs;
  import ist_pkg::*;
  import ist_regs_pkg::*;

  localparam int NUM_CORES = 8;
  localparam int NUM_SLICES = 8;
  localparam int NUM_WALKERS = 16;
  localparam int NUM_ERR_SRC = 2 * NUM_CORES + NUM_SLICES + 2;
  localparam int WATCHDOG_CYCLES = 400000;

  // Offsets and fields as the register map gives them
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] FENCE_COUNT = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] WD_LIMIT = 12'h020;
  localparam logic [11:0] WD_STATUS = 12'h024;
  localparam logic [11:0] RAS_CLEAR = 12'h028;
  localparam logic [11:0] LOG_STATUS = 12'h030;
  localparam logic [11:0] LOG_LOCATION = 12'h034;
  localparam logic [11:0] LOG_SYNDROME = 12'h038;
  localparam logic [11:0] INJ_CTRL = 12'h040;
  localparam logic [11:0] INJ_BITS = 12'h044;
  localparam logic [11:0] INJ_PENDING = 12'h048;
  localparam logic [11:0] BCAST_ADDR_LO = 12'h100;
  localparam logic [11:0] BCAST_ADDR_HI = 12'h104;
  localparam logic [11:0] BCAST_ID = 12'h108;
  localparam logic [11:0] BCAST_CMD = 12'h10C;
  localparam logic [11:0] BCAST_ISSUED = 12'h110;
  localparam logic [11:0] BCAST_COMPLETED = 12'h114;
  localparam logic [11:0] BCAST_STATUS = 12'h118;
  localparam logic [11:0] BCAST_REFUSED = 12'h11C;
  localparam logic [11:0] BCAST_CTRL = 12'h120;
  localparam logic [11:0] IOMMU_STATUS = 12'h124;
  localparam logic [11:0] IOMMU_ACCEPTED = 12'h128;
  localparam logic [11:0] IOMMU_ERRORS = 12'h12C;
  localparam logic [31:0] ID_VALUE = 32'h4953_0100;
  localparam logic [31:0] BUILD_NATIVE = 32'h1008_0800;
  localparam logic [31:0] IRQ_MASK = 32'h0001_017F;

  function automatic logic [11:0] threshold_reg(input int a);
    return 12'(12'h080 + 4 * a);
  endfunction
  function automatic logic [11:0] err_count_reg(input int a);
    return 12'(12'h0A0 + 4 * a);
  endfunction
  // Retire lists: nothing here reports a stuck word, so they stay empty
  function automatic bit retire_reg(input logic [11:0] addr);
    return (addr == 12'h300) || ((addr >= 12'h380) && (addr < 12'h3F0) && (addr[1:0] == 2'b00));
  endfunction

  function automatic logic [11:0] inj_count_reg(input int a);
    return 12'(12'h0C0 + 4 * a);
  endfunction

  // Clock, reset and cycle count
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
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic global_mode;
  ist_ras_cfg_t ras_cfg;
  ist_ras_stat_t ras_stat;
  ist_shoot_cfg_t shoot_cfg;
  ist_shoot_stat_t shoot_stat;
  logic irq_ras;
  logic irq_shoot;
  ist_err_t err[NUM_ERR_SRC];
  ist_inj_t inj[NUM_ARRAYS];
  logic [NUM_ARRAYS-1:0] inj_taken = '0;
  logic [NUM_WALKERS-1:0] walk_active = '0;
  logic [NUM_WALKERS-1:0] walk_restart = '0;
  logic [NUM_WALKERS-1:0] watchdog_expire;

  initial begin
    for (int s = 0; s < NUM_ERR_SRC; s++) err[s] = '0;
    shoot_stat = '0;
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
      .i_apb_pprot(pprot),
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
      .o_inj(inj),
      .i_inj_taken(inj_taken),
      .i_walk_active(walk_active),
      .i_walk_restart(walk_restart),
      .o_watchdog_expire(watchdog_expire),
      .i_cfg(ras_cfg),
      .o_stat(ras_stat)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int test_errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      test_errors++;
      if (test_errors <= 10) $display("  FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] exp, input string what);
    check(got === exp, $sformatf("%s: got %08h, expected %08h", what, got, exp));
  endtask

  // Cycle watchdog
  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("  FAIL: testbench watchdog at cycle %0d", cycle);
    failed++;
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Reference model of the register map
  logic model_global;
  logic [31:0] model_irq_status;
  logic [31:0] model_irq_enable;
  logic [19:0] model_wd_limit;
  logic [15:0] model_threshold[NUM_ARRAYS];
  logic [15:0] model_ce[NUM_ARRAYS];
  logic [15:0] model_ue[NUM_ARRAYS];
  logic [15:0] model_inj_count[NUM_ARRAYS];
  logic [31:0] model_inj_ctrl;
  logic [31:0] model_inj_bits;
  logic [NUM_ARRAYS-1:0] model_pending;
  ist_inj_t model_inj[NUM_ARRAYS];
  logic model_log_valid;
  logic model_log_overflow;
  ist_err_t model_log;
  logic [15:0] model_wd_count;
  logic [3:0] model_wd_walk;
  logic [31:0] model_bcast_addr_lo;
  logic [31:0] model_bcast_addr_hi;
  logic [31:0] model_bcast_id;
  logic [31:0] model_bcast_ctrl;

  task automatic model_reset();
    model_global = 1'b0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_wd_limit = 20'd4096;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      model_threshold[a] = '0;
      model_ce[a] = '0;
      model_ue[a] = '0;
      model_inj_count[a] = '0;
      model_inj[a] = '0;
    end
    model_inj_ctrl = '0;
    model_inj_bits = '0;
    model_pending = '0;
    model_log_valid = 1'b0;
    model_log_overflow = 1'b0;
    model_log = '0;
    model_wd_count = '0;
    model_wd_walk = '0;
    model_bcast_addr_lo = '0;
    model_bcast_addr_hi = '0;
    model_bcast_id = '0;
    model_bcast_ctrl = '0;
  endtask

  function automatic logic [15:0] sat16(input int value);
    return (value > 16'hFFFF) ? 16'hFFFF : 16'(value);
  endfunction

  // Expected result of an access to the model
  function automatic bit model_mapped(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    case (addr)
      ID, BUILD, CTRL, FENCE_COUNT, IRQ_STATUS, IRQ_ENABLE, WD_LIMIT, WD_STATUS, RAS_CLEAR,
      LOG_STATUS, LOG_LOCATION, LOG_SYNDROME, INJ_CTRL, INJ_BITS, INJ_PENDING:
      return 1'b1;
      BCAST_ADDR_LO, BCAST_ADDR_HI, BCAST_ID, BCAST_CMD, BCAST_ISSUED, BCAST_COMPLETED, BCAST_STATUS,
      BCAST_REFUSED, BCAST_CTRL, IOMMU_STATUS, IOMMU_ACCEPTED, IOMMU_ERRORS:
      return 1'b1;
      default: ;
    endcase
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      if (addr == threshold_reg(a) || addr == err_count_reg(a) || addr == inj_count_reg(a)) return 1'b1;
    end
    return retire_reg(addr);
  endfunction

  function automatic bit model_writable(input logic [11:0] addr);
    case (addr)
      CTRL, IRQ_STATUS, IRQ_ENABLE, WD_LIMIT, RAS_CLEAR, INJ_CTRL, INJ_BITS: return 1'b1;
      BCAST_ADDR_LO, BCAST_ADDR_HI, BCAST_ID, BCAST_CMD, BCAST_CTRL: return 1'b1;
      default: ;
    endcase
    for (int a = 0; a < NUM_ARRAYS; a++) if (addr == threshold_reg(a)) return 1'b1;
    return retire_reg(addr);
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    case (addr)
      ID: return ID_VALUE;
      BUILD: return BUILD_NATIVE;
      CTRL: return {31'b0, model_global};
      FENCE_COUNT: return {16'b0, shoot_stat.fences_done};
      IRQ_STATUS: return model_irq_status;
      IRQ_ENABLE: return model_irq_enable;
      WD_LIMIT: return {12'b0, model_wd_limit};
      WD_STATUS: return {12'b0, model_wd_walk, model_wd_count};
      RAS_CLEAR: return '0;
      LOG_STATUS: return {29'b0, model_log.corrected, model_log_overflow, model_log_valid};
      LOG_LOCATION:
      return {8'b0, model_log.index, 5'b0, model_log.way, model_log.inst, 1'b0, model_log.array};
      LOG_SYNDROME: return {22'b0, model_log.syndrome};
      INJ_CTRL: return model_inj_ctrl;
      INJ_BITS: return model_inj_bits;
      INJ_PENDING: return {25'b0, model_pending};
      BCAST_ADDR_LO: return model_bcast_addr_lo;
      BCAST_ADDR_HI: return model_bcast_addr_hi;
      BCAST_ID: return model_bcast_id;
      BCAST_ISSUED: return shoot_stat.bcast_issued;
      BCAST_COMPLETED: return shoot_stat.bcast_completed;
      BCAST_STATUS: return {23'b0, shoot_stat.bcast_count == 4'd8, 4'b0, shoot_stat.bcast_count};
      BCAST_CTRL: return model_bcast_ctrl;
      IOMMU_STATUS: return {24'b0, shoot_stat.iommu_count};
      IOMMU_ACCEPTED: return shoot_stat.iommu_accepted;
      IOMMU_ERRORS: return shoot_stat.iommu_errors;
      default: ;
    endcase
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      if (addr == threshold_reg(a)) return {16'b0, model_threshold[a]};
      if (addr == err_count_reg(a)) return {model_ue[a], model_ce[a]};
      if (addr == inj_count_reg(a)) return {16'b0, model_inj_count[a]};
    end
    return '0;
  endfunction

  // Model side effects of an accepted write
  task automatic model_write(input logic [11:0] addr, input logic [31:0] data);
    case (addr)
      CTRL: model_global = data[0];
      IRQ_STATUS: model_irq_status = model_irq_status & ~data;
      IRQ_ENABLE: model_irq_enable = data & IRQ_MASK;
      WD_LIMIT: model_wd_limit = data[19:0];
      RAS_CLEAR: begin
        for (int a = 0; a < NUM_ARRAYS; a++) begin
          if (data[a]) model_ce[a] = '0;
          if (data[8+a]) model_ue[a] = '0;
          if (data[16+a]) model_inj_count[a] = '0;
        end
        if (data[24]) begin
          model_log_valid = 1'b0;
          model_log_overflow = 1'b0;
          model_log = '0;
        end
        if (data[25]) model_wd_count = '0;
      end
      INJ_CTRL: begin
        model_inj_ctrl = data & 32'h0000_0F17;
        if (data[31] && data[2:0] != 3'd7) begin
          model_pending[data[2:0]]   = 1'b1;
          model_inj[data[2:0]].armed = 1'b1;
          model_inj[data[2:0]].inst  = data[11:8];
          model_inj[data[2:0]].two   = data[4];
          model_inj[data[2:0]].bit0  = model_inj_bits[8:0];
          model_inj[data[2:0]].bit1  = model_inj_bits[24:16];
        end
      end
      INJ_BITS: model_inj_bits = data & 32'h01FF_01FF;
      BCAST_ADDR_LO: model_bcast_addr_lo = data & 32'hFFFF_F000;
      BCAST_ADDR_HI: model_bcast_addr_hi = data & 32'h0003_FFFF;
      BCAST_ID: model_bcast_id = data & 32'h3FFF_FFFF;
      BCAST_CTRL: model_bcast_ctrl = data & 32'h1;
      default: begin
        for (int a = 0; a < NUM_ARRAYS; a++) if (addr == threshold_reg(a)) model_threshold[a] = data[15:0];
      end
    endcase
  endtask

  // APB master. An access called just after a clock edge has its setup phase in that
  // cycle and its access phase in the next one.
  logic [31:0] last_rdata;
  bit last_err;

  task automatic apb_drive(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #4;
    check(pready === 1'b1, $sformatf("pready in access phase at %03h", addr));
    last_rdata = prdata;
    last_err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Access checked against the model, which then applies the write
  task automatic apb_checked_drive(input bit write, input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb);
    bit exp_err;
    exp_err = !model_mapped(addr) || (write && (!model_writable(addr) || strb != 4'hF));
    if (write && addr == BCAST_CMD && data[1:0] == 2'd3) exp_err = 1'b1;
    apb_drive(write, addr, data, strb);
    check(last_err == exp_err, $sformatf(
          "pslverr %0b for %s %03h strb %h", last_err, write ? "write" : "read", addr, strb));
    if (!write && !exp_err) check_eq(last_rdata, model_read(addr), $sformatf("read %03h", addr));
    if (!write && exp_err) check_eq(last_rdata, 32'h0, $sformatf("faulted read %03h", addr));
    if (write && !exp_err) model_write(addr, data);
  endtask

  // Every access goes through one driver process, so that the access and model code is
  // built once instead of at each call
  bit access_busy = 1'b0;
  bit access_write;
  logic [11:0] access_addr;
  logic [31:0] access_data;
  logic [3:0] access_strb;
  bit access_checked;

  task automatic access (input bit checked, input bit write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb);
    access_checked = checked;
    access_write = write;
    access_addr = addr;
    access_data = data;
    access_strb = strb;
    access_busy = 1'b1;
    wait (!access_busy);
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    access (1'b0, write, addr, data, strb);
  endtask

  task automatic apb_checked(input bit write, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    access (1'b1, write, addr, data, strb);
  endtask

  initial begin
    forever begin
      wait (access_busy);
      if (access_checked) apb_checked_drive(access_write, access_addr, access_data, access_strb);
      else apb_drive(access_write, access_addr, access_data, access_strb);
      access_busy = 1'b0;
    end
  end

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    apb_checked(1'b1, addr, data, 4'hF);
  endtask

  task automatic rd(input logic [11:0] addr);
    apb_checked(1'b0, addr, '0, 4'h0);
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic check_all_registers();
    rd(ID);
    rd(BUILD);
    rd(CTRL);
    rd(FENCE_COUNT);
    rd(IRQ_STATUS);
    rd(IRQ_ENABLE);
    rd(WD_LIMIT);
    rd(WD_STATUS);
    rd(RAS_CLEAR);
    rd(LOG_STATUS);
    rd(LOG_LOCATION);
    rd(LOG_SYNDROME);
    rd(INJ_CTRL);
    rd(INJ_BITS);
    rd(INJ_PENDING);
    rd(BCAST_ADDR_LO);
    rd(BCAST_ADDR_HI);
    rd(BCAST_ID);
    rd(BCAST_STATUS);
    rd(BCAST_CTRL);
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      rd(threshold_reg(a));
      rd(err_count_reg(a));
      rd(inj_count_reg(a));
    end
    check(global_mode == model_global, "global mode output");
    check(irq_ras == (((model_irq_status & model_irq_enable & 32'h17F) != 0)), "irq_ras level");
    check(irq_shoot == (model_irq_status[16] && model_irq_enable[16]), "irq_shoot level");
  endtask

  // Error reports: one cycle, several sources at once, applied to the model
  typedef struct {
    int src;
    ist_err_t e;
  } report_t;

  function automatic ist_err_t random_err(input int src, input bit corrected);
    ist_err_t e;
    e.valid = 1'b1;
    if (src < NUM_CORES) e.array = ARR_ITLB;
    else if (src < 2 * NUM_CORES) e.array = ARR_DTLB;
    else if (src == 2 * NUM_CORES) e.array = ARR_GIANT;
    else if (src < 2 * NUM_CORES + NUM_SLICES + 1) e.array = ARR_SLICE;
    else e.array = ist_array_e'(4 + $urandom_range(0, 2));
    e.inst = 4'($urandom);
    e.index = 8'($urandom);
    e.way = 3'($urandom);
    e.corrected = corrected;
    e.syndrome = 10'($urandom);
    e.stuck = 1'b0;
    return e;
  endfunction

  task automatic model_reports(input report_t reports[$]);
    int ce_add[NUM_ARRAYS];
    int ue_add[NUM_ARRAYS];
    int first;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      ce_add[a] = 0;
      ue_add[a] = 0;
    end
    first = NUM_ERR_SRC;
    foreach (reports[i]) begin
      if (reports[i].e.corrected) ce_add[reports[i].e.array]++;
      else ue_add[reports[i].e.array]++;
      if (reports[i].src < first) first = reports[i].src;
    end
    if (reports.size() == 0) return;
    if (!model_log_valid) begin
      model_log_valid = 1'b1;
      model_log_overflow = reports.size() > 1;
      foreach (reports[i]) if (reports[i].src == first) model_log = reports[i].e;
    end else begin
      model_log_overflow = 1'b1;
    end
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      logic [15:0] old;
      old = model_ce[a];
      model_ce[a] = sat16(int'(model_ce[a]) + ce_add[a]);
      model_ue[a] = sat16(int'(model_ue[a]) + ue_add[a]);
      if (model_threshold[a] != 0 && old < model_threshold[a] && model_ce[a] >= model_threshold[a])
        model_irq_status[a] = 1'b1;
    end
  endtask

  // Drive the reports during the next cycle, through one driver process
  report_t report_list[$];
  bit report_busy = 1'b0;

  task automatic report(input report_t reports[$]);
    report_list = reports;
    report_busy = 1'b1;
    wait (!report_busy);
  endtask

  initial begin
    forever begin
      wait (report_busy);
      report_drive(report_list);
      report_busy = 1'b0;
    end
  end

  task automatic report_drive(input report_t reports[$]);
    @(negedge clk);
    foreach (reports[i]) err[reports[i].src] = reports[i].e;
    @(posedge clk);
    #1;
    for (int s = 0; s < NUM_ERR_SRC; s++) err[s] = '0;
    model_reports(reports);
  endtask

  task automatic report_random(input int max_sources, input int corrected_percent);
    report_t reports[$];
    int n;
    bit used[NUM_ERR_SRC];
    for (int s = 0; s < NUM_ERR_SRC; s++) used[s] = 1'b0;
    n = $urandom_range(1, max_sources);
    for (int i = 0; i < n; i++) begin
      int s;
      s = $urandom_range(0, NUM_ERR_SRC - 1);
      if (!used[s]) begin
        used[s] = 1'b1;
        reports.push_back('{s, random_err(s, $urandom_range(0, 99) < corrected_percent)});
      end
    end
    report(reports);
  endtask

  // Injection taken by an instance
  task automatic take(input int a);
    @(negedge clk);
    inj_taken[a] = 1'b1;
    @(posedge clk);
    #1;
    inj_taken[a] = 1'b0;
    if (model_pending[a]) begin
      model_pending[a]   = 1'b0;
      model_inj[a].armed = 1'b0;
      model_inj_count[a] = sat16(int'(model_inj_count[a]) + 1);
    end
  endtask

  // Cycle model of the walk watchdogs
  int wd_run[NUM_WALKERS];
  bit wd_fired[NUM_WALKERS];
  bit wd_due[NUM_WALKERS];
  int expiries_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < NUM_WALKERS; w++) begin
        wd_run[w]   = 0;
        wd_fired[w] = 1'b0;
        wd_due[w]   = 1'b0;
      end
    end else begin
      int first;
      bit any;
      first = -1;
      any   = 1'b0;
      for (int w = 0; w < NUM_WALKERS; w++) begin
        bit live;
        bit expected;
        live = walk_active[w] && !walk_restart[w];
        expected = wd_due[w] && live;
        if (watchdog_expire[w] !== expected) begin
          test_errors++;
          $display("  FAIL at cycle %0d: walk %0d expire %b, expected %b", cycle, w, watchdog_expire[w],
                   expected);
        end
        if (expected) begin
          expiries_seen++;
          any = 1'b1;
          if (first < 0) first = w;
          model_wd_count = sat16(int'(model_wd_count) + 1);
        end
        if (!live) begin
          wd_run[w]   = 0;
          wd_fired[w] = 1'b0;
          wd_due[w]   = 1'b0;
        end else begin
          wd_run[w]++;
          wd_due[w] = !wd_fired[w] && model_wd_limit != 0 && wd_run[w] >= int'(model_wd_limit);
          if (wd_due[w]) wd_fired[w] = 1'b1;
        end
      end
      if (any) begin
        model_wd_walk = 4'(first);
        model_irq_status[8] = 1'b1;
      end
    end
  end

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    walk_active = '0;
    walk_restart = '0;
    inj_taken = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) err[s] = '0;
    repeat (cycles) @(negedge clk);
    model_reset();
  endtask

  // Tests

  // A write whose access phase is the first cycle after reset, then a read whose setup
  // phase is the first cycle after reset
  task automatic t_first_cycle_after_reset();
    do_reset(4);
    // setup phase in the last reset cycle, access phase in the first cycle after it
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = WD_LIMIT;
    pwdata = 32'h0000_0123;
    pstrb = 4'hF;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #4;
    check(pready === 1'b1, "pready in the first cycle after reset");
    check(pslverr === 1'b0, "no error in the first cycle after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    model_write(WD_LIMIT, 32'h123);
    rd(WD_LIMIT);
    check(ras_cfg.wd_limit == 20'h123, "limit reaches ist_ras");

    // a read with its setup phase in the first cycle after reset
    do_reset(3);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ID;
    pstrb = 4'h0;
    rst_n = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #4;
    check(pready === 1'b1 && pslverr === 1'b0, "read after reset completes");
    check_eq(prdata, ID_VALUE, "ID read after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic t_reset_values();
    check_all_registers();
    for (int a = 0; a < NUM_ARRAYS; a++) check(inj[a].armed === 1'b0, "no injection armed after reset");
    check(irq_ras === 1'b0 && irq_shoot === 1'b0, "interrupts low after reset");
  endtask

  task automatic t_read_write();
    for (int i = 0; i < 40; i++) begin
      wr(CTRL, $urandom);
      rd(CTRL);
      check(global_mode == model_global, "global mode follows CTRL");
      wr(IRQ_ENABLE, $urandom);
      rd(IRQ_ENABLE);
      wr(WD_LIMIT, $urandom);
      rd(WD_LIMIT);
      check(ras_cfg.wd_limit == model_wd_limit, "watchdog limit reaches ist_ras");
      wr(INJ_BITS, $urandom);
      rd(INJ_BITS);
      wr(INJ_CTRL, $urandom & 32'h7FFF_FFFF);
      rd(INJ_CTRL);
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        wr(threshold_reg(a), $urandom);
        rd(threshold_reg(a));
        check(ras_cfg.threshold[a] == model_threshold[a], "threshold reaches ist_ras");
      end
    end
    wr(CTRL, 0);
    wr(IRQ_ENABLE, 0);
    wr(WD_LIMIT, 4096);
    for (int a = 0; a < NUM_ARRAYS; a++) wr(threshold_reg(a), 0);
    check_all_registers();
  endtask

  task automatic t_pslverr();
    logic [11:0] unmapped[$] = '{
        12'h018,
        12'h01C,
        12'h02C,
        12'h03C,
        12'h04C,
        12'h07C,
        12'h09C,
        12'h0BC,
        12'h0DC,
        12'h0E0,
        12'h130,
        12'h1FC,
        12'h200,
        12'h2FC,
        12'h304,
        12'h37C,
        12'h3F0,
        12'h3FC,
        12'h400,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h00A,
        12'h081,
        12'h0A2
    };
    logic [11:0] read_only[$] = '{
        ID,
        BUILD,
        FENCE_COUNT,
        WD_STATUS,
        LOG_STATUS,
        LOG_LOCATION,
        LOG_SYNDROME,
        INJ_PENDING,
        BCAST_ISSUED,
        BCAST_COMPLETED,
        BCAST_STATUS,
        BCAST_REFUSED,
        IOMMU_STATUS,
        IOMMU_ACCEPTED,
        IOMMU_ERRORS
    };
    logic [11:0] writable[$] = '{
        CTRL,
        IRQ_STATUS,
        IRQ_ENABLE,
        WD_LIMIT,
        RAS_CLEAR,
        INJ_CTRL,
        INJ_BITS,
        BCAST_ADDR_LO,
        BCAST_CMD,
        BCAST_CTRL
    };
    logic [3:0] bad_strb[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8, 4'hC};
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      read_only.push_back(err_count_reg(a));
      read_only.push_back(inj_count_reg(a));
      writable.push_back(threshold_reg(a));
    end

    // give the counters something to lose
    for (int i = 0; i < 5; i++) report_random(6, 50);
    idle(5);

    foreach (unmapped[i]) begin
      apb_checked(1'b0, unmapped[i], '0, 4'h0);
      apb_checked(1'b1, unmapped[i], '1, 4'hF);
    end
    foreach (read_only[i]) apb_checked(1'b1, read_only[i], '1, 4'hF);
    foreach (writable[i]) begin
      foreach (bad_strb[j]) apb_checked(1'b1, writable[i], '1, bad_strb[j]);
    end

    // faulted writes with side effects change nothing
    wr(INJ_BITS, 32'h0005_0003);
    apb_checked(1'b1, INJ_CTRL, 32'h8000_0102, 4'h7);
    apb_checked(1'b1, RAS_CLEAR, 32'h037F_7F7F, 4'hB);
    idle(3);
    check(inj[2].armed === 1'b0, "faulted arm does not arm");
    check_all_registers();
  endtask

  task automatic t_w1c();
    wr(RAS_CLEAR, 32'h0000_007F);
    wr(IRQ_STATUS, '1);
    wr(IRQ_ENABLE, 32'h0001_017F);
    wr(threshold_reg(ARR_SLICE), 2);
    wr(threshold_reg(ARR_GIANT), 1);
    report('{'{2 * NUM_CORES + 1, random_err(2 * NUM_CORES + 1, 1'b1)}});
    report('{'{2 * NUM_CORES + 2, random_err(2 * NUM_CORES + 2, 1'b1)},
           '{2 * NUM_CORES, random_err(2 * NUM_CORES, 1'b1)}});
    idle(5);
    rd(IRQ_STATUS);
    check(model_irq_status[ARR_SLICE] && model_irq_status[ARR_GIANT], "model expects both thresholds");
    check(irq_ras === 1'b1, "irq_ras with enabled status");

    // zeros leave the bits, ones clear exactly their bits
    wr(IRQ_STATUS, 32'h0);
    rd(IRQ_STATUS);
    wr(IRQ_STATUS, 32'h1 << ARR_GIANT);
    rd(IRQ_STATUS);
    check(irq_ras === 1'b1, "irq_ras stays while a status bit is set");
    wr(IRQ_ENABLE, 32'h0001_0100);
    check(irq_ras === 1'b0, "irq_ras low when disabled");
    wr(IRQ_ENABLE, 32'h0001_017F);
    check(irq_ras === 1'b1, "irq_ras high again when enabled");
    wr(IRQ_STATUS, 32'hFFFF_FFFF);
    rd(IRQ_STATUS);
    check(irq_ras === 1'b0, "irq_ras low after clear");

    // broadcast completion status and its interrupt
    @(negedge clk);
    shoot_stat.bcast_done = 1'b1;
    @(negedge clk);
    shoot_stat.bcast_done = 1'b0;
    model_irq_status[16]  = 1'b1;
    idle(2);
    rd(IRQ_STATUS);
    check(irq_shoot === 1'b1, "irq_shoot with enabled status");
    check(irq_ras === 1'b0, "irq_ras ignores the broadcast bit");
    wr(IRQ_ENABLE, 32'h0000_017F);
    check(irq_shoot === 1'b0, "irq_shoot low when disabled");
    wr(IRQ_STATUS, 32'h0001_0000);
    rd(IRQ_STATUS);
    wr(IRQ_ENABLE, 32'h0001_017F);
    check(irq_shoot === 1'b0, "irq_shoot low after clear");

    // an event in the cycle of the clearing write keeps its bit
    wr(RAS_CLEAR, 32'h7F);
    wr(threshold_reg(ARR_ITLB), 1);
    begin
      int t;
      t = cycle + 1;
      fork
        begin
          while (cycle < t) @(posedge clk);
          #1;
          report('{'{0, random_err(0, 1'b1)}});
        end
        begin
          // status is set from t + 4, so the edge that ends cycle t + 3 sets it
          while (cycle < t + 2) @(posedge clk);
          #1;
          apb(1'b1, IRQ_STATUS, 32'h1, 4'hF);
        end
      join
    end
    idle(3);
    rd(IRQ_STATUS);
    check(model_irq_status[0] == 1'b1, "set wins over clear");
    wr(IRQ_STATUS, 32'h1);
    rd(IRQ_STATUS);
    wr(threshold_reg(ARR_ITLB), 0);
    wr(threshold_reg(ARR_SLICE), 0);
    wr(threshold_reg(ARR_GIANT), 0);
  endtask

  task automatic t_counters();
    wr(RAS_CLEAR, 32'h007F_7F7F);
    for (int i = 0; i < 300; i++) begin
      report_random(12, 70);
      if ($urandom_range(0, 9) == 0) idle($urandom_range(0, 3));
    end
    idle(5);
    for (int a = 0; a < NUM_ARRAYS; a++) rd(err_count_reg(a));

    // clear some counters only
    wr(RAS_CLEAR, 32'h0000_2905);
    for (int a = 0; a < NUM_ARRAYS; a++) rd(err_count_reg(a));

    // saturation with every slice reporting every cycle
    for (int i = 0; i < 16500; i++) begin
      report_t reports[$];
      for (int s = 0; s < NUM_SLICES; s++)
      reports.push_back('{2 * NUM_CORES + 1 + s, random_err(2 * NUM_CORES + 1 + s, i % 2 == 0)});
      report(reports);
    end
    idle(5);
    rd(err_count_reg(ARR_SLICE));
    check(model_ce[ARR_SLICE] == 16'hFFFF && model_ue[ARR_SLICE] == 16'hFFFF, "model saturates");
    wr(RAS_CLEAR, 32'h0000_7F7F);
    for (int a = 0; a < NUM_ARRAYS; a++) rd(err_count_reg(a));
  endtask

  task automatic t_threshold();
    wr(RAS_CLEAR, 32'h7F);
    wr(IRQ_STATUS, '1);
    wr(IRQ_ENABLE, 32'h7F);
    for (int a = 0; a < NUM_ARRAYS; a++) wr(threshold_reg(a), 5 + a);
    wr(threshold_reg(ARR_WC_G), 0);
    for (int i = 0; i < 60; i++) begin
      report_random(4, 80);
      idle(5);
      rd(IRQ_STATUS);
      check(irq_ras === ((model_irq_status & 32'h7F) != 0), "irq_ras follows threshold status");
    end
    for (int a = 0; a < NUM_ARRAYS; a++) rd(err_count_reg(a));

    // several reports in one cycle jump over the threshold
    wr(RAS_CLEAR, 32'h7F);
    wr(IRQ_STATUS, '1);
    wr(threshold_reg(ARR_DTLB), 3);
    begin
      report_t reports[$];
      for (int c = 0; c < 5; c++) reports.push_back('{NUM_CORES + c, random_err(NUM_CORES + c, 1'b1)});
      report(reports);
    end
    idle(5);
    rd(IRQ_STATUS);
    check(model_irq_status[ARR_DTLB], "jump over threshold raises it");

    // a threshold under the count raises nothing, a cleared count reaches it again
    wr(IRQ_STATUS, '1);
    wr(threshold_reg(ARR_DTLB), 2);
    report('{'{NUM_CORES, random_err(NUM_CORES, 1'b1)}});
    idle(5);
    rd(IRQ_STATUS);
    wr(RAS_CLEAR, 32'h1 << ARR_DTLB);
    report('{'{NUM_CORES + 1, random_err(NUM_CORES + 1, 1'b1)}});
    report('{'{NUM_CORES + 2, random_err(NUM_CORES + 2, 1'b1)}});
    idle(5);
    rd(IRQ_STATUS);
    check(model_irq_status[ARR_DTLB], "threshold reached again after clear");
    for (int a = 0; a < NUM_ARRAYS; a++) wr(threshold_reg(a), 0);
    wr(IRQ_STATUS, '1);
    wr(IRQ_ENABLE, 0);
  endtask

  task automatic t_log();
    wr(RAS_CLEAR, 32'h0100_0000);
    rd(LOG_STATUS);
    report('{'{2 * NUM_CORES + 3, random_err(2 * NUM_CORES + 3, 1'b0)}});
    idle(3);
    rd(LOG_STATUS);
    rd(LOG_LOCATION);
    rd(LOG_SYNDROME);
    report('{'{1, random_err(1, 1'b1)}});
    idle(3);
    rd(LOG_STATUS);
    rd(LOG_LOCATION);
    check(model_log_overflow, "second error overflows");
    wr(RAS_CLEAR, 32'h0100_0000);
    rd(LOG_STATUS);
    rd(LOG_LOCATION);
    rd(LOG_SYNDROME);

    // several in one cycle: the lowest source is logged and the rest overflow
    report('{'{2 * NUM_CORES + 5, random_err(2 * NUM_CORES + 5, 1'b1)},
           '{NUM_CORES + 2, random_err(NUM_CORES + 2, 1'b0)},
           '{NUM_ERR_SRC - 1, random_err(NUM_ERR_SRC - 1, 1'b1)}});
    idle(3);
    rd(LOG_STATUS);
    rd(LOG_LOCATION);
    rd(LOG_SYNDROME);
    wr(RAS_CLEAR, 32'h0100_0000);

    // random
    for (int i = 0; i < 200; i++) begin
      if ($urandom_range(0, 2) == 0) wr(RAS_CLEAR, 32'h0100_0000);
      report_random(3, 50);
      idle(3);
      rd(LOG_STATUS);
      rd(LOG_LOCATION);
      rd(LOG_SYNDROME);
    end
  endtask

  // Exact latencies of the log, the counts and a clear
  task automatic t_latency();
    int t;
    ist_err_t e;
    logic [11:0] probe_reg[6] = '{
        LOG_STATUS,
        LOG_STATUS,
        err_count_reg(ARR_GIANT),
        err_count_reg(ARR_GIANT),
        IRQ_STATUS,
        IRQ_STATUS
    };
    int probe_delay[6] = '{1, 2, 2, 3, 3, 4};
    logic [31:0] probe_mask[6] = '{32'h1, 32'h1, 32'hFFFF, 32'hFFFF, 32'h4, 32'h4};
    logic [31:0] probe_seen[6] = '{32'h1, 32'h1, 32'h1, 32'h1, 32'h4, 32'h4};
    wr(threshold_reg(ARR_GIANT), 1);

    // a report in cycle t reaches the log at t + 2, the count at t + 3 and the status at t + 4
    for (int p = 0; p < 6; p++) begin
      wr(RAS_CLEAR, 32'h0100_0004);
      wr(IRQ_STATUS, '1);
      e = random_err(2 * NUM_CORES, 1'b1);
      t = cycle + 2;
      fork
        begin
          while (cycle < t) @(posedge clk);
          #1;
          @(negedge clk);
          err[2*NUM_CORES] = e;
          @(posedge clk);
          #1;
          err[2*NUM_CORES] = '0;
        end
        begin
          while (cycle < t + probe_delay[p] - 1) @(posedge clk);
          #1;
          apb(1'b0, probe_reg[p], '0, 4'h0);
          check((last_rdata & probe_mask[p]) == ((p % 2 == 1) ? probe_seen[p] : 32'h0), $sformatf(
                "register %03h at t + %0d reads %08h", probe_reg[p], probe_delay[p], last_rdata));
        end
      join
      model_reports('{'{2 * NUM_CORES, e}});
      idle(2);
      rd(err_count_reg(ARR_GIANT));
      rd(LOG_LOCATION);
      rd(IRQ_STATUS);
    end

    // a clear with its access phase in A keeps counts from A - 1 and logs from A on
    for (int offset = -2; offset <= 1; offset++) begin
      int a_cycle;
      wr(RAS_CLEAR, 32'h0100_0004);
      report('{'{2 * NUM_CORES, random_err(2 * NUM_CORES, 1'b1)}});
      idle(4);
      e = random_err(2 * NUM_CORES, 1'b1);
      a_cycle = cycle + 3;
      fork
        begin
          while (cycle < a_cycle + offset) @(posedge clk);
          #1;
          @(negedge clk);
          err[2*NUM_CORES] = e;
          @(posedge clk);
          #1;
          err[2*NUM_CORES] = '0;
        end
        begin
          while (cycle < a_cycle - 1) @(posedge clk);
          #1;
          apb(1'b1, RAS_CLEAR, 32'h0100_0004, 4'hF);
        end
      join
      idle(4);
      model_write(RAS_CLEAR, 32'h0100_0004);
      if (offset >= -1) model_ce[ARR_GIANT] = 1;
      if (offset >= 0) begin
        model_log_valid = 1'b1;
        model_log = e;
      end
      rd(err_count_reg(ARR_GIANT));
      rd(LOG_STATUS);
      rd(LOG_LOCATION);
    end
    wr(threshold_reg(ARR_GIANT), 0);
    wr(IRQ_STATUS, '1);
  endtask

  task automatic t_injection();
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      logic [31:0] bits;
      logic [31:0] ctrl;
      bits = $urandom & 32'h01FF_01FF;
      ctrl = (32'h8000_0000 | ($urandom & 32'h0000_0F10)) | a;
      wr(INJ_BITS, bits);
      wr(INJ_CTRL, ctrl);
      rd(INJ_PENDING);
      rd(INJ_CTRL);
      check(inj[a] == model_inj[a], $sformatf("injection fields of array %0d", a));
    end
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      for (int b = 0; b < NUM_ARRAYS; b++) check(inj[b].armed == model_pending[b], "armed matches pending");
      take(a);
      idle(1);
      rd(INJ_PENDING);
      rd(inj_count_reg(a));
    end

    // re-arming replaces the pending request
    wr(INJ_BITS, 32'h0011_0022);
    wr(INJ_CTRL, 32'h8000_0313);
    wr(INJ_BITS, 32'h0033_0044);
    wr(INJ_CTRL, 32'h8000_0503);
    idle(2);
    check(inj[ARR_SLICE] == model_inj[ARR_SLICE], "re-armed fields");
    take(ARR_SLICE);
    rd(INJ_PENDING);
    rd(inj_count_reg(ARR_SLICE));

    // array 7 arms nothing
    wr(INJ_CTRL, 32'h8000_0007);
    idle(2);
    rd(INJ_PENDING);
    rd(INJ_CTRL);

    // random arming and taking
    for (int i = 0; i < 200; i++) begin
      int a;
      a = $urandom_range(0, NUM_ARRAYS - 1);
      case ($urandom_range(
          0, 3
      ))
        0: wr(INJ_BITS, $urandom);
        1: begin
          wr(INJ_CTRL, 32'h8000_0000 | ($urandom & 32'h0000_0F10) | a);
          idle(2);
        end
        2: if (model_pending[a]) take(a);
        default: wr(RAS_CLEAR, 32'h1 << (16 + a));
      endcase
      rd(INJ_PENDING);
      rd(inj_count_reg(a));
      for (int b = 0; b < NUM_ARRAYS; b++)
      check(inj[b] == model_inj[b] || !model_pending[b], "injection outputs");
    end
    for (int a = 0; a < NUM_ARRAYS; a++) if (model_pending[a]) take(a);
    wr(RAS_CLEAR, 32'h007F_0000);
  endtask

  task automatic walk_traffic(input int cycles, input int restart_percent, input int stop_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int w = 0; w < NUM_WALKERS; w++) begin
        walk_restart[w] = 1'b0;
        if (!walk_active[w]) begin
          if ($urandom_range(0, 99) < 5) begin
            walk_active[w]  = 1'b1;
            walk_restart[w] = 1'b1;
          end
        end else if ($urandom_range(0, 999) < stop_percent) begin
          walk_active[w] = 1'b0;
        end else if ($urandom_range(0, 999) < restart_percent) begin
          walk_restart[w] = 1'b1;
        end
      end
    end
    @(negedge clk);
    walk_active  = '0;
    walk_restart = '0;
    idle(4);
  endtask

  task automatic t_watchdog();
    int expiries_before;
    wr(RAS_CLEAR, 32'h0200_0000);
    wr(IRQ_STATUS, '1);
    wr(IRQ_ENABLE, 32'h100);

    // one walk, exact expiry cycle
    wr(WD_LIMIT, 10);
    expiries_before = expiries_seen;
    @(negedge clk);
    walk_active[3]  = 1'b1;
    walk_restart[3] = 1'b1;
    @(negedge clk);
    walk_restart[3] = 1'b0;
    repeat (20) @(negedge clk);
    walk_active[3] = 1'b0;
    idle(4);
    check(expiries_seen == expiries_before + 1, "one expiry for one walk");
    rd(WD_STATUS);
    rd(IRQ_STATUS);
    check(irq_ras === 1'b1, "watchdog interrupt");
    wr(IRQ_STATUS, 32'h100);

    // random walks against several limits, the cycle model checks every expiry
    for (int l = 0; l < 6; l++) begin
      logic [19:0] limits[6] = '{20'd1, 20'd2, 20'd7, 20'd30, 20'd0, 20'd64};
      wr(WD_LIMIT, 32'(limits[l]));
      expiries_before = expiries_seen;
      walk_traffic(3000, 20, 15);
      rd(WD_STATUS);
      rd(IRQ_STATUS);
      if (limits[l] == 0) check(expiries_seen == expiries_before, "limit 0 never expires");
      else check(expiries_seen > expiries_before, "random walks expire");
      wr(IRQ_STATUS, 32'h100);
    end

    // a limit lowered under a running count still expires
    wr(WD_LIMIT, 1000);
    @(negedge clk);
    walk_active[9]  = 1'b1;
    walk_restart[9] = 1'b1;
    @(negedge clk);
    walk_restart[9] = 1'b0;
    idle(50);
    expiries_before = expiries_seen;
    wr(WD_LIMIT, 20);
    idle(5);
    @(negedge clk);
    walk_active[9] = 1'b0;
    idle(4);
    check(expiries_seen == expiries_before + 1, "lowered limit expires");
    rd(WD_STATUS);
    wr(RAS_CLEAR, 32'h0200_0000);
    rd(WD_STATUS);
    wr(WD_LIMIT, 4096);
    wr(IRQ_STATUS, '1);
    wr(IRQ_ENABLE, 0);
  endtask

  task automatic t_fence_count();
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      shoot_stat.fences_done = 16'($urandom);
      rd(FENCE_COUNT);
    end
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      shoot_stat.iommu_count = 8'($urandom_range(0, 4));
      shoot_stat.iommu_accepted = $urandom;
      shoot_stat.iommu_errors = $urandom;
      rd(IOMMU_STATUS);
      rd(IOMMU_ACCEPTED);
      rd(IOMMU_ERRORS);
    end
  endtask

  // Random accesses, reports and injections against the model
  task automatic t_random();
    for (int i = 0; i < 3000; i++) begin
      int pick;
      logic [11:0] addr;
      pick = $urandom_range(0, 99);
      case ($urandom_range(
          0, 3
      ))
        0: addr = 12'($urandom) & 12'hFFC;
        1: addr = 12'($urandom_range(0, 12'h0E0)) & 12'hFFC;
        2: addr = 12'($urandom_range(0, 12'h0E0));
        default: begin
          logic [11:0] list[8] = '{
              CTRL,
              IRQ_STATUS,
              IRQ_ENABLE,
              WD_LIMIT,
              RAS_CLEAR,
              INJ_CTRL,
              INJ_BITS,
              threshold_reg($urandom_range(0, 6))
          };
          addr = list[$urandom_range(0, 7)];
        end
      endcase
      if (pick < 45) apb_checked(1'b0, addr, '0, 4'h0);
      else if (pick < 85) begin
        apb_checked(1'b1, addr, $urandom, ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF);
        // an arming pulse lands two cycles after the write, keep takes clear of it
        if (addr == INJ_CTRL) idle(2);
      end else if (pick < 95) begin
        report_random(5, 60);
        idle(4);
      end else begin
        int a;
        a = $urandom_range(0, NUM_ARRAYS - 1);
        if (model_pending[a]) take(a);
        idle(1);
      end
      check(global_mode == model_global, "global mode output");
    end
    idle(5);
    check_all_registers();
  endtask

  // Reset in mid-traffic returns every register to its reset value
  task automatic t_reset_in_traffic();
    wr(CTRL, 1);
    wr(IRQ_ENABLE, '1);
    wr(INJ_CTRL, 32'h8000_0001);
    for (int a = 0; a < NUM_ARRAYS; a++) wr(threshold_reg(a), 1);
    fork
      report_random(10, 50);
      begin
        @(negedge clk);
        walk_active  = '1;
        walk_restart = '1;
      end
    join
    apb(1'b0, IRQ_STATUS, '0, 4'h0);
    do_reset(3);
    rst_n = 1'b1;
    // first access right after reset
    rd(CTRL);
    check_all_registers();
    for (int a = 0; a < NUM_ARRAYS; a++) check(inj[a].armed === 1'b0, "no injection armed after reset");
  endtask

  task automatic run(input string name);
    string only;
    if ($value$plusargs("test=%s", only)) begin
      if (only != name) return;
      // The first test releases reset for the whole list, so a test run alone starts with one
      if (name != "first_cycle_after_reset") begin
        do_reset(4);
        rst_n = 1'b1;
      end
    end
    test_errors = 0;
    case (name)
      "first_cycle_after_reset": t_first_cycle_after_reset();
      "reset_values": t_reset_values();
      "read_write": t_read_write();
      "pslverr": t_pslverr();
      "w1c": t_w1c();
      "counters": t_counters();
      "threshold": t_threshold();
      "log": t_log();
      "latency": t_latency();
      "injection": t_injection();
      "watchdog": t_watchdog();
      "fence_count": t_fence_count();
      "random": t_random();
      "reset_in_traffic": t_reset_in_traffic();
      default: begin
        $display("  FAIL: unknown test %s", name);
        test_errors++;
      end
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
    model_reset();
    run("first_cycle_after_reset");
    run("reset_values");
    run("read_write");
    run("pslverr");
    run("w1c");
    run("counters");
    run("threshold");
    run("log");
    run("latency");
    run("injection");
    run("watchdog");
    run("fence_count");
    run("random");
    run("reset_in_traffic");
    $display("RESULT %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
