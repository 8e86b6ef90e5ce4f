// AXI4 master for page-table reads.
// Each accepted read takes the lowest free AXI ID, and a table indexed by ID remembers
// which walk it belongs to, so R beats may come back in any order. The ID returns to the
// pool when its response arrives. AtomicCompare writes belong to the full build and are
// not built yet, so the write channels stay idle.
module ist_mem
  import ist_pkg::*;
#(
    parameter int NUM_WALKERS = ist_cfg_pkg::NUM_WALKERS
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

  // Transfer attributes. Page tables live in write-back memory behind the coherent L2, and
  // a core's PTE store may still sit there, so reads are cacheable to make the L2 look them up.
  localparam logic [7:0] AX_LEN = 8'd0;
  localparam logic [2:0] AX_SIZE_8B = 3'd3;
  localparam logic [1:0] AX_BURST_INCR = 2'b01;
  localparam logic [3:0] AX_CACHE_WB = 4'b1111;
  localparam logic [2:0] AX_PROT_PRIV_NS_DATA = 3'b011;

  // ID pool
  logic [NUM_IDS-1:0] id_used_r;
  logic [NUM_IDS-1:0] id_used_nxt;
  logic [WALK_W-1:0] id_walk_r[NUM_IDS];
  logic [NUM_IDS-1:0] id_free;
  logic [NUM_IDS-1:0] id_pick;
  logic [AXI_ID_W-1:0] alloc_id;
  logic ar_push_ready;
  logic rd_take;

  assign id_free = ~id_used_r;
  assign id_pick = id_free & (~id_free + 1'b1);

  always_comb begin
    alloc_id = '0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (id_pick[i]) alloc_id = AXI_ID_W'(i);
    end
  end

  assign o_rd_ready = (id_free != '0) && ar_push_ready;
  assign rd_take = i_rd_valid && o_rd_ready;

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

  // Read responses, always taken
  assign o_axi_rready = 1'b1;

  always_comb begin
    id_used_nxt = id_used_r;
    if (rd_take) id_used_nxt[alloc_id] = 1'b1;
    if (i_axi_rvalid) id_used_nxt[i_axi_rid] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) id_used_r <= '0;
    else id_used_r <= id_used_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) id_walk_r[alloc_id] <= i_rd.walk;
  end

  logic rsp_valid_r;
  ist_mem_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_valid_r <= 1'b0;
    else rsp_valid_r <= i_axi_rvalid;
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      rsp_r.walk <= id_walk_r[i_axi_rid];
      rsp_r.amo  <= 1'b0;
      rsp_r.data <= i_axi_rdata;
      rsp_r.err  <= i_axi_rresp[1];
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // A walk stays busy until its response has been handed over
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      o_busy[w] = rsp_valid_r && (rsp_r.walk == WALK_W'(w));
      for (int i = 0; i < NUM_IDS; i++) begin
        if (id_used_r[i] && (id_walk_r[i] == WALK_W'(w))) o_busy[w] = 1'b1;
      end
    end
  end

  // Write channels, idle in the native build
  assign o_amo_ready = 1'b0;
  assign o_axi_awvalid = 1'b0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = AX_LEN;
  assign o_axi_awsize = AX_SIZE_8B;
  assign o_axi_awburst = AX_BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AX_CACHE_WB;
  assign o_axi_awprot = AX_PROT_PRIV_NS_DATA;
  assign o_axi_awatop = '0;
  assign o_axi_wvalid = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = 1'b0;
  assign o_axi_bready = 1'b1;

  // AtomicCompare side, write responses and the SLVERR/DECERR distinction are not used here
  logic unused_inputs;
  assign unused_inputs = ^{i_amo, i_axi_awready, i_axi_wready, i_axi_bvalid, i_axi_bid, i_axi_bresp,
                           i_axi_rresp[0], i_rd.addr[2:0], ar_count_unused};

  // Checker state: IDs sent on AR whose response is still due
  logic [NUM_IDS-1:0] ar_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_sent_r <= '0;
    end else begin
      if (o_axi_arvalid && i_axi_arready) ar_sent_r[o_axi_arid] <= 1'b1;
      if (i_axi_rvalid) ar_sent_r[i_axi_rid] <= 1'b0;
    end
  end

  // Assertions
  if (NUM_WALKERS > (1 << WALK_W)) begin : g_size_check
    $error("NUM_WALKERS exceeds the walk field");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ));
  a_id_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && i_axi_arready |-> !ar_sent_r[o_axi_arid] && id_used_r[o_axi_arid]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take |-> !id_used_r[alloc_id]);
  a_rsp_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> id_used_r[i_axi_rid] && ar_sent_r[i_axi_rid]);
  a_rsp_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> i_axi_rlast);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(i_rd));
  a_rd_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd.addr[2:0] == 3'b000);
  a_rd_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> int'(i_rd.walk) < NUM_WALKERS);
  a_no_amo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ist_cfg_pkg::FULL_BUILD || !i_amo_valid);

endmodule
