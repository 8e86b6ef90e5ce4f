// PMP and PMA check of page-table accesses.
// Every core's PMP entries are mirrored here from its CSR writes. A check is an S-mode
// 8-byte access by the walking core: the first cycle compares the address with every entry
// of that core, and the second picks the lowest matching entry and applies its R or W bit
// together with the PMA table.
module ist_pmp
  import ist_pkg::*;
#(
    parameter int NUM_CORES   = ist_cfg_pkg::NUM_CORES,
    parameter int PMP_ENTRIES = ist_cfg_pkg::PMP_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_wr_valid[NUM_CORES],
    input ist_pmp_wr_t i_wr      [NUM_CORES],

    input  logic         i_req_valid,
    input  ist_pmp_req_t i_req,
    output logic         o_rsp_valid,
    output ist_pmp_rsp_t o_rsp
);

  localparam int PMP_ADDR_W = 54;  // pmpaddr holds address bits 55:2
  localparam int DWORD_W = PMP_ADDR_W - 1;
  localparam int PMA_REGIONS = ist_cfg_pkg::PMA_REGIONS;
  localparam logic [PA_W-1:0] ACCESS_BYTES = 8;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  // The L and X bits never change an S-mode load or store, so only R, W and A are kept
  typedef struct packed {
    pmp_mode_e mode;
    logic      w;
    logic      r;
  } pmp_cfg_t;

  // NAPOT ignores the trailing ones of pmpaddr and the zero above them
  function automatic logic [PMP_ADDR_W-1:0] napot_ignore(input logic [PMP_ADDR_W-1:0] value);
    logic [PMP_ADDR_W-1:0] mask;
    logic run;
    run = 1'b1;
    for (int b = 0; b < PMP_ADDR_W; b++) begin
      mask[b] = run;
      run = run && value[b];
    end
    return mask;
  endfunction

  // Copies
  pmp_cfg_t cfg_r[NUM_CORES][PMP_ENTRIES];
  logic [PMP_ADDR_W-1:0] addr_r[NUM_CORES][PMP_ENTRIES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    for (genvar e = 0; e < PMP_ENTRIES; e++) begin : g_entry
      logic write_here;
      assign write_here = i_wr_valid[c] && (int'(i_wr[c].index) == e);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          cfg_r[c][e]  <= '0;
          addr_r[c][e] <= '0;
        end else if (write_here) begin
          cfg_r[c][e]  <= pmp_cfg_t'({i_wr[c].cfg[4:3], i_wr[c].cfg[1:0]});
          addr_r[c][e] <= i_wr[c].addr;
        end
      end
    end
  end

  // L, X and the reserved bits
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) unused_cfg ^= ^{i_wr[c].cfg[7:5], i_wr[c].cfg[2]};
  end

  // Stage 1: entries of the walking core
  logic core_ok;
  pmp_cfg_t req_cfg[PMP_ENTRIES];
  logic [PMP_ADDR_W-1:0] req_addr[PMP_ENTRIES];

  always_comb begin
    core_ok = int'(i_req.core) < NUM_CORES;
    for (int e = 0; e < PMP_ENTRIES; e++) begin
      req_cfg[e]  = '0;
      req_addr[e] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (int'(i_req.core) == c) begin
          req_cfg[e]  = cfg_r[c][e];
          req_addr[e] = addr_r[c][e];
        end
      end
    end
  end

  // Stage 1: address compares. The access covers the two words 2d and 2d+1 of its
  // doubleword d, so one magnitude compare of d against pmpaddr[53:1] gives both.
  logic [DWORD_W-1:0] dword;
  logic [PMP_ENTRIES-1:0] above;
  logic [PMP_ENTRIES-1:0] same;
  logic [PMP_ENTRIES-1:0] ge_low;
  logic [PMP_ENTRIES-1:0] ge_high;
  logic [PMP_ENTRIES-1:0] any_match;
  logic [PMP_ENTRIES-1:0] all_match;
  logic [PMP_ENTRIES-1:0] permit;

  assign dword = i_req.addr[PA_W-1:3];

  always_comb begin
    for (int e = 0; e < PMP_ENTRIES; e++) begin
      above[e] = dword > req_addr[e][PMP_ADDR_W-1:1];
      same[e] = dword == req_addr[e][PMP_ADDR_W-1:1];
      ge_low[e] = above[e] || (same[e] && !req_addr[e][0]);  // word 2d at or above pmpaddr
      ge_high[e] = above[e] || same[e];  // word 2d+1 at or above pmpaddr
    end
  end

  // TOR bottoms, zero for entry 0
  logic [PMP_ENTRIES:0] bottom_low;
  logic [PMP_ENTRIES:0] bottom_high;

  assign bottom_low  = {ge_low, 1'b1};
  assign bottom_high = {ge_high, 1'b1};

  always_comb begin
    for (int e = 0; e < PMP_ENTRIES; e++) begin
      logic low_in;
      logic high_in;
      logic napot_hit;

      low_in = bottom_low[e] && !ge_low[e];
      high_in = bottom_high[e] && !ge_high[e];

      napot_hit = (({dword, 1'b0} ^ req_addr[e]) & ~napot_ignore(req_addr[e])) == '0;

      case (req_cfg[e].mode)
        PMP_TOR: begin
          any_match[e] = low_in || high_in;
          all_match[e] = low_in && high_in;
        end
        PMP_NA4: begin
          any_match[e] = same[e];
          all_match[e] = 1'b0;
        end
        PMP_NAPOT: begin
          any_match[e] = napot_hit;
          all_match[e] = napot_hit;
        end
        PMP_OFF: begin
          any_match[e] = 1'b0;
          all_match[e] = 1'b0;
        end
        default: begin
          any_match[e] = 1'b0;
          all_match[e] = 1'b0;
        end
      endcase
      any_match[e] = any_match[e] && core_ok;
      permit[e] = all_match[e] && (i_req.write ? req_cfg[e].w : req_cfg[e].r);
    end
  end

  logic s1_valid_r;
  logic [WALK_W-1:0] s1_walk_r;
  logic [PA_W-1:0] s1_addr_r;
  logic s1_write_r;
  logic [PMP_ENTRIES-1:0] s1_any_r;
  logic [PMP_ENTRIES-1:0] s1_permit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_req_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      s1_walk_r <= i_req.walk;
      s1_addr_r <= i_req.addr;
      s1_write_r <= i_req.write;
      s1_any_r <= any_match;
      s1_permit_r <= permit;
    end
  end

  // Stage 2: lowest matching entry decides, then PMA
  logic [PMP_ENTRIES-1:0] first;
  logic pmp_ok;
  logic [PMA_REGIONS-1:0] in_region;
  logic [PMA_REGIONS-1:0] region_ok;
  logic pma_ok;

  assign first  = s1_any_r & (~s1_any_r + 1'b1);
  assign pmp_ok = (first & s1_permit_r) != '0;

  always_comb begin
    for (int r = 0; r < PMA_REGIONS; r++) begin
      in_region[r] = (s1_addr_r >= ist_cfg_pkg::PMA_BASE[r]) && (s1_addr_r <= ist_cfg_pkg::PMA_LIMIT[r] - ACCESS_BYTES);
      region_ok[r] = in_region[r] && (!s1_write_r || ist_cfg_pkg::PMA_ATOMIC[r]);
    end
  end

  assign pma_ok = region_ok != '0;

  logic rsp_valid_r;
  ist_pmp_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_valid_r <= 1'b0;
    else rsp_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      rsp_r.walk <= s1_walk_r;
      rsp_r.ok   <= pmp_ok && pma_ok;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // Assertions
  if (PMP_ENTRIES < 1 || PMP_ENTRIES > 16 || NUM_CORES > (1 << CORE_W)) begin : g_size_check
    $error("PMP_ENTRIES must lie between 1 and 16, and NUM_CORES must fit the core field");
  end

  a_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> ##2 o_rsp_valid);
  a_rsp_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> ##2 (o_rsp.walk == $past(i_req.walk, 2)));
  a_rsp_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> $past(i_req_valid, 2));
  a_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> i_req.addr[2:0] == 3'b000);
  a_req_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> core_ok);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_wr_check
    a_wr_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[c] |-> int'(i_wr[c].index) < PMP_ENTRIES);
  end

endmodule
