// Scrub and drop slots of a slice. An error that S3 reports takes a free slot, which
// writes the corrected word back, or clears it when the error was uncorrectable or the
// word is stuck. Any write to the word after its read cancels the slot.
module ist_slice_repair
  import ist_pkg::*;
  import ist_slice_pkg::*;
#(
    parameter int NUM_SETS = 256,
    parameter int IDX_W = $clog2(NUM_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Error that S3 reports
    input  logic                        i_err_valid,
    input  logic                        i_err_repair,
    input  logic            [WAY_W-1:0] i_err_way,
    input  logic            [IDX_W-1:0] i_err_set,
    input  logic                        i_err_corrected,
    input  logic                        i_err_stuck,
    input  ist_slice_word_t             i_err_word,
    input  logic                        i_err_fenced,
    output logic                        o_report,

    // Write in the current cycle
    input logic                       i_wr_valid,
    input logic [     1:0][IDX_W-1:0] i_wr_addr,
    input logic [WAYS-1:0]            i_wr_mask,

    // Repair write of the first valid slot
    output logic                        o_busy,
    output logic            [IDX_W-1:0] o_set,
    output logic            [WAY_W-1:0] o_way,
    output ist_slice_word_t             o_word
);

  localparam int REPAIR_SLOTS = 2;

  logic            [REPAIR_SLOTS-1:0] repair_valid_r;
  logic            [       WAY_W-1:0] repair_way_r   [REPAIR_SLOTS];
  logic            [       IDX_W-1:0] repair_set_r   [REPAIR_SLOTS];
  logic                               repair_drop_r  [REPAIR_SLOTS];
  ist_slice_word_t                    repair_word_r  [REPAIR_SLOTS];
  logic            [REPAIR_SLOTS-1:0] repair_cancel;
  logic                               repair_pick;
  logic                               repair_free;
  logic                               repair_slot;
  logic                               repair_dup;
  logic                               repair_push;
  logic                               report;

  // First valid slot
  always_comb begin
    repair_pick = 1'b0;
    for (int i = REPAIR_SLOTS - 1; i >= 0; i--) begin
      if (repair_valid_r[i]) repair_pick = i[0];
    end
  end

  // Free slot and duplicate
  always_comb begin
    repair_free = 1'b0;
    repair_slot = 1'b0;
    repair_dup  = 1'b0;
    for (int i = REPAIR_SLOTS - 1; i >= 0; i--) begin
      if (!repair_valid_r[i]) begin
        repair_free = 1'b1;
        repair_slot = i[0];
      end
      if (repair_valid_r[i] && (repair_way_r[i] == i_err_way) && (repair_set_r[i] == i_err_set)) begin
        repair_dup = 1'b1;
      end
    end
  end

  // Any write to the way after the read makes the queued word stale
  always_comb begin
    for (int i = 0; i < REPAIR_SLOTS; i++) begin
      repair_cancel[i] = i_wr_valid && i_wr_mask[repair_way_r[i]] &&
          (i_wr_addr[repair_way_r[i][WAY_W-1]] == repair_set_r[i]);
    end
  end

  // A fence read reports an error only when no probe has reported it already
  assign repair_push = i_err_valid && i_err_repair && repair_free && !repair_dup && !i_err_fenced;
  assign report = repair_push || (i_err_valid && !i_err_repair && !repair_dup);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_valid_r <= '0;
    end else begin
      repair_valid_r <= repair_valid_r & ~repair_cancel;
      if (repair_push) repair_valid_r[repair_slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (repair_push) begin
      repair_way_r[repair_slot] <= i_err_way;
      repair_set_r[repair_slot] <= i_err_set;
      repair_drop_r[repair_slot] <= !i_err_corrected || i_err_stuck;
      repair_word_r[repair_slot] <= i_err_word;
      repair_word_r[repair_slot].scrubbed <= 1'b1;
    end
  end

  // Outputs
  assign o_report = report;
  assign o_busy = repair_valid_r != '0;
  assign o_set = repair_set_r[repair_pick];
  assign o_way = repair_way_r[repair_pick];
  assign o_word = repair_drop_r[repair_pick] ? '0 : repair_word_r[repair_pick];

  // Checks
  a_no_repair_of_fenced_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) repair_push |-> !i_err_fenced);

endmodule
