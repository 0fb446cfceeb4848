// RANDOM PROGRAM REGISTERS
// r1 to r17 take random results, r18 and r19 hold word-aligned indices, r20 to r23 are
// post-modify pointers (r20, r21 on AGU 0, r22, r23 on AGU 1, both circular), r30 is the
// base of the data window, and r24 to r29 belong to the trap handler and its filler.
localparam int RANDOM_WINDOW = 'h4000;
localparam int RANDOM_AGU0 = 'h4400;
localparam int RANDOM_AGU1 = 'h4600;
localparam int RANDOM_AGU_LENGTH = 'h200;

typedef struct {
  int sb;  // percent weights of the slots
  int ls;
  int vm;
  int va;
  int control;  // branches and loops, per mille of bundles
  int illegal;  // per mille of bundles
} random_mix_t;

random_mix_t random_mix;

// Half of the sources name one of the last four destinations, so most operands are
// forwarded from a bundle still in flight.
int random_recent[4];
int random_recent_vector[4];

function automatic int random_dest();
  int rd = $urandom_range(1, 17);
  random_recent = '{rd, random_recent[0], random_recent[1], random_recent[2]};
  return rd;
endfunction

function automatic int random_vdest();
  int vd = $urandom_range(15);
  random_recent_vector = '{vd, random_recent_vector[0], random_recent_vector[1],
                           random_recent_vector[2]};
  return vd;
endfunction

function automatic int random_source();
  int pick = $urandom_range(31);
  if ($urandom_range(1)) return random_recent[$urandom_range(3)];
  return (pick >= 24 && pick <= 29) ? $urandom_range(17) : pick;
endfunction

function automatic int random_vsource();
  if ($urandom_range(1)) return random_recent_vector[$urandom_range(3)];
  return $urandom_range(15);
endfunction

function automatic int random_imm13();
  case ($urandom_range(3))
    0: return $urandom_range(8191);
    1: return 13'h1fff - $urandom_range(3);
    2: return $urandom_range(31);
    default: return 13'h0fff + $urandom_range(2);
  endcase
endfunction

// SLOT SYLLABLES
// Each writes its scalar and vector destinations into the sets, so a bundle can be kept legal.
function automatic logic [31:0] random_sb(ref bit [31:0] swrite);
  logic [5:0] rr[13] = '{LDSP_SB_ADD, LDSP_SB_SUB, LDSP_SB_AND, LDSP_SB_OR, LDSP_SB_XOR,
                         LDSP_SB_SLL, LDSP_SB_SRL, LDSP_SB_SRA, LDSP_SB_SLT, LDSP_SB_SLTU,
                         LDSP_SB_MUL, LDSP_SB_MIN, LDSP_SB_MAX};
  logic [5:0] ri[9] = '{LDSP_SB_ADDI, LDSP_SB_ANDI, LDSP_SB_ORI, LDSP_SB_XORI, LDSP_SB_SLLI,
                        LDSP_SB_SRLI, LDSP_SB_SRAI, LDSP_SB_SLTI, LDSP_SB_SLTIU};
  int rd = random_dest();
  if (swrite[rd]) return asm_nop();
  swrite[rd] = 1;
  case ($urandom_range(9))
    0, 1, 2, 3: return asm_sb_rr(rr[$urandom_range(12)], rd, random_source(), random_source());
    4, 5, 6: return asm_sb_ri(ri[$urandom_range(8)], rd, random_source(), random_imm13());
    7: return asm_movi(rd, $urandom);
    8: return asm_movhi(rd, $urandom);
    default: begin
      if ($urandom_range(1)) return asm_mfc(rd, LDSP_CR_SCRATCH);
      return asm_sb_rr(LDSP_SB_MUL, rd, random_source(), random_source());
    end
  endcase
endfunction

