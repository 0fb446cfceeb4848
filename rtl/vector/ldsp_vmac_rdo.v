// One read-out lane: arithmetic right shift, round half to even, saturate to int16.
module ldsp_vmac_rdo (
    input  wire [39:0] rdo_value_e3,
    input  wire [ 5:0] rdo_shift_e3,
    output reg  [15:0] rdo_lane_e3
);

  // SHIFT
  wire signed [39:0] value_signed;
  wire        [39:0] quotient;

  assign value_signed = rdo_value_e3;
  assign quotient     = value_signed >>> rdo_shift_e3;

  // GUARD AND STICKY
  // Shift 0 yields an all-zero mask, so the value passes exactly.
  wire [39:0] below_mask;
  wire        guard;
  wire        sticky;
  wire        round_up;
  wire [39:0] rounded;

  assign below_mask = (40'd1 << rdo_shift_e3) - 40'd1;
  assign guard      = |(rdo_value_e3 & below_mask & ~(below_mask >> 1));
  assign sticky     = |(rdo_value_e3 & (below_mask >> 1));
  assign round_up   = guard & (sticky | quotient[0]);
  assign rounded    = quotient + {39'd0, round_up};

  // SATURATE
  wire too_high;
  wire too_low;

  assign too_high = !rounded[39] && (rounded[38:15] != 24'd0);
  assign too_low  = rounded[39] && (rounded[38:15] != {24{1'b1}});

  always @(*) begin
    if (too_high) begin
      rdo_lane_e3 = 16'h7fff;
    end else if (too_low) begin
      rdo_lane_e3 = 16'h8000;
    end else begin
      rdo_lane_e3 = rounded[15:0];
    end
  end

endmodule
