// Hsiao SECDED checker and single-bit corrector.
module ldsp_secded_dec #(
    parameter integer K = 32
) (
    input  [               K-1:0] data_i,
    input  [(K > 55 ? 8 : 7)-1:0] check_i,
    output [(K > 55 ? 8 : 7)-1:0] syn_o,
    output                        ce_o,
    output                        ue_o,
    output [               K-1:0] data_o,
    output [(K > 55 ? 8 : 7)-1:0] check_o
);

  `include "ldsp_secded.vh"

  localparam integer R = (K > 55) ? 8 : 7;  // weight-3 and weight-5 values of 7 bits cover 55 columns
  localparam [8*(K+1)-1:0] COLUMNS = ldsp_secded_columns(R);

  wire [R-1:0] check_calc;
  wire [K-1:0] data_flip;
  wire [R-1:0] check_flip;

  // SYNDROME
  ldsp_secded_enc #(
      .K(K)
  ) u_enc (
      .data_i  (data_i),
      .poison_i(1'b0),
      .check_o (check_calc)
  );

  assign syn_o = check_i ^ check_calc;

  // MATCH COLUMNS
  genvar j;
  generate
    for (j = 0; j < K; j = j + 1) begin : g_data
      assign data_flip[j] = (syn_o == COLUMNS[8*j+:R]);
    end
    for (j = 0; j < R; j = j + 1) begin : g_check
      assign check_flip[j] = (syn_o == (1 << j));
    end
  endgenerate

  assign ce_o    = |data_flip | |check_flip;
  assign ue_o    = |syn_o & ~ce_o;
  assign data_o  = data_i ^ data_flip;
  assign check_o = check_i ^ check_flip;

endmodule