function automatic logic [31:0] random_ls(ref bit [31:0] swrite, ref bit [15:0] vwrite);
  logic [3:0] scalar_ops[9] = '{LDSP_LS_LB, LDSP_LS_LBU, LDSP_LS_LH, LDSP_LS_LHU, LDSP_LS_LW,
                                LDSP_LS_SB, LDSP_LS_SH, LDSP_LS_SW, LDSP_LS_VLD};
  logic [3:0] op = ($urandom_range(4) == 0) ? LDSP_LS_VST : scalar_ops[$urandom_range(8)];
  bit load = op <= LDSP_LS_VLD;
  bit vector = op == LDSP_LS_VLD || op == LDSP_LS_VST;
  int align = vector ? 2 : (op == LDSP_LS_LW || op == LDSP_LS_SW) ? 4 :
      (op == LDSP_LS_LB || op == LDSP_LS_LBU || op == LDSP_LS_SB) ? 1 : 2;
  int rt = (vector && load) ? random_vdest() : vector ? random_vsource() : load ? random_dest() :
      random_source();
  int mode = $urandom_range(2);
  case (mode)
    0: begin
      if (load && vector) vwrite[rt] = 1;
      else if (load) swrite[rt] = 1;
      return asm_ls_off(op, rt, 30, align * $urandom_range(('h3e0) / align));
    end
    1: begin
      if (load && vector) vwrite[rt] = 1;
      else if (load) swrite[rt] = 1;
      return asm_ls_idx(op, rt, 30, 18 + $urandom_range(1));
    end
    default: begin
      int pointer = 20 + $urandom_range(3);
      int step = 4 * ($urandom_range(2 * 127) - 127);
      if (swrite[pointer]) return asm_lsnop();
      if (load && !vector && rt == pointer) rt = 1;
      swrite[pointer] = 1;
      if (load && vector) vwrite[rt] = 1;
      else if (load) swrite[rt] = 1;
      return asm_ls_pm(op, rt, pointer, pointer >= 22, step);
    end
  endcase
endfunction

function automatic logic [31:0] random_vm(ref bit [15:0] vwrite, ref int vcount);
  logic [5:0] opc = 6'($urandom_range(LDSP_VM_VMUL, LDSP_VM_ACLR));
  int vd = random_vdest();
  if (opc == LDSP_VM_VRD) begin
    if (vwrite[vd] || vcount >= 2) opc = LDSP_VM_VMAC;
    else begin
      vwrite[vd] = 1;
      vcount++;
      return asm_vm(opc, $urandom_range(3), 0, vd, $urandom_range(1), $urandom_range(15), 0,
                    $urandom_range(39));
    end
  end
  if (opc == LDSP_VM_ACLR) return asm_aclr($urandom_range(3));
  return asm_vm(opc, $urandom_range(3), random_vsource(), random_vsource(), $urandom_range(2) == 0,
                $urandom_range(15), $urandom_range(1), 0);
endfunction

function automatic logic [31:0] random_va(ref bit [31:0] swrite, ref bit [15:0] vwrite,
                                          ref int vcount);
  logic [5:0] ops[24] = '{LDSP_VA_VADD, LDSP_VA_VSUB, LDSP_VA_VADDS, LDSP_VA_VSUBS, LDSP_VA_VSLL,
                          LDSP_VA_VSRL, LDSP_VA_VSRA, LDSP_VA_VAND, LDSP_VA_VOR, LDSP_VA_VXOR,
                          LDSP_VA_VMIN, LDSP_VA_VMAX, LDSP_VA_VCMPEQ, LDSP_VA_VCMPLT,
                          LDSP_VA_VCMPLE, LDSP_VA_VSEL, LDSP_VA_VRSUM, LDSP_VA_VRMAX,
                          LDSP_VA_VRMIN, LDSP_VA_VSHUF, LDSP_VA_VBCAST, LDSP_VA_VEXT,
                          LDSP_VA_VINS, LDSP_VA_VMOV};
  logic [5:0] opc = ops[$urandom_range(23)];
  int vd = random_vdest();
  int rs = random_source();
  int imm = $urandom_range(15);
  bit scalar_out = opc inside {LDSP_VA_VCMPEQ, LDSP_VA_VCMPLT, LDSP_VA_VCMPLE, LDSP_VA_VRSUM,
                               LDSP_VA_VRMAX, LDSP_VA_VRMIN, LDSP_VA_VEXT};
  if (scalar_out) begin
    rs = random_dest();
    if (swrite[rs]) return asm_vanop();
    swrite[rs] = 1;
    vd = 0;
  end else begin
    if (vwrite[vd] || vcount >= 2) return asm_vanop();
    vwrite[vd] = 1;
    vcount++;
  end
  return asm_va(opc, vd, random_vsource(), random_vsource(), rs, imm);
endfunction

// BUNDLES
// A legal bundle of the weighted slots in random order, never empty.
function automatic int random_bundle();
  bit [31:0] swrite = '0;
  bit [15:0] vwrite = '0;
  int vcount = 0;
  logic [31:0] syls[$];
  if ($urandom_range(99) < random_mix.ls) syls.push_back(random_ls(swrite, vwrite));
  if (vwrite != 0) vcount = 1;
  if ($urandom_range(99) < random_mix.sb) syls.push_back(random_sb(swrite));
  if ($urandom_range(99) < random_mix.vm) syls.push_back(random_vm(vwrite, vcount));
  if ($urandom_range(99) < random_mix.va) syls.push_back(random_va(swrite, vwrite, vcount));
  if (syls.size() == 0) syls.push_back(asm_sb_ri(LDSP_SB_ADDI, random_dest(), random_source(), 1));
  syls.shuffle();
  return asm_bundle(syls);
endfunction

// One bundle that breaks a legality rule. The handler skips it by its length in r26.
function automatic void random_illegal();
  logic [31:0] syls[$];
  int rule = $urandom_range(10);
  case (rule)
    0: syls = '{asm_addi(1, 2, 3), asm_sub(4, 5, 6)};
    1: syls = '{asm_syl(LDSP_SLOT_SB, 6'h0e + 6'($urandom_range(1)), 23'($urandom))};
    2: syls = '{asm_syl(LDSP_SLOT_SB, LDSP_SB_ADD, {15'($urandom), 8'h01 | 8'($urandom)})};
    3: syls = '{asm_addi(7, 1, 1), asm_vext(7, 2, 3)};
    4: syls = '{asm_vld(1, 30, 0), asm_vadd(2, 3, 4), asm_vrd(3, 0, 4)};
    5: syls = '{asm_mtc(LDSP_CR_IRQPEND, 1)};
    6: syls = '{asm_vrd(4, 1, 40 + $urandom_range(23))};
    7: syls = '{asm_loopi(0, 3, 0)};
    8: syls = '{asm_lw_pm(20, 20, 0, 4)};
    9: syls = '{asm_ls_off(LDSP_LS_VLD, 16 + $urandom_range(15), 30, 0)};
    default: syls = '{asm_vadd(5, 1, 2), asm_vld(5, 30, 2)};
  endcase
  asm_skip_next(4 * syls.size());
  void'(asm_bundle(syls));
