// Synchronous FIFO with valid/ready on both sides
module ist_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic [CNT_W-1:0] o_count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] store[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_push_ready = count_r != CNT_W'(DEPTH);
  assign o_pop_valid = count_r != '0;
  assign o_pop_data = store[head_r];
  assign o_count = count_r;
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
    end else begin
      if (push) tail_r <= next_ptr(tail_r);
      if (pop) head_r <= next_ptr(head_r);
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) store[tail_r] <= i_push_data;
  end

  // Handshake checks
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_push_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid && !o_push_ready |=> i_push_valid);

endmodule
