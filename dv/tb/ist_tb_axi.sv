// AXI memory model serving the reference model's memory image, with AXI5 AtomicCompare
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
    input  logic            [    PA_W-1:0] i_awaddr,
    input  logic            [         7:0] i_awlen,
    input  logic            [         2:0] i_awsize,
    input  logic            [         1:0] i_awburst,
    input  logic                           i_awlock,
    input  logic            [         3:0] i_awcache,
    input  logic            [         2:0] i_awprot,
    input  logic            [         5:0] i_awatop,
    input  logic                           i_wvalid,
    output logic                           o_wready,
    input  logic            [        63:0] i_wdata,
    input  logic            [         7:0] i_wstrb,
    input  logic                           i_wlast,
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

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned     addr;
    longint unsigned     cycle;
  } write_addr_t;

  typedef struct {
    longint unsigned data;
    logic [7:0]      strb;
    logic            last;
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint unsigned     due;
  } write_resp_t;


  localparam logic [5:0] ATOP_COMPARE = 6'b110001;

  // Knobs
  int          ready_pct;
  int          extra_delay_max;
  int          b_delay_max;
  bit          stall;

  // Reads of these addresses are answered only once the test removes the address
  bit          hold_addr       [longint unsigned];

  // Counters, by address for the recovery checks
  int unsigned reads;
  int unsigned read_count      [longint unsigned];
  longint unsigned last_read   [longint unsigned];
  int unsigned in_flight_max;

  // Reads of an address held back until a given cycle, and when each address last got its beat
  longint unsigned hold_until  [longint unsigned];
  longint unsigned last_beat   [longint unsigned];

  read_t       pending         [ $];
  bit          id_busy         [16];

  // AtomicCompare state and log
  write_addr_t aw_waiting      [ $];
  write_beat_t w_waiting       [ $];
  write_resp_t b_pending       [ $];
  axi_atomic_t atomics         [ $];
  bit          b_busy          [16];
  bit          atomic_r_busy   [16];
  longint unsigned atomic_r_cycle[16];
  int unsigned aw_beats;
  int unsigned w_beats;
  int unsigned atomic_count    [longint unsigned];
  longint unsigned ready_low_cycle;
  int unsigned b_after_r;

  // Error responses by PTE address: which channels carry them (bit 0 R, bit 1 B)
  int          atomic_err_channels[longint unsigned];

  // A core's store that lands on the PTE after the walk read it and before the atomic
  longint unsigned store_before_atomic[longint unsigned];
  int unsigned stores_landed;

  function automatic void set_atomic_error(longint unsigned addr, int resp, int channels);
    atomic_err_channels[addr & ~64'h7] = channels;
    ist_mem_set_atomic_err(addr & ~64'h7, resp);
  endfunction

  function automatic int unsigned atomics_at(longint unsigned addr);
    return atomic_count.exists(addr) ? atomic_count[addr] : 0;
  endfunction

  function automatic int unsigned reads_at(longint unsigned addr);
    return read_count.exists(addr) ? read_count[addr] : 0;
  endfunction

  // Carry out one AtomicCompare on the image when its address and both beats are in
  function automatic void do_atomic(write_addr_t aw, write_beat_t compare_beat, write_beat_t swap_beat,
                                    longint unsigned now);
    axi_atomic_t     a;
    read_t           r;
    write_resp_t     b;
    longint unsigned data;
    int              resp;
    int              channels;
    if (compare_beat.strb != 8'hff || swap_beat.strb != 8'hff)
      tb_error($sformatf("AXI: AtomicCompare at %h with wstrb %h and %h", aw.addr, compare_beat.strb, swap_beat.strb),
               "axi_atomic_wstrb");
    if (compare_beat.last || !swap_beat.last)
      tb_error($sformatf("AXI: AtomicCompare at %h with wlast %0d then %0d", aw.addr, compare_beat.last,
                         swap_beat.last), "axi_atomic_wlast");
    if (store_before_atomic.exists(aw.addr)) begin
      ist_mem_write(aw.addr, store_before_atomic[aw.addr], now);
      store_before_atomic.delete(aw.addr);
      stores_landed++;
    end
    resp = ist_mem_read(aw.addr, data);
    a.id = aw.id;
    a.addr = aw.addr;
    a.compare = compare_beat.data;
    a.swap = swap_beat.data;
    a.original = data;
    a.rresp = 2'(resp);
    a.bresp = 2'(resp);
    channels = atomic_err_channels.exists(aw.addr) ? atomic_err_channels[aw.addr] : 0;
    if (channels != 0) begin
      if ((channels & 1) != 0) a.rresp = 2'(ist_mem_atomic_err(aw.addr));
      if ((channels & 2) != 0) a.bresp = 2'(ist_mem_atomic_err(aw.addr));
    end
    a.written = a.rresp == 0 && a.bresp == 0 && data == a.compare;
    if (a.written) ist_mem_write(aw.addr, a.swap, now);
    a.aw_cycle = aw.cycle;
    a.done_cycle = 0;
    atomics.push_back(a);
    atomic_count[aw.addr]++;

    r.id = aw.id;
    r.addr = aw.addr;
    r.data = data;
    r.resp = a.rresp;
    r.due = now + MEM_LATENCY + (extra_delay_max > 0 ? draw_range(STREAM_AXI, extra_delay_max) : 0);
    pending.push_back(r);
    b.id = aw.id;
    b.resp = a.bresp;
    b.due = now + MEM_LATENCY + (extra_delay_max > 0 ? draw_range(STREAM_AXI, extra_delay_max) : 0);
    if (b_delay_max > 0) b.due += draw_range(STREAM_AXI, b_delay_max, 1);
    b_pending.push_back(b);
  endfunction

  initial begin
    ready_pct = 100;
    extra_delay_max = 0;
    b_delay_max = 0;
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
    aw_beats = 0;
    w_beats = 0;
    stores_landed = 0;
    ready_low_cycle = 0;
    b_after_r = 0;
  end

  always @(posedge i_clk) begin
    longint unsigned now;
    now = i_cycle;
    if (!i_rst_n) begin
      pending.delete();
      aw_waiting.delete();
      w_waiting.delete();
      b_pending.delete();
      for (int i = 0; i < 16; i++) begin
        id_busy[i] = 1'b0;
        b_busy[i] = 1'b0;
        atomic_r_busy[i] = 1'b0;
      end
      o_rvalid  <= 1'b0;
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
    end else begin
      // rready and bready drop only in the cycle after a B that ends an AtomicCompare
      // whose R beat was taken in an earlier cycle, and then both drop
      if (now == ready_low_cycle && now != 0) begin
        if (i_rready || i_bready)
          tb_error($sformatf("AXI: rready %0d bready %0d in the cycle after an AtomicCompare ended on B", i_rready,
                             i_bready), "axi_ready_after_atomic");
      end else if (!i_rready || !i_bready) begin
        tb_error($sformatf("AXI: rready %0d bready %0d outside the cycle after an AtomicCompare", i_rready, i_bready),
                 "axi_ready_low");
      end

      // Read data beat
      if (o_rvalid && i_rready) begin
        if (atomic_r_busy[o_rid]) begin
          atomic_r_busy[o_rid] = 1'b0;
          atomic_r_cycle[o_rid] = now;
          if (!b_busy[o_rid]) id_busy[o_rid] = 1'b0;
        end else begin
          id_busy[o_rid] = 1'b0;
        end
      end

      // Write response
      if (o_bvalid && i_bready) begin
        b_busy[o_bid] = 1'b0;
        if (!atomic_r_busy[o_bid]) begin
          id_busy[o_bid] = 1'b0;
          if (atomic_r_cycle[o_bid] < now) begin
            ready_low_cycle = now + 1;
            b_after_r++;
          end
        end
        foreach (atomics[i])
        if (atomics[i].id == o_bid && atomics[i].done_cycle == 0) begin
          atomics[i].done_cycle = now;
          break;
        end
      end

      // Write address
      if (i_awvalid && o_awready) begin
        write_addr_t aw;
        aw_beats++;
        if (NATIVE) tb_error("AXI: AW transfer in the native build", "axi_aw_native");
        if (i_awatop != ATOP_COMPARE || i_awlen != 1 || i_awsize != 3 || i_awlock != 0 || i_awprot != 3'b011 ||
            i_awcache != 4'b1111 || i_awburst != (i_awaddr[3] ? 2'b10 : 2'b01))
          tb_error($sformatf(
                   "AXI: AW at %h with atop %b len %0d size %0d burst %0d lock %0d prot %0d cache %0d",
                   i_awaddr,
                   i_awatop,
                   i_awlen,
                   i_awsize,
                   i_awburst,
                   i_awlock,
                   i_awprot,
                   i_awcache
                   ), "axi_aw_attributes");
        if (i_awaddr[2:0] != 0) tb_error($sformatf("AXI: unaligned AtomicCompare %h", i_awaddr), "axi_aw_unaligned");
        if (id_busy[i_awid]) tb_error($sformatf("AXI: AW ID %0d reused while outstanding", i_awid), "axi_aw_id_reuse");
        id_busy[i_awid] = 1'b1;
        b_busy[i_awid] = 1'b1;
        atomic_r_busy[i_awid] = 1'b1;
        atomic_r_cycle[i_awid] = ~64'd0;
        aw.id = i_awid;
        aw.addr = 64'(i_awaddr);
        aw.cycle = now;
        aw_waiting.push_back(aw);
      end

      // Write data, which may come before its address
      if (i_wvalid && o_wready) begin
        write_beat_t beat;
        w_beats++;
        if (NATIVE) tb_error("AXI: W transfer in the native build", "axi_w_native");
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        w_waiting.push_back(beat);
      end
      while (aw_waiting.size() > 0 && w_waiting.size() >= 2) begin
        write_beat_t compare_beat;
        write_beat_t swap_beat;
        compare_beat = w_waiting.pop_front();
        swap_beat = w_waiting.pop_front();
        do_atomic(aw_waiting.pop_front(), compare_beat, swap_beat, now);
      end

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
                   ), "axi_ar_attributes");
        if (i_araddr[2:0] != 0) tb_error($sformatf("AXI: unaligned read %h", i_araddr), "axi_ar_unaligned");
        if (id_busy[i_arid]) tb_error($sformatf("AXI: ID %0d reused while outstanding", i_arid), "axi_ar_id_reuse");
        id_busy[i_arid] = 1'b1;
        resp = ist_mem_read(64'(i_araddr), data);
        r.id = i_arid;
        r.addr = 64'(i_araddr);
        r.data = data;
        r.resp = 2'(resp);
        r.due = now + MEM_LATENCY + (extra_delay_max > 0 ? draw_range(STREAM_AXI, extra_delay_max) : 0);
        if (hold_until.exists(r.addr) && r.due < hold_until[r.addr]) r.due = hold_until[r.addr];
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
        for (int i = 0; i < pending.size(); i++)
        if (pending[i].due <= now + 1 && !hold_addr.exists(pending[i].addr)) choices.push_back(i);
        if (choices.size() > 0 && !stall) begin
          int pick;
          pick = choices[draw_range(STREAM_AXI, choices.size()-1)];
          o_rvalid <= 1'b1;
          o_rid <= pending[pick].id;
          o_rdata <= pending[pick].data;
          o_rresp <= pending[pick].resp;
          o_rlast <= 1'b1;
          last_beat[pending[pick].addr] = now + 1;
          pending.delete(pick);
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Next write response: any due one, in random order across IDs
      if (!(o_bvalid && !i_bready)) begin
        int choices[$];
        choices.delete();
        for (int i = 0; i < b_pending.size(); i++) if (b_pending[i].due <= now + 1) choices.push_back(i);
        if (choices.size() > 0 && !stall) begin
          int pick;
          pick = choices[draw_range(STREAM_AXI, choices.size()-1)];
          o_bvalid <= 1'b1;
          o_bid <= b_pending[pick].id;
          o_bresp <= b_pending[pick].resp;
          b_pending.delete(pick);
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      o_arready <= ready_pct >= 100 || draw_range(STREAM_AXI, 99) < ready_pct;
      o_awready <= ready_pct >= 100 || draw_range(STREAM_AXI, 99) < ready_pct;
      o_wready  <= ready_pct >= 100 || draw_range(STREAM_AXI, 99) < ready_pct;

      // Write channels stay idle in the native build
      if (NATIVE && (i_awvalid || i_wvalid)) tb_error("AXI: write channel active in the native build",
                                                      "axi_write_native");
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

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !o_awready |=> i_awvalid && $stable(
        {i_awaddr, i_awid, i_awlen, i_awsize, i_awburst, i_awatop, i_awlock, i_awcache, i_awprot}
    );
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !o_wready |=> i_wvalid && $stable(
        {i_wdata, i_wstrb, i_wlast}
    );
  endproperty
  a_w_stable :
  assert property (p_w_stable);

  property p_r_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rvalid && !i_rready |=> o_rvalid && $stable(
        {o_rid, o_rdata, o_rresp}
    );
  endproperty
  a_r_held :
  assert property (p_r_held);

  property p_b_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_bvalid && !i_bready |=> o_bvalid && $stable(
        {o_bid, o_bresp}
    );
  endproperty
  a_b_held :
  assert property (p_b_held);

  property p_native_no_write;
    @(posedge i_clk) disable iff (!i_rst_n) NATIVE |-> !i_awvalid && !i_wvalid;
  endproperty
  a_native_no_write :
  assert property (p_native_no_write);

  property p_r_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> o_rlast;
  endproperty
  a_r_last :
  assert property (p_r_last);

endmodule