endfunction

// Four syllables with no stop bit, skipped as a bundle of four.
function automatic void random_nostop();
  asm_skip_next(16);
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) begin
    asm_word(asm_here(), asm_syl(2'(k), 6'h00, 23'd0));
    asm_org(asm_here() + 4);
  end
endfunction

// CONTROL
function automatic void random_body(int bundles);
  /* verilator unroll_disable */
  for (int i = 0; i < bundles; i++) void'(random_bundle());
endfunction

function automatic void random_branch();
  logic [5:0] ops[6] = '{LDSP_SB_BEQ, LDSP_SB_BNE, LDSP_SB_BLT, LDSP_SB_BGE, LDSP_SB_BLTU,
                         LDSP_SB_BGEU};
  int at = asm_b1(asm_sb_br(ops[$urandom_range(5)], random_source(), random_source(), 0));
  random_body($urandom_range(1, 4));
  asm_patch(at, asm_here());
endfunction

function automatic void random_loop(int level);
  int count = $urandom_range(4);
  int at = asm_b1(asm_loopi(level, count, 0));
  random_body($urandom_range(level == 0 ? 0 : 1, 3));
  if (level == 1 && $urandom_range(1)) random_loop(0);
  void'(random_bundle());
  asm_patch(at, asm_here());
endfunction

// PROGRAM
function automatic void asm_random_program(int bundles);
  asm_random_setup();
  asm_random_body(bundles);
  asm_end();
endfunction

function automatic void asm_random_setup();
  asm_prologue();

  // random registers, window pointers and circular AGUs
  /* verilator unroll_disable */
  for (int r = 1; r <= 17; r++) asm_li(r, $urandom);
  asm_li(30, RANDOM_WINDOW);
  asm_li(18, 4 * $urandom_range(0, 'h78));
  asm_li(19, 4 * $urandom_range(0, 'h78));
  void'(asm_b1(asm_movi(1, LDSP_AGU_CIRC)));
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_AM1, 1)));
  asm_li(1, RANDOM_AGU0);
  void'(asm_b1(asm_mtc(LDSP_CR_AB0, 1)));
  asm_li(1, RANDOM_AGU1);
  void'(asm_b1(asm_mtc(LDSP_CR_AB1, 1)));
  asm_li(1, RANDOM_AGU_LENGTH);
  void'(asm_b1(asm_mtc(LDSP_CR_AL0, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_AL1, 1)));
  asm_li(1, $urandom);
  void'(asm_b1(asm_mtc(LDSP_CR_SCRATCH, 1)));
  /* verilator unroll_disable */
  for (int p = 0; p < 4; p++)
    asm_li(20 + p, ((p < 2) ? RANDOM_AGU0 : RANDOM_AGU1) + 4 * $urandom_range(0, 'h7f));
  /* verilator unroll_disable */
  for (int v = 0; v < 16; v++) void'(asm_b1(asm_vld(v, 30, 2 * $urandom_range(0, 'h1f0))));
  for (int a = 0; a < 4; a++) void'(asm_b1(asm_vmul(a, $urandom_range(15), $urandom_range(15))));
