// ist_fifo with two tagged entries, for SymbiYosys and the Verilator run
module ist_fifo_props #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4,
    parameter int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready,
    input logic             i_tag
);

  logic             push_valid;
  logic             push_ready;
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;
  logic             push;
  logic             pop;
  logic             held_r;

  // A refused push stays valid
  assign push_valid = i_push_valid || held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else held_r <= push_valid && !push_ready;
  end

  ist_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data(i_push_data),
      .o_pop_valid(pop_valid),
      .i_pop_ready(i_pop_ready),
      .o_pop_data(pop_data),
      .o_count(count)
  );

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && i_pop_ready;

  // Expected occupancy
  logic [CNT_W-1:0] expect_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_count_r <= '0;
    else expect_count_r <= expect_count_r + CNT_W'(push) - CNT_W'(pop);
  end

  // Two tagged entries. The first tagged push is entry A, and a tagged push while A is
  // queued is entry B. Each counts the entries ahead of it, so the pop that takes it is
  // known.
  logic             a_in_r;
  logic             a_done_r;
  logic [CNT_W-1:0] a_ahead_r;
  logic [WIDTH-1:0] a_data_r;
  logic             b_in_r;
  logic             b_done_r;
  logic [CNT_W-1:0] b_ahead_r;
  logic [WIDTH-1:0] b_data_r;
  logic             a_take;
  logic             b_take;
  logic             a_out;
  logic             b_out;
  logic [CNT_W-1:0] ahead_new;

  assign a_take = push && i_tag && !a_in_r && !a_done_r;
  assign b_take = push && i_tag && a_in_r && !b_in_r && !b_done_r;
  assign a_out = pop && a_in_r && (a_ahead_r == '0);
  assign b_out = pop && b_in_r && (b_ahead_r == '0);
  assign ahead_new = expect_count_r - CNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r   <= 1'b0;
      a_done_r <= 1'b0;
      b_in_r   <= 1'b0;
      b_done_r <= 1'b0;
    end else begin
      if (a_take) a_in_r <= 1'b1;
      if (a_out) begin
        a_in_r   <= 1'b0;
        a_done_r <= 1'b1;
      end
      if (b_take) b_in_r <= 1'b1;
      if (b_out) begin
        b_in_r   <= 1'b0;
        b_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_take) begin
      a_ahead_r <= ahead_new;
      a_data_r  <= i_push_data;
    end else if (pop && a_in_r) begin
      a_ahead_r <= a_ahead_r - 1'b1;
    end
    if (b_take) begin
      b_ahead_r <= ahead_new;
      b_data_r  <= i_push_data;
    end else if (pop && b_in_r) begin
      b_ahead_r <= b_ahead_r - 1'b1;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);


  a_count :
  assert property (@(posedge i_clk) !i_rst_n || count == expect_count_r);
  a_ready :
  assert property (@(posedge i_clk) !i_rst_n || push_ready == (expect_count_r != CNT_W'(DEPTH)));
  a_valid :
  assert property (@(posedge i_clk) !i_rst_n || pop_valid == (expect_count_r != '0));
  a_first :
  assert property (@(posedge i_clk) !i_rst_n || !a_out || pop_data == a_data_r);
  a_second :
  assert property (@(posedge i_clk) !i_rst_n || !b_out || pop_data == b_data_r);
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || !b_in_r || a_done_r || b_ahead_r > a_ahead_r);

  c_second :
  cover property (@(posedge i_clk) i_rst_n && b_out && a_data_r != b_data_r);
`else
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == expect_count_r);
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_ready == (expect_count_r != CNT_W'(DEPTH)));
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid == (expect_count_r != '0));
  a_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_out |-> pop_data == a_data_r);
  a_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_out |-> pop_data == b_data_r);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_in_r && !a_done_r |-> b_ahead_r > a_ahead_r);

  c_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_out && a_data_r != b_data_r);
`endif

endmodule
