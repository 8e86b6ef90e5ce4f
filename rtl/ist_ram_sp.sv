// Single-port RAM wrapper, one-cycle read latency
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

  // Behavioral model; contents are undefined until written
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else o_rdata <= mem[i_addr];
    end
  end

endmodule
