// Error logging, correctable-error counters, retire lists, injection arming and the walk
// watchdogs. Error reports are registered first, then the first-error log is updated and
// the per-array hits of the cycle are counted, and the counters add them a cycle later.
// A report marked stuck puts its word into the retire list of its array, which every
// instance of that array reads. Injection holds one armed request per array kind until an
// instance takes it. Every walk context has its own watchdog that restarts with the walk.
module ist_ras
  import ist_pkg::*;
  import ist_regs_pkg::*;
#(
    parameter int NUM_ERR_SRC = 26,
    parameter int NUM_WALKERS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Error reports
    input ist_err_t i_err[NUM_ERR_SRC],

    // Retire lists
    output ist_retire_list_t o_retire[NUM_ARRAYS],

    // Injection
    output ist_inj_t                  o_inj      [NUM_ARRAYS],
    input  logic     [NUM_ARRAYS-1:0] i_inj_taken,

    // Walk watchdogs
    input  logic [NUM_WALKERS-1:0] i_walk_active,
    input  logic [NUM_WALKERS-1:0] i_walk_restart,
    output logic [NUM_WALKERS-1:0] o_watchdog_expire,

    // Register file
    input  ist_ras_cfg_t  i_cfg,
    output ist_ras_stat_t o_stat
);

  localparam int SRC_CNT_W = $clog2(NUM_ERR_SRC + 1);
  localparam int WALK_CNT_W = $clog2(NUM_WALKERS + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Saturating counter step
  function automatic logic [COUNT_W-1:0] sat_add(input logic [COUNT_W-1:0] base,
                                                 input logic [COUNT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    return sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  // Registered reports
  logic     [NUM_ERR_SRC-1:0] err_valid_r;
  ist_err_t                   err_r       [NUM_ERR_SRC];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_ERR_SRC; s++) err_valid_r[s] <= i_err[s].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (i_err[s].valid) err_r[s] <= i_err[s];
    end
  end

  // First report of the cycle and per-array hits
  logic                                     any_err;
  logic                                     many_err;
  ist_err_t                                 first_err;
  logic     [NUM_ARRAYS-1:0][SRC_CNT_W-1:0] ce_hits;
  logic     [NUM_ARRAYS-1:0][SRC_CNT_W-1:0] ue_hits;

  always_comb begin
    logic [SRC_CNT_W-1:0] total;
    total = '0;
    first_err = err_r[0];
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (err_valid_r[s]) first_err = err_r[s];
    end
    for (int s = 0; s < NUM_ERR_SRC; s++) total += SRC_CNT_W'(err_valid_r[s]);
    any_err  = err_valid_r != '0;
    many_err = total > SRC_CNT_W'(1);
  end

  always_comb begin
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      ce_hits[a] = '0;
      ue_hits[a] = '0;
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (err_valid_r[s] && (int'(err_r[s].array) == a)) begin
          if (err_r[s].corrected) ce_hits[a] += SRC_CNT_W'(1);
          else ue_hits[a] += SRC_CNT_W'(1);
        end
      end
    end
  end

  // First-error log
  // A clear acts before the reports of its own cycle, so those are captured.
  logic     log_valid_r;
  logic     log_overflow_r;
  ist_err_t log_r;
  logic     log_empty;

  assign log_empty = !log_valid_r || i_cfg.log_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_overflow_r <= 1'b0;
    end else begin
      if (i_cfg.log_clear) begin
        log_valid_r <= 1'b0;
        log_overflow_r <= 1'b0;
      end

      if (any_err && log_empty) begin
        log_valid_r <= 1'b1;
        log_overflow_r <= many_err;
      end else if (any_err) begin
        log_overflow_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_r <= '0;
    else if (any_err && log_empty) log_r <= first_err;
    else if (i_cfg.log_clear) log_r <= '0;
  end

  // Error counters
  logic [NUM_ARRAYS-1:0][SRC_CNT_W-1:0] ce_hits_r;
  logic [NUM_ARRAYS-1:0][SRC_CNT_W-1:0] ue_hits_r;
  logic [NUM_ARRAYS-1:0][  COUNT_W-1:0] ce_count_r;
  logic [NUM_ARRAYS-1:0][  COUNT_W-1:0] ue_count_r;
  logic [NUM_ARRAYS-1:0][  COUNT_W-1:0] ce_base;
  logic [NUM_ARRAYS-1:0][  COUNT_W-1:0] ce_count_nxt;
  logic [NUM_ARRAYS-1:0]                threshold_hit;
  logic [NUM_ARRAYS-1:0]                threshold_event_r;

  always_comb begin
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      ce_base[a] = i_cfg.ce_clear[a] ? '0 : ce_count_r[a];
      ce_count_nxt[a] = sat_add(ce_base[a], COUNT_W'(ce_hits_r[a]));
      threshold_hit[a] = (i_cfg.threshold[a] != '0) && (ce_base[a] < i_cfg.threshold[a]) &&
          (ce_count_nxt[a] >= i_cfg.threshold[a]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_hits_r <= '0;
      ue_hits_r <= '0;
      ce_count_r <= '0;
      ue_count_r <= '0;
      threshold_event_r <= '0;
    end else begin
      ce_hits_r <= ce_hits;
      ue_hits_r <= ue_hits;
      ce_count_r <= ce_count_nxt;
      threshold_event_r <= threshold_hit;
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        ue_count_r[a] <= sat_add(i_cfg.ue_clear[a] ? '0 : ue_count_r[a], COUNT_W'(ue_hits_r[a]));
      end
    end
  end

  // Retire lists
  // One stuck word per array enters its list per cycle. Its array has already dropped it,
  // so a word that loses to another of the same cycle is simply found again later.
  ist_retire_list_t [NUM_ARRAYS-1:0]                     retire_r;
  ist_retire_list_t [NUM_ARRAYS-1:0]                     retire_kept;
  logic             [NUM_ARRAYS-1:0]                     retire_overflow_r;
  logic             [NUM_ARRAYS-1:0]                     stuck_any;
  ist_retire_t      [NUM_ARRAYS-1:0]                     stuck_word;
  logic             [NUM_ARRAYS-1:0]                     stuck_listed;
  logic             [NUM_ARRAYS-1:0]                     stuck_lost;
  logic             [NUM_ARRAYS-1:0][RETIRE_ENTRIES-1:0] retire_take;

  always_comb begin
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      stuck_any[a]  = 1'b0;
      stuck_word[a] = '0;
      for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
        if (err_valid_r[s] && err_r[s].stuck && (int'(err_r[s].array) == a)) begin
          stuck_any[a] = 1'b1;
          stuck_word[a].valid = 1'b1;
          stuck_word[a].inst = err_r[s].inst;
          stuck_word[a].index = err_r[s].index;
          stuck_word[a].way = err_r[s].way;
        end
      end

      // A clear frees its entry for a word of the same cycle
      retire_kept[a] = retire_r[a];
      for (int i = 0; i < RETIRE_ENTRIES; i++) begin
        if (i_cfg.retire_clear[a][i]) retire_kept[a][i].valid = 1'b0;
      end
      stuck_listed[a] = ist_retired(retire_kept[a], stuck_word[a].inst, stuck_word[a].index, stuck_word[a].way);

      retire_take[a] = '0;
      for (int i = RETIRE_ENTRIES - 1; i >= 0; i--) begin
        if (!retire_kept[a][i].valid) retire_take[a] = RETIRE_ENTRIES'(1) << i;
      end
      if (!stuck_any[a] || stuck_listed[a]) retire_take[a] = '0;
      stuck_lost[a] = stuck_any[a] && !stuck_listed[a] && (retire_take[a] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_r <= '0;
      retire_overflow_r <= '0;
    end else begin
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        for (int i = 0; i < RETIRE_ENTRIES; i++) begin
          retire_r[a][i] <= retire_take[a][i] ? stuck_word[a] : retire_kept[a][i];
        end
        retire_overflow_r[a] <= (retire_overflow_r[a] && !i_cfg.retire_overflow_clear[a]) || stuck_lost[a];
      end
    end
  end

  for (genvar a = 0; a < NUM_ARRAYS; a++) begin : g_retire_out
    assign o_retire[a] = retire_r[a];
  end

  // Injection
  ist_inj_t [NUM_ARRAYS-1:0]              inj_r;
  logic     [NUM_ARRAYS-1:0][COUNT_W-1:0] inj_count_r;
  logic     [NUM_ARRAYS-1:0]              inj_arm;
  logic     [NUM_ARRAYS-1:0]              inj_done;

  always_comb begin
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      inj_arm[a]  = i_cfg.inj_arm && (int'(i_cfg.inj_array) == a);
      inj_done[a] = i_inj_taken[a] && inj_r[a].armed;
    end
  end

  // Arming while armed replaces the pending request. A take in the same cycle
  // belongs to the old request, so it is counted and the new one stays armed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_r <= '0;
      inj_count_r <= '0;
    end else begin
      for (int a = 0; a < NUM_ARRAYS; a++) begin
        if (inj_arm[a]) begin
          inj_r[a] <= i_cfg.inj;
          inj_r[a].armed <= 1'b1;
        end else if (inj_done[a]) begin
          inj_r[a].armed <= 1'b0;
        end
        inj_count_r[a] <= sat_add(i_cfg.inj_count_clear[a] ? '0 : inj_count_r[a], COUNT_W'(inj_done[a]));
      end
    end
  end

  for (genvar a = 0; a < NUM_ARRAYS; a++) begin : g_inj_out
    assign o_inj[a] = inj_r[a];
  end

  // Walk watchdogs
  // Expiry compares with limit - 1 so that a limit lowered under a running count still
  // fires. The fired flag keeps the expiry to one pulse per walk start.
  logic [NUM_WALKERS-1:0][WD_LIMIT_W-1:0] wd_cycles_r;
  logic [NUM_WALKERS-1:0]                 wd_fired_r;
  logic [NUM_WALKERS-1:0]                 wd_expire_r;
  logic [NUM_WALKERS-1:0]                 wd_live;
  logic [NUM_WALKERS-1:0]                 wd_fire;
  logic [ WD_LIMIT_W-1:0]                 wd_limit_less;

  assign wd_limit_less = i_cfg.wd_limit - WD_LIMIT_W'(1);

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      wd_live[w] = i_walk_active[w] && !i_walk_restart[w];
      wd_fire[w] = wd_live[w] && !wd_fired_r[w] && (i_cfg.wd_limit != '0) &&
          (wd_cycles_r[w] >= wd_limit_less);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_cycles_r <= '0;
      wd_fired_r  <= '0;
      wd_expire_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WALKERS; w++) begin
        if (!wd_live[w]) begin
          wd_cycles_r[w] <= '0;
          wd_fired_r[w]  <= 1'b0;
        end else begin
          if (wd_cycles_r[w] != '1) wd_cycles_r[w] <= wd_cycles_r[w] + WD_LIMIT_W'(1);
          if (wd_fire[w]) wd_fired_r[w] <= 1'b1;
        end
      end
      wd_expire_r <= wd_fire;
    end
  end

  // A walk that ends or restarts in the expiry cycle is a new walk and is spared
  assign o_watchdog_expire = wd_expire_r & i_walk_active & ~i_walk_restart;

  // Watchdog events
  logic [WALK_CNT_W-1:0] wd_expired;
  logic [    WALK_W-1:0] wd_first;
  logic                  wd_event_r;
  logic [   COUNT_W-1:0] wd_count_r;
  logic [    WALK_W-1:0] wd_walk_r;

  always_comb begin
    wd_expired = '0;
    wd_first   = '0;
    for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
      if (o_watchdog_expire[w]) wd_first = WALK_W'(w);
    end
    for (int w = 0; w < NUM_WALKERS; w++) wd_expired += WALK_CNT_W'(o_watchdog_expire[w]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_event_r <= 1'b0;
      wd_count_r <= '0;
      wd_walk_r  <= '0;
    end else begin
      wd_event_r <= o_watchdog_expire != '0;
      wd_count_r <= sat_add(i_cfg.wd_clear ? '0 : wd_count_r, COUNT_W'(wd_expired));
      if (o_watchdog_expire != '0) wd_walk_r <= wd_first;
    end
  end

  // Software view
  always_comb begin
    o_stat = '0;
    o_stat.log_valid = log_valid_r;
    o_stat.log_overflow = log_overflow_r;
    o_stat.log = log_r;
    o_stat.log.valid = log_valid_r;
    o_stat.ce_count = ce_count_r;
    o_stat.ue_count = ue_count_r;
    o_stat.threshold_event = threshold_event_r;
    for (int a = 0; a < NUM_ARRAYS; a++) o_stat.inj_pending[a] = inj_r[a].armed;
    o_stat.inj_count = inj_count_r;
    o_stat.wd_event  = wd_event_r;
    o_stat.wd_count  = wd_count_r;
    o_stat.wd_walk   = wd_walk_r;
    o_stat.retire = retire_r;
    o_stat.retire_overflow = retire_overflow_r;
  end

  // Invariants
  a_overflow_needs_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_overflow_r |-> log_valid_r);
  a_expire_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_watchdog_expire & ~i_walk_active) == '0);

  a_expire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_watchdog_expire & $past(
      o_watchdog_expire
  )) == '0);
  a_expire_after_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_watchdog_expire & ~$past(wd_fire)) == '0);
  a_taken_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_inj_taken & ~o_stat.inj_pending) == '0);
  a_arm_shows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(inj_arm) & ~o_stat.inj_pending) == '0);

  for (genvar a = 0; a < NUM_ARRAYS; a++) begin : g_retire_checks
    logic full;

    always_comb begin
      full = 1'b1;
      for (int i = 0; i < RETIRE_ENTRIES; i++) full &= retire_r[a][i].valid;
    end

    a_lost_when_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stuck_lost[a] |-> full);
    for (genvar i = 0; i < RETIRE_ENTRIES; i++) begin : g_entry
      for (genvar j = i + 1; j < RETIRE_ENTRIES; j++) begin : g_other
        a_listed_once :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) !(retire_r[a][i].valid && retire_r[a][j].valid &&
            (retire_r[a][i].inst == retire_r[a][j].inst) && (retire_r[a][i].index == retire_r[a][j].index) &&
            (retire_r[a][i].way == retire_r[a][j].way)));
      end
    end
  end

endmodule
