// AXI master for page-table reads and, in the full build, AtomicCompare A/D updates.
// Every accepted read or atomic takes the lowest free AXI ID, and a table indexed by ID
// remembers its walk, so responses may come back in any order. An atomic is done only when
// both its R beat and its B response have arrived, and only then does its ID go back to the
// pool. The native build never accepts an atomic and keeps the write channels idle.
module ist_mem
  import ist_pkg::*;
#(
    parameter int NUM_WALKERS = ist_cfg_pkg::NUM_WALKERS,
    parameter int AMO_SLOTS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_rd_valid,
    output logic        o_rd_ready,
    input  ist_mem_rd_t i_rd,

    input  logic         i_amo_valid,
    output logic         o_amo_ready,
    input  ist_mem_amo_t i_amo,

    output logic                           o_rsp_valid,
    output ist_mem_rsp_t                   o_rsp,
    output logic         [NUM_WALKERS-1:0] o_busy,

    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [    PA_W-1:0] o_axi_awaddr,
    output logic [         7:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic                o_axi_awlock,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic [         5:0] o_axi_awatop,
    output logic                o_axi_wvalid,
    input  logic                i_axi_wready,
    output logic [        63:0] o_axi_wdata,
    output logic [         7:0] o_axi_wstrb,
    output logic                o_axi_wlast,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [    PA_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic                o_axi_arlock,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [        63:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast
);

  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int AR_W = AXI_ID_W + PA_W;
  localparam int AR_DEPTH = 2;
  localparam int AW_DEPTH = 2;
  localparam int W_DEPTH = 2;
  localparam int SLOT_IDX_W = AMO_SLOTS > 1 ? $clog2(AMO_SLOTS) : 1;

  // Transfer attributes. Page tables live in write-back memory behind the coherent L2, and
  // a core's PTE store may still sit there, so reads are cacheable to make the L2 look them up.
  localparam logic [7:0] AX_LEN = 8'd0;
  localparam logic [2:0] AX_SIZE_8B = 3'd3;
  localparam logic [1:0] AX_BURST_INCR = 2'b01;
  localparam logic [1:0] AX_BURST_WRAP = 2'b10;
  localparam logic [3:0] AX_CACHE_WB = 4'b1111;
  localparam logic [2:0] AX_PROT_PRIV_NS_DATA = 3'b011;

  // AtomicCompare of one 8-byte PTE sends 16 bytes, the compare value and then the swap value
  localparam logic [7:0] AW_LEN_CMP = 8'd1;
  localparam logic [5:0] AW_ATOP_CMP = 6'b110001;
  localparam logic [7:0] W_STRB_ALL = 8'hFF;

  // ID pool
  logic [NUM_IDS-1:0] id_used_r;
  logic [NUM_IDS-1:0] id_used_nxt;
  logic [WALK_W-1:0] id_walk_r[NUM_IDS];
  logic [NUM_IDS-1:0] id_free;
  logic [NUM_IDS-1:0] id_pick;
  logic [AXI_ID_W-1:0] alloc_id;
  logic ar_push_ready;
  logic rd_take;
  logic amo_take;
  logic amo_can;

  assign id_free = ~id_used_r;
  assign id_pick = id_free & (~id_free + 1'b1);

  always_comb begin
    alloc_id = '0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (id_pick[i]) alloc_id = AXI_ID_W'(i);
    end
  end

  // An atomic takes the free ID ahead of a read. Atomics are few and bounded by the slots,
  // so reads always get through.
  assign o_rd_ready = (id_free != '0) && ar_push_ready && !(i_amo_valid && amo_can);
  assign rd_take = i_rd_valid && o_rd_ready;
  assign o_amo_ready = amo_can;
  assign amo_take = i_amo_valid && amo_can;

  // Address channel queue
  logic [AR_W-1:0] ar_head;
  logic [$clog2(AR_DEPTH+1)-1:0] ar_count_unused;

  ist_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(rd_take),
      .o_push_ready(ar_push_ready),
      .i_push_data({alloc_id, i_rd.addr[PA_W-1:3], 3'b000}),
      .o_pop_valid(o_axi_arvalid),
      .i_pop_ready(i_axi_arready),
      .o_pop_data(ar_head),
      .o_count(ar_count_unused)
  );

  assign o_axi_arid = ar_head[AR_W-1:PA_W];
  assign o_axi_araddr = ar_head[PA_W-1:0];
  assign o_axi_arlen = AX_LEN;
  assign o_axi_arsize = AX_SIZE_8B;
  assign o_axi_arburst = AX_BURST_INCR;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = AX_CACHE_WB;
  assign o_axi_arprot = AX_PROT_PRIV_NS_DATA;

  // Response table per ID: which responses are still due, and the error so far
  logic [NUM_IDS-1:0] id_amo_r;
  logic [NUM_IDS-1:0] r_due_r;
  logic [NUM_IDS-1:0] b_due_r;
  logic [NUM_IDS-1:0] id_err_r;
  logic [SLOT_IDX_W-1:0] id_slot_r[NUM_IDS];

  // Atomic data slots hold an R beat that came back before its B
  logic [AMO_SLOTS-1:0] slot_used_r;
  logic [AMO_SLOTS-1:0] slot_used_nxt;
  logic [63:0] slot_data_r[AMO_SLOTS];
  logic [AMO_SLOTS-1:0] slot_free;
  logic [AMO_SLOTS-1:0] slot_pick;
  logic [SLOT_IDX_W-1:0] alloc_slot;

  assign slot_free = ~slot_used_r;
  assign slot_pick = slot_free & (~slot_free + 1'b1);

  always_comb begin
    alloc_slot = '0;
    for (int i = 0; i < AMO_SLOTS; i++) begin
      if (slot_pick[i]) alloc_slot = SLOT_IDX_W'(i);
    end
  end

  // Response handshakes. A B that completes an atomic after its R beat is answered in the
  // next cycle from the slot, and R and B are held off for that one cycle so that the
  // walker never sees two responses at once.
  logic b_done_r;
  logic [AXI_ID_W-1:0] b_done_id_r;
  logic r_take;
  logic b_take;
  logic r_is_amo;
  logic b_same;
  logic r_rsp;
  logic r_err;
  logic b_err;
  logic b_done_nxt;

  assign o_axi_rready = !b_done_r;
  assign o_axi_bready = !b_done_r;
  assign r_take = i_axi_rvalid && o_axi_rready;
  assign b_take = i_axi_bvalid && o_axi_bready;
  assign r_is_amo = id_amo_r[i_axi_rid];
  assign b_same = b_take && (i_axi_bid == i_axi_rid) && r_take;
  assign r_err = i_axi_rresp[1];
  assign b_err = i_axi_bresp[1];

  // An R beat answers at once for a read, and for an atomic whose B is in or in this cycle
  assign r_rsp = r_take && (!r_is_amo || !b_due_r[i_axi_rid] || b_same);
  assign b_done_nxt = b_take && !b_same && !r_due_r[i_axi_bid];

  always_comb begin
    id_used_nxt   = id_used_r;
    slot_used_nxt = slot_used_r;
    if (rd_take || amo_take) id_used_nxt[alloc_id] = 1'b1;
    if (amo_take) slot_used_nxt[alloc_slot] = 1'b1;
    if (r_rsp) begin
      id_used_nxt[i_axi_rid] = 1'b0;
      if (r_is_amo) slot_used_nxt[id_slot_r[i_axi_rid]] = 1'b0;
    end
    if (b_done_r) begin
      id_used_nxt[b_done_id_r] = 1'b0;
      slot_used_nxt[id_slot_r[b_done_id_r]] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_used_r <= '0;
      slot_used_r <= '0;
      b_done_r <= 1'b0;
    end else begin
      id_used_r <= id_used_nxt;
      slot_used_r <= slot_used_nxt;
      b_done_r <= b_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_amo_r <= '0;
      r_due_r  <= '0;
      b_due_r  <= '0;
      id_err_r <= '0;
    end else begin
      if (rd_take || amo_take) begin
        id_amo_r[alloc_id] <= amo_take;
        r_due_r[alloc_id]  <= 1'b1;
        b_due_r[alloc_id]  <= amo_take;
        id_err_r[alloc_id] <= 1'b0;
      end
      if (r_take) begin
        r_due_r[i_axi_rid]  <= 1'b0;
        id_err_r[i_axi_rid] <= id_err_r[i_axi_rid] || r_err;
      end
      if (b_take && !b_same) begin
        b_due_r[i_axi_bid]  <= 1'b0;
        id_err_r[i_axi_bid] <= id_err_r[i_axi_bid] || b_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take || amo_take) begin
      id_walk_r[alloc_id] <= amo_take ? i_amo.walk : i_rd.walk;
      id_slot_r[alloc_id] <= alloc_slot;
    end
    if (r_take && r_is_amo && !r_rsp) slot_data_r[id_slot_r[i_axi_rid]] <= i_axi_rdata;
    if (b_done_nxt) b_done_id_r <= i_axi_bid;
  end

  // Response toward the walker
  logic rsp_valid_r;
  ist_mem_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_valid_r <= 1'b0;
    else rsp_valid_r <= r_rsp || b_done_r;
  end

  always_ff @(posedge i_clk) begin
    if (r_rsp) begin
      rsp_r.walk <= id_walk_r[i_axi_rid];
      rsp_r.amo  <= r_is_amo;
      rsp_r.data <= i_axi_rdata;
      rsp_r.err  <= r_err || (r_is_amo && (id_err_r[i_axi_rid] || (b_same && b_err)));
    end else if (b_done_r) begin
      rsp_r.walk <= id_walk_r[b_done_id_r];
      rsp_r.amo  <= 1'b1;
      rsp_r.data <= slot_data_r[id_slot_r[b_done_id_r]];
      rsp_r.err  <= id_err_r[b_done_id_r];
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // A walk stays busy until every transaction it issued has both responses in and the last
  // response has been handed over, which is what the watchdog waits for before it frees the
  // walk
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      o_busy[w] = rsp_valid_r && (rsp_r.walk == WALK_W'(w));
      for (int i = 0; i < NUM_IDS; i++) begin
        if (id_used_r[i] && (id_walk_r[i] == WALK_W'(w))) o_busy[w] = 1'b1;
      end
    end
  end

  // Write channels
  if (ist_cfg_pkg::FULL_BUILD) begin : g_amo
    logic aw_push_ready;
    logic w_push_ready;
    logic [AXI_ID_W+PA_W-1:0] aw_head;
    logic [127:0] w_head;
    logic w_beat_r;
    logic w_pop;
    logic [$clog2(AW_DEPTH+1)-1:0] aw_count_unused;
    logic [$clog2(W_DEPTH+1)-1:0] w_count_unused;

    assign amo_can = (id_free != '0) && (slot_free != '0) && aw_push_ready && w_push_ready;

    ist_fifo #(
        .WIDTH(AXI_ID_W + PA_W),
        .DEPTH(AW_DEPTH)
    ) u_aw_fifo (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(amo_take),
        .o_push_ready(aw_push_ready),
        .i_push_data({alloc_id, i_amo.addr[PA_W-1:3], 3'b000}),
        .o_pop_valid(o_axi_awvalid),
        .i_pop_ready(i_axi_awready),
        .o_pop_data(aw_head),
        .o_count(aw_count_unused)
    );

    ist_fifo #(
        .WIDTH(128),
        .DEPTH(W_DEPTH)
    ) u_w_fifo (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(amo_take),
        .o_push_ready(w_push_ready),
        .i_push_data({i_amo.swap, i_amo.compare}),
        .o_pop_valid(o_axi_wvalid),
        .i_pop_ready(w_pop),
        .o_pop_data(w_head),
        .o_count(w_count_unused)
    );

    assign w_pop = i_axi_wready && w_beat_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) w_beat_r <= 1'b0;
      else if (o_axi_wvalid && i_axi_wready) w_beat_r <= !w_beat_r;
    end

    // The first beat goes to the PTE's own address. A PTE in the upper half of its 16-byte
    // container needs a wrapping burst, so the swap value lands in the lower half.
    assign o_axi_awid = aw_head[AXI_ID_W+PA_W-1:PA_W];
    assign o_axi_awaddr = aw_head[PA_W-1:0];
    assign o_axi_awburst = aw_head[3] ? AX_BURST_WRAP : AX_BURST_INCR;
    assign o_axi_awlen = AW_LEN_CMP;
    assign o_axi_awatop = AW_ATOP_CMP;
    assign o_axi_wdata = w_beat_r ? w_head[127:64] : w_head[63:0];
    assign o_axi_wstrb = W_STRB_ALL;
    assign o_axi_wlast = w_beat_r;

    logic unused_counts;
    assign unused_counts = ^{aw_count_unused, w_count_unused, i_amo.addr[2:0]};
  end else begin : g_no_amo
    assign amo_can = 1'b0;
    assign o_axi_awvalid = 1'b0;
    assign o_axi_awid = '0;
    assign o_axi_awaddr = '0;
    assign o_axi_awburst = AX_BURST_INCR;
    assign o_axi_awlen = AX_LEN;
    assign o_axi_awatop = '0;
    assign o_axi_wvalid = 1'b0;
    assign o_axi_wdata = '0;
    assign o_axi_wstrb = '0;
    assign o_axi_wlast = 1'b0;

    logic unused_amo;
    assign unused_amo = ^{i_amo, i_axi_awready, i_axi_wready};
  end

  assign o_axi_awsize  = AX_SIZE_8B;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = AX_CACHE_WB;
  assign o_axi_awprot  = AX_PROT_PRIV_NS_DATA;

  // SLVERR and DECERR are treated alike
  logic unused_inputs;
  assign unused_inputs = ^{i_axi_rresp[0], i_axi_bresp[0], i_rd.addr[2:0], ar_count_unused};

  // Checker state: IDs sent on AR or AW whose responses are still due
  logic [NUM_IDS-1:0] ar_sent_r;
  logic [NUM_IDS-1:0] aw_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_sent_r <= '0;
      aw_sent_r <= '0;
    end else begin
      if (o_axi_arvalid && i_axi_arready) ar_sent_r[o_axi_arid] <= 1'b1;
      if (o_axi_awvalid && i_axi_awready) aw_sent_r[o_axi_awid] <= 1'b1;
      if (r_take && !id_amo_r[i_axi_rid]) ar_sent_r[i_axi_rid] <= 1'b0;
      if (r_rsp && id_amo_r[i_axi_rid]) aw_sent_r[i_axi_rid] <= 1'b0;
      if (b_done_r) aw_sent_r[b_done_id_r] <= 1'b0;
    end
  end

  // Assertions
  if (NUM_WALKERS > (1 << WALK_W)) begin : g_size_check
    $error("NUM_WALKERS exceeds the walk field");
  end
  if (AMO_SLOTS < 1 || AMO_SLOTS > NUM_IDS) begin : g_slot_check
    $error("AMO_SLOTS must lie between 1 and the number of IDs");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));
  a_id_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && i_axi_arready |-> !ar_sent_r[o_axi_arid] && !aw_sent_r[o_axi_arid] && id_used_r[o_axi_arid]);
  a_aw_id_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && i_axi_awready |-> !ar_sent_r[o_axi_awid] && !aw_sent_r[o_axi_awid] && id_used_r[o_axi_awid]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take || amo_take |-> !id_used_r[alloc_id]);
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_take && amo_take));
  a_rsp_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> id_used_r[i_axi_rid] && r_due_r[i_axi_rid] && (ar_sent_r[i_axi_rid] || aw_sent_r[i_axi_rid]));
  a_b_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> id_used_r[i_axi_bid] && id_amo_r[i_axi_bid] && b_due_r[i_axi_bid] && aw_sent_r[i_axi_bid]);
  a_rsp_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> i_axi_rlast);
  a_rsp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r_rsp && b_done_r));
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(i_rd));
  a_amo_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_amo_valid && !o_amo_ready |=> i_amo_valid && $stable(
      i_amo
  ));
  a_rd_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd.addr[2:0] == 3'b000);
  a_amo_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_amo_valid |-> i_amo.addr[2:0] == 3'b000);
  a_rd_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> int'(i_rd.walk) < NUM_WALKERS);
  a_amo_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_amo_valid |-> int'(i_amo.walk) < NUM_WALKERS);
  a_no_amo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ist_cfg_pkg::FULL_BUILD || !i_amo_valid);
  a_native_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ist_cfg_pkg::FULL_BUILD || !(o_axi_awvalid || o_axi_wvalid || o_amo_ready));

endmodule
