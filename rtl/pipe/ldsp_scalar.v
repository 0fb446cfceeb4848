// Scalar and branch slot with its result and control pipe from R to C.
module ldsp_scalar (
    input wire clk,
    input wire rst_n,

    // R stage
    input wire         dec_v_r,
    input wire         dec_sb_v_r,
    input wire [ 31:0] dec_sb_syl_r,
    input wire [ 14:0] dec_pc_r,
    input wire [  2:0] dec_len_r,
    input wire [ 14:0] dec_target_r,      // branch target or loop end, from D
    input wire [ 14:0] dec_seq_pc_r,      // fall-through PC, from D
    input wire [  9:0] dec_target_row_r,
    input wire [  9:0] dec_seq_row_r,
    input wire         iss_sb_ready_r,
    // Only the SB operands (ports 0 and 1) of the shared operand buses are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [191:0] iss_sop_r,
    input wire         iss_issue_r,

    // E1 stage
    input  wire [191:0] iss_sop_e1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         ls_hold_e1,
    input  wire [ 31:0] cm_creg_rdata,
    output wire [  4:0] sc_creg_ridx_e1,
    input  wire         cm_squash,

    // Fetch redirect and loop setup
    output wire        sc_redirect_r,
    output wire [14:0] sc_target_r,
    output wire [ 9:0] sc_target_row_r,  // even-bank row of the two-line read
    output wire        sc_taken_r,       // the bundle in R takes a transfer
    output wire        sc_loop_r,        // the bundle in R sets up a loop
    output wire        sc_loop_set_r,
    output wire        sc_loop_lvl_r,
    output wire [14:0] sc_loop_ls_r,
    output wire [14:0] sc_loop_le_r,
    output wire [31:0] sc_loop_cnt_r,

    // Result pipe
    output wire        sc_res_we_e2,
    output wire [ 4:0] sc_res_idx_e2,
    output wire [31:0] sc_res_data_e2,
    output wire        sc_res_we_e3,
    output wire [ 4:0] sc_res_idx_e3,
    output wire [31:0] sc_res_data_e3,
    output wire        sc_res_we_c,
    output wire [ 4:0] sc_res_idx_c,
    output wire [31:0] sc_res_data_c,

    // Control at C
    output wire        sc_mtc_c,
    output wire        sc_mfc_c,
    output wire [ 4:0] sc_mtc_idx_c,
    output wire [31:0] sc_mtc_data_c,
    output wire        sc_trap_c,
    output wire        sc_rft_c,
    output wire        sc_halt_c,
    output wire        sc_loop_set_c,
    output wire        sc_loop_lvl_c,
    output wire [14:0] sc_loop_ls_c,
    output wire [14:0] sc_loop_le_c,
    output wire [31:0] sc_loop_cnt_c,
    output wire        sc_taken_c,
    output wire [14:0] sc_target_c,
    output wire        sc_par_err_c,

    // SLOT OCCUPANCY
    output wire sc_slot_v_e1,
    output wire sc_slot_v_e2,
    output wire sc_slot_v_e3,
    output wire sc_slot_v_c,

    // PARITY INJECTION
    input wire       ij_par_fire,
    input wire [5:0] ij_index      // unit and stage
);

  // The shared includes define more names than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PcW = LDSP_PC_W;
  localparam integer XLen = LDSP_XLEN;
  localparam integer RegW = LDSP_SREG_IDX_W;

  // OPCODE CLASSES
  function automatic is_loop_op(input [5:0] opcode);
    is_loop_op = (opcode == LDSP_SB_LOOP) || (opcode == LDSP_SB_LOOPI);
  endfunction

  function automatic is_link_op(input [5:0] opcode);
    is_link_op = (opcode == LDSP_SB_CALL) || (opcode == LDSP_SB_CALLR);
  endfunction

  function automatic writes_rd(input [5:0] opcode);
    case (opcode)
      LDSP_SB_ADD, LDSP_SB_SUB, LDSP_SB_AND, LDSP_SB_OR, LDSP_SB_XOR, LDSP_SB_SLL, LDSP_SB_SRL,
      LDSP_SB_SRA, LDSP_SB_SLT, LDSP_SB_SLTU, LDSP_SB_MUL, LDSP_SB_MIN, LDSP_SB_MAX,
      LDSP_SB_ADDI, LDSP_SB_ANDI, LDSP_SB_ORI, LDSP_SB_XORI, LDSP_SB_SLLI, LDSP_SB_SRLI,
      LDSP_SB_SRAI, LDSP_SB_SLTI, LDSP_SB_SLTIU, LDSP_SB_MOVI, LDSP_SB_MOVHI, LDSP_SB_MFC:
      writes_rd = 1'b1;
      default: writes_rd = 1'b0;
    endcase
  endfunction

  function automatic writes_reg(input [5:0] opcode);
    writes_reg = writes_rd(opcode) || is_link_op(opcode);
  endfunction

  function automatic [RegW-1:0] dest_of(input [5:0] opcode, input [RegW-1:0] rd);
    dest_of = is_link_op(opcode) ? LDSP_LINK_REG : rd;
  endfunction

  // R STAGE TRANSFER RESOLUTION
  // D has already formed every PC-relative target, so after the compare only
  // a select between registered PCs reaches the program TCM address. JR and
  // CALLR are the only targets taken from the forward network.
  wire [5:0] opcode_r = dec_sb_syl_r[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
  wire [XLen-1:0] rs1_r = iss_sop_r[XLen-1:0];
  wire [XLen-1:0] rs2_r = iss_sop_r[2*XLen-1:XLen];

  wire equal_r = (rs1_r == rs2_r);
  wire less_r = ($signed(rs1_r) < $signed(rs2_r));
  wire less_unsigned_r = (rs1_r < rs2_r);

  wire [XLen-1:0] loop_count_r = (opcode_r == LDSP_SB_LOOPI) ?
      {{(XLen - 9) {1'b0}}, dec_sb_syl_r[LDSP_SB_LCNT_HI:LDSP_SB_LCNT_LO]} : rs1_r;

  // LOOP COUNT AND TARGET SELECT
  // Both zero tests run beside the opcode decode, and the target is a two-level
  // select between registered PCs, so the opcode reaches the TCM address
  // through two muxes only.
  wire loopi_r = (opcode_r == LDSP_SB_LOOPI);
  wire imm_zero_r = (dec_sb_syl_r[LDSP_SB_LCNT_HI:LDSP_SB_LCNT_LO] == 0);
  wire rs1_zero_r = (rs1_r == {XLen{1'b0}});
  wire loop_skip_r = loopi_r ? imm_zero_r : rs1_zero_r;

  wire reg_target_r = (opcode_r == LDSP_SB_JR) || (opcode_r == LDSP_SB_CALLR);
  wire loop_fall_r = is_loop_op(opcode_r) && !loop_skip_r;

  // Both even-bank rows of a register target are formed beside the forward,
  // so only the line parity picks between them.
  wire [9:0] reg_row_r = rs1_r[PcW-1:5];
  wire [9:0] reg_row_next_r = rs1_r[PcW-1:5] + 10'd1;
  wire [9:0] reg_target_row_r = rs1_r[4] ? reg_row_next_r : reg_row_r;

  wire [PcW-1:0] pc_target_r = loop_fall_r ? dec_seq_pc_r : dec_target_r;
  wire [9:0] pc_target_row_r = loop_fall_r ? dec_seq_row_r : dec_target_row_r;
  wire [PcW-1:0] target_r = reg_target_r ? {rs1_r[PcW-1:2], 2'b00} : pc_target_r;
  wire [9:0] target_row_r = reg_target_r ? reg_target_row_r : pc_target_row_r;

  reg taken_r;

  always @(*) begin
    case (opcode_r)
      LDSP_SB_BEQ: taken_r = equal_r;
      LDSP_SB_BNE: taken_r = !equal_r;
      LDSP_SB_BLT: taken_r = less_r;
      LDSP_SB_BGE: taken_r = !less_r;
      LDSP_SB_BLTU: taken_r = less_unsigned_r;
      LDSP_SB_BGEU: taken_r = !less_unsigned_r;
      LDSP_SB_J, LDSP_SB_CALL, LDSP_SB_JR, LDSP_SB_CALLR, LDSP_SB_LOOP, LDSP_SB_LOOPI:
      taken_r = 1'b1;
      default: taken_r = 1'b0;
    endcase
  end

  wire issue_sb_r = iss_issue_r && dec_sb_v_r;
  wire transfer_r = dec_v_r && dec_sb_v_r && taken_r;

  // EARLY REDIRECT
  // The redirect leaves as soon as the branch slot's operands are ready and
  // does not wait for issue, so neither the E1 hold nor another slot's stall
  // reaches the program TCM address. The flag belongs to the bundle in R. It
  // marks a bundle whose redirect has gone, so the bundle never sends a
  // second one, and it clears whenever R takes a new bundle or a bubble.
  // The squash is left out of the redirect to keep it off the TCM address.
  // Every user of the redirect gives the squash priority instead.
  reg  sc_sent_q;
  wire keep_r = dec_v_r && !iss_issue_r && !cm_squash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sc_sent_q <= 1'b0;
    else sc_sent_q <= keep_r && (sc_sent_q || sc_redirect_r);
  end

  assign sc_redirect_r   = transfer_r && iss_sb_ready_r && !sc_sent_q;
  assign sc_target_r     = target_r;
  assign sc_target_row_r = target_row_r;
  assign sc_taken_r      = transfer_r;
  assign sc_loop_r       = dec_sb_v_r && is_loop_op(opcode_r);
  assign sc_loop_set_r   = sc_redirect_r && is_loop_op(opcode_r);
  assign sc_loop_lvl_r   = dec_sb_syl_r[LDSP_SB_LVL];
  assign sc_loop_ls_r    = dec_seq_pc_r;
  assign sc_loop_le_r    = dec_target_r;
  assign sc_loop_cnt_r   = loop_count_r;

  // STAGE CONTROL WORD
  // Every stage carries the syllable, PC, length and resolved transfer with
  // one even parity bit over them and the slot valid bit. The bit is made at
  // the R to E1 load and follows each change of the valid bit, so an upset
  // anywhere between E1 and C, bubbles included, shows up at C.
  localparam integer TargetLo = 0;
  localparam integer TakenBit = TargetLo + PcW;
  localparam integer LenLo = TakenBit + 1;
  localparam integer PcLo = LenLo + 3;
  localparam integer SylLo = PcLo + PcW;
  localparam integer CtlW = SylLo + LDSP_SYL_W;

  // PARITY INJECTION
  wire            par_flip_e1 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_SB, LDSP_PAR_STAGE_E1};
  wire            par_flip_e2 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_SB, LDSP_PAR_STAGE_E2};
  wire            par_flip_e3 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_SB, LDSP_PAR_STAGE_E3};
  wire            par_flip_c = ij_par_fire && ij_index == {LDSP_PAR_UNIT_SB, LDSP_PAR_STAGE_C};

  wire [CtlW-1:0] ctl_r = {dec_sb_syl_r, dec_pc_r, dec_len_r, taken_r, target_r};

  reg             v_e1;
  reg  [CtlW-1:0] ctl_e1;
  reg  [XLen-1:0] count_e1;  // loop count captured in R
  reg             sc_e1_par_q;
  wire            sc_e1_par = sc_e1_par_q ^ par_flip_e1;

  reg             v_e2;
  reg  [CtlW-1:0] ctl_e2;
  reg  [XLen-1:0] data_e2;
  reg  [XLen-1:0] mul_low_e2;  // rs1[15:0] * rs2
  reg  [    15:0] mul_high_e2;  // rs1[31:16] * rs2[15:0], low half
  reg             sc_e2_par_q;

  reg             v_e3;
  reg  [CtlW-1:0] ctl_e3;
  reg  [XLen-1:0] data_e3;
  reg             sc_e3_par_q;

  reg             v_c;
  reg  [CtlW-1:0] ctl_c;
  reg  [XLen-1:0] data_c;
  reg             sc_c_par_q;

  // R TO E1
  wire            v_e1_next = cm_squash ? 1'b0 : (ls_hold_e1 ? v_e1 : issue_sb_r);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_e1        <= 1'b0;
      ctl_e1      <= {CtlW{1'b0}};
      sc_e1_par_q <= 1'b0;
    end else begin
      v_e1 <= v_e1_next;
      if (!ls_hold_e1) begin
        ctl_e1      <= ctl_r;
        sc_e1_par_q <= (^ctl_r) ^ v_e1_next;
      end else if (cm_squash) begin
        sc_e1_par_q <= ^ctl_e1;
      end else begin
        sc_e1_par_q <= sc_e1_par ^ v_e1 ^ v_e1_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!ls_hold_e1) count_e1 <= loop_count_r;
  end

  // E1 ALU
  wire [LDSP_SYL_W-1:0] syl_e1 = ctl_e1[SylLo+:LDSP_SYL_W];
  wire [PcW-1:0] pc_e1 = ctl_e1[PcLo+:PcW];
  wire [2:0] len_e1 = ctl_e1[LenLo+:3];
  wire [5:0] opcode_e1 = syl_e1[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
  wire [XLen-1:0] rs1_e1 = iss_sop_e1[XLen-1:0];
  wire [XLen-1:0] rs2_e1 = iss_sop_e1[2*XLen-1:XLen];
  wire [XLen-1:0] imm13_e1 = {{(XLen - 13) {syl_e1[LDSP_SB_IMM13_HI]}}, syl_e1[LDSP_SB_IMM13_HI:0]};
  wire [XLen-1:0] imm18_e1 = {{(XLen - 18) {syl_e1[LDSP_SB_IMM18_HI]}}, syl_e1[LDSP_SB_IMM18_HI:0]};
  wire [XLen-1:0] operand_b_e1 = opcode_e1[4] ? imm13_e1 : rs2_e1;
  wire [4:0] shift_e1 = operand_b_e1[4:0];
  wire [XLen-1:0] link_e1 = {{(XLen - PcW) {1'b0}}, pc_e1 + {10'd0, len_e1, 2'b00}};
  wire signed_less_e1 = ($signed(rs1_e1) < $signed(operand_b_e1));
  wire unsigned_less_e1 = (rs1_e1 < operand_b_e1);

  reg [XLen-1:0] result_e1;

  always @(*) begin
    case (opcode_e1)
      LDSP_SB_ADD, LDSP_SB_ADDI: result_e1 = rs1_e1 + operand_b_e1;
      LDSP_SB_SUB: result_e1 = rs1_e1 - operand_b_e1;
      LDSP_SB_AND, LDSP_SB_ANDI: result_e1 = rs1_e1 & operand_b_e1;
      LDSP_SB_OR, LDSP_SB_ORI: result_e1 = rs1_e1 | operand_b_e1;
      LDSP_SB_XOR, LDSP_SB_XORI: result_e1 = rs1_e1 ^ operand_b_e1;
      LDSP_SB_SLL, LDSP_SB_SLLI: result_e1 = rs1_e1 << shift_e1;
      LDSP_SB_SRL, LDSP_SB_SRLI: result_e1 = rs1_e1 >> shift_e1;
      LDSP_SB_SRA, LDSP_SB_SRAI: result_e1 = $unsigned($signed(rs1_e1) >>> shift_e1);
      LDSP_SB_SLT, LDSP_SB_SLTI: result_e1 = {{(XLen - 1) {1'b0}}, signed_less_e1};
      LDSP_SB_SLTU, LDSP_SB_SLTIU: result_e1 = {{(XLen - 1) {1'b0}}, unsigned_less_e1};
      LDSP_SB_MIN: result_e1 = signed_less_e1 ? rs1_e1 : operand_b_e1;
      LDSP_SB_MAX: result_e1 = signed_less_e1 ? operand_b_e1 : rs1_e1;
      LDSP_SB_MOVI: result_e1 = imm18_e1;
      LDSP_SB_MOVHI: result_e1 = {syl_e1[15:0], rs1_e1[15:0]};
      LDSP_SB_MFC: result_e1 = cm_creg_rdata;
      LDSP_SB_CALL, LDSP_SB_CALLR: result_e1 = link_e1;
      LDSP_SB_LOOP, LDSP_SB_LOOPI: result_e1 = count_e1;
      default: result_e1 = rs1_e1;  // MTC data
    endcase
  end

  assign sc_creg_ridx_e1 = syl_e1[LDSP_SB_CREG_HI:LDSP_SB_CREG_LO];

  // MULTIPLIER PARTIAL PRODUCTS
  // Only the low word is architectural, so rs1 is split in halves and the
  // upper product keeps its low 16 bits.
  wire [XLen-1:0] mul_low_e1 = rs1_e1[15:0] * rs2_e1;
  wire [15:0] mul_high_e1 = rs1_e1[31:16] * rs2_e1[15:0];

  // E1 TO E2 TO E3 TO C
  wire [5:0] opcode_e2 = ctl_e2[SylLo+LDSP_SYL_OPC_LO+:6];
  wire mul_e2 = (opcode_e2 == LDSP_SB_MUL);
  wire [XLen-1:0] product_e2 = mul_low_e2 + {mul_high_e2, 16'd0};

  wire v_e2_next = v_e1 && !ls_hold_e1 && !cm_squash;
  wire v_e3_next = v_e2 && !cm_squash;
  wire v_c_next = v_e3 && !cm_squash;

  // A cleared valid bit flips the parity with it. The bubble left behind a
  // held E1 and every stage emptied by a squash take parity from their own
  // fields instead, so one upset reaches C at most once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_e2        <= 1'b0;
      v_e3        <= 1'b0;
      v_c         <= 1'b0;
      ctl_e2      <= {CtlW{1'b0}};
      ctl_e3      <= {CtlW{1'b0}};
      ctl_c       <= {CtlW{1'b0}};
      sc_e2_par_q <= 1'b0;
      sc_e3_par_q <= 1'b0;
      sc_c_par_q  <= 1'b0;
    end else begin
      v_e2   <= v_e2_next;
      v_e3   <= v_e3_next;
      v_c    <= v_c_next;
      ctl_e2 <= ctl_e1;
      ctl_e3 <= ctl_e2;
      ctl_c  <= ctl_e3;
      if (ls_hold_e1 || cm_squash) sc_e2_par_q <= ^ctl_e1;
      else sc_e2_par_q <= sc_e1_par ^ v_e1 ^ v_e2_next;
      if (cm_squash) sc_e3_par_q <= ^ctl_e2;
      else sc_e3_par_q <= sc_e2_par_q ^ par_flip_e2 ^ v_e2 ^ v_e3_next;
      if (cm_squash) sc_c_par_q <= ^ctl_e3;
      else sc_c_par_q <= sc_e3_par_q ^ par_flip_e3 ^ v_e3 ^ v_c_next;
    end
  end

  always @(posedge clk) begin
    data_e2     <= result_e1;
    mul_low_e2  <= mul_low_e1;
    mul_high_e2 <= mul_high_e1;
    data_e3     <= mul_e2 ? product_e2 : data_e2;
    data_c      <= data_e3;
  end

  // RESULT PIPE
  wire [5:0] opcode_e3 = ctl_e3[SylLo+LDSP_SYL_OPC_LO+:6];
  wire [LDSP_SYL_W-1:0] syl_c = ctl_c[SylLo+:LDSP_SYL_W];
  wire [5:0] opcode_c = syl_c[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];

  assign sc_res_we_e2   = v_e2 && writes_reg(opcode_e2) && !mul_e2;
  assign sc_res_idx_e2  = dest_of(opcode_e2, ctl_e2[SylLo+LDSP_SB_RD_LO+:RegW]);
  assign sc_res_data_e2 = data_e2;
  assign sc_res_we_e3   = v_e3 && writes_reg(opcode_e3);
  assign sc_res_idx_e3  = dest_of(opcode_e3, ctl_e3[SylLo+LDSP_SB_RD_LO+:RegW]);
  assign sc_res_data_e3 = data_e3;
  assign sc_res_we_c    = v_c && writes_reg(opcode_c);
  assign sc_res_idx_c   = dest_of(opcode_c, syl_c[LDSP_SB_RD_HI:LDSP_SB_RD_LO]);
  assign sc_res_data_c  = data_c;

  // CONTROL AT C
  wire [PcW-1:0] seq_pc_c = ctl_c[PcLo+:PcW] + {10'd0, ctl_c[LenLo+:3], 2'b00};

  assign sc_mtc_c      = v_c && (opcode_c == LDSP_SB_MTC);
  assign sc_mfc_c      = v_c && (opcode_c == LDSP_SB_MFC);
  assign sc_trap_c     = v_c && (opcode_c == LDSP_SB_TRAP);
  assign sc_rft_c      = v_c && (opcode_c == LDSP_SB_RFT);
  assign sc_halt_c     = v_c && (opcode_c == LDSP_SB_HALT);
  assign sc_loop_set_c = v_c && is_loop_op(opcode_c);
  assign sc_mtc_idx_c  = syl_c[LDSP_SB_CREG_HI:LDSP_SB_CREG_LO];
  assign sc_mtc_data_c = data_c;
  assign sc_loop_lvl_c = syl_c[LDSP_SB_LVL];
  assign sc_loop_ls_c  = seq_pc_c;
  assign sc_loop_le_c  = seq_pc_c + {syl_c[LDSP_SB_LEND_HI-:13], 2'b00};
  assign sc_loop_cnt_c = data_c;
  assign sc_taken_c    = v_c && ctl_c[TakenBit];
  assign sc_target_c   = ctl_c[TargetLo+:PcW];
  assign sc_par_err_c  = ^{v_c, ctl_c, sc_c_par_q ^ par_flip_c};

  // SLOT OCCUPANCY
  assign sc_slot_v_e1  = v_e1;
  assign sc_slot_v_e2  = v_e2;
  assign sc_slot_v_e3  = v_e3;
  assign sc_slot_v_c   = v_c;

endmodule
