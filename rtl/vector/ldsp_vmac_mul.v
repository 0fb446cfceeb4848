// Signed 16 x 16 multiplier split into byte partial products over E1 and E2.
module ldsp_vmac_mul (
    input  wire        clk,
    input  wire        mul_load_e1,  // E1 advances into E2
    input  wire [15:0] mul_x_e1,
    input  wire [15:0] mul_y_e1,
    output wire [31:0] mul_prod_e2
);

  // PARTIAL PRODUCTS
  // The low byte of y is unsigned, so it is widened with a zero before the
  // signed multiply.
  wire signed [24:0] part_low_e1;
  wire signed [23:0] part_high_e1;

  assign part_low_e1  = $signed(mul_x_e1) * $signed({1'b0, mul_y_e1[7:0]});
  assign part_high_e1 = $signed(mul_x_e1) * $signed(mul_y_e1[15:8]);

  // E2 REGISTERS
  reg [24:0] part_low_e2;
  reg [23:0] part_high_e2;

  always @(posedge clk) begin
    if (mul_load_e1) begin
      part_low_e2  <= part_low_e1;
      part_high_e2 <= part_high_e1;
    end
  end

  // PRODUCT
  assign mul_prod_e2 = {part_high_e2, 8'd0} + {{7{part_low_e2[24]}}, part_low_e2};

endmodule