endfunction

function automatic void asm_random_body(int bundles);
  /* verilator unroll_disable */
  for (int n = 0; n < bundles; n++) begin
    int pick = $urandom_range(999);
    if (pick < random_mix.illegal) begin
      if ($urandom_range(10) == 0) random_nostop();
      else random_illegal();
    end else if (pick < random_mix.illegal + random_mix.control) begin
      case ($urandom_range(3))
        0, 1: random_branch();
        2: random_loop(0);
        default: random_loop(1);
      endcase
    end else begin
      void'(random_bundle());
    end
  end
endfunction

// The program runs while DMA reads the data window and writes above it, so E1 holds and
// drain promotion meet forwarding. Read data is not compared because the core rewrites the
// window meanwhile.
task automatic run_random_under_dma(int limit);
  int waited = 0;
  reset_core();
  load_program();
  load_data();
  clear_trace();
  axi_abort();
  axi_gap_pct = 10;
  axi_stall_pct = 10;
  iss_check_on = 1;
  start_core();
  axi_check_data = 0;
  while (!halted && waited < limit) begin
    if (axi_idle()) begin
      void'(axi_read(RANDOM_WINDOW + 8 * $urandom_range(255), $urandom_range(1, 16), 3, AXI_INCR));
      void'(axi_write('h8000 + 'h100 * $urandom_range(63) + $urandom_range(7),
                      $urandom_range(1, 16), $urandom_range(3), AXI_INCR, 50));
    end
    @(posedge clk);
    waited++;
  end
  axi_wait_idle();
  axi_check_data = 1;
  check(axi_errors == 0, "AXI responses differ from the memory image");
  wait_until_halted(limit);
  settle();
  check(iss_commits > 0, "no bundle reached the commit checker");
  compare_state();
endtask

task automatic test_random(string flavour, int seed);
  void'($urandom(seed * 7919 + flavour.len()));
  case (flavour)
    "alu": random_mix = '{sb: 90, ls: 20, vm: 10, va: 20, control: 120, illegal: 0};
    "mem": random_mix = '{sb: 40, ls: 95, vm: 20, va: 30, control: 40, illegal: 0};
    "vec": random_mix = '{sb: 30, ls: 50, vm: 90, va: 90, control: 40, illegal: 0};
    "dma": random_mix = '{sb: 50, ls: 80, vm: 50, va: 50, control: 40, illegal: 0};
    default: random_mix = '{sb: 60, ls: 60, vm: 60, va: 60, control: 60, illegal: 25};
  endcase
  max_cycles = 400000;
  asm_random_program(600);
  if (flavour == "dma") run_random_under_dma(200000);
  else run_program(200000);
  $display("random %s seed %0d: %0d bundles, %0d traps", flavour, seed, iss_commits, iss_traps);
  if (random_mix.illegal != 0) check(iss_traps > 0, "no illegal bundle reached commit");
endtask

// Names are random_<flavour>_s<seed>, for example random_mix_s3.
task automatic random_test(input string name, output bit known);
  string flavour;
  int seed;
  int at = -1;
  known = 0;
  if (name.len() < 10 || name.substr(0, 6) != "random_") return;
  /* verilator unroll_disable */
  for (int i = name.len() - 1; i > 7; i--)
  if (name.substr(i, i + 1) == "_s") begin
    at = i;
    break;
  end
  if (at < 0) return;
  flavour = name.substr(7, at - 1);
  seed = name.substr(at + 2, name.len() - 1).atoi();
  if (flavour != "alu" && flavour != "mem" && flavour != "vec" && flavour != "mix" &&
      flavour != "dma")
    return;
  if (seed <= 0) return;
  known = 1;
  test_random(flavour, seed);
endtask
