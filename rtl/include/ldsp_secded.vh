// Hsiao SECDED column table for the codec modules. Include inside a module
// that defines K (data bits) and R (check bits).

// Data columns in 8-bit fields, bit 0 first. Weight-3 values come in increasing
// order, then weight-5 values. Field K holds the poison pattern.
// The decoder includes this file and also holds an encoder that includes it, so
// after inlining Verilator sees one copy hiding the other. The copies are equal.
// verilator lint_off VARHIDDEN
function [8*(K+1)-1:0] ldsp_secded_columns;
  input integer check_width;
  integer value;
  integer weight;
  integer found;
  integer bit_index;
  integer pass;
  begin
    ldsp_secded_columns = {8 * (K + 1) {1'b0}};
    found = 0;
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (value = 1; value < (1 << check_width); value = value + 1) begin
        weight = 0;
        for (bit_index = 0; bit_index < check_width; bit_index = bit_index + 1) begin
          weight = weight + ((value >> bit_index) & 1);
        end
        if (weight == 3 + 2 * pass && found <= K) begin
          ldsp_secded_columns[8*found+:8] = value[7:0];
          found = found + 1;
        end
      end
    end
  end
endfunction
// verilator lint_on VARHIDDEN
