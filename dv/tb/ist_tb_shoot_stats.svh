// Fence sequencer statistics, printed at the end of every test

localparam int STAT_KINDS = 4;
localparam string STAT_KIND_NAMES[STAT_KINDS] = '{"local address", "local ASID", "local all", "broadcast"};

longint unsigned stat_phase_cycles[STAT_KINDS][3];
int unsigned     stat_runs[STAT_KINDS];
int unsigned     stat_phase_max[STAT_KINDS][3];
int unsigned     stat_phase_now[3];
longint unsigned stat_queue_wait_sum;
int unsigned     stat_queue_wait_max;
int unsigned     stat_queue_pops;
longint unsigned stat_busy_cycles[NUM_CORES];
longint unsigned stat_seq_busy_cycles;
longint unsigned stat_backlog_cycles;
longint unsigned stat_absorbed;
longint unsigned stat_cycles;
longint unsigned stat_push_cycle[NUM_CORES][$];

function automatic int stat_kind_of(ist_pkg::ist_fence_op_t op);
  if (op.broadcast) return 3;
  if (op.has_addr) return 0;
  if (op.has_asid) return 1;
  return 2;
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    int kind;
    int phase;
    stat_cycles++;
    kind  = stat_kind_of(u_dut.u_shoot.op_r);
    phase = int'(u_dut.u_shoot.state_r) - 1;
    if (phase >= 0) begin
      stat_seq_busy_cycles++;
      stat_phase_cycles[kind][phase]++;
      stat_phase_now[phase]++;
    end
    if (u_dut.u_shoot.seq_finish) begin
      stat_runs[kind]++;
      for (int p = 0; p < 3; p++) begin
        if (stat_phase_now[p] > stat_phase_max[kind][p]) stat_phase_max[kind][p] = stat_phase_now[p];
        stat_phase_now[p] = 0;
      end
    end
    if (u_dut.u_shoot.queue_valid != '0) stat_backlog_cycles++;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (u_dut.u_shoot.o_core_fence_busy[c]) stat_busy_cycles[c]++;
      if (u_dut.u_shoot.queue_pop[c] && stat_push_cycle[c].size() > 0) begin
        int unsigned wait_cycles;
        wait_cycles = int'(stat_cycles - stat_push_cycle[c].pop_front());
        stat_queue_wait_sum += wait_cycles;
        stat_queue_pops++;
        if (wait_cycles > stat_queue_wait_max) stat_queue_wait_max = wait_cycles;
      end
      if (u_dut.u_shoot.queue_push[c]) stat_push_cycle[c].push_back(stat_cycles);
    end
    stat_absorbed += $countones(u_dut.u_shoot.queue_pop) > 1 ? $countones(u_dut.u_shoot.queue_pop) - 1 : 0;
  end
end

final begin
  longint unsigned busy_total;
  $display("shoot stats: %0d cycles, sequencer busy %0d, local backlog %0d, absorbed fences %0d", stat_cycles,
           stat_seq_busy_cycles, stat_backlog_cycles, stat_absorbed);
  for (int k = 0; k < STAT_KINDS; k++) begin
    if (stat_runs[k] == 0) continue;
    $display("shoot stats: %s runs %0d, mean walk %0.1f array %0.1f port %0.1f, max %0d %0d %0d", STAT_KIND_NAMES[k],
             stat_runs[k], real'(stat_phase_cycles[k][0]) / stat_runs[k], real'(stat_phase_cycles[k][1]) / stat_runs[k],
             real'(stat_phase_cycles[k][2]) / stat_runs[k], stat_phase_max[k][0], stat_phase_max[k][1],
             stat_phase_max[k][2]);
  end
  $display("shoot stats: queue wait mean %0.1f, max %0d over %0d fences",
           stat_queue_pops ? real'(stat_queue_wait_sum) / stat_queue_pops : 0.0, stat_queue_wait_max, stat_queue_pops);
  busy_total = 0;
  for (int c = 0; c < NUM_CORES; c++) busy_total += stat_busy_cycles[c];
  $display("shoot stats: cycles with a blocking fence open, mean per core %0.1f (%0.1f%%)",
           real'(busy_total) / NUM_CORES, stat_cycles ? 100.0 * real'(busy_total) / (NUM_CORES * stat_cycles) : 0.0);
end
