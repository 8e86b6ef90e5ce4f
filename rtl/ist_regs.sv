// APB4 register file with the block configuration, interrupts and the software view of
// ist_ras and ist_shoot. Every access completes in its access phase without wait states,
// so the read mux and the error decode work straight from the address and writes land at
// the end of the access phase. Clears and injection arming reach ist_ras, and broadcast
// commands reach ist_shoot, as registered one-cycle pulses.
module ist_regs
  import ist_pkg::*;
  import ist_regs_pkg::*;
#(
    parameter int NUM_CORES   = ist_cfg_pkg::NUM_CORES,
    parameter int NUM_SLICES  = ist_cfg_pkg::NUM_SLICES,
    parameter int NUM_WALKERS = ist_cfg_pkg::NUM_WALKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is open to every kind of access, so PPROT is not decoded
    input  logic [           2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // Configuration and status
    output logic            o_global_mode,
    output ist_ras_cfg_t    o_ras_cfg,
    input  ist_ras_stat_t   i_ras_stat,
    output ist_shoot_cfg_t  o_shoot_cfg,
    input  ist_shoot_stat_t i_shoot_stat,

    // Interrupts
    output logic o_irq_ras,
    output logic o_irq_shoot
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_FENCE_COUNT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_WD_LIMIT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_WD_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RAS_CLEAR = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_LOCATION = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_SYNDROME = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_INJ_CTRL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_INJ_BITS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_INJ_PENDING = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ADDR_LO = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ADDR_HI = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ID = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_CMD = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ISSUED = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_COMPLETED = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_STATUS = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_REFUSED = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_CTRL = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_IOMMU_STATUS = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_IOMMU_ACCEPTED = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_IOMMU_ERRORS = 12'h12C;

  // Per-array banks, one word per array kind
  localparam logic [APB_ADDR_W-1:0] BANK_THRESHOLD = 12'h080;
  localparam logic [APB_ADDR_W-1:0] BANK_ERR_COUNT = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] BANK_INJ_COUNT = 12'h0C0;
  localparam int BANK_LSB = 5;
  localparam int BANK_SEL_W = APB_ADDR_W - BANK_LSB;
  localparam int ARRAY_SEL_W = 3;

  // Retire lists: overflow flags, then one word per list entry, 16 bytes per array kind
  localparam logic [APB_ADDR_W-1:0] REG_RETIRE_STATUS = 12'h300;
  localparam logic [APB_ADDR_W-1:0] BANK_RETIRE = 12'h380;
  localparam int RETIRE_BANK_LSB = 7;
  localparam int RETIRE_VALID_BIT = 31;

  localparam logic [31:0] ID_VALUE = 32'h4953_0100;

  // Field positions
  localparam int IRQ_THRESHOLD_LSB = 0;
  localparam int IRQ_WATCHDOG_BIT = 8;
  localparam int IRQ_BCAST_BIT = 16;
  localparam int CLEAR_CE_LSB = 0;
  localparam int CLEAR_UE_LSB = 8;
  localparam int CLEAR_INJ_LSB = 16;
  localparam int CLEAR_LOG_BIT = 24;
  localparam int CLEAR_WATCHDOG_BIT = 25;
  localparam int INJ_ARRAY_LSB = 0;
  localparam int INJ_TWO_BIT = 4;
  localparam int INJ_INST_LSB = 8;
  localparam int INJ_ARM_BIT = 31;
  localparam int INJ_BIT0_LSB = 0;
  localparam int INJ_BIT1_LSB = 16;
  localparam int WAY_W = 3;
  localparam int ADDR_LO_LSB = 12;
  localparam int ADDR_LO_W = 32 - ADDR_LO_LSB;
  localparam int ADDR_HI_W = VPN_W - ADDR_LO_W;
  localparam int ID_VMID_LSB = 16;
  localparam int CMD_FORM_LSB = 0;
  localparam int CMD_ADDR_BIT = 4;
  localparam int CMD_ASID_BIT = 5;
  localparam int CMD_VMID_BIT = 6;
  localparam int CMD_IRQ_BIT = 8;
  localparam int STATUS_FULL_BIT = 8;

  // Access phase
  logic access;
  logic write_ok;
  logic mapped;
  logic writable;
  logic [31:0] read_value;
  logic [ARRAY_SEL_W-1:0] array_sel;
  logic [BANK_SEL_W-1:0] bank_sel;
  logic array_in_range;

  assign access = i_apb_psel && i_apb_penable && i_rst_n;
  assign array_sel = i_apb_paddr[BANK_LSB-1:2];
  assign bank_sel = i_apb_paddr[APB_ADDR_W-1:BANK_LSB];
  assign array_in_range = (32'(array_sel) < NUM_ARRAYS) && (i_apb_paddr[1:0] == 2'b00);

  // Retire entry decode
  logic retire_sel;
  logic [ARRAY_SEL_W-1:0] retire_array;
  logic [1:0] retire_entry;

  assign retire_array = i_apb_paddr[6:4];
  assign retire_entry = i_apb_paddr[3:2];
  assign retire_sel = (i_apb_paddr[APB_ADDR_W-1:RETIRE_BANK_LSB] == BANK_RETIRE[APB_ADDR_W-1:RETIRE_BANK_LSB]) &&
      (32'(retire_array) < NUM_ARRAYS) && (i_apb_paddr[1:0] == 2'b00);

  // Register state
  logic global_r;
  logic [NUM_ARRAYS-1:0] thr_status_r;
  logic wd_status_r;
  logic bcast_status_r;
  logic [NUM_ARRAYS-1:0] thr_enable_r;
  logic wd_enable_r;
  logic bcast_enable_r;
  logic [WD_LIMIT_W-1:0] wd_limit_r;
  logic [NUM_ARRAYS-1:0][COUNT_W-1:0] threshold_r;
  logic [ARRAY_SEL_W-1:0] inj_array_r;
  logic inj_two_r;
  logic [INST_W-1:0] inj_inst_r;
  logic [INJ_BIT_W-1:0] inj_bit0_r;
  logic [INJ_BIT_W-1:0] inj_bit1_r;
  logic [ADDR_LO_W-1:0] bcast_addr_lo_r;
  logic [ADDR_HI_W-1:0] bcast_addr_hi_r;
  logic [ASID_W-1:0] bcast_asid_r;
  logic [VMID_W-1:0] bcast_vmid_r;
  logic bcast_hold_r;
  logic [COUNT_W-1:0] bcast_refused_r;
  logic bcast_push_r;
  ist_bcast_cmd_t bcast_cmd_r;

  // A pushed command reaches the queue count one cycle late, so it is added here
  logic [BCAST_COUNT_W-1:0] bcast_queued;
  logic bcast_full;

  assign bcast_queued = i_shoot_stat.bcast_count + BCAST_COUNT_W'(bcast_push_r);
  assign bcast_full   = bcast_queued >= BCAST_COUNT_W'(BCAST_DEPTH);

  // Fixed values
  logic [31:0] build_value;

  always_comb begin
    build_value = '0;
    build_value[0] = ist_cfg_pkg::FULL_BUILD;
    build_value[11:8] = 4'(NUM_CORES);
    build_value[19:16] = 4'(NUM_SLICES);
    build_value[28:24] = 5'(NUM_WALKERS);
  end

  // Read mux and decode
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    read_value = '0;
    case (i_apb_paddr)
      REG_ID: read_value = ID_VALUE;
      REG_BUILD: read_value = build_value;
      REG_CTRL: begin
        writable = 1'b1;
        read_value[0] = global_r;
      end
      REG_FENCE_COUNT: read_value[COUNT_W-1:0] = i_shoot_stat.fences_done;
      REG_IRQ_STATUS: begin
        writable = 1'b1;
        read_value[IRQ_THRESHOLD_LSB+:NUM_ARRAYS] = thr_status_r;
        read_value[IRQ_WATCHDOG_BIT] = wd_status_r;
        read_value[IRQ_BCAST_BIT] = bcast_status_r;
      end
      REG_IRQ_ENABLE: begin
        writable = 1'b1;
        read_value[IRQ_THRESHOLD_LSB+:NUM_ARRAYS] = thr_enable_r;
        read_value[IRQ_WATCHDOG_BIT] = wd_enable_r;
        read_value[IRQ_BCAST_BIT] = bcast_enable_r;
      end
      REG_WD_LIMIT: begin
        writable = 1'b1;
        read_value[WD_LIMIT_W-1:0] = wd_limit_r;
      end
      REG_WD_STATUS: begin
        read_value[COUNT_W-1:0] = i_ras_stat.wd_count;
        read_value[16+:WALK_W]  = i_ras_stat.wd_walk;
      end
      REG_RAS_CLEAR: writable = 1'b1;
      REG_LOG_STATUS: begin
        read_value[0] = i_ras_stat.log_valid;
        read_value[1] = i_ras_stat.log_overflow;
        read_value[2] = i_ras_stat.log.corrected;
      end
      REG_LOG_LOCATION: begin
        read_value[2:0] = i_ras_stat.log.array;
        read_value[4+:INST_W] = i_ras_stat.log.inst;
        read_value[8+:WAY_W] = i_ras_stat.log.way;
        read_value[16+:SET_W] = i_ras_stat.log.index;
      end
      REG_LOG_SYNDROME: read_value[SYN_W-1:0] = i_ras_stat.log.syndrome;
      REG_INJ_CTRL: begin
        writable = 1'b1;
        read_value[INJ_ARRAY_LSB+:ARRAY_SEL_W] = inj_array_r;
        read_value[INJ_TWO_BIT] = inj_two_r;
        read_value[INJ_INST_LSB+:INST_W] = inj_inst_r;
      end
      REG_INJ_BITS: begin
        writable = 1'b1;
        read_value[INJ_BIT0_LSB+:INJ_BIT_W] = inj_bit0_r;
        read_value[INJ_BIT1_LSB+:INJ_BIT_W] = inj_bit1_r;
      end
      REG_INJ_PENDING: read_value[NUM_ARRAYS-1:0] = i_ras_stat.inj_pending;
      REG_BCAST_ADDR_LO: begin
        writable = 1'b1;
        read_value[ADDR_LO_LSB+:ADDR_LO_W] = bcast_addr_lo_r;
      end
      REG_BCAST_ADDR_HI: begin
        writable = 1'b1;
        read_value[ADDR_HI_W-1:0] = bcast_addr_hi_r;
      end
      REG_BCAST_ID: begin
        writable = 1'b1;
        read_value[ASID_W-1:0] = bcast_asid_r;
        read_value[ID_VMID_LSB+:VMID_W] = bcast_vmid_r;
      end
      REG_BCAST_CMD: writable = 1'b1;
      REG_BCAST_ISSUED: read_value = i_shoot_stat.bcast_issued;
      REG_BCAST_COMPLETED: read_value = i_shoot_stat.bcast_completed;
      REG_BCAST_STATUS: begin
        read_value[BCAST_COUNT_W-1:0] = bcast_queued;
        read_value[STATUS_FULL_BIT]   = bcast_full;
      end
      REG_BCAST_REFUSED: read_value[COUNT_W-1:0] = bcast_refused_r;
      REG_BCAST_CTRL: begin
        writable = 1'b1;
        read_value[0] = bcast_hold_r;
      end
      REG_IOMMU_STATUS: read_value[IOMMU_COUNT_W-1:0] = i_shoot_stat.iommu_count;
      REG_IOMMU_ACCEPTED: read_value = i_shoot_stat.iommu_accepted;
      REG_IOMMU_ERRORS: read_value = i_shoot_stat.iommu_errors;
      REG_RETIRE_STATUS: begin
        writable = 1'b1;
        read_value[NUM_ARRAYS-1:0] = i_ras_stat.retire_overflow;
      end
      default: begin
        mapped = 1'b0;
        if (retire_sel) begin
          mapped = 1'b1;
          writable = 1'b1;
          read_value[4+:INST_W] = i_ras_stat.retire[retire_array][retire_entry].inst;
          read_value[8+:WAY_W] = i_ras_stat.retire[retire_array][retire_entry].way;
          read_value[16+:SET_W] = i_ras_stat.retire[retire_array][retire_entry].index;
          read_value[RETIRE_VALID_BIT] = i_ras_stat.retire[retire_array][retire_entry].valid;
        end
        if (array_in_range) begin
          if (bank_sel == BANK_THRESHOLD[APB_ADDR_W-1:BANK_LSB]) begin
            mapped = 1'b1;
            writable = 1'b1;
            read_value[COUNT_W-1:0] = threshold_r[array_sel];
          end else if (bank_sel == BANK_ERR_COUNT[APB_ADDR_W-1:BANK_LSB]) begin
            mapped = 1'b1;
            read_value = {i_ras_stat.ue_count[array_sel], i_ras_stat.ce_count[array_sel]};
          end else if (bank_sel == BANK_INJ_COUNT[APB_ADDR_W-1:BANK_LSB]) begin
            mapped = 1'b1;
            read_value[COUNT_W-1:0] = i_ras_stat.inj_count[array_sel];
          end
        end
      end
    endcase
  end

  // Response
  logic fault;
  logic cmd_write;
  logic cmd_form_reserved;
  logic cmd_refused;

  assign cmd_write = i_apb_pwrite && (i_apb_paddr == REG_BCAST_CMD) && (i_apb_pstrb == 4'hF);
  assign cmd_form_reserved = i_apb_pwdata[CMD_FORM_LSB+:2] == 2'd3;
  assign cmd_refused = cmd_write && !cmd_form_reserved && bcast_full;
  assign fault = !mapped || (i_apb_pwrite && (!writable || (i_apb_pstrb != 4'hF))) ||
      (cmd_write && (cmd_form_reserved || bcast_full));
  assign write_ok = access && i_apb_pwrite && !fault;
  assign o_apb_pready = i_rst_n;
  assign o_apb_pslverr = access && fault;
  assign o_apb_prdata = (access && !i_apb_pwrite && mapped) ? read_value : '0;

  // Write strobes
  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_wd_limit;
  logic write_clear;
  logic write_inj_ctrl;
  logic write_inj_bits;
  logic write_threshold;
  logic write_bcast_addr_lo;
  logic write_bcast_addr_hi;
  logic write_bcast_id;
  logic write_bcast_cmd;
  logic write_bcast_ctrl;
  logic write_retire_status;
  logic write_retire;

  assign write_ctrl = write_ok && (i_apb_paddr == REG_CTRL);
  assign write_irq_status = write_ok && (i_apb_paddr == REG_IRQ_STATUS);
  assign write_irq_enable = write_ok && (i_apb_paddr == REG_IRQ_ENABLE);
  assign write_wd_limit = write_ok && (i_apb_paddr == REG_WD_LIMIT);
  assign write_clear = write_ok && (i_apb_paddr == REG_RAS_CLEAR);
  assign write_inj_ctrl = write_ok && (i_apb_paddr == REG_INJ_CTRL);
  assign write_inj_bits = write_ok && (i_apb_paddr == REG_INJ_BITS);
  assign write_threshold = write_ok && (bank_sel == BANK_THRESHOLD[APB_ADDR_W-1:BANK_LSB]);
  assign write_bcast_addr_lo = write_ok && (i_apb_paddr == REG_BCAST_ADDR_LO);
  assign write_bcast_addr_hi = write_ok && (i_apb_paddr == REG_BCAST_ADDR_HI);
  assign write_bcast_id = write_ok && (i_apb_paddr == REG_BCAST_ID);
  assign write_bcast_cmd = write_ok && (i_apb_paddr == REG_BCAST_CMD);
  assign write_bcast_ctrl = write_ok && (i_apb_paddr == REG_BCAST_CTRL);
  assign write_retire_status = write_ok && (i_apb_paddr == REG_RETIRE_STATUS);
  assign write_retire = write_ok && retire_sel;

  // Control and limits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_r <= 1'b0;
      thr_enable_r <= '0;
      wd_enable_r <= 1'b0;
      bcast_enable_r <= 1'b0;
      wd_limit_r <= WD_LIMIT_RESET;
      threshold_r <= '0;
    end else begin
      if (write_ctrl) global_r <= i_apb_pwdata[0];
      if (write_irq_enable) begin
        thr_enable_r <= i_apb_pwdata[IRQ_THRESHOLD_LSB+:NUM_ARRAYS];
        wd_enable_r <= i_apb_pwdata[IRQ_WATCHDOG_BIT];
        bcast_enable_r <= i_apb_pwdata[IRQ_BCAST_BIT];
      end
      if (write_wd_limit) wd_limit_r <= i_apb_pwdata[WD_LIMIT_W-1:0];
      if (write_threshold) threshold_r[array_sel] <= i_apb_pwdata[COUNT_W-1:0];
    end
  end

  // Interrupt status
  // An event in the cycle of a clearing write wins, so no event is lost.
  logic [NUM_ARRAYS-1:0] thr_clear;
  logic wd_clear;
  logic bcast_clear;

  assign thr_clear = write_irq_status ? i_apb_pwdata[IRQ_THRESHOLD_LSB+:NUM_ARRAYS] : '0;
  assign wd_clear = write_irq_status && i_apb_pwdata[IRQ_WATCHDOG_BIT];
  assign bcast_clear = write_irq_status && i_apb_pwdata[IRQ_BCAST_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thr_status_r <= '0;
      wd_status_r <= 1'b0;
      bcast_status_r <= 1'b0;
    end else begin
      thr_status_r <= (thr_status_r & ~thr_clear) | i_ras_stat.threshold_event;
      wd_status_r <= (wd_status_r && !wd_clear) || i_ras_stat.wd_event;
      bcast_status_r <= (bcast_status_r && !bcast_clear) || i_shoot_stat.bcast_done;
    end
  end

  assign o_irq_ras   = ((thr_status_r & thr_enable_r) != '0) || (wd_status_r && wd_enable_r);
  assign o_irq_shoot = bcast_status_r && bcast_enable_r;

  // Injection fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_array_r <= '0;
      inj_two_r   <= 1'b0;
      inj_inst_r  <= '0;
      inj_bit0_r  <= '0;
      inj_bit1_r  <= '0;
    end else begin
      if (write_inj_ctrl) begin
        inj_array_r <= i_apb_pwdata[INJ_ARRAY_LSB+:ARRAY_SEL_W];
        inj_two_r   <= i_apb_pwdata[INJ_TWO_BIT];
        inj_inst_r  <= i_apb_pwdata[INJ_INST_LSB+:INST_W];
      end
      if (write_inj_bits) begin
        inj_bit0_r <= i_apb_pwdata[INJ_BIT0_LSB+:INJ_BIT_W];
        inj_bit1_r <= i_apb_pwdata[INJ_BIT1_LSB+:INJ_BIT_W];
      end
    end
  end

  // Command pulses to ist_ras
  logic inj_arm_r;
  logic log_clear_r;
  logic wd_clear_r;
  logic [NUM_ARRAYS-1:0] ce_clear_r;
  logic [NUM_ARRAYS-1:0] ue_clear_r;
  logic [NUM_ARRAYS-1:0] inj_count_clear_r;
  logic [NUM_ARRAYS-1:0][RETIRE_ENTRIES-1:0] retire_clear_r;
  logic [NUM_ARRAYS-1:0] retire_overflow_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_arm_r <= 1'b0;
      log_clear_r <= 1'b0;
      wd_clear_r <= 1'b0;
      ce_clear_r <= '0;
      ue_clear_r <= '0;
      inj_count_clear_r <= '0;
      retire_clear_r <= '0;
      retire_overflow_clear_r <= '0;
    end else begin
      inj_arm_r <= write_inj_ctrl && i_apb_pwdata[INJ_ARM_BIT];
      log_clear_r <= write_clear && i_apb_pwdata[CLEAR_LOG_BIT];
      wd_clear_r <= write_clear && i_apb_pwdata[CLEAR_WATCHDOG_BIT];
      ce_clear_r <= write_clear ? i_apb_pwdata[CLEAR_CE_LSB+:NUM_ARRAYS] : '0;
      ue_clear_r <= write_clear ? i_apb_pwdata[CLEAR_UE_LSB+:NUM_ARRAYS] : '0;
      inj_count_clear_r <= write_clear ? i_apb_pwdata[CLEAR_INJ_LSB+:NUM_ARRAYS] : '0;
      retire_clear_r <= '0;
      if (write_retire) retire_clear_r[retire_array][retire_entry] <= i_apb_pwdata[RETIRE_VALID_BIT];
      retire_overflow_clear_r <= write_retire_status ? i_apb_pwdata[NUM_ARRAYS-1:0] : '0;
    end
  end

  // Outputs
  assign o_global_mode = global_r;

  always_comb begin
    o_ras_cfg = '0;
    o_ras_cfg.wd_limit = wd_limit_r;
    o_ras_cfg.threshold = threshold_r;
    o_ras_cfg.inj_arm = inj_arm_r;
    o_ras_cfg.inj_array = ist_array_e'(inj_array_r);
    o_ras_cfg.inj.inst = inj_inst_r;
    o_ras_cfg.inj.two = inj_two_r;
    o_ras_cfg.inj.bit0 = inj_bit0_r;
    o_ras_cfg.inj.bit1 = inj_bit1_r;
    o_ras_cfg.log_clear = log_clear_r;
    o_ras_cfg.ce_clear = ce_clear_r;
    o_ras_cfg.ue_clear = ue_clear_r;
    o_ras_cfg.inj_count_clear = inj_count_clear_r;
    o_ras_cfg.wd_clear = wd_clear_r;
    o_ras_cfg.retire_clear = retire_clear_r;
    o_ras_cfg.retire_overflow_clear = retire_overflow_clear_r;
  end

  // Broadcast operands and control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_addr_lo_r <= '0;
      bcast_addr_hi_r <= '0;
      bcast_asid_r <= '0;
      bcast_vmid_r <= '0;
      bcast_hold_r <= 1'b0;
      bcast_refused_r <= '0;
    end else begin
      if (write_bcast_addr_lo) bcast_addr_lo_r <= i_apb_pwdata[ADDR_LO_LSB+:ADDR_LO_W];
      if (write_bcast_addr_hi) bcast_addr_hi_r <= i_apb_pwdata[ADDR_HI_W-1:0];
      if (write_bcast_id) begin
        bcast_asid_r <= i_apb_pwdata[ASID_W-1:0];
        bcast_vmid_r <= i_apb_pwdata[ID_VMID_LSB+:VMID_W];
      end
      if (write_bcast_ctrl) bcast_hold_r <= i_apb_pwdata[0];
      if (access && cmd_refused) bcast_refused_r <= bcast_refused_r + 1'b1;
    end
  end

  // Command push to ist_shoot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bcast_push_r <= 1'b0;
    else bcast_push_r <= write_bcast_cmd;
  end

  always_ff @(posedge i_clk) begin
    if (write_bcast_cmd) begin
      bcast_cmd_r.form <= ist_fence_kind_e'(i_apb_pwdata[CMD_FORM_LSB+:2]);
      bcast_cmd_r.has_addr <= i_apb_pwdata[CMD_ADDR_BIT];
      bcast_cmd_r.has_asid <= i_apb_pwdata[CMD_ASID_BIT];
      bcast_cmd_r.has_vmid <= i_apb_pwdata[CMD_VMID_BIT];
      bcast_cmd_r.irq <= i_apb_pwdata[CMD_IRQ_BIT];
      bcast_cmd_r.vpn <= {bcast_addr_hi_r, bcast_addr_lo_r};
      bcast_cmd_r.asid <= bcast_asid_r;
      bcast_cmd_r.vmid <= bcast_vmid_r;
    end
  end

  always_comb begin
    o_shoot_cfg = '0;
    o_shoot_cfg.bcast_hold = bcast_hold_r;
    o_shoot_cfg.bcast_push = bcast_push_r;
    o_shoot_cfg.bcast_cmd = bcast_cmd_r;
  end

  // APB protocol
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && !i_apb_penable |=> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ));
  a_error_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> i_apb_psel && i_apb_penable);

  // A faulted write changes nothing
  a_fault_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr && i_apb_pwrite |=> $stable(
      global_r
  ) && $stable(
      wd_limit_r
  ) && $stable(
      threshold_r
  ) && $stable(
      thr_enable_r
  ) && !inj_arm_r && !log_clear_r && (ce_clear_r == '0) && (retire_clear_r == '0));
  a_fault_no_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |=> !bcast_push_r);
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bcast_queued <= BCAST_COUNT_W'(BCAST_DEPTH));

endmodule
