// Vector MAC slot: sixteen multipliers, accumulate and read-out over E1 to E3.
module ldsp_vmac (
    input wire clk,
    input wire rst_n,

    // ISSUE
    input wire             dec_vm_v_r,
    // Stop and slot bits are not needed past decode.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     31:0] dec_vm_syl_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             iss_issue_r,
    input wire             ls_hold_e1,
    input wire             cm_squash,
    input wire             cm_commit_c,
    // Only ports 0 (va) and 1 (vb) of the operand bus belong to this slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [5*256-1:0] iss_vop_e1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             iss_v_e3,
    input wire             iss_v_c,
    input wire [      2:0] iss_tag_e3,
    input wire [      2:0] iss_tag_c,

    // ACCUMULATOR READ PORT
    output wire [      1:0] vm_acc_raddr_e2,
    input  wire [16*40-1:0] acc_rdata,
    input  wire [     15:0] acc_rce,
    input  wire [     15:0] acc_rue,
    input  wire [ 16*7-1:0] acc_rsyn,

    // RESULTS
    output wire             vm_vrd_we_c,
    output wire [      3:0] vm_vrd_idx_c,
    output wire [    255:0] vm_vrd_data_c,
    output wire             vm_acc_we_c,     // already qualified by cm_commit_c
    output wire [      1:0] vm_acc_idx_c,
    output wire [16*40-1:0] vm_acc_data_c,
    output wire             vm_aerr_ce_c,
    output wire             vm_aerr_ue_c,
    output wire [      3:0] vm_aerr_lane_c,
    output wire [      6:0] vm_aerr_syn_c,
    output wire             vm_busy_e1,
    output wire             vm_par_err_c,

    // PARITY INJECTION
    input wire       ij_par_fire,
    input wire [5:0] ij_index      // unit and stage
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  // CONTROL WORD FIELDS
  localparam integer CTL_WR = 0;  // writes the accumulator
  localparam integer CTL_RD = 1;  // reads the accumulator
  localparam integer CTL_RDO = 2;  // read-out to a vector register
  localparam integer CTL_CPLX = 3;
  localparam integer CTL_IMAG = 4;  // complex result goes to the odd lanes
  localparam integer CTL_CONJ = 5;
  localparam integer CTL_ADD = 6;  // old value plus or minus the term
  localparam integer CTL_SUB = 7;
  localparam integer CTL_CLR = 8;
  localparam integer CTL_ACC_LO = 9;
  localparam integer CTL_VD_LO = CTL_ACC_LO + LDSP_ACC_IDX_W;
  localparam integer CTL_SHIFT_LO = CTL_VD_LO + LDSP_VREG_IDX_W;
  localparam integer CTL_W = CTL_SHIFT_LO + 6;

  localparam integer SYL_HELD_W = LDSP_SYL_OPC_HI + 1;
  localparam integer TERM_W = 2 * LDSP_LANE_W + 1;
  localparam integer CHK_W = LDSP_CHK40_W;


  // PARITY INJECTION
  wire par_flip_e1;
  wire par_flip_e2;
  wire par_flip_e3;
  wire par_flip_c;
  wire vm_e2_par;
  wire vm_e3_par;
  wire vm_c_par;

  assign par_flip_e1 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VM, LDSP_PAR_STAGE_E1};
  assign par_flip_e2 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VM, LDSP_PAR_STAGE_E2};
  assign par_flip_e3 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VM, LDSP_PAR_STAGE_E3};
  assign par_flip_c  = ij_par_fire && ij_index == {LDSP_PAR_UNIT_VM, LDSP_PAR_STAGE_C};

  // E1 REGISTER
  wire                  vm_v_e1;
  wire [SYL_HELD_W-1:0] vm_syl_e1;
  wire                  vm_perr_e1;

  ldsp_vslot_e1 u_e1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_v_r     (dec_vm_v_r),
      .slot_syl_r   (dec_vm_syl_r[SYL_HELD_W-1:0]),
      .iss_issue_r  (iss_issue_r),
      .ls_hold_e1   (ls_hold_e1),
      .cm_squash    (cm_squash),
      .slot_par_flip(par_flip_e1),
      .slot_v_e1    (vm_v_e1),
      .slot_syl_e1  (vm_syl_e1),
      .slot_perr_e1 (vm_perr_e1)
  );

  // E1 DECODE
  wire [5:0] opcode_e1;
  reg        write_e1;
  wire       read_e1;
  reg        readout_e1;
  wire       complex_e1;
  wire       imag_e1;
  reg        add_e1;
  reg        sub_e1;
  reg        clear_e1;

  assign opcode_e1 = vm_syl_e1[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];

  always @(*) begin
    write_e1   = 1'b0;
    add_e1     = 1'b0;
    sub_e1     = 1'b0;
    readout_e1 = 1'b0;
    clear_e1   = 1'b0;
    case (opcode_e1)
      LDSP_VM_VMUL, LDSP_VM_CMULR, LDSP_VM_CMULI: write_e1 = 1'b1;
      LDSP_VM_VMAC, LDSP_VM_CMACR, LDSP_VM_CMACI: begin
        write_e1 = 1'b1;
        add_e1   = 1'b1;
      end
      LDSP_VM_VMSU, LDSP_VM_CMSUR, LDSP_VM_CMSUI: begin
        write_e1 = 1'b1;
        add_e1   = 1'b1;
        sub_e1   = 1'b1;
      end
      LDSP_VM_VRD: readout_e1 = 1'b1;
      LDSP_VM_ACLR: begin
        write_e1 = 1'b1;
        clear_e1 = 1'b1;
      end
      default: ;
    endcase
  end

  // Complex multiplies read the accumulator too, because half of the lanes
  // keep their old value.
  assign complex_e1 = (opcode_e1 >= LDSP_VM_CMULR) && (opcode_e1 <= LDSP_VM_CMSUI);
  assign imag_e1    = (opcode_e1 >= LDSP_VM_CMULI) && (opcode_e1 <= LDSP_VM_CMSUI);
  assign read_e1    = add_e1 || complex_e1 || readout_e1;

  wire [CTL_W-1:0] ctl_e1;

  assign ctl_e1 = {
    vm_syl_e1[LDSP_VM_SHIFT_HI:LDSP_VM_SHIFT_LO],
    vm_syl_e1[LDSP_VM_VB_HI:LDSP_VM_VB_LO],
    vm_syl_e1[LDSP_VM_ACC_HI:LDSP_VM_ACC_LO],
    clear_e1,
    sub_e1,
    add_e1,
    vm_syl_e1[LDSP_VM_CONJ],
    imag_e1,
    complex_e1,
    readout_e1,
    read_e1,
    write_e1
  };

  assign vm_busy_e1 = vm_v_e1 && (opcode_e1 != LDSP_VM_NOP) && !ls_hold_e1 && !cm_squash;

  // OPERAND ROUTING
  // Imaginary-part operations swap the two lanes of every complex pair of vb,
  // so multiplier 2k forms ar*bi and multiplier 2k+1 forms ai*br.
  wire                              broadcast_e1;
  wire [                       3:0] bc_lane_e1;
  wire [LDSP_LANES*LDSP_LANE_W-1:0] va_e1;
  wire [LDSP_LANES*LDSP_LANE_W-1:0] vb_e1;
  reg  [LDSP_LANES*LDSP_LANE_W-1:0] vb_sel_e1;
  reg  [LDSP_LANES*LDSP_LANE_W-1:0] mul_y_e1;

  assign broadcast_e1 = vm_syl_e1[LDSP_VM_BC];
  assign bc_lane_e1   = vm_syl_e1[LDSP_VM_LANE_HI:LDSP_VM_LANE_LO];
  assign va_e1        = iss_vop_e1[0*LDSP_VLEN+:LDSP_VLEN];
  assign vb_e1        = iss_vop_e1[1*LDSP_VLEN+:LDSP_VLEN];

  always @(*) begin : route_operands
    integer lane;
    for (lane = 0; lane < LDSP_LANES; lane = lane + 1) begin
      if (!broadcast_e1) begin
        vb_sel_e1[lane*LDSP_LANE_W+:LDSP_LANE_W] = vb_e1[lane*LDSP_LANE_W+:LDSP_LANE_W];
      end else if (complex_e1) begin
        vb_sel_e1[lane*LDSP_LANE_W+:LDSP_LANE_W] =
            vb_e1[{bc_lane_e1[2:0], lane[0]}*LDSP_LANE_W+:LDSP_LANE_W];
      end else begin
        vb_sel_e1[lane*LDSP_LANE_W+:LDSP_LANE_W] = vb_e1[bc_lane_e1*LDSP_LANE_W+:LDSP_LANE_W];
      end
    end
    for (lane = 0; lane < LDSP_LANES; lane = lane + 1) begin
      mul_y_e1[lane*LDSP_LANE_W+:LDSP_LANE_W] =
          vb_sel_e1[(lane ^ {31'd0, imag_e1})*LDSP_LANE_W+:LDSP_LANE_W];
    end
  end

  // MULTIPLIERS
  wire [LDSP_LANES*32-1:0] product_e2;

  genvar gl;
  generate
    for (gl = 0; gl < LDSP_LANES; gl = gl + 1) begin : g_mul
      ldsp_vmac_mul u_mul (
          .clk        (clk),
          .mul_load_e1(!ls_hold_e1),
          .mul_x_e1   (va_e1[gl*LDSP_LANE_W+:LDSP_LANE_W]),
          .mul_y_e1   (mul_y_e1[gl*LDSP_LANE_W+:LDSP_LANE_W]),
          .mul_prod_e2(product_e2[gl*32+:32])
      );
    end
  endgenerate

  // E2 REGISTER
  reg             vm_v_e2;
  reg [CTL_W-1:0] vm_ctl_e2;
  reg             vm_e2_par_q;
  reg             vm_perr_e2;  // parity mismatch seen upstream

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vm_v_e2     <= 1'b0;
      vm_ctl_e2   <= {CTL_W{1'b0}};
      vm_e2_par_q <= 1'b0;
      vm_perr_e2  <= 1'b0;
    end else begin
      vm_v_e2     <= vm_v_e1 && !ls_hold_e1 && !cm_squash;
      vm_ctl_e2   <= ctl_e1;
      vm_e2_par_q <= ^{vm_v_e1 && !ls_hold_e1 && !cm_squash, ctl_e1};
      vm_perr_e2  <= !ls_hold_e1 && !cm_squash && vm_perr_e1;
    end
  end

  assign vm_e2_par = vm_e2_par_q ^ par_flip_e2;

  // COMPLEX PAIRING
  // Real parts subtract ai*bi unless vb is conjugated. Imaginary parts add
  // ar*bi to ai*br, or subtract it for the conjugate.
  wire                         complex_e2;
  wire                         imag_e2;
  wire                         pair_sub_e2;
  reg  [LDSP_LANES*TERM_W-1:0] term_e2;
  reg  [           TERM_W-1:0] product_even;
  reg  [           TERM_W-1:0] product_odd;
  reg  [           TERM_W-1:0] pair_first;
  reg  [           TERM_W-1:0] pair_second;
  reg  [           TERM_W-1:0] pair_result;

  assign complex_e2  = vm_ctl_e2[CTL_CPLX];
  assign imag_e2     = vm_ctl_e2[CTL_IMAG];
  assign pair_sub_e2 = imag_e2 ? vm_ctl_e2[CTL_CONJ] : !vm_ctl_e2[CTL_CONJ];

  always @(*) begin : pair_terms
    integer pair;
    for (pair = 0; pair < LDSP_LANES / 2; pair = pair + 1) begin
      product_even = {product_e2[(2*pair)*32+31], product_e2[(2*pair)*32+:32]};
      product_odd = {product_e2[(2*pair+1)*32+31], product_e2[(2*pair+1)*32+:32]};
      pair_first = imag_e2 ? product_odd : product_even;
      pair_second = imag_e2 ? product_even : product_odd;
      pair_result = pair_sub_e2 ? pair_first - pair_second : pair_first + pair_second;
      term_e2[(2*pair)*TERM_W+:TERM_W] = complex_e2 ? pair_result : product_even;
      term_e2[(2*pair+1)*TERM_W+:TERM_W] = complex_e2 ? pair_result : product_odd;
    end
  end

  // ACCUMULATOR PRODUCERS
  // The youngest older writer of the accumulator is either in E3, whose value
  // reaches C next cycle, or in C, whose value is committed this cycle.
  wire [LDSP_ACC_IDX_W-1:0] acc_idx_e2;
  wire [LDSP_ACC_IDX_W-1:0] acc_idx_e3;
  wire                      producer_e3_e2;
  wire                      producer_c_e2;
  wire                      from_file_e2;

  reg                       vm_v_e3;
  reg  [         CTL_W-1:0] vm_ctl_e3;
  reg                       vm_v_c;
  reg                       vm_awr_c;
  reg  [LDSP_ACC_IDX_W-1:0] vm_acc_idx_q;
  reg  [ LDSP_LANES*40-1:0] vm_acc_res_c;

  assign acc_idx_e2 = vm_ctl_e2[CTL_ACC_LO+:LDSP_ACC_IDX_W];
  assign acc_idx_e3 = vm_ctl_e3[CTL_ACC_LO+:LDSP_ACC_IDX_W];
  assign producer_e3_e2 = iss_v_e3 && vm_v_e3 && vm_ctl_e3[CTL_WR] && (acc_idx_e3 == acc_idx_e2);
  assign producer_c_e2 = iss_v_c && vm_v_c && vm_awr_c && (vm_acc_idx_q == acc_idx_e2);
  assign from_file_e2 = vm_ctl_e2[CTL_RD] && !producer_e3_e2 && !producer_c_e2;
  assign vm_acc_raddr_e2 = acc_idx_e2;

  // LANE USE
  // A lane that the operation replaces does not use its old value, so its
  // check result is ignored.
  reg [LDSP_LANES-1:0] active_e2;
  reg [LDSP_LANES-1:0] used_e2;

  always @(*) begin : lane_use
    integer lane;
    for (lane = 0; lane < LDSP_LANES; lane = lane + 1) begin
      active_e2[lane] = vm_ctl_e2[CTL_WR] && (!complex_e2 || (lane[0] == imag_e2));
      used_e2[lane]   = from_file_e2 && (!active_e2[lane] || vm_ctl_e2[CTL_ADD]);
    end
  end

  // READ ERROR SELECT
  // The lowest uncorrectable lane is reported ahead of any correctable one.
  wire [LDSP_LANES-1:0] lane_ce_e2;
  wire [LDSP_LANES-1:0] lane_ue_e2;
  reg  [           3:0] err_lane_e2;
  reg                   ue_found;
  reg                   ce_found;
  reg  [           3:0] ce_lane;

  assign lane_ce_e2 = acc_rce & used_e2;
  assign lane_ue_e2 = acc_rue & used_e2;

  always @(*) begin : error_select
    integer lane;
    ue_found    = 1'b0;
    ce_found    = 1'b0;
    err_lane_e2 = 4'd0;
    ce_lane     = 4'd0;
    for (lane = LDSP_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (lane_ue_e2[lane]) begin
        ue_found    = 1'b1;
        err_lane_e2 = lane[3:0];
      end
      if (lane_ce_e2[lane]) begin
        ce_found = 1'b1;
        ce_lane  = lane[3:0];
      end
    end
    if (!ue_found) begin
      err_lane_e2 = ce_lane;
    end
  end

  // E3 REGISTER
  reg                          vm_e3_par_q;
  reg                          vm_perr_e3;
  reg                          vm_fwd_e3;  // producer was in E3 when this was in E2
  reg  [                  2:0] vm_fwd_tag_e3;
  reg  [    LDSP_LANES*40-1:0] vm_aop_e3;
  reg  [LDSP_LANES*TERM_W-1:0] vm_term_e3;
  reg  [       LDSP_LANES-1:0] vm_active_e3;
  reg                          vm_ace_e3;
  reg                          vm_aue_e3;
  reg  [                  3:0] vm_alane_e3;
  reg  [            CHK_W-1:0] vm_asyn_e3;
  wire                         advance_e2;

  assign advance_e2 = vm_v_e2 && !cm_squash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vm_v_e3       <= 1'b0;
      vm_ctl_e3     <= {CTL_W{1'b0}};
      vm_fwd_e3     <= 1'b0;
      vm_fwd_tag_e3 <= 3'd0;
      vm_e3_par_q   <= 1'b0;
      vm_perr_e3    <= 1'b0;
      vm_ace_e3     <= 1'b0;
      vm_aue_e3     <= 1'b0;
      vm_alane_e3   <= 4'd0;
      vm_asyn_e3    <= {CHK_W{1'b0}};
    end else begin
      vm_v_e3       <= advance_e2;
      vm_ctl_e3     <= vm_ctl_e2;
      vm_fwd_e3     <= producer_e3_e2;
      vm_fwd_tag_e3 <= iss_tag_e3;
      vm_e3_par_q   <= ^{advance_e2, vm_ctl_e2, producer_e3_e2, iss_tag_e3};
      vm_perr_e3    <= !cm_squash && (vm_perr_e2 || (^{vm_v_e2, vm_ctl_e2, vm_e2_par}));
      vm_ace_e3     <= advance_e2 && ce_found && !ue_found;
      vm_aue_e3     <= advance_e2 && ue_found;
      vm_alane_e3   <= err_lane_e2;
      vm_asyn_e3    <= acc_rsyn[err_lane_e2*CHK_W+:CHK_W];
    end
  end

  always @(posedge clk) begin
    vm_aop_e3    <= (producer_c_e2 && !producer_e3_e2) ? vm_acc_res_c : acc_rdata;
    vm_term_e3   <= term_e2;
    vm_active_e3 <= active_e2;
  end

  assign vm_e3_par = vm_e3_par_q ^ par_flip_e3;

  // E3 ADDEND
  wire                     forward_c_e3;
  wire [LDSP_LANES*40-1:0] addend_e3;

  assign forward_c_e3 = vm_fwd_e3 && iss_v_c && vm_v_c && vm_awr_c && (iss_tag_c == vm_fwd_tag_e3);
  assign addend_e3 = forward_c_e3 ? vm_acc_res_c : vm_aop_e3;

  // ACCUMULATE AND READ-OUT
  wire [LDSP_LANES*40-1:0] sum_e3;
  wire [    LDSP_VLEN-1:0] readout_e3;

  generate
    for (gl = 0; gl < LDSP_LANES; gl = gl + 1) begin : g_lane
      ldsp_vmac_acc u_acc (
          .acc_term_e3  (vm_term_e3[gl*TERM_W+:TERM_W]),
          .acc_addend_e3(addend_e3[gl*40+:40]),
          .acc_active_e3(vm_active_e3[gl]),
          .acc_add_e3   (vm_ctl_e3[CTL_ADD]),
          .acc_sub_e3   (vm_ctl_e3[CTL_SUB]),
          .acc_clear_e3 (vm_ctl_e3[CTL_CLR]),
          .acc_sum_e3   (sum_e3[gl*40+:40])
      );

      ldsp_vmac_rdo u_rdo (
          .rdo_value_e3(addend_e3[gl*40+:40]),
          .rdo_shift_e3(vm_ctl_e3[CTL_SHIFT_LO+:6]),
          .rdo_lane_e3 (readout_e3[gl*LDSP_LANE_W+:LDSP_LANE_W])
      );
    end
  endgenerate

  // C REGISTER
  reg                        vm_vrd_we_q;
  reg  [LDSP_VREG_IDX_W-1:0] vm_vrd_idx_q;
  reg  [      LDSP_VLEN-1:0] vm_vrd_data_q;
  reg                        vm_c_par_q;
  reg                        vm_perr_c;
  reg                        vm_ace_c;
  reg                        vm_aue_c;
  reg  [                3:0] vm_alane_c;
  reg  [          CHK_W-1:0] vm_asyn_c;
  wire                       advance_e3;

  assign advance_e3 = vm_v_e3 && !cm_squash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vm_v_c       <= 1'b0;
      vm_awr_c     <= 1'b0;
      vm_acc_idx_q <= {LDSP_ACC_IDX_W{1'b0}};
      vm_vrd_we_q  <= 1'b0;
      vm_vrd_idx_q <= {LDSP_VREG_IDX_W{1'b0}};
      vm_c_par_q   <= 1'b0;
      vm_perr_c    <= 1'b0;
      vm_ace_c     <= 1'b0;
      vm_aue_c     <= 1'b0;
      vm_alane_c   <= 4'd0;
      vm_asyn_c    <= {CHK_W{1'b0}};
    end else begin
      vm_v_c <= advance_e3;
      vm_awr_c <= advance_e3 && vm_ctl_e3[CTL_WR];
      vm_acc_idx_q <= acc_idx_e3;
      vm_vrd_we_q <= advance_e3 && vm_ctl_e3[CTL_RDO];
      vm_vrd_idx_q <= vm_ctl_e3[CTL_VD_LO+:LDSP_VREG_IDX_W];
      vm_c_par_q <= ^{
        advance_e3,
        advance_e3 && vm_ctl_e3[CTL_WR],
        acc_idx_e3,
        advance_e3 && vm_ctl_e3[CTL_RDO],
        vm_ctl_e3[CTL_VD_LO+:LDSP_VREG_IDX_W]
      };
      vm_perr_c <= !cm_squash &&
                   (vm_perr_e3 || (^{vm_v_e3, vm_ctl_e3, vm_fwd_e3, vm_fwd_tag_e3, vm_e3_par}));
      vm_ace_c <= advance_e3 && vm_ace_e3;
      vm_aue_c <= advance_e3 && vm_aue_e3;
      vm_alane_c <= vm_alane_e3;
      vm_asyn_c <= vm_asyn_e3;
    end
  end

  always @(posedge clk) begin
    vm_acc_res_c  <= sum_e3;
    vm_vrd_data_q <= readout_e3;
  end

  assign vm_c_par = vm_c_par_q ^ par_flip_c;

  // OUTPUTS
  assign vm_vrd_we_c = vm_vrd_we_q;
  assign vm_vrd_idx_c = vm_vrd_idx_q;
  assign vm_vrd_data_c = vm_vrd_data_q;
  assign vm_acc_we_c = vm_awr_c && cm_commit_c;
  assign vm_acc_idx_c = vm_acc_idx_q;
  assign vm_acc_data_c = vm_acc_res_c;
  assign vm_aerr_ce_c = vm_ace_c;
  assign vm_aerr_ue_c = vm_aue_c;
  assign vm_aerr_lane_c = vm_alane_c;
  assign vm_aerr_syn_c = vm_asyn_c;
  assign vm_par_err_c   = vm_perr_c ||
                          (^{vm_v_c, vm_awr_c, vm_acc_idx_q, vm_vrd_we_q, vm_vrd_idx_q, vm_c_par});

endmodule
