// Synthesis view of the RAM wrapper on the ASAP7 fakeram macros
module ist_ram_sp #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [WIDTH-1:0]  i_wdata,
    output logic [WIDTH-1:0]  o_rdata
);

  localparam int MACRO_W = (WIDTH <= 64) ? 64 : (WIDTH <= 128) ? 128 : 256;
  localparam int PIECES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PAD_W = PIECES * MACRO_W;

  logic [PAD_W-1:0] wdata_pad;
  logic [PAD_W-1:0] rdata_pad;

  assign wdata_pad = PAD_W'(i_wdata);
  assign o_rdata = rdata_pad[WIDTH-1:0];

  // The platform's macros are 256 words deep, and 64 deep for the widest word only. The
  // 64-word macro serves the slice laid out at reduced size.
  localparam bit SHALLOW = (DEPTH == 64) && (MACRO_W == 256);

  if ((DEPTH != 256) && !SHALLOW) begin : g_bad_depth
    $error("ist_ram_sp: no fakeram macro of depth %0d and width %0d", DEPTH, MACRO_W);
  end

  for (genvar p = 0; p < PIECES; p++) begin : g_piece
    if (MACRO_W == 64) begin : g_w64
      fakeram_256x64 u_macro (
          .clk(i_clk),
          .ce_in(i_en),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(wdata_pad[p*MACRO_W+:MACRO_W]),
          .rd_out(rdata_pad[p*MACRO_W+:MACRO_W])
      );
    end else if (MACRO_W == 128) begin : g_w128
      fakeram_256x128 u_macro (
          .clk(i_clk),
          .ce_in(i_en),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(wdata_pad[p*MACRO_W+:MACRO_W]),
          .rd_out(rdata_pad[p*MACRO_W+:MACRO_W])
      );
    end else if (SHALLOW) begin : g_w256_d64
      fakeram7_64x256 u_macro (
          .clk(i_clk),
          .ce_in(i_en),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(wdata_pad[p*MACRO_W+:MACRO_W]),
          .rd_out(rdata_pad[p*MACRO_W+:MACRO_W])
      );
    end else begin : g_w256
      fakeram7_256x256 u_macro (
          .clk(i_clk),
          .ce_in(i_en),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(wdata_pad[p*MACRO_W+:MACRO_W]),
          .rd_out(rdata_pad[p*MACRO_W+:MACRO_W])
      );
    end
  end

endmodule
