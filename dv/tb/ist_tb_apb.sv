// APB4 driver with blocking read and write tasks
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module ist_tb_apb
  import ist_pkg::*;
  import ist_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [          31:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [          31:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  localparam int WAIT_LIMIT = 16;

  int unsigned transfers;

  // Tests may drive the bus from several threads
  semaphore    bus = new(1);

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    transfers = 0;
  end

  // Setup phase in the cycle after the caller's clock edge, then the access phase
  task automatic phases(input bit write, input int unsigned addr, input logic [31:0] wdata, input logic [3:0] strb,
                        output logic [31:0] rdata, output bit err, output int waits);
    int waited;
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= APB_ADDR_W'(addr);
    o_pwdata <= write ? wdata : 32'h0;
    o_pstrb <= write ? strb : 4'h0;
    o_pprot <= 3'(draw(STREAM_APB));
    @(posedge i_clk);
    o_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_pready && waited < WAIT_LIMIT);
    if (!i_pready) tb_error($sformatf("APB: no pready for offset %h", addr), "apb_no_pready");
    rdata = i_prdata;
    err   = i_pslverr;
    waits = waited - 1;
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    transfers++;
  endtask

  task automatic transfer(input bit write, input int unsigned addr, input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output bit err);
    int waits;
    bus.get(1);
    @(posedge i_clk);
    phases(write, addr, wdata, strb, rdata, err, waits);
    bus.put(1);
  endtask

  // For a caller that has just seen a clock edge and needs the setup phase in the very
  // next cycle, such as the first cycle after a reset. The ordinary transfer loses that
  // cycle to its own wait for an edge.
  task automatic transfer_now(input bit write, input int unsigned addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit err, output int waits);
    if (!bus.try_get(1)) begin
      tb_error($sformatf("APB: bus taken at a timed access to %h", addr), "apb_bus_taken");
      bus.get(1);
    end
    phases(write, addr, wdata, write ? 4'hf : 4'h0, rdata, err, waits);
    bus.put(1);
  endtask

  task automatic write(input int unsigned addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hf, unused, err);
  endtask

  task automatic read(input int unsigned addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  property p_enable_after_select;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_psel
    ) |-> !o_penable;
  endproperty
  a_enable_after_select :
  assert property (p_enable_after_select);

endmodule
