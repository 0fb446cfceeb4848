// One accumulator lane: exact sum saturated to the 40-bit signed range.
module ldsp_vmac_acc (
    input  wire [32:0] acc_term_e3,    // product or complex pair
    input  wire [39:0] acc_addend_e3,  // old accumulator lane
    input  wire        acc_active_e3,  // lane takes a new value
    input  wire        acc_add_e3,     // add to the old value, else replace it
    input  wire        acc_sub_e3,     // subtract the term
    input  wire        acc_clear_e3,
    output reg  [39:0] acc_sum_e3
);

  localparam [39:0] ACC_MAX = {1'b0, {39{1'b1}}};
  localparam [39:0] ACC_MIN = {1'b1, {39{1'b0}}};

  // EXACT SUM
  wire [40:0] term_wide;
  wire [40:0] term_signed;
  wire [40:0] base;
  wire [40:0] sum_wide;

  assign term_wide   = {{8{acc_term_e3[32]}}, acc_term_e3};
  assign term_signed = acc_sub_e3 ? (41'd0 - term_wide) : term_wide;
  assign base        = acc_add_e3 ? {acc_addend_e3[39], acc_addend_e3} : 41'd0;
  assign sum_wide    = base + term_signed;

  // SATURATE AND SELECT
  always @(*) begin
    if (!acc_active_e3) begin
      acc_sum_e3 = acc_addend_e3;
    end else if (acc_clear_e3) begin
      acc_sum_e3 = 40'd0;
    end else if (sum_wide[40] != sum_wide[39]) begin
      acc_sum_e3 = sum_wide[40] ? ACC_MIN : ACC_MAX;
    end else begin
      acc_sum_e3 = sum_wide[39:0];
    end
  end

endmodule
