// SCALAR HELPERS
// Full 32-bit constant in two bundles: the low half zero-extended, then the high half.
function automatic void asm_li(int rd, logic [31:0] value);
  void'(asm_b1(asm_movi(rd, {2'b00, value[15:0]})));
  void'(asm_b1(asm_movhi(rd, value[31:16])));
endfunction

function automatic void asm_halt_tail();
  void'(asm_b1(asm_halt()));
endfunction

// ALU
task automatic test_scalar_alu();
  logic [31:0] ops[$];
  for (int r = 1; r < 31; r++) asm_li(r, $urandom);
  asm_li(1, 32'h8000_0000);
  asm_li(2, 32'h7fff_ffff);
  asm_li(3, 32'hffff_ffff);
  asm_li(4, 0);
  for (int i = 0; i < 6; i++) begin
    int rs1 = 1 + i;
    int rs2 = 30 - i;
    void'(asm_b1(asm_add(10, rs1, rs2)));
    void'(asm_b1(asm_sub(11, rs1, rs2)));
    void'(asm_b1(asm_and(12, rs1, rs2)));
    void'(asm_b1(asm_or(13, rs1, rs2)));
    void'(asm_b1(asm_xor(14, rs1, rs2)));
    void'(asm_b1(asm_sll(15, rs1, rs2)));
    void'(asm_b1(asm_srl(16, rs1, rs2)));
    void'(asm_b1(asm_sra(17, rs1, rs2)));
    void'(asm_b1(asm_slt(18, rs1, rs2)));
    void'(asm_b1(asm_sltu(19, rs1, rs2)));
    void'(asm_b1(asm_mul(20, rs1, rs2)));
    void'(asm_b1(asm_min(21, rs1, rs2)));
    void'(asm_b1(asm_max(22, rs1, rs2)));
    void'(asm_b1(asm_addi(10, rs2, -4096 + 37 * i)));
    void'(asm_b1(asm_andi(11, rs2, 4095 - 11 * i)));
    void'(asm_b1(asm_ori(12, rs2, -1 - i)));
    void'(asm_b1(asm_xori(13, rs2, 1234 * i)));
    void'(asm_b1(asm_slli(14, rs2, 31 - i)));
    void'(asm_b1(asm_srli(15, rs2, 3 * i)));
    void'(asm_b1(asm_srai(16, rs2, 5 * i + 1)));
    void'(asm_b1(asm_slti(17, rs2, -5 + i)));
    void'(asm_b1(asm_sltiu(18, rs2, -5 + i)));
    void'(asm_b1(asm_movi(19, -131072 + i)));
    void'(asm_b1(asm_movhi(20, 16'h8001 + i)));
  end
  asm_halt_tail();
  run_program();
endtask

// DISPATCH
task automatic scalar_test(input string name, output bit known);
  known = 1;
  case (name)
    "scalar_alu": test_scalar_alu();
    default: known = 0;
  endcase
endtask
