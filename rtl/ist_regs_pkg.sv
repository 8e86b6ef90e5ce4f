// Register-file side types for ist_ras and ist_shoot
package ist_regs_pkg;
  import ist_pkg::*;

  localparam int COUNT_W = 16;
  localparam int WD_LIMIT_W = 20;
  localparam logic [WD_LIMIT_W-1:0] WD_LIMIT_RESET = 20'd4096;

  // Software controls of ist_ras
  typedef struct packed {
    logic [WD_LIMIT_W-1:0]              wd_limit;         // walk watchdog limit in cycles, 0 disables
    logic [NUM_ARRAYS-1:0][COUNT_W-1:0] threshold;        // correctable-error thresholds, 0 disables
    logic                               inj_arm;          // pulse: arm inj_array with the fields below
    ist_array_e                         inj_array;
    ist_inj_t                           inj;              // armed is not used
    logic                               log_clear;        // pulse
    logic [NUM_ARRAYS-1:0]              ce_clear;         // pulses
    logic [NUM_ARRAYS-1:0]              ue_clear;         // pulses
    logic [NUM_ARRAYS-1:0]              inj_count_clear;  // pulses
    logic                               wd_clear;         // pulse
    logic [NUM_ARRAYS-1:0][RETIRE_ENTRIES-1:0] retire_clear;           // pulses, one per list entry
    logic [NUM_ARRAYS-1:0]                     retire_overflow_clear;  // pulses
  } ist_ras_cfg_t;

  // State that ist_ras shows to software
  typedef struct packed {
    logic                               log_valid;
    logic                               log_overflow;
    ist_err_t                           log;
    logic [NUM_ARRAYS-1:0][COUNT_W-1:0] ce_count;
    logic [NUM_ARRAYS-1:0][COUNT_W-1:0] ue_count;
    logic [NUM_ARRAYS-1:0]              threshold_event;  // pulse when a counter reaches its threshold
    logic [NUM_ARRAYS-1:0]              inj_pending;
    logic [NUM_ARRAYS-1:0][COUNT_W-1:0] inj_count;
    logic                               wd_event;         // pulse when a walk watchdog expires
    logic [COUNT_W-1:0]                 wd_count;
    logic [WALK_W-1:0]                  wd_walk;          // lowest walk context of the last expiry
    ist_retire_list_t [NUM_ARRAYS-1:0]  retire;
    logic [NUM_ARRAYS-1:0]              retire_overflow;
  } ist_ras_stat_t;

  // Broadcast command queue
  localparam int BCAST_DEPTH = 8;
  localparam int BCAST_COUNT_W = $clog2(BCAST_DEPTH + 1);
  localparam int SEQ_W = 32;

  // IOMMU command queue occupancy as software reads it
  localparam int IOMMU_COUNT_W = 8;

  typedef struct packed {
    ist_fence_kind_e   form;
    logic              has_addr;
    logic              has_asid;
    logic              has_vmid;
    logic              irq;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } ist_bcast_cmd_t;

  // Software controls of ist_shoot
  typedef struct packed {
    logic           bcast_hold;  // keep the broadcast queue from starting commands
    logic           bcast_push;  // pulse: queue bcast_cmd, never while the queue is full
    ist_bcast_cmd_t bcast_cmd;
  } ist_shoot_cfg_t;

  // State that ist_shoot shows to software
  typedef struct packed {
    logic [COUNT_W-1:0]       fences_done;      // local fences completed, wraps
    logic                     bcast_done;       // pulse when a command with IRQ completes
    logic [BCAST_COUNT_W-1:0] bcast_count;      // commands accepted and not completed
    logic [SEQ_W-1:0]         bcast_issued;     // sequence number of the last accepted command
    logic [SEQ_W-1:0]         bcast_completed;  // sequence number of the last completed command
    logic [IOMMU_COUNT_W-1:0] iommu_count;      // IOMMU commands accepted and not completed
    logic [SEQ_W-1:0]         iommu_accepted;   // IOMMU requests accepted, wraps
    logic [SEQ_W-1:0]         iommu_errors;     // IOMMU completions with an error status, wraps
  } ist_shoot_stat_t;

endpackage
