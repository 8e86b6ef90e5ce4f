// Watchdog and error injection through the registers

localparam int ARR_COUNT = 5;  // arrays of the native build: ITLB, DTLB, giant, slice, first-stage walk cache

// L1 codeword bits: ist_entry_t from bit 0, then the check bits
localparam int L1_PPN_BIT = 61;
localparam int L1_VPN_BIT = 105;
localparam int L1_CODEWORD_BITS = 154;

class ist_tb_tests_ras extends ist_tb_tests_stress;

task automatic test_watchdog();
  logic  [31:0] data;
  page_t        p;
  setup_tables();
  for (int i = 0; i < 64; i++) begin
    p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
    for (int c = 0; c < 4; c++) give_page(c, p);
  end
  start_block();
  reg_write(REG_WD_LIMIT, 300);
  reg_write(REG_IRQ_ENABLE, 32'h100);

  // Memory stops answering, so walks run past the limit
  allow_watchdog = 1'b1;
  u_axi.stall = 1'b1;
  for (int c = 0; c < 4; c++) core_cfg[c].traffic = 1'b1;
  tick(3000);
  u_axi.stall = 1'b0;
  drain();
  allow_watchdog = 1'b0;

  reg_read(REG_WD_STATUS, data);
  $display(
      "watchdog expiries %0d, access faults from them %0d", data[15:0],
      core_stats[0].watchdog_faults + core_stats[1].watchdog_faults + core_stats[2].watchdog_faults + core_stats[3].watchdog_faults);
  require(data[15:0] > 0, "watchdog expired while memory stalled", "watchdog_expired");
  require(
      core_stats[0].watchdog_faults + core_stats[1].watchdog_faults + core_stats[2].watchdog_faults +
            core_stats[3].watchdog_faults > 0,
      "expired walks answered with access faults", "watchdog_faults");
  reg_expect(REG_IRQ_STATUS, 32'h100, 32'h100, "IRQ_STATUS.WATCHDOG", "watchdog_status");
  require(irq_ras === 1'b1, "o_irq_ras raised", "watchdog_irq_raised");
  reg_write(REG_IRQ_STATUS, 32'h100);
  reg_expect(REG_IRQ_STATUS, 32'h100, 32'h0, "IRQ_STATUS.WATCHDOG cleared", "watchdog_status_cleared");
  tick(1);
  require(irq_ras === 1'b0, "o_irq_ras lowered", "watchdog_irq_lowered");
  reg_write(REG_RAS_CLEAR, 32'h0200_0000);
  reg_expect(REG_WD_STATUS, 32'hffff, 32'h0, "WD_STATUS.COUNT cleared", "watchdog_count_cleared");

  // Memory answers again and every answer must be exact
  for (int c = 0; c < 4; c++) core_cfg[c].traffic = 1'b1;
  tick(3000);
  drain();
endtask

// Find a 4 KiB page whose probes go to the given slice
function automatic longint unsigned va_in_slice(int slice);
  for (int tries = 0; tries < 100000; tries++) begin
    longint unsigned va;
    va = pick_va(3, SZ_4K);
    if (ist_slice_hash(va[49:12]) == 3'(slice)) return va;
    va_used.delete(va >> 12);
  end
  tb_error("no page found for the slice", "slice_page_missing");
  return 0;
endfunction

task automatic arm_injection(int array, int inst, bit two, int bit0, int bit1);
  reg_write(REG_INJ_BITS, {7'h0, 9'(bit1), 7'h0, 9'(bit0)});
  reg_write(REG_INJ_CTRL, {1'b1, 19'h0, 4'(inst), 3'h0, two, 1'b0, 3'(array)});
endtask

// One injection into one array instance, then the access that reads the word back
task automatic inject_once(int array, int inst, bit two);
  page_t                  p;
  page_t                  sibling;
  page_t                  far;
  longint unsigned        va;
  int                     core;
  int                     bit0;
  int                     bit1;
  logic            [31:0] data;
  logic            [31:0] count;
  int unsigned            leaf_reads;
  core = array <= ARR_DTLB ? inst : random_range(NUM_CORES - 1);
  // Low codeword bits are entry payload (PBMT and permissions, or a table PPN) rather
  // than tag, so a lookup still matches the word and must find the error
  bit0 = random_range(9);
  bit1 = (bit0 + random_range(9, 1)) % 10;

  // A fresh page, and for the walk cache a sibling under the same pointers
  case (array)
    ARR_GIANT: p = map_page(root39, 3, SZ_1G, LEAF_RWX, 0);
    ARR_SLICE: p = map_at(root39, 3, va_in_slice(inst), SZ_4K, LEAF_RWX, 0);
    default:   p = map_page(root39, 3, SZ_4K, LEAF_RWX, 0);
  endcase
  va = p.va;
  // The walk fills a pointer for each level, and the injection lands in whichever
  // is written first, so one sibling shares the last pointer and one only the first
  if (array == ARR_WC_S1) begin
    longint unsigned near_va;
    longint unsigned far_va;
    near_va = va ^ 64'h1000;
    if (!va_free(near_va, 4096)) near_va = va ^ 64'h2000;
    va_used[near_va>>12] = 1'b1;
    sibling = map_at(root39, 3, near_va, SZ_4K, LEAF_RWX, 0);
    far_va = va ^ 64'h20_0000;
    if (!va_free(far_va, 4096)) far_va = va ^ 64'h40_0000;
    va_used[far_va>>12] = 1'b1;
    far = map_at(root39, 3, far_va, SZ_4K, LEAF_RWX, 0);
  end

  reg_write(REG_RAS_CLEAR, 32'h037f_7f7f);
  arm_injection(array, inst, two, bit0, bit1);
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h1 << array, "injection pending", "inject_pending");

  // The fill writes the word with the flipped bits
  push_req(core, va, array == ARR_ITLB ? ACC_FETCH : ACC_LOAD);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h0, $sformatf("injection into array %0d taken", array),
             "inject_taken");
  reg_expect(REG_INJ_COUNT + 4 * array, 32'hffff, 32'h1, "INJ_COUNT", "inject_count");

  // Read it back: L1 hits for the L1s, ITLB misses for the shared arrays
  case (array)
    ARR_ITLB: push_req(core, va + 8, ACC_FETCH);
    ARR_DTLB: push_req(core, va + 8, ACC_LOAD);
    ARR_WC_S1: begin
      push_req(core, sibling.va, ACC_LOAD);
      drain();
      push_req(core, far.va, ACC_LOAD);
    end
    default:  push_req(core, va + 8, ACC_FETCH);
  endcase
  drain();
  push_req(core, va + 16, ACC_STORE);
  drain();
  tick(8);

  reg_read(REG_ERR_COUNT + 4 * array, count);
  reg_read(REG_LOG_STATUS, data);
  if (two)
    require(count[31:16] >= 1 && count[15:0] == 0, $sformatf(
            "array %0d inst %0d: double error counted as uncorrectable (%h)", array, inst, count),
            "inject_double_counted");
  else
    require(count[31:16] + count[15:0] >= 1, $sformatf(
            "array %0d inst %0d: single error counted (%h)", array, inst, count), "inject_single_counted");
  if (array != ARR_ITLB && array != ARR_DTLB && !two)
    require(count[15:0] >= 1 && count[31:16] == 0, $sformatf("array %0d inst %0d: single error corrected", array, inst
            ), "inject_single_corrected");
  require(data[0] == 1'b1, "error logged", "inject_logged");
  reg_read(REG_LOG_LOCATION, data);
  require(data[2:0] == 3'(array) && data[7:4] == 4'(inst), $sformatf(
          "log location %h for array %0d inst %0d", data, array, inst), "inject_log_location");

  // At most one walk for the recovery
  leaf_reads = 0;
  if (u_axi.read_count.exists(p.slot)) leaf_reads = u_axi.read_count[p.slot];
  if (array == ARR_WC_S1 && u_axi.read_count.exists(sibling.slot)) leaf_reads += u_axi.read_count[sibling.slot];
  if (array == ARR_WC_S1 && u_axi.read_count.exists(far.slot)) leaf_reads += u_axi.read_count[far.slot];
  require(leaf_reads <= (array == ARR_WC_S1 ? 4 : 2), $sformatf(
          "array %0d inst %0d: %0d leaf reads, at most one walk per recovery", array, inst, leaf_reads),
          "inject_recovery_walks");
endtask

task automatic test_inject();
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 1, root39);
  start_block();
  for (int two = 0; two < 2; two++) begin
    inject_once(ARR_ITLB, random_range(NUM_CORES - 1), two[0]);
    inject_once(ARR_DTLB, random_range(NUM_CORES - 1), two[0]);
    inject_once(ARR_GIANT, 0, two[0]);
    for (int s = 0; s < 8; s++) inject_once(ARR_SLICE, s, two[0]);
    inject_once(ARR_WC_S1, 0, two[0]);
  end
endtask

// Injections into random arrays while random traffic runs
task automatic test_inject_random();
  logic [31:0] data;
  int unsigned injected;
  int unsigned detected;
  setup_random_pages(64, 0);
  start_block();
  traffic(1'b1);
  for (int n = 0; n < 150; n++) begin
    int array;
    int inst;
    int bit0;
    tick(100);
    array = random_range(ARR_COUNT - 1);
    inst  = array <= ARR_DTLB ? random_range(NUM_CORES - 1) : array == ARR_SLICE ? random_range(7) : 0;
    bit0  = random_range(99);
    arm_injection(array, inst, random_range(1) == 1, bit0, (bit0 + 1 + random_range(97)) % 100);
  end
  drain();
  injected = 0;
  detected = 0;
  for (int a = 0; a < ARR_COUNT; a++) begin
    reg_read(REG_INJ_COUNT + 4 * a, data);
    injected += data[15:0];
    reg_read(REG_ERR_COUNT + 4 * a, data);
    detected += data[15:0] + data[31:16];
  end
  $display("injections taken %0d, errors detected %0d", injected, detected);
  require(injected > 50, "injections taken under traffic", "inject_random_taken");
  require(detected > 0, "injected errors detected under traffic", "inject_random_detected");
endtask

function automatic int unsigned leaf_reads_of(longint unsigned slot);
  return u_axi.read_count.exists(slot) ? u_axi.read_count[slot] : 0;
endfunction

task automatic error_total(int array, output int unsigned total);
  logic [31:0] data;
  reg_read(REG_ERR_COUNT + 4 * array, data);
  total = data[15:0] + data[31:16];
endtask

// One L1 injection: a data bit, two bits, or a tag bit that makes the entry match a
// second page that the same L1 holds. Every answer goes through the scoreboard, and
// the readback of each page may cost one walk at most.
task automatic inject_l1_case(int array, int core, int kind);
  page_t           target;
  page_t           neighbour;
  longint unsigned va;
  int              tag_bit;
  int              bit0;
  int              bit1;
  int unsigned     errors_before;
  int unsigned     errors_after;
  int unsigned     target_reads;
  int unsigned     neighbour_reads;
  ist_access_e     access;
  access = array == ARR_ITLB ? ACC_FETCH : ACC_LOAD;
  tag_bit = random_range(8);

  // The neighbour differs from the target in one page-number bit
  for (int tries = 0; tries < 1000; tries++) begin
    va = pick_va(3, SZ_4K);
    if (va_free(va ^ (64'd1 << (12 + tag_bit)), 4096)) break;
    va_used.delete(va >> 12);
  end
  va_used[(va^(64'd1<<(12+tag_bit)))>>12] = 1'b1;
  target = map_at(root39, 3, va, SZ_4K, LEAF_RWX, 0);
  neighbour = map_at(root39, 3, va ^ (64'd1 << (12 + tag_bit)), SZ_4K, LEAF_RWX, 0);
  case (kind)
    0: begin
      bit0 = L1_PPN_BIT + random_range(39);
      bit1 = bit0;
    end
    1: begin
      bit0 = L1_PPN_BIT + random_range(39);
      // Payload or check bits only, because a flipped key field would make the
      // entry match nothing and the error could never be found
      case (random_range(2))
        0: bit1 = random_range(10);
        1: bit1 = L1_PPN_BIT + random_range(43);
        default: bit1 = L1_CODEWORD_BITS - 1 - random_range(8);
      endcase
      if (bit1 == bit0) bit1 = bit0 + 1;
    end
    default: begin
      bit0 = L1_VPN_BIT + tag_bit;
      bit1 = bit0;
    end
  endcase

  push_req(core, neighbour.va, access);
  drain();
  reg_write(REG_RAS_CLEAR, 32'h037f_7f7f);
  arm_injection(array, core, kind == 1, bit0, bit1);
  push_req(core, target.va, access);
  drain();
  reg_expect(REG_INJ_PENDING, 32'h1 << array, 32'h0, $sformatf("L1 injection into array %0d core %0d taken", array,
                                                                core), "inject_l1_taken");
  error_total(array, errors_before);
  target_reads = leaf_reads_of(target.slot);
  neighbour_reads = leaf_reads_of(neighbour.slot);

  // Readback: the neighbour first, so a corrupted tag meets it
  push_req(core, neighbour.va + 8, access);
  drain();
  push_req(core, target.va + 8, access);
  drain();
  push_req(core, neighbour.va + 16, access);
  push_req(core, target.va + 16, access);
  drain();
  tick(8);
  error_total(array, errors_after);
  target_reads = leaf_reads_of(target.slot) - target_reads;
  neighbour_reads = leaf_reads_of(neighbour.slot) - neighbour_reads;
  $display("L1 injection array %0d core %0d kind %0d bits %0d %0d: %0d errors, walks %0d target %0d neighbour",
           array, core, kind, bit0, bit1, errors_after - errors_before, target_reads, neighbour_reads);
  require(errors_after > errors_before, $sformatf(
          "array %0d core %0d kind %0d: injected error detected", array, core, kind), "inject_l1_detected");
  require(target_reads <= 1 && neighbour_reads <= 1, $sformatf(
          "array %0d core %0d kind %0d: at most one walk per page for the recovery (%0d, %0d)", array, core, kind,
          target_reads, neighbour_reads), "inject_l1_walks");
endtask

task automatic test_inject_l1();
  setup_tables();
  for (int c = 0; c < NUM_CORES; c++) core_cfg[c].satp = satp_of(SV39, 1, root39);
  start_block();
  for (int kind = 0; kind < 3; kind++) begin
    for (int n = 0; n < 4; n++) begin
      inject_l1_case(ARR_ITLB, random_range(NUM_CORES - 1), kind);
      inject_l1_case(ARR_DTLB, random_range(NUM_CORES - 1), kind);
    end
  end
endtask

endclass
