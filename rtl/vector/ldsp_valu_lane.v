// One 16-bit lane of the vector ALU.
module ldsp_valu_lane (
    input  wire [ 5:0] lane_op_e1,
    input  wire [15:0] lane_a_e1,
    input  wire [15:0] lane_b_e1,
    input  wire [ 3:0] lane_shift_e1,
    input  wire        lane_select_e1,   // VSEL mask bit of this lane
    input  wire        lane_insert_e1,   // VINS names this lane
    input  wire [15:0] lane_scalar_e1,
    input  wire [15:0] lane_shuffle_e1,
    output reg  [15:0] lane_result_e1,
    output wire        lane_eq_e1,
    output wire        lane_lt_e1
);

  `include "ldsp_isa.vh"

  localparam [15:0] LANE_MAX = 16'h7fff;
  localparam [15:0] LANE_MIN = 16'h8000;

  // ADD AND SUBTRACT
  wire [16:0] sum_wide;
  wire [16:0] difference_wide;
  wire [15:0] sum_saturated;
  wire [15:0] difference_saturated;

  assign sum_wide = {lane_a_e1[15], lane_a_e1} + {lane_b_e1[15], lane_b_e1};
  assign difference_wide = {lane_a_e1[15], lane_a_e1} - {lane_b_e1[15], lane_b_e1};
  assign sum_saturated = (sum_wide[16] == sum_wide[15]) ? sum_wide[15:0]
                       : (sum_wide[16] ? LANE_MIN : LANE_MAX);
  assign difference_saturated = (difference_wide[16] == difference_wide[15]) ? difference_wide[15:0]
                              : (difference_wide[16] ? LANE_MIN : LANE_MAX);

  // COMPARE
  assign lane_eq_e1 = (lane_a_e1 == lane_b_e1);
  assign lane_lt_e1 = difference_wide[16];

  // RESULT SELECT
  always @(*) begin
    case (lane_op_e1)
      LDSP_VA_VADD:   lane_result_e1 = sum_wide[15:0];
      LDSP_VA_VSUB:   lane_result_e1 = difference_wide[15:0];
      LDSP_VA_VADDS:  lane_result_e1 = sum_saturated;
      LDSP_VA_VSUBS:  lane_result_e1 = difference_saturated;
      LDSP_VA_VSLL:   lane_result_e1 = lane_a_e1 << lane_shift_e1;
      LDSP_VA_VSRL:   lane_result_e1 = lane_a_e1 >> lane_shift_e1;
      LDSP_VA_VSRA:   lane_result_e1 = $signed(lane_a_e1) >>> lane_shift_e1;
      LDSP_VA_VAND:   lane_result_e1 = lane_a_e1 & lane_b_e1;
      LDSP_VA_VOR:    lane_result_e1 = lane_a_e1 | lane_b_e1;
      LDSP_VA_VXOR:   lane_result_e1 = lane_a_e1 ^ lane_b_e1;
      LDSP_VA_VMIN:   lane_result_e1 = difference_wide[16] ? lane_a_e1 : lane_b_e1;
      LDSP_VA_VMAX:   lane_result_e1 = difference_wide[16] ? lane_b_e1 : lane_a_e1;
      LDSP_VA_VSEL:   lane_result_e1 = lane_select_e1 ? lane_a_e1 : lane_b_e1;
      LDSP_VA_VSHUF:  lane_result_e1 = lane_shuffle_e1;
      LDSP_VA_VBCAST: lane_result_e1 = lane_scalar_e1;
      LDSP_VA_VINS:   lane_result_e1 = lane_insert_e1 ? lane_scalar_e1 : lane_a_e1;
      default:        lane_result_e1 = lane_a_e1;
    endcase
  end

endmodule
