// Register-file side types for ist_ras and ist_shoot
package ist_regs_pkg;
  import ist_pkg::*;

  // Software controls of ist_ras
  typedef struct packed {
    logic [19:0]                 wd_limit;       // walk watchdog limit in cycles
    logic [NUM_ARRAYS-1:0][15:0] threshold;      // correctable-error interrupt thresholds
    logic                        inj_arm;        // pulse: arm injection with the fields below
    ist_array_e                  inj_array;
    ist_inj_t                    inj;
    logic                        log_clear;      // pulse
    logic [NUM_ARRAYS-1:0]       counter_clear;  // pulses
  } ist_ras_cfg_t;

  // State that ist_ras shows to software
  typedef struct packed {
    logic                        log_valid;
    logic                        log_overflow;
    ist_err_t                    log;
    logic [NUM_ARRAYS-1:0][15:0] counter;
    logic [NUM_ARRAYS-1:0]       threshold_event;  // pulse when a counter reaches its threshold
    logic [NUM_ARRAYS-1:0]       inj_pending;
    logic                        wd_event;         // pulse when a walk watchdog expires
    logic [15:0]                 wd_count;
  } ist_ras_stat_t;

  // Software controls of ist_shoot
  typedef struct packed {
    logic hold;  // keep the broadcast queue from starting commands
  } ist_shoot_cfg_t;

  // State that ist_shoot shows to software
  typedef struct packed {
    logic [15:0] fences_done;  // local fences completed, wraps
  } ist_shoot_stat_t;

endpackage
