// SYLLABLE FORMATS
function automatic logic [31:0] asm_syl(logic [1:0] slot, logic [5:0] opc, logic [22:0] operands);
  /* verilator no_inline_task */
  return {1'b0, slot, opc, operands};
endfunction

function automatic logic [31:0] asm_sb_rr(logic [5:0] opc, int rd, int rs1, int rs2);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_SB, opc, {5'(rd), 5'(rs1), 5'(rs2), 8'h00});
endfunction

function automatic logic [31:0] asm_sb_ri(logic [5:0] opc, int rd, int rs1, int imm);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_SB, opc, {5'(rd), 5'(rs1), 13'(imm)});
endfunction

function automatic logic [31:0] asm_sb_br(logic [5:0] opc, int rs1, int rs2, int off);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_SB, opc, {5'(rs1), 5'(rs2), 13'(off)});
endfunction

// SCALAR ALU
function automatic logic [31:0] asm_add(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_ADD, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_sub(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_SUB, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_and(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_AND, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_or(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_OR, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_xor(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_XOR, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_sll(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_SLL, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_srl(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_SRL, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_sra(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_SRA, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_slt(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_SLT, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_sltu(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_SLTU, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_mul(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_MUL, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_min(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_MIN, rd, rs1, rs2);
endfunction
function automatic logic [31:0] asm_max(int rd, int rs1, int rs2);
  return asm_sb_rr(LDSP_SB_MAX, rd, rs1, rs2);
endfunction

// SCALAR IMMEDIATE
function automatic logic [31:0] asm_addi(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_ADDI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_andi(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_ANDI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_ori(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_ORI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_xori(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_XORI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_slli(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_SLLI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_srli(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_SRLI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_srai(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_SRAI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_slti(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_SLTI, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_sltiu(int rd, int rs1, int imm);
  return asm_sb_ri(LDSP_SB_SLTIU, rd, rs1, imm);
endfunction
function automatic logic [31:0] asm_movi(int rd, int imm);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_MOVI, {5'(rd), 18'(imm)});
endfunction
function automatic logic [31:0] asm_movhi(int rd, int imm16);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_MOVHI, {5'(rd), 2'b00, 16'(imm16)});
endfunction

// BRANCHES AND JUMPS, offsets in syllables from the bundle PC
function automatic logic [31:0] asm_beq(int rs1, int rs2, int off);
  return asm_sb_br(LDSP_SB_BEQ, rs1, rs2, off);
endfunction
function automatic logic [31:0] asm_bne(int rs1, int rs2, int off);
  return asm_sb_br(LDSP_SB_BNE, rs1, rs2, off);
endfunction
function automatic logic [31:0] asm_blt(int rs1, int rs2, int off);
  return asm_sb_br(LDSP_SB_BLT, rs1, rs2, off);
endfunction
function automatic logic [31:0] asm_bge(int rs1, int rs2, int off);
  return asm_sb_br(LDSP_SB_BGE, rs1, rs2, off);
endfunction
function automatic logic [31:0] asm_bltu(int rs1, int rs2, int off);
  return asm_sb_br(LDSP_SB_BLTU, rs1, rs2, off);
endfunction
function automatic logic [31:0] asm_bgeu(int rs1, int rs2, int off);
  return asm_sb_br(LDSP_SB_BGEU, rs1, rs2, off);
endfunction
function automatic logic [31:0] asm_j(int off);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_J, 23'(off));
endfunction
function automatic logic [31:0] asm_call(int off);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_CALL, 23'(off));
endfunction
function automatic logic [31:0] asm_jr(int rs1);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_JR, {5'd0, 5'(rs1), 13'd0});
endfunction
function automatic logic [31:0] asm_callr(int rs1);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_CALLR, {5'd0, 5'(rs1), 13'd0});
endfunction

// LOOPS, body length in syllables
function automatic logic [31:0] asm_loop(int level, int rs1, int len);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_LOOP, {1'(level), 4'd0, 5'(rs1), 13'(len)});
endfunction
function automatic logic [31:0] asm_loopi(int level, int count, int len);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_LOOPI, {1'(level), 9'(count), 13'(len)});
endfunction

// CONTROL
function automatic logic [31:0] asm_mfc(int rd, int creg);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_MFC, {5'(rd), 5'd0, 5'(creg), 8'h00});
endfunction
function automatic logic [31:0] asm_mtc(int creg, int rs1);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_MTC, {5'd0, 5'(rs1), 5'(creg), 8'h00});
endfunction
function automatic logic [31:0] asm_trap(int imm8);
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_TRAP, {15'd0, 8'(imm8)});
endfunction
function automatic logic [31:0] asm_rft();
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_RFT, 23'd0);
endfunction
function automatic logic [31:0] asm_halt();
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_HALT, 23'd0);
endfunction
function automatic logic [31:0] asm_nop();
  return asm_syl(LDSP_SLOT_SB, LDSP_SB_NOP, 23'd0);
endfunction

// LOAD-STORE FORMATS
function automatic logic [31:0] asm_ls_off(logic [3:0] op, int rt, int rb, int imm);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_LS, {LDSP_LS_MODE_OFF, op}, {5'(rt), 5'(rb), 13'(imm)});
endfunction
function automatic logic [31:0] asm_ls_idx(logic [3:0] op, int rt, int rb, int ri);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_LS, {LDSP_LS_MODE_IDX, op}, {5'(rt), 5'(rb), 5'(ri), 8'h00});
endfunction
function automatic logic [31:0] asm_ls_pm(logic [3:0] op, int rt, int rb, int agu, int inc);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_LS, {LDSP_LS_MODE_PM, op}, {5'(rt), 5'(rb), 1'(agu), 12'(inc)});
endfunction
function automatic logic [31:0] asm_lsnop();
  return asm_syl(LDSP_SLOT_LS, 6'h00, 23'd0);
endfunction

// LOADS
function automatic logic [31:0] asm_lb(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_LB, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_lbu(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_LBU, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_lh(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_LH, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_lhu(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_LHU, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_lw(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_LW, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_vld(int vt, int rb, int imm);
  return asm_ls_off(LDSP_LS_VLD, vt, rb, imm);
endfunction
function automatic logic [31:0] asm_lb_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_LB, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_lbu_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_LBU, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_lh_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_LH, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_lhu_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_LHU, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_lw_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_LW, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_vld_x(int vt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_VLD, vt, rb, ri);
endfunction
function automatic logic [31:0] asm_lb_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_LB, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_lbu_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_LBU, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_lh_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_LH, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_lhu_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_LHU, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_lw_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_LW, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_vld_pm(int vt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_VLD, vt, rb, agu, inc);
endfunction

// STORES
function automatic logic [31:0] asm_sb(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_SB, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_sh(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_SH, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_sw(int rt, int rb, int imm);
  return asm_ls_off(LDSP_LS_SW, rt, rb, imm);
endfunction
function automatic logic [31:0] asm_vst(int vt, int rb, int imm);
  return asm_ls_off(LDSP_LS_VST, vt, rb, imm);
endfunction
function automatic logic [31:0] asm_sb_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_SB, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_sh_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_SH, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_sw_x(int rt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_SW, rt, rb, ri);
endfunction
function automatic logic [31:0] asm_vst_x(int vt, int rb, int ri);
  return asm_ls_idx(LDSP_LS_VST, vt, rb, ri);
endfunction
function automatic logic [31:0] asm_sb_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_SB, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_sh_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_SH, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_sw_pm(int rt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_SW, rt, rb, agu, inc);
endfunction
function automatic logic [31:0] asm_vst_pm(int vt, int rb, int agu, int inc);
  return asm_ls_pm(LDSP_LS_VST, vt, rb, agu, inc);
endfunction

// VECTOR MAC
function automatic logic [31:0] asm_vm(logic [5:0] opc, int acc, int va, int vb, int bc, int lane,
                                       int conj, int shift);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_VM, opc,
                 {2'(acc), 4'(va), 4'(vb), 1'(bc), 4'(lane), 1'(conj), 1'b0, 6'(shift)});
endfunction
function automatic logic [31:0] asm_vmul(int acc, int va, int vb);
  return asm_vm(LDSP_VM_VMUL, acc, va, vb, 0, 0, 0, 0);
endfunction
function automatic logic [31:0] asm_vmac(int acc, int va, int vb);
  return asm_vm(LDSP_VM_VMAC, acc, va, vb, 0, 0, 0, 0);
endfunction
function automatic logic [31:0] asm_vmsu(int acc, int va, int vb);
  return asm_vm(LDSP_VM_VMSU, acc, va, vb, 0, 0, 0, 0);
endfunction
function automatic logic [31:0] asm_vmul_bc(int acc, int va, int vb, int lane);
  return asm_vm(LDSP_VM_VMUL, acc, va, vb, 1, lane, 0, 0);
endfunction
function automatic logic [31:0] asm_vmac_bc(int acc, int va, int vb, int lane);
  return asm_vm(LDSP_VM_VMAC, acc, va, vb, 1, lane, 0, 0);
endfunction
function automatic logic [31:0] asm_vmsu_bc(int acc, int va, int vb, int lane);
  return asm_vm(LDSP_VM_VMSU, acc, va, vb, 1, lane, 0, 0);
endfunction
function automatic logic [31:0] asm_cmulr(int acc, int va, int vb, int conj);
  return asm_vm(LDSP_VM_CMULR, acc, va, vb, 0, 0, conj, 0);
endfunction
function automatic logic [31:0] asm_cmacr(int acc, int va, int vb, int conj);
  return asm_vm(LDSP_VM_CMACR, acc, va, vb, 0, 0, conj, 0);
endfunction
function automatic logic [31:0] asm_cmsur(int acc, int va, int vb, int conj);
  return asm_vm(LDSP_VM_CMSUR, acc, va, vb, 0, 0, conj, 0);
endfunction
function automatic logic [31:0] asm_cmuli(int acc, int va, int vb, int conj);
  return asm_vm(LDSP_VM_CMULI, acc, va, vb, 0, 0, conj, 0);
endfunction
function automatic logic [31:0] asm_cmaci(int acc, int va, int vb, int conj);
  return asm_vm(LDSP_VM_CMACI, acc, va, vb, 0, 0, conj, 0);
endfunction
function automatic logic [31:0] asm_cmsui(int acc, int va, int vb, int conj);
  return asm_vm(LDSP_VM_CMSUI, acc, va, vb, 0, 0, conj, 0);
endfunction
function automatic logic [31:0] asm_cmacr_bc(int acc, int va, int vb, int lane, int conj);
  return asm_vm(LDSP_VM_CMACR, acc, va, vb, 1, lane, conj, 0);
endfunction
function automatic logic [31:0] asm_cmaci_bc(int acc, int va, int vb, int lane, int conj);
  return asm_vm(LDSP_VM_CMACI, acc, va, vb, 1, lane, conj, 0);
endfunction
function automatic logic [31:0] asm_vrd(int vd, int acc, int shift);
  return asm_vm(LDSP_VM_VRD, acc, 0, vd, 0, 0, 0, shift);
endfunction
function automatic logic [31:0] asm_aclr(int acc);
  return asm_vm(LDSP_VM_ACLR, acc, 0, 0, 0, 0, 0, 0);
endfunction
function automatic logic [31:0] asm_vmnop();
  return asm_syl(LDSP_SLOT_VM, LDSP_VM_NOP, 23'd0);
endfunction

// VECTOR ALU
function automatic logic [31:0] asm_va(logic [5:0] opc, int vd, int va, int vb, int rs, int imm);
  /* verilator no_inline_task */
  return asm_syl(LDSP_SLOT_VA, opc, {4'(vd), 4'(va), 4'(vb), 5'(rs), 6'(imm)});
endfunction
function automatic logic [31:0] asm_vadd(int vd, int va, int vb);
  return asm_va(LDSP_VA_VADD, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vsub(int vd, int va, int vb);
  return asm_va(LDSP_VA_VSUB, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vadds(int vd, int va, int vb);
  return asm_va(LDSP_VA_VADDS, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vsubs(int vd, int va, int vb);
  return asm_va(LDSP_VA_VSUBS, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vsll(int vd, int va, int shift);
  return asm_va(LDSP_VA_VSLL, vd, va, 0, 0, shift);
endfunction
function automatic logic [31:0] asm_vsrl(int vd, int va, int shift);
  return asm_va(LDSP_VA_VSRL, vd, va, 0, 0, shift);
endfunction
function automatic logic [31:0] asm_vsra(int vd, int va, int shift);
  return asm_va(LDSP_VA_VSRA, vd, va, 0, 0, shift);
endfunction
function automatic logic [31:0] asm_vand(int vd, int va, int vb);
  return asm_va(LDSP_VA_VAND, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vor(int vd, int va, int vb);
  return asm_va(LDSP_VA_VOR, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vxor(int vd, int va, int vb);
  return asm_va(LDSP_VA_VXOR, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vmin(int vd, int va, int vb);
  return asm_va(LDSP_VA_VMIN, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vmax(int vd, int va, int vb);
  return asm_va(LDSP_VA_VMAX, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vcmpeq(int rs, int va, int vb);
  return asm_va(LDSP_VA_VCMPEQ, 0, va, vb, rs, 0);
endfunction
function automatic logic [31:0] asm_vcmplt(int rs, int va, int vb);
  return asm_va(LDSP_VA_VCMPLT, 0, va, vb, rs, 0);
endfunction
function automatic logic [31:0] asm_vcmple(int rs, int va, int vb);
  return asm_va(LDSP_VA_VCMPLE, 0, va, vb, rs, 0);
endfunction
function automatic logic [31:0] asm_vsel(int vd, int va, int vb, int rs);
  return asm_va(LDSP_VA_VSEL, vd, va, vb, rs, 0);
endfunction
function automatic logic [31:0] asm_vrsum(int rs, int va);
  return asm_va(LDSP_VA_VRSUM, 0, va, 0, rs, 0);
endfunction
function automatic logic [31:0] asm_vrmax(int rs, int va);
  return asm_va(LDSP_VA_VRMAX, 0, va, 0, rs, 0);
endfunction
function automatic logic [31:0] asm_vrmin(int rs, int va);
  return asm_va(LDSP_VA_VRMIN, 0, va, 0, rs, 0);
endfunction
function automatic logic [31:0] asm_vshuf(int vd, int va, int vb);
  return asm_va(LDSP_VA_VSHUF, vd, va, vb, 0, 0);
endfunction
function automatic logic [31:0] asm_vbcast(int vd, int rs);
  return asm_va(LDSP_VA_VBCAST, vd, 0, 0, rs, 0);
endfunction
function automatic logic [31:0] asm_vext(int rs, int va, int lane);
  return asm_va(LDSP_VA_VEXT, 0, va, 0, rs, lane);
endfunction
function automatic logic [31:0] asm_vins(int vd, int va, int rs, int lane);
  return asm_va(LDSP_VA_VINS, vd, va, 0, rs, lane);
endfunction
function automatic logic [31:0] asm_vmov(int vd, int va);
  return asm_va(LDSP_VA_VMOV, vd, va, 0, 0, 0);
endfunction
function automatic logic [31:0] asm_vanop();
  return asm_syl(LDSP_SLOT_VA, LDSP_VA_NOP, 23'd0);
endfunction

// PROGRAM BUILDER
int asm_cursor = 0;  // byte address of the next bundle

function automatic void asm_clear();
  /* verilator unroll_disable */
  for (int w = 0; w < 8192; w++) ldsp_iss_pkg::iss_pmem[w] = 32'h0;
  asm_cursor = 0;
endfunction

function automatic void asm_org(int pc);
  asm_cursor = pc & 32'h7ffc;
endfunction

function automatic int asm_here();
  return asm_cursor;
endfunction

// Raw syllable, stop bit as given, for deliberately malformed bundles.
function automatic void asm_word(int pc, logic [31:0] syl);
  ldsp_iss_pkg::iss_pmem[(pc>>2)%8192] = syl;
endfunction

function automatic int asm_bundle(logic [31:0] syls[$]);
  int pc = asm_cursor;
  /* verilator unroll_disable */
  foreach (syls[k]) begin
    logic [31:0] syl = syls[k];
    syl[31] = (k == syls.size() - 1);
    asm_word(asm_cursor, syl);
    asm_cursor = (asm_cursor + 4) & 32'h7ffc;
  end
  return pc;
endfunction

// Fixed-size bundles write their syllables directly, which keeps every call site small.
function automatic int asm_emit(logic [31:0] syl, bit stop);
  int pc = asm_cursor;
  ldsp_iss_pkg::iss_pmem[(asm_cursor>>2)%8192] = {stop, syl[30:0]};
  asm_cursor = (asm_cursor + 4) & 32'h7ffc;
  return pc;
endfunction

function automatic int asm_b1(logic [31:0] s0);
  return asm_emit(s0, 1);
endfunction
function automatic int asm_b2(logic [31:0] s0, logic [31:0] s1);
  int pc = asm_emit(s0, 0);
  void'(asm_emit(s1, 1));
  return pc;
endfunction
function automatic int asm_b3(logic [31:0] s0, logic [31:0] s1, logic [31:0] s2);
  int pc = asm_emit(s0, 0);
  void'(asm_emit(s1, 0));
  void'(asm_emit(s2, 1));
  return pc;
endfunction
function automatic int asm_b4(logic [31:0] s0, logic [31:0] s1, logic [31:0] s2,
                              logic [31:0] s3);
  int pc = asm_emit(s0, 0);
  void'(asm_emit(s1, 0));
  void'(asm_emit(s2, 0));
  void'(asm_emit(s3, 1));
  return pc;
endfunction

// Bundle of n syllables made of the given one and slot NOPs.
function automatic int asm_pad(logic [31:0] syl, int n);
  logic [31:0] syls[$];
  logic [31:0] nops[4];
  nops[0] = asm_nop();
  nops[1] = asm_lsnop();
  nops[2] = asm_vmnop();
  nops[3] = asm_vanop();
  syls.push_back(syl);
  /* verilator unroll_disable */
  for (int s = 0; s < 4 && syls.size() < n; s++) if (s != int'(syl[30:29])) syls.push_back(nops[s]);
  return asm_bundle(syls);
endfunction

function automatic int asm_nops(int count);
  int pc = asm_cursor;
  /* verilator unroll_disable */
  for (int i = 0; i < count; i++) void'(asm_b1(asm_nop()));
  return pc;
endfunction

// LABEL FIXUP
// Rewrites the offset or loop length of the SB syllable in the bundle at pc so it reaches
// target (for LOOP and LOOPI, target is the loop end).
function automatic void asm_patch(int pc, int target);
  int p = pc;
  int end_pc;
  int sb_at = -1;
  logic [31:0] syl;
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) begin
    syl = ldsp_iss_pkg::iss_pmem[((pc>>2)+k)%8192];
    if (syl[30:29] == LDSP_SLOT_SB && sb_at < 0) sb_at = (pc + 4 * k) & 32'h7ffc;
    if (syl[31]) begin
      end_pc = (pc + 4 * (k + 1)) & 32'h7ffc;
      break;
    end
  end
  if (sb_at < 0) $fatal(1, "asm_patch: no SB syllable at %04h", p);
  syl = ldsp_iss_pkg::iss_pmem[(sb_at>>2)%8192];
  // Distances are taken modulo the 32 KiB program space, so code may run across the wrap.
  case (syl[28:23])
    LDSP_SB_J, LDSP_SB_CALL: syl[22:0] = 23'((((target - pc + 'h4000) & 'h7fff) - 'h4000) >>> 2);
    LDSP_SB_LOOP, LDSP_SB_LOOPI: syl[12:0] = 13'(((target - end_pc) & 'h7fff) >> 2);
    default: syl[12:0] = 13'((((target - pc + 'h4000) & 'h7fff) - 'h4000) >>> 2);
  endcase
  asm_word(sb_at, syl);
endfunction
