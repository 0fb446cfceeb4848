// Hsiao SECDED check-bit generator with optional poison.
module ldsp_secded_enc #(
    parameter integer K = 32
) (
    input  [               K-1:0] data_i,
    input                         poison_i,
    output [(K > 55 ? 8 : 7)-1:0] check_o
);

  `include "ldsp_secded.vh"

  localparam integer R = (K > 55) ? 8 : 7;  // weight-3 and weight-5 values of 7 bits cover 55 columns
  localparam [8*(K+1)-1:0] COLUMNS = ldsp_secded_columns(R);
  localparam [7:0] POISON = COLUMNS[8*K+:8];

  // DATA BITS FEEDING CHECK BIT i
  function [K-1:0] row_mask;
    input integer check_index;
    integer data_index;
    begin
      for (data_index = 0; data_index < K; data_index = data_index + 1) begin
        row_mask[data_index] = COLUMNS[8*data_index+check_index];
      end
    end
  endfunction

  genvar i;
  generate
    for (i = 0; i < R; i = i + 1) begin : g_check
      localparam [K-1:0] MASK = row_mask(i);
      assign check_o[i] = ^(data_i & MASK) ^ (poison_i & POISON[i]);
    end
  endgenerate

endmodule
