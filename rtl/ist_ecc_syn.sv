// Hamming parity bits of a data word
module ist_ecc_syn #(
    parameter int DATA_W = 64,
    parameter int HAM_W = 7
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [HAM_W-1:0]  o_ham
);

  // Data bit i sits at the i-th codeword position that is not a power of two
  function automatic int data_pos(input int i);
    int pos;
    int seen;
    pos = 0;
    seen = -1;
    while (seen < i) begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end
    return pos;
  endfunction

  logic [DATA_W-1:0] covered_by[HAM_W];

  for (genvar d = 0; d < DATA_W; d++) begin : g_bit
    localparam int POS = data_pos(d);
    for (genvar j = 0; j < HAM_W; j++) begin : g_check
      assign covered_by[j][d] = POS[j];
    end
  end

  always_comb begin
    for (int j = 0; j < HAM_W; j++) o_ham[j] = ^(i_data & covered_by[j]);
  end

endmodule
