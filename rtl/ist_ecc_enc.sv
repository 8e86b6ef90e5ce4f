// SEC-DED encoder (extended Hamming)
module ist_ecc_enc #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = ist_pkg::ist_ecc_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0]  i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int HAM_W = CHECK_W - 1;

  logic [HAM_W-1:0] ham;

  ist_ecc_syn #(
      .DATA_W(DATA_W),
      .HAM_W (HAM_W)
  ) u_syn (
      .i_data(i_data),
      .o_ham (ham)
  );

  assign o_check = {^{i_data, ham}, ham};

endmodule
