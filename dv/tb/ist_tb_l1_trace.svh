// L1 event trace, printed with +l1_trace

module ist_tb_l1_trace
  import ist_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter ist_array_e ARRAY = ARR_ITLB
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic       [         INST_W-1:0] i_port,
    input logic       [        ENTRIES-1:0] i_valid,
    input ist_entry_t                       i_data        [ENTRIES],
    input logic                             i_lookup_valid,
    input ist_key_t                         i_lookup_key,
    input logic       [        ENTRIES-1:0] i_match,
    input logic                             i_lookup_done,
    input logic                             i_hit,
    input logic                             i_failed,
    input logic                             i_fill_search,
    input ist_entry_t                       i_fill,
    input logic                             i_fill_room,
    input logic                             i_fence_start,
    input logic                             i_write_valid,
    input logic                             i_fill_go,
    input logic       [$clog2(ENTRIES)-1:0] i_write_slot,
    input ist_entry_t                       i_write,
    input logic       [        ENTRIES-1:0] i_write_clear,
    input logic       [        ENTRIES-1:0] i_fence_hit,
    input logic       [        ENTRIES-1:0] i_drop
);

  longint unsigned cycle = 0;
  bit              enabled;
  string           side;

  initial begin
    enabled = $test$plusargs("l1_trace");
    side = ARRAY == ARR_ITLB ? "I" : "D";
  end

  function automatic string entry_text(ist_entry_t e);
    return $sformatf(
        "vpn=%0h size=%0d stage=%0d smode=%0d gmode=%0d asid=%0h glob=%0d vmid=%0h core=%0d",
        e.vpn,
        e.size,
        e.stage,
        e.s_mode,
        e.g_mode,
        e.asid,
        e.glob,
        e.vmid,
        e.core
    );
  endfunction

  always @(posedge i_clk) begin
    if (enabled && i_rst_n) begin
      string head;
      head = $sformatf("L1T %0d %0d %s", cycle, i_port, side);

      // Lookups that find no entry, with every valid entry of the same page number
      if (i_lookup_valid && i_match == '0) begin
        $display("%s MISS vpn=%0h stage=%0d smode=%0d gmode=%0d asid=%0h vmid=%0h core=%0d", head, i_lookup_key.vpn,
                 i_lookup_key.stage, i_lookup_key.s_mode, i_lookup_key.g_mode, i_lookup_key.asid, i_lookup_key.vmid,
                 i_lookup_key.core);
        for (int i = 0; i < ENTRIES; i++)
        if (i_valid[i] && ((i_data[i].vpn ^ i_lookup_key.vpn) & ist_size_mask(i_data[i].size)) == '0)
          $display("%s NEAR slot=%0d %s", head, i, entry_text(i_data[i]));
      end
      if (i_lookup_done && !i_hit) $display("%s NOHIT failed=%0d", head, i_failed);

      // Fills, written, lost to a fence or without room
      if (i_fill_search && (i_fence_start || !i_fill_room))
        $display("%s LOST fence=%0d %s", head, i_fence_start, entry_text(i_fill));
      if (i_write_valid && !i_fill_go) $display("%s LOST fence=%0d %s", head, i_fence_start, entry_text(i_write));
      if (i_fill_go) begin
        $display("%s FILL slot=%0d %s", head, i_write_slot, entry_text(i_write));
        if (i_valid[i_write_slot] && !i_write_clear[i_write_slot])
          $display("%s EVICT slot=%0d %s", head, i_write_slot, entry_text(i_data[i_write_slot]));
        for (int i = 0; i < ENTRIES; i++)
        if (i_valid[i] && i_write_clear[i] && i != int'(i_write_slot))
          $display("%s OVERLAP slot=%0d %s", head, i, entry_text(i_data[i]));
      end

      // Invalidations
      for (int i = 0; i < ENTRIES; i++) begin
        if (i_fence_hit[i]) $display("%s FENCE slot=%0d %s", head, i, entry_text(i_data[i]));
        if (i_drop[i]) $display("%s DROP slot=%0d %s", head, i, entry_text(i_data[i]));
      end
    end
    cycle <= cycle + 1;
  end

endmodule

bind ist_core_port_l1 ist_tb_l1_trace #(
    .ENTRIES(ENTRIES),
    .ARRAY  (ARRAY)
) u_l1_trace (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_port        (i_inst),
    .i_valid       (valid_r),
    .i_data        (data_r),
    .i_lookup_valid(i_lookup_valid),
    .i_lookup_key  (i_lookup_key),
    .i_match       (match),
    .i_lookup_done (lookup_r),
    .i_hit         (o_hit),
    .i_failed      (failed),
    .i_fill_search (fill_valid_r),
    .i_fill        (fill_r),
    .i_fill_room   (fill_room),
    .i_fence_start (i_fence_start),
    .i_write_valid (write_valid_r),
    .i_fill_go     (fill_go),
    .i_write_slot  (write_slot_r),
    .i_write       (write_r),
    .i_write_clear (write_clear_r),
    .i_fence_hit   (fence_hit),
    .i_drop        (drop)
);

// Miss answers that the port sends without an L1 fill
module ist_tb_port_trace
  import ist_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [PORT_W-1:0] i_port,
    input logic        i_answer,
    input logic        i_entry,
    input logic        i_no_fill,
    input ist_access_e i_access,
    input ist_entry_t  i_result
);

  longint unsigned cycle = 0;
  bit              enabled;

  initial enabled = $test$plusargs("l1_trace");

  always @(posedge i_clk) begin
    if (enabled && i_rst_n && i_answer && i_entry && i_no_fill)
      $display(
          "L1T %0d %0d %s NOFILL vpn=%0h size=%0d",
          cycle,
          i_port,
          i_access == ACC_FETCH ? "I" : "D",
          i_result.vpn,
          i_result.size
      );
    cycle <= cycle + 1;
  end

endmodule

bind ist_core_port ist_tb_port_trace u_port_trace (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_port   (i_port_id),
    .i_answer (buf_answer),
    .i_entry  (head_entry),
    .i_no_fill(head_no_fill),
    .i_access (head_attr.access),
    .i_result (buf_head.entry)
);
