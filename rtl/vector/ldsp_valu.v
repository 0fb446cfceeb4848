// Vector ALU slot: lane operations, compares, permutes and reductions over E1 and E2.
module ldsp_valu (
    input wire clk,
    input wire rst_n,

    // ISSUE
    input wire             dec_va_v_r,
    // Stop and slot bits are not needed past decode.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     31:0] dec_va_syl_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             iss_issue_r,
    input wire             ls_hold_e1,
    input wire             cm_squash,
    // Only ports 2 and 3 of the vector bus and port 5 of the scalar bus
    // belong to this slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [5*256-1:0] iss_vop_e1,
    input wire [ 6*32-1:0] iss_sop_e1,
    /* verilator lint_on UNUSEDSIGNAL */

    // RESULTS
    output wire         va_vres_we_e3,
    output wire [  3:0] va_vres_idx_e3,
    output wire [255:0] va_vres_data_e3,
    output wire         va_vres_we_c,
    output wire [  3:0] va_vres_idx_c,
    output wire [255:0] va_vres_data_c,
    output wire         va_sres_we_e3,
    output wire [  4:0] va_sres_idx_e3,
    output wire [ 31:0] va_sres_data_e3,
    output wire         va_sres_we_c,
    output wire [  4:0] va_sres_idx_c,
    output wire [ 31:0] va_sres_data_c,
    output wire         va_par_err_c,

    // PARITY INJECTION
    input wire       ij_par_fire,
    input wire [5:0] ij_index      // unit and stage
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer SYL_HELD_W = LDSP_SYL_OPC_HI + 1;

  // SCALAR RESULT SOURCES
  localparam [1:0] SSEL_DIRECT = 2'd0;  // compare mask or extracted lane
  localparam [1:0] SSEL_SUM = 2'd1;
  localparam [1:0] SSEL_MAX = 2'd2;
  localparam [1:0] SSEL_MIN = 2'd3;

  // CONTROL WORD FIELDS
  localparam integer CTL_VWE = 0;
  localparam integer CTL_SWE = 1;
  localparam integer CTL_SSEL_LO = 2;
  localparam integer CTL_VD_LO = 4;
  localparam integer CTL_RS_LO = CTL_VD_LO + LDSP_VREG_IDX_W;
  localparam integer CTL_W = CTL_RS_LO + LDSP_SREG_IDX_W;

  // PARITY INJECTION
  wire par_flip_e1;
  wire par_flip_e2;
  wire par_flip_e3;
  wire par_flip_c;
  wire va_e2_par;
  wire va_e3_par;
  wire va_c_par;

  assign par_flip_e1 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VA, LDSP_PAR_STAGE_E1};
  assign par_flip_e2 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VA, LDSP_PAR_STAGE_E2};
  assign par_flip_e3 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VA, LDSP_PAR_STAGE_E3};
  assign par_flip_c  = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VA, LDSP_PAR_STAGE_C};

  // E1 REGISTER
  wire                  va_v_e1;
  // Register numbers of va and vb are used by issue only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SYL_HELD_W-1:0] va_syl_e1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  va_perr_e1;

  ldsp_vslot_e1 u_e1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_v_r     (dec_va_v_r),
      .slot_syl_r   (dec_va_syl_r[SYL_HELD_W-1:0]),
      .iss_issue_r  (iss_issue_r),
      .ls_hold_e1   (ls_hold_e1),
      .cm_squash    (cm_squash),
      .slot_par_flip(par_flip_e1),
      .slot_v_e1    (va_v_e1),
      .slot_syl_e1  (va_syl_e1),
      .slot_perr_e1 (va_perr_e1)
  );

  // E1 DECODE
  wire [5:0] opcode_e1;
  wire [3:0] imm_lane_e1;
  reg        vector_write_e1;
  reg        scalar_write_e1;
  reg  [1:0] scalar_select_e1;

  assign opcode_e1   = va_syl_e1[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
  assign imm_lane_e1 = va_syl_e1[LDSP_VA_IMM_LO+:4];

  always @(*) begin
    vector_write_e1  = 1'b0;
    scalar_write_e1  = 1'b0;
    scalar_select_e1 = SSEL_DIRECT;
    case (opcode_e1)
      LDSP_VA_VADD, LDSP_VA_VSUB, LDSP_VA_VADDS, LDSP_VA_VSUBS, LDSP_VA_VSLL, LDSP_VA_VSRL,
      LDSP_VA_VSRA, LDSP_VA_VAND, LDSP_VA_VOR, LDSP_VA_VXOR, LDSP_VA_VMIN, LDSP_VA_VMAX,
      LDSP_VA_VSEL, LDSP_VA_VSHUF, LDSP_VA_VBCAST, LDSP_VA_VINS, LDSP_VA_VMOV:
      vector_write_e1 = 1'b1;
      LDSP_VA_VCMPEQ, LDSP_VA_VCMPLT, LDSP_VA_VCMPLE, LDSP_VA_VEXT: scalar_write_e1 = 1'b1;
      LDSP_VA_VRSUM: begin
        scalar_write_e1  = 1'b1;
        scalar_select_e1 = SSEL_SUM;
      end
      LDSP_VA_VRMAX: begin
        scalar_write_e1  = 1'b1;
        scalar_select_e1 = SSEL_MAX;
      end
      LDSP_VA_VRMIN: begin
        scalar_write_e1  = 1'b1;
        scalar_select_e1 = SSEL_MIN;
      end
      default: ;
    endcase
  end

  wire [CTL_W-1:0] ctl_e1;

  assign ctl_e1 = {
    va_syl_e1[LDSP_VA_RS_HI:LDSP_VA_RS_LO],
    va_syl_e1[LDSP_VA_VD_HI:LDSP_VA_VD_LO],
    scalar_select_e1,
    scalar_write_e1,
    vector_write_e1
  };

  // OPERANDS
  wire [  LDSP_VLEN-1:0] va_e1;
  wire [  LDSP_VLEN-1:0] vb_e1;
  wire [LDSP_LANE_W-1:0] rs_e1;  // scalar operand, low half

  assign va_e1 = iss_vop_e1[2*LDSP_VLEN+:LDSP_VLEN];
  assign vb_e1 = iss_vop_e1[3*LDSP_VLEN+:LDSP_VLEN];
  assign rs_e1 = iss_sop_e1[5*LDSP_XLEN+:LDSP_LANE_W];

  // PERMUTE AND REDUCTION TREE
  wire [LDSP_VLEN-1:0] shuffle_e1;
  wire [         15:0] extract_e1;
  wire [         71:0] group_sum_e1;
  wire [         63:0] group_max_e1;
  wire [         63:0] group_min_e1;

  ldsp_vperm u_vperm (
      .perm_va_e1     (va_e1),
      .perm_vb_e1     (vb_e1),
      .perm_lane_e1   (imm_lane_e1),
      .perm_shuffle_e1(shuffle_e1),
      .perm_extract_e1(extract_e1),
      .perm_sum_e1    (group_sum_e1),
      .perm_max_e1    (group_max_e1),
      .perm_min_e1    (group_min_e1)
  );

  // LANES
  wire [ LDSP_VLEN-1:0] vector_e1;
  wire [LDSP_LANES-1:0] lane_eq_e1;
  wire [LDSP_LANES-1:0] lane_lt_e1;

  genvar gl;
  generate
    for (gl = 0; gl < LDSP_LANES; gl = gl + 1) begin : g_lane
      ldsp_valu_lane u_lane (
          .lane_op_e1     (opcode_e1),
          .lane_a_e1      (va_e1[gl*LDSP_LANE_W+:LDSP_LANE_W]),
          .lane_b_e1      (vb_e1[gl*LDSP_LANE_W+:LDSP_LANE_W]),
          .lane_shift_e1  (imm_lane_e1),
          .lane_select_e1 (rs_e1[gl]),
          .lane_insert_e1 (imm_lane_e1 == gl),
          .lane_scalar_e1 (rs_e1),
          .lane_shuffle_e1(shuffle_e1[gl*LDSP_LANE_W+:LDSP_LANE_W]),
          .lane_result_e1 (vector_e1[gl*LDSP_LANE_W+:LDSP_LANE_W]),
          .lane_eq_e1     (lane_eq_e1[gl]),
          .lane_lt_e1     (lane_lt_e1[gl])
      );
    end
  endgenerate

  // DIRECT SCALAR RESULT
  reg [LDSP_XLEN-1:0] direct_e1;

  always @(*) begin
    case (opcode_e1)
      LDSP_VA_VCMPEQ: direct_e1 = {16'd0, lane_eq_e1};
      LDSP_VA_VCMPLT: direct_e1 = {16'd0, lane_lt_e1};
      LDSP_VA_VCMPLE: direct_e1 = {16'd0, lane_lt_e1 | lane_eq_e1};
      default:        direct_e1 = {{16{extract_e1[15]}}, extract_e1};
    endcase
  end

  // E2 REGISTER
  reg                  va_v_e2;
  reg  [    CTL_W-1:0] va_ctl_e2;
  reg                  va_e2_par_q;
  reg                  va_perr_e2;  // parity mismatch seen upstream
  reg  [LDSP_VLEN-1:0] va_vector_e2;
  reg  [LDSP_XLEN-1:0] va_direct_e2;
  reg  [         71:0] va_gsum_e2;
  reg  [         63:0] va_gmax_e2;
  reg  [         63:0] va_gmin_e2;
  wire                 advance_e1;

  assign advance_e1 = va_v_e1 && !ls_hold_e1 && !cm_squash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      va_v_e2     <= 1'b0;
      va_ctl_e2   <= {CTL_W{1'b0}};
      va_e2_par_q <= 1'b0;
      va_perr_e2  <= 1'b0;
    end else begin
      va_v_e2     <= advance_e1;
      va_ctl_e2   <= ctl_e1;
      va_e2_par_q <= ^{advance_e1, ctl_e1};
      va_perr_e2  <= !ls_hold_e1 && !cm_squash && va_perr_e1;
    end
  end

  always @(posedge clk) begin
    if (!ls_hold_e1) begin
      va_vector_e2 <= vector_e1;
      va_direct_e2 <= direct_e1;
      va_gsum_e2   <= group_sum_e1;
      va_gmax_e2   <= group_max_e1;
      va_gmin_e2   <= group_min_e1;
    end
  end

  assign va_e2_par = va_e2_par_q ^ par_flip_e2;

  // FINAL REDUCTION
  function [LDSP_LANE_W-1:0] larger;
    input [LDSP_LANE_W-1:0] first;
    input [LDSP_LANE_W-1:0] second;
    larger = ($signed(first) > $signed(second)) ? first : second;
  endfunction

  function [LDSP_LANE_W-1:0] smaller;
    input [LDSP_LANE_W-1:0] first;
    input [LDSP_LANE_W-1:0] second;
    smaller = ($signed(first) < $signed(second)) ? first : second;
  endfunction

  wire [           19:0] total_e2;
  wire [LDSP_LANE_W-1:0] max_low_e2;
  wire [LDSP_LANE_W-1:0] max_high_e2;
  wire [LDSP_LANE_W-1:0] max_e2;
  wire [LDSP_LANE_W-1:0] min_low_e2;
  wire [LDSP_LANE_W-1:0] min_high_e2;
  wire [LDSP_LANE_W-1:0] min_e2;
  reg  [  LDSP_XLEN-1:0] scalar_e2;

  assign total_e2 = {{2{va_gsum_e2[17]}}, va_gsum_e2[0+:18]} +
                    {{2{va_gsum_e2[35]}}, va_gsum_e2[18+:18]} +
                    {{2{va_gsum_e2[53]}}, va_gsum_e2[36+:18]} +
                    {{2{va_gsum_e2[71]}}, va_gsum_e2[54+:18]};

  assign max_low_e2 = larger(va_gmax_e2[0+:16], va_gmax_e2[16+:16]);
  assign max_high_e2 = larger(va_gmax_e2[32+:16], va_gmax_e2[48+:16]);
  assign max_e2 = larger(max_low_e2, max_high_e2);
  assign min_low_e2 = smaller(va_gmin_e2[0+:16], va_gmin_e2[16+:16]);
  assign min_high_e2 = smaller(va_gmin_e2[32+:16], va_gmin_e2[48+:16]);
  assign min_e2 = smaller(min_low_e2, min_high_e2);

  always @(*) begin
    case (va_ctl_e2[CTL_SSEL_LO+:2])
      SSEL_SUM: scalar_e2 = {{12{total_e2[19]}}, total_e2};
      SSEL_MAX: scalar_e2 = {{16{max_e2[15]}}, max_e2};
      SSEL_MIN: scalar_e2 = {{16{min_e2[15]}}, min_e2};
      default:  scalar_e2 = va_direct_e2;
    endcase
  end

  // E3 REGISTER
  reg                        va_vwe_e3;
  reg                        va_swe_e3;
  reg  [LDSP_VREG_IDX_W-1:0] va_vd_e3;
  reg  [LDSP_SREG_IDX_W-1:0] va_rs_e3;
  reg                        va_e3_par_q;
  reg                        va_perr_e3;
  reg  [      LDSP_VLEN-1:0] va_vector_e3;
  reg  [      LDSP_XLEN-1:0] va_scalar_e3;
  wire                       advance_e2;

  assign advance_e2 = va_v_e2 && !cm_squash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      va_vwe_e3   <= 1'b0;
      va_swe_e3   <= 1'b0;
      va_vd_e3    <= {LDSP_VREG_IDX_W{1'b0}};
      va_rs_e3    <= {LDSP_SREG_IDX_W{1'b0}};
      va_e3_par_q <= 1'b0;
      va_perr_e3  <= 1'b0;
    end else begin
      va_vwe_e3 <= advance_e2 && va_ctl_e2[CTL_VWE];
      va_swe_e3 <= advance_e2 && va_ctl_e2[CTL_SWE];
      va_vd_e3 <= va_ctl_e2[CTL_VD_LO+:LDSP_VREG_IDX_W];
      va_rs_e3 <= va_ctl_e2[CTL_RS_LO+:LDSP_SREG_IDX_W];
      va_e3_par_q <= ^{
        advance_e2 && va_ctl_e2[CTL_VWE],
        advance_e2 && va_ctl_e2[CTL_SWE],
        va_ctl_e2[CTL_VD_LO+:LDSP_VREG_IDX_W],
        va_ctl_e2[CTL_RS_LO+:LDSP_SREG_IDX_W]
      };
      va_perr_e3 <= !cm_squash && (va_perr_e2 || (^{va_v_e2, va_ctl_e2, va_e2_par}));
    end
  end

  always @(posedge clk) begin
    va_vector_e3 <= va_vector_e2;
    va_scalar_e3 <= scalar_e2;
  end

  assign va_e3_par = va_e3_par_q ^ par_flip_e3;

  // C REGISTER
  reg                       va_vwe_c;
  reg                       va_swe_c;
  reg [LDSP_VREG_IDX_W-1:0] va_vd_c;
  reg [LDSP_SREG_IDX_W-1:0] va_rs_c;
  reg                       va_c_par_q;
  reg                       va_perr_c;
  reg [      LDSP_VLEN-1:0] va_vector_c;
  reg [      LDSP_XLEN-1:0] va_scalar_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      va_vwe_c   <= 1'b0;
      va_swe_c   <= 1'b0;
      va_vd_c    <= {LDSP_VREG_IDX_W{1'b0}};
      va_rs_c    <= {LDSP_SREG_IDX_W{1'b0}};
      va_c_par_q <= 1'b0;
      va_perr_c  <= 1'b0;
    end else begin
      va_vwe_c <= va_vwe_e3 && !cm_squash;
      va_swe_c <= va_swe_e3 && !cm_squash;
      va_vd_c <= va_vd_e3;
      va_rs_c <= va_rs_e3;
      va_c_par_q <= ^{va_vwe_e3 && !cm_squash, va_swe_e3 && !cm_squash, va_vd_e3, va_rs_e3};
      va_perr_c  <= !cm_squash && (va_perr_e3 || (^{va_vwe_e3, va_swe_e3, va_vd_e3, va_rs_e3, va_e3_par}));
    end
  end

  always @(posedge clk) begin
    va_vector_c <= va_vector_e3;
    va_scalar_c <= va_scalar_e3;
  end

  assign va_c_par = va_c_par_q ^ par_flip_c;

  // OUTPUTS
  assign va_vres_we_e3   = va_vwe_e3;
  assign va_vres_idx_e3  = va_vd_e3;
  assign va_vres_data_e3 = va_vector_e3;
  assign va_vres_we_c    = va_vwe_c;
  assign va_vres_idx_c   = va_vd_c;
  assign va_vres_data_c  = va_vector_c;
  assign va_sres_we_e3   = va_swe_e3;
  assign va_sres_idx_e3  = va_rs_e3;
  assign va_sres_data_e3 = va_scalar_e3;
  assign va_sres_we_c    = va_swe_c;
  assign va_sres_idx_c   = va_rs_c;
  assign va_sres_data_c  = va_scalar_c;
  assign va_par_err_c    = va_perr_c || (^{va_vwe_c, va_swe_c, va_vd_c, va_rs_c, va_c_par});

endmodule
