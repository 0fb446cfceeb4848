// Vector shuffle, lane extract and the first level of the reductions.
module ldsp_vperm (
    input  wire [255:0] perm_va_e1,
    input  wire [255:0] perm_vb_e1,
    input  wire [  3:0] perm_lane_e1,    // VEXT lane
    output reg  [255:0] perm_shuffle_e1,
    output wire [ 15:0] perm_extract_e1,
    output reg  [ 71:0] perm_sum_e1,     // four groups of four lanes, 18 bits each
    output reg  [ 63:0] perm_max_e1,
    output reg  [ 63:0] perm_min_e1
);

  `include "ldsp_params.vh"

  localparam integer GROUPS = 4;
  localparam integer GROUP_LANES = LDSP_LANES / GROUPS;
  localparam integer GROUP_SUM_W = LDSP_LANE_W + 2;

  // SHUFFLE
  always @(*) begin : shuffle
    integer lane;
    for (lane = 0; lane < LDSP_LANES; lane = lane + 1) begin
      perm_shuffle_e1[lane*LDSP_LANE_W+:LDSP_LANE_W] =
          perm_va_e1[perm_vb_e1[lane*LDSP_LANE_W+:4]*LDSP_LANE_W+:LDSP_LANE_W];
    end
  end

  // EXTRACT
  assign perm_extract_e1 = perm_va_e1[perm_lane_e1*LDSP_LANE_W+:LDSP_LANE_W];

  // GROUP REDUCTIONS
  reg [LDSP_LANE_W-1:0] value;
  reg [LDSP_LANE_W-1:0] group_max;
  reg [LDSP_LANE_W-1:0] group_min;
  reg [GROUP_SUM_W-1:0] group_sum;

  always @(*) begin : group_reduce
    integer group;
    integer member;
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum = {GROUP_SUM_W{1'b0}};
      group_max = perm_va_e1[group*GROUP_LANES*LDSP_LANE_W+:LDSP_LANE_W];
      group_min = group_max;
      for (member = 0; member < GROUP_LANES; member = member + 1) begin
        value = perm_va_e1[(group*GROUP_LANES+member)*LDSP_LANE_W+:LDSP_LANE_W];
        group_sum = group_sum + {{(GROUP_SUM_W - LDSP_LANE_W) {value[LDSP_LANE_W-1]}}, value};
        if ($signed(value) > $signed(group_max)) begin
          group_max = value;
        end
        if ($signed(value) < $signed(group_min)) begin
          group_min = value;
        end
      end
      perm_sum_e1[group*GROUP_SUM_W+:GROUP_SUM_W] = group_sum;
      perm_max_e1[group*LDSP_LANE_W+:LDSP_LANE_W] = group_max;
      perm_min_e1[group*LDSP_LANE_W+:LDSP_LANE_W] = group_min;
    end
  end

endmodule
