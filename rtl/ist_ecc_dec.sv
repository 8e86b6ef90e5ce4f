// SEC-DED decoder: corrects one bit, detects two
module ist_ecc_dec #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = ist_pkg::ist_ecc_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0]  i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [DATA_W-1:0]  o_data,
    output logic [CHECK_W-1:0] o_syndrome,
    output logic               o_corrected,
    output logic               o_uncorrectable
);

  localparam int HAM_W = CHECK_W - 1;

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

  localparam int LAST_POS = data_pos(DATA_W - 1);

  logic [HAM_W-1:0] ham;
  logic [HAM_W-1:0] syn;
  logic             overall;
  logic             pos_valid;

  ist_ecc_syn #(
      .DATA_W(DATA_W),
      .HAM_W (HAM_W)
  ) u_syn (
      .i_data(i_data),
      .o_ham (ham)
  );

  assign syn = ham ^ i_check[HAM_W-1:0];
  assign overall = ^{i_data, i_check};
  assign pos_valid = (32'(syn) <= LAST_POS) || ((syn & (syn - 1'b1)) == '0);

  // Flip the data bit named by the syndrome
  for (genvar d = 0; d < DATA_W; d++) begin : g_fix
    localparam int POS = data_pos(d);
    assign o_data[d] = i_data[d] ^ (overall && (32'(syn) == POS));
  end

  assign o_syndrome = {overall, syn};
  assign o_corrected = overall && pos_valid;
  assign o_uncorrectable = (!overall && (syn != '0)) || (overall && !pos_valid);

endmodule
