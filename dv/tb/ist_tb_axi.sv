// AXI4 memory model serving the reference model's memory image.
// Reads answer a fixed latency after acceptance plus an optional random delay, and
// due responses leave in random order across IDs. Error responses come from the image.
// Lint waivers for the testbench. Its clocked processes update bookkeeping with
// blocking assignments, it mixes enum values and 32-bit random numbers into wider
// arithmetic on purpose, and it connects ports and keeps registers that a native test
// does not read.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module ist_tb_axi
  import ist_pkg::*;
  import ist_tb_pkg::*;
#(
    parameter bit NATIVE = 1'b1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  longint unsigned                i_cycle,
    input  logic                           i_awvalid,
    output logic                           o_awready,
    input  logic            [AXI_ID_W-1:0] i_awid,
    input  logic                           i_wvalid,
    output logic                           o_wready,
    output logic                           o_bvalid,
    input  logic                           i_bready,
    output logic            [AXI_ID_W-1:0] o_bid,
    output logic            [         1:0] o_bresp,
    input  logic                           i_arvalid,
    output logic                           o_arready,
    input  logic            [AXI_ID_W-1:0] i_arid,
    input  logic            [    PA_W-1:0] i_araddr,
    input  logic            [         7:0] i_arlen,
    input  logic            [         2:0] i_arsize,
    input  logic            [         1:0] i_arburst,
    input  logic                           i_arlock,
    input  logic            [         2:0] i_arprot,
    input  logic            [         3:0] i_arcache,
    output logic                           o_rvalid,
    input  logic                           i_rready,
    output logic            [AXI_ID_W-1:0] o_rid,
    output logic            [        63:0] o_rdata,
    output logic            [         1:0] o_rresp,
    output logic                           o_rlast
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned     addr;
    longint unsigned     data;
    logic [1:0]          resp;
    longint unsigned     due;
  } read_t;

  // Knobs
  int          ready_pct;
  int          extra_delay_max;
  bit          stall;

  // Counters, by address for the recovery checks
  int unsigned reads;
  int unsigned read_count      [longint unsigned];
  longint unsigned last_read   [longint unsigned];
  int unsigned in_flight_max;

  read_t       pending         [ $];
  bit          id_busy         [16];

  initial begin
    ready_pct = 100;
    extra_delay_max = 0;
    stall = 1'b0;
    reads = 0;
    in_flight_max = 0;
    o_arready = 1'b0;
    o_rvalid = 1'b0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_rlast = 1'b1;
    o_awready = 1'b0;
    o_wready = 1'b0;
    o_bvalid = 1'b0;
    o_bid = '0;
    o_bresp = '0;
  end

  always @(posedge i_clk) begin
    longint unsigned now;
    now = i_cycle;
    if (!i_rst_n) begin
      pending.delete();
      for (int i = 0; i < 16; i++) id_busy[i] = 1'b0;
      o_rvalid  <= 1'b0;
      o_arready <= 1'b0;
    end else begin
      // Read data beat
      if (o_rvalid && i_rready) id_busy[o_rid] = 1'b0;
      if (o_rvalid && !i_rready) tb_error("AXI: rready low while rvalid");

      // Address
      if (i_arvalid && o_arready) begin
        read_t r;
        longint unsigned data;
        int resp;
        if (i_arlen != 0 || i_arsize != 3 || i_arburst != 2'b01 || i_arlock != 0 || i_arprot != 3'b011 || i_arcache != 4'b1111)
          tb_error($sformatf(
                   "AXI: read attributes len %0d size %0d burst %0d lock %0d prot %0d cache %0d",
                   i_arlen,
                   i_arsize,
                   i_arburst,
                   i_arlock,
                   i_arprot,
                   i_arcache
                   ));
        if (i_araddr[2:0] != 0) tb_error($sformatf("AXI: unaligned read %h", i_araddr));
        if (id_busy[i_arid]) tb_error($sformatf("AXI: ID %0d reused while outstanding", i_arid));
        id_busy[i_arid] = 1'b1;
        resp = ist_mem_read(64'(i_araddr), data);
        r.id = i_arid;
        r.addr = 64'(i_araddr);
        r.data = data;
        r.resp = 2'(resp);
        r.due = now + MEM_LATENCY + (extra_delay_max > 0 ? $urandom_range(extra_delay_max) : 0);
        pending.push_back(r);
        reads++;
        read_count[r.addr]++;
        last_read[r.addr] = now;
        if (pending.size() > in_flight_max) in_flight_max = pending.size();
      end

      // Next data beat: any due read, in random order across IDs
      if (!(o_rvalid && !i_rready)) begin
        int choices[$];
        choices.delete();
        for (int i = 0; i < pending.size(); i++) if (pending[i].due <= now + 1) choices.push_back(i);
        if (choices.size() > 0 && !stall) begin
          int pick;
          pick = choices[$urandom_range(choices.size()-1)];
          o_rvalid <= 1'b1;
          o_rid <= pending[pick].id;
          o_rdata <= pending[pick].data;
          o_rresp <= pending[pick].resp;
          o_rlast <= 1'b1;
          pending.delete(pick);
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      o_arready <= ready_pct >= 100 || $urandom_range(99) < ready_pct;

      // Write channels stay idle in the native build
      if (NATIVE && (i_awvalid || i_wvalid)) tb_error("AXI: write channel active in the native build");
      if (NATIVE && !i_bready) tb_error("AXI: bready low in the native build");
    end
  end

  // Protocol assertions
  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !o_arready |=> i_arvalid && $stable(
        i_araddr
    ) && $stable(
        i_arid
    );
  endproperty
  a_ar_stable :
  assert property (p_ar_stable);

  property p_r_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> o_rlast;
  endproperty
  a_r_last :
  assert property (p_r_last);

endmodule
