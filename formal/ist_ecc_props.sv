// ist_ecc_enc and ist_ecc_dec with up to two flipped codeword bits, for SymbiYosys and the Verilator run
module ist_ecc_props #(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = ist_pkg::ist_ecc_check_w(DATA_W),
    parameter int CODE_W  = DATA_W + CHECK_W,
    parameter int POS_W   = $clog2(CODE_W)
) (
    input logic              i_clk,
    input logic [DATA_W-1:0] i_data,
    input logic [       1:0] i_flips,
    input logic [ POS_W-1:0] i_first,
    input logic [ POS_W-1:0] i_second
);

  logic [CHECK_W-1:0] check;

  ist_ecc_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  // Flipped bits, the first one for one flip and both for two
  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] code;

  always_comb begin
    flip = '0;
    if (i_flips != 2'd0) flip[i_first] = 1'b1;
    if (i_flips == 2'd2) flip[i_second] = 1'b1;
  end

  assign code = {check, i_data} ^ flip;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] syndrome;
  logic               corrected;
  logic               uncorrectable;

  ist_ecc_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .i_data(code[DATA_W-1:0]),
      .i_check(code[CODE_W-1:DATA_W]),
      .o_data(data),
      .o_syndrome(syndrome),
      .o_corrected(corrected),
      .o_uncorrectable(uncorrectable)
  );

  logic clean;
  logic single;
  logic double;
  logic legal;

  assign clean  = i_flips == 2'd0;
  assign single = i_flips == 2'd1;
  assign double = i_flips == 2'd2;
  assign legal  = 32'(i_first) < CODE_W && 32'(i_second) < CODE_W && i_first != i_second && i_flips != 2'd3;

`ifdef FORMAL
  a_clean :
  assert property (@(posedge i_clk) !(legal && clean) || (data == i_data && syndrome == '0 && !corrected && !uncorrectable));
  a_single :
  assert property (@(posedge i_clk) !(legal && single) || (data == i_data && corrected && !uncorrectable));
  a_double :
  assert property (@(posedge i_clk) !(legal && double) || (uncorrectable && !corrected));
`else
  a_clean :
  assert property (@(posedge i_clk) legal && clean |-> data == i_data && syndrome == '0 && !corrected && !uncorrectable);
  a_single :
  assert property (@(posedge i_clk) legal && single |-> data == i_data && corrected && !uncorrectable);
  a_double :
  assert property (@(posedge i_clk) legal && double |-> uncorrectable && !corrected);
`endif

endmodule
