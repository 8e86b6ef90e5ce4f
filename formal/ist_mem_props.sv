// ist_mem behind a legal AXI slave, with its own table per ID, for SymbiYosys and the Verilator run
module ist_mem_props
  import ist_pkg::*;
#(
    parameter int              NUM_WALKERS = 4,
    parameter int              AMO_SLOTS   = 2,
    // Requests accepted and not yet answered, at most
    parameter int              MAX_OPEN    = 1 << AXI_ID_W,
    // Data and address bits that the checks compare
    parameter logic [    63:0] DATA_MASK   = '1,
    parameter logic [PA_W-1:0] ADDR_MASK   = '1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests, held while refused
    input logic              i_rd_valid,
    input logic [WALK_W-1:0] i_rd_walk,
    input logic [  PA_W-1:0] i_rd_addr,
    input logic              i_amo_valid,
    input logic [WALK_W-1:0] i_amo_walk,
    input logic [  PA_W-1:0] i_amo_addr,
    input logic [      63:0] i_amo_compare,
    input logic [      63:0] i_amo_swap,

    // Slave choices, made legal below
    input logic                i_arready,
    input logic                i_awready,
    input logic                i_wready,
    input logic                i_rvalid,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic [        63:0] i_rdata,
    input logic [         1:0] i_rresp,
    input logic                i_bvalid,
    input logic [AXI_ID_W-1:0] i_bid,
    input logic [         1:0] i_bresp,

    // ID whose early atomic data is followed, taken during reset
    input logic [AXI_ID_W-1:0] i_track_id
);

  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int COUNT_W = AXI_ID_W + 1;
  localparam logic [WALK_W-1:0] WALK_MASK = WALK_W'(NUM_WALKERS - 1);

  // Requests
  logic                       rd_valid;
  logic                       rd_ready;
  ist_mem_rd_t                rd;
  logic                       rd_hold_r;
  ist_mem_rd_t                rd_keep_r;
  logic                       amo_valid;
  logic                       amo_ready;
  ist_mem_amo_t               amo;
  logic                       amo_hold_r;
  ist_mem_amo_t               amo_keep_r;

  // A new request only while there is room for it beside the open and held ones
  logic         [COUNT_W-1:0] open_total_r;
  logic         [  COUNT_W:0] reserved;
  logic                       rd_new;
  logic                       amo_new;

  assign reserved = (COUNT_W + 1)'(open_total_r) + (COUNT_W + 1)'(rd_hold_r) + (COUNT_W + 1)'(amo_hold_r);
  assign rd_new = i_rd_valid && !rd_hold_r && reserved < (COUNT_W + 1)'(MAX_OPEN);
  assign amo_new = i_amo_valid && !amo_hold_r && reserved + (COUNT_W + 1)'(rd_new) < (COUNT_W + 1)'(MAX_OPEN);
  assign rd_valid = rd_new || rd_hold_r;
  assign amo_valid = amo_new || amo_hold_r;

  always_comb begin
    rd  = rd_keep_r;
    amo = amo_keep_r;
    if (!rd_hold_r) begin
      rd.walk = i_rd_walk & WALK_MASK;
      rd.addr = {i_rd_addr[PA_W-1:3], 3'b000};
    end
    if (!amo_hold_r) begin
      amo.walk = i_amo_walk & WALK_MASK;
      amo.addr = {i_amo_addr[PA_W-1:3], 3'b000};
      amo.compare = i_amo_compare;
      amo.swap = i_amo_swap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hold_r  <= 1'b0;
      amo_hold_r <= 1'b0;
    end else begin
      rd_hold_r  <= rd_valid && !rd_ready;
      amo_hold_r <= amo_valid && !amo_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_keep_r  <= rd;
    amo_keep_r <= amo;
  end

  // Slave side
  logic                           rsp_valid;
  ist_mem_rsp_t                   rsp;
  logic         [NUM_WALKERS-1:0] busy;
  logic                           awvalid;
  logic         [   AXI_ID_W-1:0] awid;
  logic         [       PA_W-1:0] awaddr;
  logic                           wvalid;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  logic         [   AXI_ID_W-1:0] bid;
  logic         [            1:0] bresp;
  logic                           arvalid;
  logic         [   AXI_ID_W-1:0] arid;
  logic         [       PA_W-1:0] araddr;
  logic                           rvalid;
  logic                           rready;
  logic         [   AXI_ID_W-1:0] rid;
  logic         [           63:0] rdata;
  logic         [            1:0] rresp;

  /* verilator lint_off PINCONNECTEMPTY */
  ist_mem #(
      .NUM_WALKERS(NUM_WALKERS),
      .AMO_SLOTS  (AMO_SLOTS)
  ) u_mem (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_valid(rd_valid),
      .o_rd_ready(rd_ready),
      .i_rd(rd),
      .i_amo_valid(amo_valid),
      .o_amo_ready(amo_ready),
      .i_amo(amo),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .o_busy(busy),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(i_awready),
      .o_axi_awid(awid),
      .o_axi_awaddr(awaddr),
      .o_axi_awlen(),
      .o_axi_awsize(),
      .o_axi_awburst(),
      .o_axi_awlock(),
      .o_axi_awcache(),
      .o_axi_awprot(),
      .o_axi_awatop(),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(i_wready),
      .o_axi_wdata(),
      .o_axi_wstrb(),
      .o_axi_wlast(wlast),
      .i_axi_bvalid(bvalid),
      .o_axi_bready(bready),
      .i_axi_bid(bid),
      .i_axi_bresp(bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(i_arready),
      .o_axi_arid(arid),
      .o_axi_araddr(araddr),
      .o_axi_arlen(),
      .o_axi_arsize(),
      .o_axi_arburst(),
      .o_axi_arlock(),
      .o_axi_arcache(),
      .o_axi_arprot(),
      .i_axi_rvalid(rvalid),
      .o_axi_rready(rready),
      .i_axi_rid(rid),
      .i_axi_rdata(rdata),
      .i_axi_rresp(rresp),
      .i_axi_rlast(1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic rd_take;
  logic amo_take;
  logic ar_fire;
  logic aw_fire;
  logic w_last_fire;
  logic r_fire;
  logic b_fire;

  assign rd_take = rd_valid && rd_ready;
  assign amo_take = amo_valid && amo_ready;
  assign ar_fire = arvalid && i_arready;
  assign aw_fire = awvalid && i_awready;
  assign w_last_fire = wvalid && i_wready && wlast;
  assign r_fire = rvalid && rready;
  assign b_fire = bvalid && bready;

  // Accepted requests in the order their addresses must leave
  logic        [QUEUE_W-1:0] rd_count_r;
  ist_mem_rd_t               rd_queue_r  [QUEUE_DEPTH];
  logic        [QUEUE_W-1:0] amo_count_r;
  ist_mem_rd_t               amo_queue_r [QUEUE_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r  <= '0;
      amo_count_r <= '0;
    end else begin
      rd_count_r  <= rd_count_r + QUEUE_W'(rd_take) - QUEUE_W'(ar_fire);
      amo_count_r <= amo_count_r + QUEUE_W'(amo_take) - QUEUE_W'(aw_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) rd_queue_r[i] <= rd_queue_r[i+1];
    end
    if (rd_take) rd_queue_r[32'(rd_count_r)-32'(ar_fire)] <= rd;
    if (aw_fire) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) amo_queue_r[i] <= amo_queue_r[i+1];
    end
    if (amo_take) amo_queue_r[32'(amo_count_r)-32'(aw_fire)] <= '{walk: amo.walk, addr: amo.addr};
  end

  // Write bursts follow the AW order, so the first burst to end belongs to the oldest AW
  // that has not had its data
  logic [QUEUE_W-1:0] aw_wait_count_r;
  logic [AXI_ID_W-1:0] aw_wait_r[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] w_early_r;
  logic aw_with_data;
  logic w_to_queue;

  assign aw_with_data = aw_fire && (w_early_r != '0 || (w_last_fire && aw_wait_count_r == '0));
  assign w_to_queue   = w_last_fire && aw_wait_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_count_r <= '0;
      w_early_r <= '0;
    end else begin
      aw_wait_count_r <= aw_wait_count_r + QUEUE_W'(aw_fire && !aw_with_data) - QUEUE_W'(w_to_queue);
      w_early_r <= w_early_r + QUEUE_W'(w_last_fire && !w_to_queue) - QUEUE_W'(aw_with_data);
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_to_queue) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) aw_wait_r[i] <= aw_wait_r[i+1];
    end
    if (aw_fire && !aw_with_data) aw_wait_r[32'(aw_wait_count_r)-32'(w_to_queue)] <= awid;
  end

  // Table per ID
  logic [NUM_IDS-1:0] open_r;
  logic [NUM_IDS-1:0] is_amo_r;
  logic [NUM_IDS-1:0] r_due_r;
  logic [NUM_IDS-1:0] b_due_r;
  logic [NUM_IDS-1:0] w_done_r;
  logic [NUM_IDS-1:0] err_r;
  logic [WALK_W-1:0] walk_r[NUM_IDS];
  logic [AXI_ID_W-1:0] track_id_r;
  logic [63:0] track_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) track_id_r <= i_track_id;
  end

  // Legal slave. A response goes only to an ID that expects it, a B only after the write
  // data, and a refused response is held.
  logic r_hold_r;
  logic b_hold_r;
  logic [AXI_ID_W-1:0] r_keep_id_r;
  logic [63:0] r_keep_data_r;
  logic [1:0] r_keep_resp_r;
  logic [AXI_ID_W-1:0] b_keep_id_r;
  logic [1:0] b_keep_resp_r;

  assign rvalid = r_hold_r || (i_rvalid && r_due_r[i_rid]);
  assign rid = r_hold_r ? r_keep_id_r : i_rid;
  assign rdata = r_hold_r ? r_keep_data_r : i_rdata;
  assign rresp = r_hold_r ? r_keep_resp_r : i_rresp;
  assign bvalid = b_hold_r || (i_bvalid && b_due_r[i_bid] && w_done_r[i_bid]);
  assign bid = b_hold_r ? b_keep_id_r : i_bid;
  assign bresp = b_hold_r ? b_keep_resp_r : i_bresp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_hold_r <= 1'b0;
      b_hold_r <= 1'b0;
    end else begin
      r_hold_r <= rvalid && !rready;
      b_hold_r <= bvalid && !bready;
    end
  end

  always_ff @(posedge i_clk) begin
    r_keep_id_r   <= rid;
    r_keep_data_r <= rdata;
    r_keep_resp_r <= rresp;
    b_keep_id_r   <= bid;
    b_keep_resp_r <= bresp;
  end

  // Answers due. A read or an atomic whose other response is in answers in the next
  // cycle, and an atomic whose B comes last in the cycle after that.
  logic r_both;
  logic r_answer;
  logic b_answer;

  assign r_both   = b_fire && (bid == rid);
  assign r_answer = r_fire && (!is_amo_r[rid] || !b_due_r[rid] || r_both);
  assign b_answer = b_fire && !(r_fire && r_both) && !r_due_r[bid];

  typedef struct packed {
    logic              valid;
    logic [WALK_W-1:0] walk;
    logic              amo;
    logic              err;
    logic              data_known;
    logic [63:0]       data;
  } answer_t;

  answer_t due_now_r;
  answer_t due_later_r;
  answer_t r_due_answer;
  answer_t b_due_answer;

  always_comb begin
    r_due_answer.valid = r_answer;
    r_due_answer.walk = walk_r[rid];
    r_due_answer.amo = is_amo_r[rid];
    r_due_answer.err = rresp[1] || (is_amo_r[rid] && (err_r[rid] || (r_both && bresp[1])));
    r_due_answer.data_known = 1'b1;
    r_due_answer.data = rdata;

    b_due_answer.valid = b_answer;
    b_due_answer.walk = walk_r[bid];
    b_due_answer.amo = 1'b1;
    b_due_answer.err = err_r[bid] || bresp[1];
    b_due_answer.data_known = bid == track_id_r;
    b_due_answer.data = track_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_now_r   <= '0;
      due_later_r <= '0;
    end else begin
      due_now_r   <= r_answer ? r_due_answer : due_later_r;
      due_later_r <= b_due_answer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= '0;
      r_due_r  <= '0;
      b_due_r  <= '0;
      w_done_r <= '0;
    end else begin
      if (ar_fire) begin
        open_r[arid]  <= 1'b1;
        r_due_r[arid] <= 1'b1;
      end
      if (aw_fire) begin
        open_r[awid]   <= 1'b1;
        r_due_r[awid]  <= 1'b1;
        b_due_r[awid]  <= 1'b1;
        w_done_r[awid] <= aw_with_data;
      end
      if (w_to_queue) w_done_r[aw_wait_r[0]] <= 1'b1;
      if (r_fire) r_due_r[rid] <= 1'b0;
      if (b_fire) b_due_r[bid] <= 1'b0;
      if (r_answer) open_r[rid] <= 1'b0;
      if (b_answer) open_r[bid] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      is_amo_r[arid] <= 1'b0;
      walk_r[arid]   <= rd_queue_r[0].walk;
      err_r[arid]    <= 1'b0;
    end
    if (aw_fire) begin
      is_amo_r[awid] <= 1'b1;
      walk_r[awid]   <= amo_queue_r[0].walk;
      err_r[awid]    <= 1'b0;
    end
    if (r_fire && rresp[1]) err_r[rid] <= 1'b1;
    if (b_fire && bresp[1]) err_r[bid] <= 1'b1;
    if (r_fire && rid == track_id_r) track_data_r <= rdata;
  end

  // IDs answered at least once, for the reuse cover
  logic [NUM_IDS-1:0] answered_once_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) answered_once_r <= '0;
    else begin
      if (r_answer) answered_once_r[rid] <= 1'b1;
      if (b_answer) answered_once_r[bid] <= 1'b1;
    end
  end

  // Outstanding requests per walk, atomics and all
  logic [NUM_WALKERS-1:0][COUNT_W-1:0] walk_open_r;
  logic [COUNT_W-1:0] amo_open_r;
  logic [NUM_WALKERS-1:0] busy_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_open_r  <= '0;
      amo_open_r   <= '0;
      open_total_r <= '0;
    end else begin
      open_total_r <= open_total_r + COUNT_W'(rd_take) + COUNT_W'(amo_take) - COUNT_W'(rsp_valid);
      for (int w = 0; w < NUM_WALKERS; w++) begin
        walk_open_r[w] <= walk_open_r[w] + COUNT_W'(rd_take && rd.walk == WALK_W'(w)) +
            COUNT_W'(amo_take && amo.walk == WALK_W'(w)) - COUNT_W'(rsp_valid && rsp.walk == WALK_W'(w));
      end
      amo_open_r <= amo_open_r + COUNT_W'(amo_take) - COUNT_W'(rsp_valid && rsp.amo);
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) busy_expected[w] = walk_open_r[w] != '0;
  end

  // Answers and addresses as due
  logic answer_ok;
  logic ar_addr_ok;
  logic aw_addr_ok;

  assign answer_ok = rsp.walk == due_now_r.walk && rsp.amo == due_now_r.amo && rsp.err == due_now_r.err &&
      (!due_now_r.data_known || ((rsp.data ^ due_now_r.data) & DATA_MASK) == '0);
  assign ar_addr_ok = ((araddr ^ rd_queue_r[0].addr) & ADDR_MASK) == '0;
  assign aw_addr_ok = ((awaddr ^ amo_queue_r[0].addr) & ADDR_MASK) == '0;

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  a_ar_id_free :
  assert property (@(posedge i_clk) !i_rst_n || !ar_fire || !open_r[arid]);
  a_aw_id_free :
  assert property (@(posedge i_clk) !i_rst_n || !aw_fire || !open_r[awid]);
  a_ar_aw_apart :
  assert property (@(posedge i_clk) !i_rst_n || !(ar_fire && aw_fire) || arid != awid);
  a_ar_order :
  assert property (@(posedge i_clk) !i_rst_n || !ar_fire || (rd_count_r != '0 && ar_addr_ok));
  a_aw_order :
  assert property (@(posedge i_clk) !i_rst_n || !aw_fire || (amo_count_r != '0 && aw_addr_ok));
  a_rd_queue :
  assert property (@(posedge i_clk) !i_rst_n || rd_count_r != QUEUE_W'(QUEUE_DEPTH));
  a_amo_queue :
  assert property (@(posedge i_clk) !i_rst_n || amo_count_r != QUEUE_W'(QUEUE_DEPTH));
  a_w_queue :
  assert property (@(posedge i_clk) !i_rst_n || (aw_wait_count_r != QUEUE_W'(QUEUE_DEPTH) && w_early_r != QUEUE_W'(QUEUE_DEPTH)));
  a_one_take :
  assert property (@(posedge i_clk) !i_rst_n || !(rd_take && amo_take));
  a_no_collision :
  assert property (@(posedge i_clk) !i_rst_n || !(r_answer && due_later_r.valid));
  a_answer_due :
  assert property (@(posedge i_clk) !i_rst_n || rsp_valid == due_now_r.valid);
  a_answer_fields :
  assert property (@(posedge i_clk) !i_rst_n || !rsp_valid || answer_ok);
  a_busy :
  assert property (@(posedge i_clk) !i_rst_n || busy == busy_expected);
  a_amo_slots :
  assert property (@(posedge i_clk) !i_rst_n || amo_open_r <= COUNT_W'(AMO_SLOTS));

  c_amo_b_last :
  cover property (@(posedge i_clk) i_rst_n && b_answer && bid == track_id_r);
  c_three_ids :
  cover property (@(posedge i_clk) i_rst_n && open_r[2:0] == '1);
  c_id_reused :
  cover property (@(posedge i_clk) i_rst_n && ar_fire && answered_once_r[arid]);
`else
  a_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> !open_r[arid]);
  a_aw_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> !open_r[awid]);
  a_ar_aw_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire && aw_fire |-> arid != awid);
  a_ar_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> rd_count_r != '0 && ar_addr_ok);
  a_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> amo_count_r != '0 && aw_addr_ok);
  a_rd_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_count_r != QUEUE_W'(QUEUE_DEPTH));
  a_amo_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) amo_count_r != QUEUE_W'(QUEUE_DEPTH));
  a_w_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_wait_count_r != QUEUE_W'(QUEUE_DEPTH) && w_early_r != QUEUE_W'(QUEUE_DEPTH));
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_take && amo_take));
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_later_r.valid |-> !r_answer);
  a_answer_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid == due_now_r.valid);
  a_answer_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> answer_ok);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy == busy_expected);
  a_amo_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) amo_open_r <= COUNT_W'(AMO_SLOTS));

  c_amo_b_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_answer && bid == track_id_r);
  c_all_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) open_r == '1);
  c_id_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire && answered_once_r[arid]);
`endif

endmodule
