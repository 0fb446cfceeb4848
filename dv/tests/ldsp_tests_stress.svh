// STRESS PROGRAM REGISTERS
// r1 to r5, r14 and r15 take random data. A scalar load in a bundle that transfers control
// writes only r14 or r15, which no R-stage operand reads, so no target bundle waits for it.
// r6 holds loop counts and set-up values, r7 counts branch loops, r8 points at the tables,
// r9 holds 1, r10 and r11 hold bases, r12, r13, r18 and r19 indices, r16 and r17 jump
// targets, r20 to r23 are post-modify pointers (r20, r21 on AGU 0, r22, r23 on AGU 1) and r30
// is the base of the data window. Every write of an address register leaves a valid value,
// so any bundle may use any of them.
localparam int STRESS_WINDOW = 'h4000;
localparam int STRESS_TABLE = 'h5c00;
localparam int STRESS_BLOCK0 = 'h4400;  // AGU 0 circular buffer or bit-reversed block
localparam int STRESS_BLOCK1 = 'h4600;
localparam int STRESS_BLOCK_LENGTH = 'h200;
localparam int STRESS_BITREV_WIDTH = 9;
localparam int STRESS_CODE_END = 'h1c00;  // below the program TCM pages of DMA

// table offsets from r8
localparam int STRESS_T_VINDEX = 'h000;
localparam int STRESS_T_VBASE = 'h020;
localparam int STRESS_T_BASE = 'h040;
localparam int STRESS_T_INDEX = 'h080;
localparam int STRESS_T_POINTER = 'h0c0;  // 16 words per AGU
localparam int STRESS_T_COUNT = 'h140;
localparam int STRESS_T_TARGET = 'h180;

// DMA pages, two of each, and words injected while running and read back by DMA at the end
localparam int STRESS_DTCM_WRITE = 'h8000;
localparam int STRESS_DTCM_READ = 'ha000;
localparam int STRESS_DTCM_COLD = 'hc000;
localparam int STRESS_PTCM_WRITE = 'h2_2000;
localparam int STRESS_PTCM_READ = 'h2_4000;
localparam int STRESS_PTCM_COLD = 'h6000;

typedef struct {
  int hazard;  // percent weights of the program items
  int overlap;
  int transfer;
  int loop;
  int agu;
  int dma_ptcm;  // percent of DMA phases on the program TCM or both
  int full_pct;  // DMA write beats with every strobe
  int irq;  // percent weights of the disturbances
  int halt;
  int inject_hot;
  int inject_cold;
} stress_mix_t;

stress_mix_t stress_mix;

// GENERATOR STATE
int stress_recent[4];
int stress_agu_mode[2];
bit [31:0] stress_swrite;
bit [15:0] stress_vwrite;
int stress_vcount;
logic [31:0] stress_syls[$];
bit [3:0] stress_slots;
int stress_subs[$];  // subroutine entries
int stress_jump_entries;  // jump table entries in use
int stress_halt_pc;
int stress_irq_enable;
int stress_held_dest;  // scalar destination of the last held load, or -1

// Transfers by bundle PC, for the penalty check. A target of -1 is any successor.
localparam int STRESS_BRANCH = 0;
localparam int STRESS_J = 1;
localparam int STRESS_CALL = 2;
localparam int STRESS_JR = 3;
localparam int STRESS_CALLR = 4;
localparam int STRESS_LOOP = 5;
localparam int STRESS_LOOP_END = 6;
localparam int STRESS_KINDS = 7;
string stress_kind_name[STRESS_KINDS] = '{"branch", "J", "CALL", "JR", "CALLR", "loop setup",
                                          "loop-back"};

typedef struct {
  int kind;
  int target;
  int other;  // fall-through of a branch, skip target of a loop set-up
  bit certain;  // a branch that is always taken
} stress_transfer_t;

stress_transfer_t stress_transfers[int];

// Jump targets not known yet: the MOVI syllable or table entry is written once it is.
int stress_fix_movi[$];
int stress_fix_entry[$];

function automatic void stress_put_word(int addr, logic [31:0] value);
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) iss_dmem[addr+k] = value[8*k+:8];
endfunction

function automatic void stress_note(int pc, int kind, int target, int other, bit certain);
  stress_transfer_t t;
  t.kind = kind;
  t.target = target;
  t.other = other;
  t.certain = certain;
  stress_transfers[pc] = t;
endfunction

// REGISTER CHOICE
function automatic int stress_data_dest();
  int pick = $urandom_range(6);
  int rd = (pick < 5) ? pick + 1 : pick + 9;
  stress_recent = '{rd, stress_recent[0], stress_recent[1], stress_recent[2]};
  return rd;
endfunction

function automatic int stress_source();
  if ($urandom_range(1)) return stress_recent[$urandom_range(3)];
  return $urandom_range(31);
endfunction

function automatic int stress_compare_source();
  int choices[12] = '{0, 1, 2, 3, 4, 5, 7, 10, 11, 12, 13, 30};
  int pick = stress_recent[$urandom_range(3)];
  if ($urandom_range(1) && pick != 14 && pick != 15) return pick;
  return choices[$urandom_range(11)];
endfunction

function automatic int stress_base_reg();
  int choices[3] = '{30, 10, 11};
  return choices[$urandom_range(2)];
endfunction

function automatic int stress_index_reg();
  int choices[4] = '{12, 13, 18, 19};
  return choices[$urandom_range(3)];
endfunction

function automatic int stress_pointer_agu(int pointer);
  return (pointer >= 22) ? 1 : 0;
endfunction

// ACCESS KINDS
function automatic logic [3:0] stress_op(bit load);
  logic [3:0] loads[6] = '{LDSP_LS_LB, LDSP_LS_LBU, LDSP_LS_LH, LDSP_LS_LHU, LDSP_LS_LW,
                           LDSP_LS_VLD};
  logic [3:0] stores[4] = '{LDSP_LS_SB, LDSP_LS_SH, LDSP_LS_SW, LDSP_LS_VST};
  if (load) return ($urandom_range(2) == 0) ? LDSP_LS_VLD : loads[$urandom_range(4)];
  return ($urandom_range(2) == 0) ? LDSP_LS_VST : stores[$urandom_range(3)];
endfunction

function automatic int stress_align(logic [3:0] op);
  case (op)
    LDSP_LS_LB, LDSP_LS_LBU, LDSP_LS_SB: return 1;
    LDSP_LS_LW, LDSP_LS_SW: return 4;
    default: return 2;
  endcase
endfunction

function automatic bit stress_is_load(logic [3:0] op);
  return op <= LDSP_LS_VLD;
endfunction

// Offset near center, aligned for the access.
function automatic int stress_offset(logic [3:0] op, int center, int spread);
  int align = stress_align(op);
  int off = center + $urandom_range(2 * spread) - spread;
  if (off < 0) off = 0;
  return (off / align) * align;
endfunction

// Data register of an access, with its write marked, or -1 when it would break legality.
function automatic int stress_rt(logic [3:0] op, bit sink);
  int rt;
  if (op == LDSP_LS_VLD) begin
    rt = $urandom_range(13);
    if (stress_vwrite[rt] || stress_vcount >= 2) return -1;
    stress_vwrite[rt] = 1;
    stress_vcount++;
    return rt;
  end
  if (op == LDSP_LS_VST) return $urandom_range(15);
  if (!stress_is_load(op)) return stress_source();
  rt = sink ? 14 + $urandom_range(1) : stress_data_dest();
  if (stress_swrite[rt]) return -1;
  stress_swrite[rt] = 1;
  return rt;
endfunction

// BUNDLE ASSEMBLY
function automatic void stress_begin();
  stress_syls.delete();
  stress_slots = '0;
  stress_swrite = '0;
  stress_vwrite = '0;
  stress_vcount = 0;
endfunction

function automatic void stress_add(logic [31:0] syl);
  stress_syls.push_back(syl);
  stress_slots[syl[30:29]] = 1'b1;
endfunction

// An access at a base and an offset or index register, or through a pointer. Returns 0 when
// the data register would break the bundle's legality.
function automatic bit stress_add_access(logic [3:0] op, int mode, int rb, int second, bit sink);
  int rt = stress_rt(op, sink);
  if (rt < 0) return 0;
  case (mode)
    LDSP_LS_MODE_OFF: stress_add(asm_ls_off(op, rt, rb, second));
    LDSP_LS_MODE_IDX: stress_add(asm_ls_idx(op, rt, rb, second));
    default: begin
      stress_swrite[rb] = 1'b1;
      stress_add(asm_ls_pm(op, rt, rb, stress_pointer_agu(rb), second));
    end
  endcase
  return 1;
endfunction

// FILLER SLOTS
// They write only data registers, v0 to v13 and accumulators, and access memory without
// post-modify, so they never disturb an address register.
function automatic logic [31:0] stress_fill_sb();
  logic [5:0] rr[13] = '{LDSP_SB_ADD, LDSP_SB_SUB, LDSP_SB_AND, LDSP_SB_OR, LDSP_SB_XOR,
                         LDSP_SB_SLL, LDSP_SB_SRL, LDSP_SB_SRA, LDSP_SB_SLT, LDSP_SB_SLTU,
                         LDSP_SB_MUL, LDSP_SB_MIN, LDSP_SB_MAX};
  logic [5:0] ri[9] = '{LDSP_SB_ADDI, LDSP_SB_ANDI, LDSP_SB_ORI, LDSP_SB_XORI, LDSP_SB_SLLI,
                        LDSP_SB_SRLI, LDSP_SB_SRAI, LDSP_SB_SLTI, LDSP_SB_SLTIU};
  int rd = stress_data_dest();
  if (stress_swrite[rd]) return asm_nop();
  stress_swrite[rd] = 1'b1;
  case ($urandom_range(9))
    0, 1, 2, 3: return asm_sb_rr(rr[$urandom_range(12)], rd, stress_source(), stress_source());
    4, 5, 6: return asm_sb_ri(ri[$urandom_range(8)], rd, stress_source(), random_imm13());
    7: return asm_movi(rd, $urandom);
    8: return asm_movhi(rd, $urandom);
    default: return asm_mfc(rd, LDSP_CR_SCRATCH);
  endcase
endfunction

function automatic void stress_fill_ls(bit sink);
  logic [3:0] op = stress_op($urandom_range(1));
  case ($urandom_range(3))
    0: void'(stress_add_access(op, LDSP_LS_MODE_IDX, stress_base_reg(), stress_index_reg(), sink));
    1:
    void'(stress_add_access(op, LDSP_LS_MODE_OFF, 20 + $urandom_range(3),
                            stress_offset(op, 'h1f0, 'h1f0), sink));
    default:
    void'(stress_add_access(op, LDSP_LS_MODE_OFF, stress_base_reg(),
                            stress_offset(op, 'h1f0, 'h1f0), sink));
  endcase
endfunction

function automatic logic [31:0] stress_fill_vm();
  logic [5:0] opc = 6'($urandom_range(LDSP_VM_VMUL, LDSP_VM_ACLR));
  if (opc == LDSP_VM_VRD) begin
    int vd = $urandom_range(13);
    if (stress_vwrite[vd] || stress_vcount >= 2) return asm_vmac($urandom_range(3), 1, 2);
    stress_vwrite[vd] = 1'b1;
    stress_vcount++;
    return asm_vm(opc, $urandom_range(3), 0, vd, 0, 0, 0, $urandom_range(39));
  end
  if (opc == LDSP_VM_ACLR) return asm_aclr($urandom_range(3));
  return asm_vm(opc, $urandom_range(3), $urandom_range(15), $urandom_range(15),
                $urandom_range(2) == 0, $urandom_range(15), $urandom_range(1), 0);
endfunction

function automatic logic [31:0] stress_fill_va();
  logic [5:0] ops[24] = '{LDSP_VA_VADD, LDSP_VA_VSUB, LDSP_VA_VADDS, LDSP_VA_VSUBS, LDSP_VA_VSLL,
                          LDSP_VA_VSRL, LDSP_VA_VSRA, LDSP_VA_VAND, LDSP_VA_VOR, LDSP_VA_VXOR,
                          LDSP_VA_VMIN, LDSP_VA_VMAX, LDSP_VA_VCMPEQ, LDSP_VA_VCMPLT,
                          LDSP_VA_VCMPLE, LDSP_VA_VSEL, LDSP_VA_VRSUM, LDSP_VA_VRMAX,
                          LDSP_VA_VRMIN, LDSP_VA_VSHUF, LDSP_VA_VBCAST, LDSP_VA_VEXT,
                          LDSP_VA_VINS, LDSP_VA_VMOV};
  logic [5:0] opc = ops[$urandom_range(23)];
  int vd = $urandom_range(13);
  int rs = stress_source();
  if (va_writes_scalar(opc)) begin
    rs = stress_data_dest();
    if (stress_swrite[rs]) return asm_vanop();
    stress_swrite[rs] = 1'b1;
    vd = 0;
  end else begin
    if (stress_vwrite[vd] || stress_vcount >= 2) return asm_vanop();
    stress_vwrite[vd] = 1'b1;
    stress_vcount++;
  end
  return asm_va(opc, vd, $urandom_range(15), $urandom_range(15), rs, $urandom_range(15));
endfunction

// Fills free slots at random and emits the bundle. With sink set, a scalar load in the
// filler writes r14 or r15.
function automatic int stress_end(int fill_pct = 50, bit sink = 0);
  if (!stress_slots[LDSP_SLOT_LS] && $urandom_range(99) < fill_pct) stress_fill_ls(sink);
  if (!stress_slots[LDSP_SLOT_SB] && $urandom_range(99) < fill_pct) stress_add(stress_fill_sb());
  if (!stress_slots[LDSP_SLOT_VM] && $urandom_range(99) < fill_pct / 2)
    stress_add(stress_fill_vm());
  if (!stress_slots[LDSP_SLOT_VA] && $urandom_range(99) < fill_pct / 2)
    stress_add(stress_fill_va());
  if (stress_syls.size() == 0) stress_add(asm_nop());
  stress_syls.shuffle();
  return asm_bundle(stress_syls);
endfunction

function automatic int stress_filler(int fill_pct = 60, bit sink = 0);
  stress_begin();
  return stress_end(fill_pct, sink);
endfunction

function automatic void stress_nops_to(int syllable);
  while (((asm_here() >> 2) & 3) != syllable) void'(asm_b1(asm_nop()));
endfunction

// PRODUCERS OF ADDRESS REGISTERS
// Writes dest, a base (r10, r11), an index (r12, r13) or a pointer (r20 to r23), with a valid
// value from the SB ALU, the multiplier, the VA slot or a load, and emits the bundle.
function automatic int stress_producer(int dest, int kind);
  bit base = dest == 10 || dest == 11;
  bit pointer = dest >= 20;
  int block = (dest >= 22) ? STRESS_BLOCK1 : STRESS_BLOCK0;
  stress_begin();
  stress_swrite[dest] = 1'b1;
  if (pointer && (kind == 1 || kind == 2)) kind = 0;
  case (kind)
    0: begin
      if (pointer) stress_add(asm_addi(dest, 30, block - STRESS_WINDOW + 8 * $urandom_range(63)));
      else if (base)
        case ($urandom_range(2))
          0: stress_add(asm_add(dest, 30, stress_index_reg()));
          1: stress_add(asm_addi(dest, 30, 4 * $urandom_range('h3ff)));
          default: stress_add(asm_movi(dest, STRESS_WINDOW + 4 * $urandom_range('h3ff)));
        endcase
      else
        case ($urandom_range(2))
          0: stress_add(asm_andi(dest, stress_source(), 'h7fc));
          1: stress_add(asm_addi(dest, 0, 4 * $urandom_range('h1ff)));
          default: stress_add(asm_movi(dest, 4 * $urandom_range('h1ff)));
        endcase
    end
    1: begin
      if (base) stress_add(asm_mul(dest, stress_base_reg(), 9));
      else stress_add(asm_mul(dest, stress_index_reg(), 9));
    end
    2: begin
      if (base) stress_add(asm_vext(dest, 15, $urandom_range(15)));
      else
        case ($urandom_range(2))
          0: stress_add(asm_vext(dest, 14, $urandom_range(15)));
          1: stress_add(asm_vrmax(dest, 14));
          default: stress_add(asm_vrmin(dest, 14));
        endcase
    end
    default: begin
      int table_at = pointer ? STRESS_T_POINTER + 'h40 * stress_pointer_agu(dest) :
          base ? STRESS_T_BASE : STRESS_T_INDEX;
      logic [3:0] op = (!base && !pointer && $urandom_range(1)) ? LDSP_LS_LHU : LDSP_LS_LW;
      stress_add(asm_ls_off(op, dest, 8, table_at + 4 * $urandom_range(15)));
    end
  endcase
  return stress_end(50);
endfunction

// Pointer update of one post-modify access in the current mode of its AGU.
function automatic int stress_increment(int agu, logic [3:0] op);
  int align = (op == LDSP_LS_LB || op == LDSP_LS_LBU || op == LDSP_LS_SB) ? 1 : 4;
  case (stress_agu_mode[agu])
    LDSP_AGU_CIRC: return 4 * ($urandom_range(254) - 127);
    LDSP_AGU_BITREV: begin
      int steps[4] = '{'h100, 'h80, 'h180, 0};
      return steps[$urandom_range(3)];
    end
    default: return (align == 1 && $urandom_range(3) == 0) ? 0 : 4 * ($urandom_range(32) - 16);
  endcase
endfunction

// HOLD SOURCES
// Stores, then a load of the same, an overlapping or a neighbouring word through the same
// base, so the load holds in E1 until the stores drain. The load bundle is left open for the
// caller when keep_open is set.
function automatic void stress_overlap(int rb, int stores, bit keep_open, bit sink);
  int center = 'h60 + 4 * $urandom_range('hd0);
  logic [3:0] op;
  /* verilator unroll_disable */
  for (int s = 0; s < stores; s++) begin
    int spread = ($urandom_range(3) == 0) ? 'h44 : 8;
    stress_begin();
    op = stress_op(0);
    void'(stress_add_access(op, LDSP_LS_MODE_OFF, rb, stress_offset(op, center, spread), 0));
    void'(stress_end(40));
  end
  stress_begin();
  op = stress_op(1);
  if (!stress_add_access(op, LDSP_LS_MODE_OFF, rb, stress_offset(op, center, 6), sink))
    stress_add(asm_ls_off(LDSP_LS_VLD, 0, rb, stress_offset(LDSP_LS_VLD, center, 6)));
  op = stress_syls[0][26:23];
  stress_held_dest = (op >= LDSP_LS_LB && op <= LDSP_LS_LW) ? int'(stress_syls[0][22:18]) : -1;
  if (!keep_open) void'(stress_end(40, sink));
endfunction

// A run of unaligned vector stores and sub-word stores that fills the store buffer, then loads.
function automatic void stress_full_buffer();
  int rb = stress_base_reg();
  int count = $urandom_range(5, 10);
  /* verilator unroll_disable */
  for (int s = 0; s < count; s++) begin
    logic [3:0] op = ($urandom_range(2) == 0) ? stress_op(0) : LDSP_LS_VST;
    stress_begin();
    void'(stress_add_access(op, LDSP_LS_MODE_OFF, rb, stress_offset(op, 'h1f0, 'h1f0), 0));
    void'(stress_end(30));
  end
  stress_overlap(rb, 0, 0, 0);
endfunction

// BASE, INDEX OR POINTER FROM ONE OR TWO BUNDLES BEFORE
function automatic void stress_hazard(bit allow_pointer);
  int target_kind = $urandom_range(allow_pointer ? 3 : 1);
  int dest;
  int distance = ($urandom_range(2) == 0) ? 2 : 1;
  logic [3:0] op;
  bit load;
  case (target_kind)
    0: dest = 10 + $urandom_range(1);
    1: dest = 12 + $urandom_range(1);
    default: dest = 20 + $urandom_range(3);
  endcase

  // producer, or a post-modify access when the pointer is valid in this mode
  if (dest >= 20 && stress_agu_mode[stress_pointer_agu(dest)] == LDSP_AGU_CIRC &&
      $urandom_range(1)) begin
    op = stress_op($urandom_range(1));
    stress_begin();
    void'(stress_add_access(op, LDSP_LS_MODE_PM, dest,
                            stress_increment(stress_pointer_agu(dest), op), 0));
    void'(stress_end(50));
  end else begin
    void'(stress_producer(dest, $urandom_range(3)));
  end
  if (distance == 2) void'(stress_filler(60));

  // consumer, and for a pointer up to two more post-modify accesses on it
  load = $urandom_range(1);
  op = stress_op(load);
  stress_begin();
  if (dest >= 20) begin
    int chain = $urandom_range(2);
    if ($urandom_range(3) == 0)
      void'(stress_add_access(op, LDSP_LS_MODE_OFF, dest, stress_offset(op, 'h100, 'h100), 0));
    else
      void'(stress_add_access(op, LDSP_LS_MODE_PM, dest,
                              stress_increment(stress_pointer_agu(dest), op), 0));
    void'(stress_end(50));
    /* verilator unroll_disable */
    for (int c = 0; c < chain; c++) begin
      op = stress_op($urandom_range(1));
      stress_begin();
      void'(stress_add_access(op, LDSP_LS_MODE_PM, dest,
                              stress_increment(stress_pointer_agu(dest), op), 0));
      void'(stress_end(50));
    end
    return;
  end
  if (dest <= 11 && $urandom_range(1)) begin
    void'(stress_add_access(op, LDSP_LS_MODE_OFF, dest, stress_offset(op, 'h1f0, 'h1f0), 0));
    void'(stress_end(50));
    if ($urandom_range(1)) stress_overlap(dest, $urandom_range(1, 3), 0, 0);
    return;
  end
  if (dest <= 11) void'(stress_add_access(op, LDSP_LS_MODE_IDX, dest, stress_index_reg(), 0));
  else void'(stress_add_access(op, LDSP_LS_MODE_IDX, stress_base_reg(), dest, 0));
  void'(stress_end(50));

  // the same indexed word again, written and read with other sizes
  if ($urandom_range(1)) begin
    int rb = (dest <= 11) ? dest : 30;
    int ri = (dest <= 11) ? 18 : dest;
    op = stress_op(0);
    stress_begin();
    void'(stress_add_access(op, LDSP_LS_MODE_IDX, rb, ri, 0));
    void'(stress_end(40));
    op = stress_op(1);
    stress_begin();
    void'(stress_add_access(op, LDSP_LS_MODE_IDX, rb, ri, 0));
    void'(stress_end(40));
  end
endfunction

// A mode change of one AGU, with both its pointers set again and used at once. MTC is
// serializing, so the first post-modify access sees the new mode.
function automatic void stress_agu_switch();
  int agu = $urandom_range(1);
  int mode = $urandom_range(2);
  int pointer = 20 + 2 * agu;
  logic [31:0] value = (mode == LDSP_AGU_BITREV) ? (STRESS_BITREV_WIDTH << 4) | mode : mode;
  void'(asm_b1(asm_movi(6, value)));
  void'(asm_b1(asm_mtc(agu ? LDSP_CR_AM1 : LDSP_CR_AM0, 6)));
  stress_agu_mode[agu] = mode;
  if ($urandom_range(1)) begin
    asm_li(6, STRESS_BLOCK_LENGTH);
    void'(asm_b1(asm_mtc(agu ? LDSP_CR_AL1 : LDSP_CR_AL0, 6)));
  end
  void'(stress_producer(pointer + 1, ($urandom_range(1) == 0) ? 0 : 3));
  void'(stress_producer(pointer, ($urandom_range(1) == 0) ? 0 : 3));
  begin
    logic [3:0] op = stress_op($urandom_range(1));
    stress_begin();
    void'(stress_add_access(op, LDSP_LS_MODE_PM, pointer, stress_increment(agu, op), 0));
    void'(stress_end(40));
  end
endfunction

// POST-MODIFY GROUP
// In linear and bit-reversed mode the pointer is set first, so a group never runs far.
function automatic void stress_pointer_group();
  int pointer = 20 + $urandom_range(3);
  int agu = stress_pointer_agu(pointer);
  int uses = $urandom_range(1, 3);
  if (stress_agu_mode[agu] != LDSP_AGU_CIRC || $urandom_range(1))
    void'(stress_producer(pointer, ($urandom_range(1) == 0) ? 0 : 3));
  /* verilator unroll_disable */
  for (int u = 0; u < uses; u++) begin
    logic [3:0] op = stress_op($urandom_range(1));
    stress_begin();
    void'(stress_add_access(op, LDSP_LS_MODE_PM, pointer, stress_increment(agu, op), 0));
    void'(stress_end(50));
  end
endfunction

// TRANSFERS
// Bundle with the transfer syllable, after a held load or with the held load in it.
// With feed set, a branch compares the value of the held load before it.
function automatic int stress_transfer_bundle(logic [31:0] syl, bit preamble, bit feed = 0);
  if (preamble && $urandom_range(1)) begin
    stress_overlap(stress_base_reg(), $urandom_range(1, 2), 1, 1);
    stress_add(syl);
    return stress_end(40, 1);
  end
  if (preamble) begin
    stress_overlap(stress_base_reg(), $urandom_range(1, 2), 0, 0);
    if (feed && stress_held_dest >= 0) begin
      if (syl[28:23] == LDSP_SB_BEQ && syl[22:18] == syl[17:13]) syl[17:13] = 5'(stress_held_dest);
      syl[22:18] = 5'(stress_held_dest);
    end
  end
  stress_begin();
  stress_add(syl);
  return stress_end(50, 1);
endfunction

function automatic logic [31:0] stress_branch_syl(int off, output bit certain);
  logic [5:0] ops[6] = '{LDSP_SB_BEQ, LDSP_SB_BNE, LDSP_SB_BLT, LDSP_SB_BGE, LDSP_SB_BLTU,
                         LDSP_SB_BGEU};
  int a = stress_compare_source();
  certain = 0;
  case ($urandom_range(3))
    0: begin
      certain = 1;
      return asm_sb_br(LDSP_SB_BEQ, a, a, off);
    end
    1: begin
      certain = 1;
      return asm_sb_br(LDSP_SB_BGEU, a, 0, off);
    end
    default: return asm_sb_br(ops[$urandom_range(5)], a, stress_compare_source(), off);
  endcase
endfunction

function automatic void stress_shadow(int bundles);
  /* verilator unroll_disable */
  for (int b = 0; b < bundles; b++)
  if ($urandom_range(2) == 0) void'(asm_b1(asm_addi(1, 1, 1)));
  else void'(stress_filler(60));
endfunction

// Forward branch over a short shadow, often into the line being fetched.
function automatic void stress_branch_forward();
  bit certain;
  int at;
  int landing;
  int after;
  if ($urandom_range(1)) stress_nops_to($urandom_range(3));
  at = stress_transfer_bundle(stress_branch_syl(0, certain), $urandom_range(1), 1);
  after = asm_here();
  stress_shadow($urandom_range(3));
  landing = asm_here();
  asm_patch(at, landing);
  stress_note(at, STRESS_BRANCH, landing, after, certain);
endfunction

// Counted loop closed by a backward branch, with a body of one or two bundles, so the
// target is often in the same line.
function automatic void stress_branch_loop();
  int top;
  int at;
  bit certain;
  void'(asm_b1(asm_movi(7, $urandom_range(1, 3))));
  top = asm_here();
  if ($urandom_range(1)) stress_overlap(stress_base_reg(), 1, 0, 0);
  else void'(stress_filler(60));
  stress_begin();
  stress_add(asm_addi(7, 7, -1));
  stress_swrite[7] = 1'b1;
  void'(stress_end(40));
  at = stress_transfer_bundle(asm_bne(7, 0, 0), $urandom_range(1));
  asm_patch(at, top);
  stress_note(at, STRESS_BRANCH, top, asm_here(), 0);
endfunction

// J over a shadow, or a chain of jumps, J1 to B, B to A, A past the landing.
function automatic void stress_jumps();
  if ($urandom_range(1)) begin
    int at = stress_transfer_bundle(asm_j(0), $urandom_range(1));
    stress_shadow($urandom_range(2));
    asm_patch(at, asm_here());
    stress_note(at, STRESS_J, asm_here(), -1, 1);
  end else begin
    int first = stress_transfer_bundle(asm_j(0), 1);
    int a_at;
    int b_at;
    stress_begin();
    stress_add(asm_j(0));
    a_at = stress_end(40, 1);
    stress_begin();
    stress_add(asm_j(0));
    b_at = stress_end(40, 1);
    asm_patch(first, b_at);
    asm_patch(b_at, a_at);
    asm_patch(a_at, asm_here());
    stress_note(first, STRESS_J, b_at, -1, 1);
    stress_note(b_at, STRESS_J, a_at, -1, 1);
    stress_note(a_at, STRESS_J, asm_here(), -1, 1);
  end
endfunction

function automatic void stress_call();
  int sub = stress_subs[$urandom_range(stress_subs.size() - 1)];
  int at;
  case ($urandom_range(2))
    0: begin
      at = stress_transfer_bundle(asm_call(0), $urandom_range(1));
      asm_patch(at, sub);
      stress_note(at, STRESS_CALL, sub, -1, 1);
    end
    1: begin
      void'(asm_b1(asm_movi(17, sub)));
      if ($urandom_range(1)) void'(stress_filler(50));
      at = stress_transfer_bundle(asm_callr(17), 0);
      stress_note(at, STRESS_CALLR, sub, -1, 1);
    end
    default: begin
      int entry = $urandom_range(stress_subs.size() - 1);
      void'(asm_b1(asm_lw(17, 8, STRESS_T_TARGET + 4 * entry)));
      if ($urandom_range(1)) void'(stress_filler(50));
      at = stress_transfer_bundle(asm_callr(17), $urandom_range(1));
      stress_note(at, STRESS_CALLR, stress_subs[entry], -1, 1);
    end
  endcase
endfunction

// JR through r16 set by MOVI or loaded from the jump table, to a landing after a shadow.
function automatic void stress_jump_register();
  int at;
  int setter;
  bit from_table = $urandom_range(1) && stress_jump_entries < 16;
  int entry = stress_jump_entries;
  if (from_table) begin
    stress_jump_entries++;
    void'(asm_b1(asm_lw(16, 8, STRESS_T_TARGET + 4 * entry)));
  end else begin
    setter = asm_b1(asm_movi(16, 0));
  end
  if ($urandom_range(1)) void'(stress_filler(50));
  at = stress_transfer_bundle(asm_jr(16), $urandom_range(1));
  stress_shadow($urandom_range(2));
  if (from_table) stress_put_word(STRESS_TABLE + STRESS_T_TARGET + 4 * entry, asm_here());
  else asm_word(setter, asm_movi(16, asm_here()) | 32'h8000_0000);
  stress_note(at, STRESS_JR, asm_here(), -1, 1);
endfunction

// HARDWARE LOOPS
function automatic void stress_body_item(int level);
  case ($urandom_range(9))
    0, 1: stress_hazard(1);
    2: stress_pointer_group();
    3: stress_overlap(stress_base_reg(), $urandom_range(1, 3), 0, 0);
    4: if (stress_subs.size() > 0) stress_call();
    5: stress_branch_forward();
    6: stress_jumps();
    7: if (level == 1) stress_loop(0);
    default: void'(stress_filler(70));
  endcase
endfunction

function automatic void stress_loop(int level);
  int at;
  int start;
  int last;
  int items = $urandom_range(1, 3);
  bit shared_end = 0;
  logic [31:0] setup;

  // count from LOOPI, or from r6 written one or two bundles before
  case ($urandom_range(3))
    0: setup = asm_loopi(level, $urandom_range(4), 0);
    1: begin
      void'(asm_b1(asm_movi(6, $urandom_range(4))));
      setup = asm_loop(level, 6, 0);
    end
    2: begin
      void'(asm_b1(asm_andi(6, stress_source(), 3)));
      setup = asm_loop(level, 6, 0);
    end
    default: begin
      void'(asm_b1(asm_lw(6, 8, STRESS_T_COUNT + 4 * $urandom_range(15))));
      setup = asm_loop(level, 6, 0);
    end
  endcase
  if ($urandom_range(2) == 0) void'(stress_filler(40));
  at = stress_transfer_bundle(setup, $urandom_range(1));
  start = asm_here();

  // body, ending on a bundle that follows a held load or holds one
  /* verilator unroll_disable */
  for (int i = 0; i < items; i++) stress_body_item(level);
  if (level == 1 && $urandom_range(2) == 0) begin
    stress_loop(0);
    shared_end = 1;
  end
  if (!shared_end) begin
    if ($urandom_range(1)) begin
      stress_overlap(stress_base_reg(), $urandom_range(1, 2), 0, 0);
      last = stress_filler(50);
    end else begin
      stress_overlap(stress_base_reg(), $urandom_range(1, 2), 1, 0);
      last = stress_end(40);
    end
    stress_note(last, STRESS_LOOP_END, start, -1, 0);
  end
  asm_patch(at, asm_here());
  stress_note(at, STRESS_LOOP, start, asm_here(), 1);
endfunction

// SUBROUTINES
// No post-modify, loops, calls or branch loops inside, so a call from anywhere is safe.
function automatic int stress_subroutine();
  int entry = asm_here();
  int at;
  int items = $urandom_range(1, 3);
  /* verilator unroll_disable */
  for (int i = 0; i < items; i++)
  case ($urandom_range(3))
    0: stress_hazard(0);
    1: stress_overlap(stress_base_reg(), $urandom_range(1, 2), 0, 0);
    default: void'(stress_filler(70));
  endcase
  at = stress_transfer_bundle(asm_jr(31), 1);
  stress_note(at, STRESS_JR, -1, -1, 1);
  return entry;
endfunction

// PROGRAM
function automatic void stress_tables();
  /* verilator unroll_disable */
  for (int i = 0; i < 16; i++) begin
    logic [15:0] index = 16'(4 * $urandom_range('h1ff));
    logic [15:0] base = 16'(STRESS_WINDOW + 4 * $urandom_range('h3ff));
    iss_dmem[STRESS_TABLE+STRESS_T_VINDEX+2*i] = index[7:0];
    iss_dmem[STRESS_TABLE+STRESS_T_VINDEX+2*i+1] = index[15:8];
    iss_dmem[STRESS_TABLE+STRESS_T_VBASE+2*i] = base[7:0];
    iss_dmem[STRESS_TABLE+STRESS_T_VBASE+2*i+1] = base[15:8];
    stress_put_word(STRESS_TABLE + STRESS_T_BASE + 4 * i,
                    STRESS_WINDOW + 4 * $urandom_range('h3ff));
    stress_put_word(STRESS_TABLE + STRESS_T_INDEX + 4 * i, 4 * $urandom_range('h1ff));
    stress_put_word(STRESS_TABLE + STRESS_T_POINTER + 4 * i,
                    STRESS_BLOCK0 + 8 * $urandom_range(63));
    stress_put_word(STRESS_TABLE + STRESS_T_POINTER + 'h40 + 4 * i,
                    STRESS_BLOCK1 + 8 * $urandom_range(63));
    stress_put_word(STRESS_TABLE + STRESS_T_COUNT + 4 * i, $urandom_range(4));
    stress_put_word(STRESS_TABLE + STRESS_T_TARGET + 4 * i, 0);
  end
endfunction

function automatic void stress_setup();
  int skip;
  asm_prologue();
  asm_li(8, STRESS_TABLE);
  asm_li(30, STRESS_WINDOW);
  void'(asm_b1(asm_movi(9, 1)));
  /* verilator unroll_disable */
  for (int r = 1; r <= 5; r++) asm_li(r, $urandom);
  asm_li(14, $urandom);
  asm_li(15, $urandom);
  asm_li(10, STRESS_WINDOW + 4 * $urandom_range('h3ff));
  asm_li(11, STRESS_WINDOW + 4 * $urandom_range('h3ff));
  void'(asm_b1(asm_movi(12, 4 * $urandom_range('h1ff))));
  void'(asm_b1(asm_movi(13, 4 * $urandom_range('h1ff))));
  void'(asm_b1(asm_movi(18, 4 * $urandom_range('h1ff))));
  void'(asm_b1(asm_movi(19, 4 * $urandom_range('h1ff))));

  // both AGUs on their own 512-byte block, in a mode drawn per seed
  asm_li(6, STRESS_BLOCK0);
  void'(asm_b1(asm_mtc(LDSP_CR_AB0, 6)));
  asm_li(6, STRESS_BLOCK1);
  void'(asm_b1(asm_mtc(LDSP_CR_AB1, 6)));
  asm_li(6, STRESS_BLOCK_LENGTH);
  void'(asm_b1(asm_mtc(LDSP_CR_AL0, 6)));
  void'(asm_b1(asm_mtc(LDSP_CR_AL1, 6)));
  /* verilator unroll_disable */
  for (int agu = 0; agu < 2; agu++) begin
    int mode = $urandom_range(2);
    int value = (mode == LDSP_AGU_BITREV) ? (STRESS_BITREV_WIDTH << 4) | mode : mode;
    stress_agu_mode[agu] = mode;
    void'(asm_b1(asm_movi(6, value)));
    void'(asm_b1(asm_mtc(agu ? LDSP_CR_AM1 : LDSP_CR_AM0, 6)));
  end
  /* verilator unroll_disable */
  for (int p = 0; p < 4; p++)
    asm_li(20 + p, ((p < 2) ? STRESS_BLOCK0 : STRESS_BLOCK1) + 8 * $urandom_range(63));

  // v14 holds indices and v15 bases for VEXT, v0 to v13 and the accumulators random data
  void'(asm_b1(asm_vld(14, 8, STRESS_T_VINDEX)));
  void'(asm_b1(asm_vld(15, 8, STRESS_T_VBASE)));
  /* verilator unroll_disable */
  for (int v = 0; v < 14; v++) void'(asm_b1(asm_vld(v, 30, 2 * $urandom_range(0, 'hf00))));
  /* verilator unroll_disable */
  for (int a = 0; a < 4; a++) void'(asm_b1(asm_vmul(a, $urandom_range(13), $urandom_range(13))));

  // interrupts on a random set of lines
  stress_irq_enable = $urandom_range(1, 255);
  void'(asm_b1(asm_movi(6, stress_irq_enable)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 6)));
  void'(asm_b1(asm_movi(6, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 6)));
  void'(asm_b1(asm_movi(6, 0)));
  void'(asm_b1(asm_movi(7, 0)));
  stress_recent = '{1, 2, 3, 4};

  // subroutines, jumped over
  skip = asm_b1(asm_j(0));
  stress_subs.delete();
  /* verilator unroll_disable */
  for (int s = 0; s < 3; s++) begin
    stress_subs.push_back(stress_subroutine());
    stress_put_word(STRESS_TABLE + STRESS_T_TARGET + 4 * s, stress_subs[s]);
  end
  asm_patch(skip, asm_here());
  stress_note(skip, STRESS_J, asm_here(), -1, 1);
  stress_jump_entries = stress_subs.size();
endfunction

function automatic void stress_program(int items);
  int pick;
  int total;
  stress_transfers.delete();
  stress_tables();
  stress_setup();
  total = stress_mix.hazard + stress_mix.overlap + stress_mix.transfer + stress_mix.loop +
      stress_mix.agu;
  /* verilator unroll_disable */
  for (int n = 0; n < items && asm_here() < STRESS_CODE_END; n++) begin
    pick = $urandom_range(total - 1);
    if (pick < stress_mix.hazard) begin
      if ($urandom_range(3) == 0) stress_pointer_group();
      else stress_hazard(1);
      continue;
    end
    pick -= stress_mix.hazard;
    if (pick < stress_mix.overlap) begin
      if ($urandom_range(2) == 0) stress_full_buffer();
      else stress_overlap(stress_base_reg(), $urandom_range(1, 3), 0, 0);
      continue;
    end
    pick -= stress_mix.overlap;
    if (pick < stress_mix.transfer) begin
      case ($urandom_range(5))
        0: stress_branch_forward();
        1: stress_branch_loop();
        2: stress_jumps();
        3: stress_call();
        4: stress_jump_register();
        default: stress_loop(0);
      endcase
      continue;
    end
    pick -= stress_mix.transfer;
    if (pick < stress_mix.loop) stress_loop($urandom_range(1));
    else stress_agu_switch();
  end

  // the end halts again after any later run request
  stress_halt_pc = asm_b1(asm_halt());
  void'(asm_b1(asm_j(-1)));
  if (asm_here() > 'h2000) $fatal(1, "stress program runs into the DMA pages");
  if ($test$plusargs("STRESS_LIST")) begin
    /* verilator unroll_disable */
    for (int w = 0; w < asm_here() / 4; w++) $display("program %04h: %08h", 4 * w, iss_pmem[w]);
  end
endfunction

// PIPELINE ACTIVITY PER CYCLE
// Cycles are stamped as the commit checker stamps them. A cycle counts as busy when E1
// holds, the core is halted, DMA works on the program TCM or a program TCM injection is
// armed, the things that may lengthen a taken branch.
longint stress_stamp = 0;
bit stress_recording = 0;
bit stress_ptcm_busy = 0;
bit stress_inject_busy = 0;
int stress_busy_sum[$];
int stress_hold_total = 0;
bit stress_hold_now;
int stress_last;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    stress_stamp <= 0;
  end else begin
    if (stress_recording) begin
      stress_hold_now = u_core.ls_hold_e1 === 1'b1;
      stress_last = (stress_busy_sum.size() == 0) ? 0 : stress_busy_sum[$];
      while (longint'(stress_busy_sum.size()) < stress_stamp)
        stress_busy_sum.push_back(stress_last);
      stress_busy_sum.push_back(stress_last + int'(stress_hold_now || halted || stress_ptcm_busy ||
                                                    stress_inject_busy));
      stress_hold_total += int'(stress_hold_now);
    end
    stress_stamp <= stress_stamp + 1;
  end
end

// Replays as the trace shows them, for the report of a failing run.
always @(posedge clk) begin
  if (rst_n && stress_recording && u_core.u_commit.cm_trc_v && !u_core.u_commit.cm_trc_commit &&
      !u_core.u_commit.cm_trc_trap && !u_core.u_commit.cm_trc_irq && !u_core.u_commit.cm_trc_halt &&
      !u_core.u_commit.cm_trc_refetch)
    $display("[%0d] replay of the bundle at %04h", stress_stamp, u_core.u_commit.cm_trc_pc);
end

function automatic int stress_busy(longint from, longint to);
  int low;
  int high;
  if (from < 1) from = 1;
  if (to >= longint'(stress_busy_sum.size())) to = stress_busy_sum.size() - 1;
  if (to < from) return 1;
  low = stress_busy_sum[from-1];
  high = stress_busy_sum[to];
  return high - low;
endfunction

function automatic bit stress_event_in(longint from, longint to);
  /* verilator unroll_disable */
  foreach (iss_irq_cycle[i]) if (iss_irq_cycle[i] >= from && iss_irq_cycle[i] <= to) return 1;
  /* verilator unroll_disable */
  foreach (iss_halt_cycle[i]) if (iss_halt_cycle[i] >= from && iss_halt_cycle[i] <= to) return 1;
  /* verilator unroll_disable */
  foreach (iss_trap_cycle[i]) if (iss_trap_cycle[i] >= from && iss_trap_cycle[i] <= to) return 1;
  return 0;
endfunction

// TAKEN-TRANSFER COST
// The cost is the number of cycles between the commits of the transfer and of its target,
// less one. With no E1 hold and no program TCM contention from five cycles before the
// transfer commits to the commit of the target, a taken transfer costs at most 2, and
// exactly 2 when it committed the cycle after the bundle before it. A transfer that waited
// in R for an operand of another slot may send its redirect while it waits, which hides part
// of the cost. A transfer or target that replayed is left out, because the repair may hold a
// line bank.
function automatic void stress_penalties();
  int clean_count[STRESS_KINDS];
  int clean_low[STRESS_KINDS];
  int clean_high[STRESS_KINDS];
  int held_count[STRESS_KINDS];
  int held_low[STRESS_KINDS];
  int held_high[STRESS_KINDS];
  int reported = 0;
  /* verilator unroll_disable */
  for (int k = 0; k < STRESS_KINDS; k++) begin
    clean_count[k] = 0;
    held_count[k] = 0;
    clean_low[k] = 1000;
    held_low[k] = 1000;
    clean_high[k] = 0;
    held_high[k] = 0;
  end
  /* verilator unroll_disable */
  for (int k = 0; k + 1 < iss_commit_pc.size(); k++) begin
    int pc = int'(iss_commit_pc[k]);
    int next = int'(iss_commit_pc[k+1]);
    stress_transfer_t t;
    int cost;
    bit taken;
    bit clean;
    bit waited;
    if (!stress_transfers.exists(pc)) continue;
    t = stress_transfers[pc];
    case (t.kind)
      STRESS_BRANCH: taken = (next == t.target) && (t.certain || t.target != t.other);
      STRESS_LOOP: taken = next == t.target || next == t.other;
      STRESS_LOOP_END: taken = next == t.target;
      default: taken = t.target < 0 || next == t.target;
    endcase
    if (!taken || iss_commit_replays[k] != 0 || iss_commit_replays[k+1] != 0) continue;
    if (stress_event_in(iss_commit_cycle[k], iss_commit_cycle[k+1])) continue;
    if (next >= HANDLER_PC) continue;
    cost = int'(iss_commit_cycle[k+1] - iss_commit_cycle[k]) - 1;
    clean = stress_busy(iss_commit_cycle[k] - 5, iss_commit_cycle[k+1]) == 0;
    waited = k == 0 || iss_commit_cycle[k] - iss_commit_cycle[k-1] != 1;
    if (clean) begin
      clean_count[t.kind]++;
      if (cost < clean_low[t.kind]) clean_low[t.kind] = cost;
      if (cost > clean_high[t.kind]) clean_high[t.kind] = cost;
      if (t.kind != STRESS_LOOP_END && (cost > 2 || (cost != 2 && !waited)) && reported < 5) begin
        fail($sformatf("%s at %04h to %04h at cycle %0d, %0d after the one before: cost %0d, %s",
                       stress_kind_name[t.kind], pc, next, iss_commit_cycle[k],
                       (k == 0) ? 0 : iss_commit_cycle[k] - iss_commit_cycle[k-1], cost,
                       waited ? "expected at most 2" : "expected 2"));
        reported++;
      end
    end else begin
      held_count[t.kind]++;
      if (cost < held_low[t.kind]) held_low[t.kind] = cost;
      if (cost > held_high[t.kind]) held_high[t.kind] = cost;
    end
  end
  /* verilator unroll_disable */
  for (int k = 0; k < STRESS_KINDS; k++)
  $display("transfer cost %s: %0d clean (%0d to %0d cycles), %0d held or contended (%0d to %0d)",
           stress_kind_name[k], clean_count[k], clean_count[k] ? clean_low[k] : 0,
           clean_count[k] ? clean_high[k] : 0, held_count[k], held_count[k] ? held_low[k] : 0,
           held_count[k] ? held_high[k] : 0);
endfunction

// DMA
// Each phase streams reads and writes into one TCM or both, then waits for the port to go
// idle and compares every channel's longest wait with the same phase kind measured while
// the core was halted.
localparam int STRESS_PHASE_DTCM = 0;
localparam int STRESS_PHASE_PTCM = 1;
localparam int STRESS_PHASE_BOTH = 2;

int stress_dma_idle[3][5];
int stress_dma_worst = 0;
int stress_dma_phases = 0;
bit stress_stop_dma = 0;
string stress_channel[5] = '{"AW", "W", "AR", "R", "B"};

function automatic void stress_dma_queue(bit program_side, bit write);
  logic [31:0] page;
  if (program_side) page = write ? STRESS_PTCM_WRITE : STRESS_PTCM_READ;
  else page = write ? STRESS_DTCM_WRITE : STRESS_DTCM_READ;
  void'(dma_random(write, page + 'h1000 * $urandom_range(1), stress_mix.full_pct));
endfunction

task automatic stress_dma_phase(int kind, int length, output int seen[5]);
  longint phase_end = cycle + length;
  axi_clear_waits();
  stress_ptcm_busy = kind != STRESS_PHASE_DTCM;
  while (cycle < phase_end && !stress_stop_dma) begin
    if (axi_ar_q.size() + axi_r_q.size() < 2)
      stress_dma_queue(kind == STRESS_PHASE_BOTH ? 1'($urandom_range(1)) :
                       kind == STRESS_PHASE_PTCM, 0);
    if (axi_w_q.size() + axi_b_q.size() < 2)
      stress_dma_queue(kind == STRESS_PHASE_BOTH ? 1'($urandom_range(1)) :
                       kind == STRESS_PHASE_PTCM, 1);
    @(posedge clk);
  end
  axi_wait_idle();
  stress_ptcm_busy = 0;
  dma_latency(seen);
endtask

task automatic stress_dma_calibrate();
  /* verilator unroll_disable */
  for (int kind = 0; kind < 3; kind++) begin
    int seen[5];
    stress_dma_phase(kind, 400, seen);
    /* verilator unroll_disable */
    for (int ch = 0; ch < 5; ch++) stress_dma_idle[kind][ch] = seen[ch];
  end
endtask

task automatic stress_dma_run();
  while (!stress_stop_dma) begin
    int kind = ($urandom_range(99) < stress_mix.dma_ptcm) ? 1 + $urandom_range(1) : 0;
    int seen[5];

    // a quiet phase now and then, where taken branches can be timed without contention
    if ($urandom_range(4) == 0) begin
      repeat ($urandom_range(100, 300)) @(posedge clk);
      continue;
    end
    stress_dma_phase(kind, $urandom_range(150, 500), seen);
    stress_dma_phases++;
    /* verilator unroll_disable */
    for (int ch = 0; ch < 5; ch++) begin
      int wait_cycles = seen[ch] - stress_dma_idle[kind][ch];
      if (wait_cycles > stress_dma_worst) stress_dma_worst = wait_cycles;
      check(wait_cycles <= 16, $sformatf("DMA %s wait %0d cycles above idle, phase ending %0d",
                                         stress_channel[ch], wait_cycles, cycle));
    end
  end
endtask

// DISTURBANCES
int stress_irq_events = 0;
int stress_halt_events = 0;
int stress_hot_injections = 0;
int stress_cold_injections = 0;
bit stress_stop_disturb = 0;
bit [511:0] stress_cold_dtcm_used;
bit [511:0] stress_cold_ptcm_used;

function automatic bit stress_at_end();
  return int'(iss_pc) == stress_halt_pc || int'(iss_pc) == stress_halt_pc + 4;
endfunction

function automatic bit stress_done();
  return halted && int'(iss_pc) == stress_halt_pc + 4 && iss_halted;
endfunction

task automatic stress_resume(bit by_line);
  int waited = 0;
  if (by_line) begin
    #1 halt_in = 1'b0;
    repeat (4) @(posedge clk);
    #1 run_in = 1'b1;
    repeat (4) @(posedge clk);
    #1 run_in = 1'b0;
  end else begin
    apb_write(LDSP_APB_CTRL, 32'h1);
  end
  if (stress_at_end()) return;
  while (halted && waited < 20) begin
    @(posedge clk);
    waited++;
  end
  check(!halted, $sformatf("core did not resume at cycle %0d", cycle));
endtask

task automatic stress_interrupt();
  int line = $urandom_range(7);
  int taken = iss_irqs;
  int waited = 0;
  if ($urandom_range(4) != 0) while (!stress_irq_enable[line]) line = $urandom_range(7);
  u_irq.set_line(line, 1'b1);
  while (iss_irqs == taken && waited < 80) begin
    @(posedge clk);
    waited++;
  end
  u_irq.set_line(line, 1'b0);
  stress_irq_events++;
endtask

task automatic stress_halt_line();
  #1 halt_in = 1'b1;
  wait_until_halted(2000);
  repeat ($urandom_range(1, 20)) @(posedge clk);
  stress_halt_events++;
  stress_resume(1);
endtask

// A register, accumulator or TCM word the program uses, flipped in a short halt so that no
// read in flight races the flip and the model learns of it exactly.
task automatic stress_inject_hot();
  logic [3:0] arrays[5] = '{LDSP_ARR_SRF, LDSP_ARR_VRF, LDSP_ARR_ACC, LDSP_ARR_DTCM, LDSP_ARR_PTCM};
  int kind = $urandom_range(4);
  logic [3:0] array = arrays[kind];
  int index;
  int width;
  logic [71:0] mask;
  int busy_registers[16] = '{1, 2, 3, 4, 5, 8, 9, 10, 11, 12, 13, 20, 21, 22, 23, 30};
  bit often = $urandom_range(2) != 0;

  // mostly state the program reads often: address registers, v14, v15 and the tables
  case (kind)
    0: index = often ? busy_registers[$urandom_range(15)] : $urandom_range(31);
    1: index = often ? 14 * 8 + $urandom_range(15) : $urandom_range(127);
    2: index = $urandom_range(63);
    3: index = often ? STRESS_TABLE + 4 * $urandom_range('h6f) :
        STRESS_WINDOW + 4 * $urandom_range('h7ff);
    default: index = 8 * $urandom_range(stress_halt_pc >> 3);
  endcase
  width = (kind == 4) ? 72 : (kind == 2) ? 47 : 39;

  // one flip per code word, and per DMA beat in the data TCM
  if (flip_of(array, index) != 0) return;
  if (kind == 3 && iss_dword_flip[(index>>2)^1] != 0) return;
  apb_write(LDSP_APB_CTRL, 32'h2);
  wait_until_halted(2000);
  repeat (60) @(posedge clk);
  mask = 72'h1 << $urandom_range(width - 1);
  $display("[%0d] injection into array %0d index %0h mask %018h while halted at %04h", stress_stamp,
           array, index, mask, iss_pc);
  inject_now(array, index, mask, "hot injection");
  stress_hot_injections++;
  stress_resume(0);
endtask

// A TCM word nothing reads until the end, flipped while the core runs, so the injection
// meets fetch, the core access and DMA at its bank.
task automatic stress_inject_cold();
  int slot = $urandom_range(511);
  if ($urandom_range(1)) begin
    if (stress_cold_dtcm_used[slot]) return;
    stress_cold_dtcm_used[slot] = 1'b1;
    inject_now(LDSP_ARR_DTCM, STRESS_DTCM_COLD + 8 * slot + 4 * $urandom_range(1),
               72'h1 << $urandom_range(38), "cold DTCM");
  end else begin
    if (stress_cold_ptcm_used[slot]) return;
    stress_cold_ptcm_used[slot] = 1'b1;
    stress_inject_busy = 1;
    inject_now(LDSP_ARR_PTCM, STRESS_PTCM_COLD + 8 * slot, 72'h1 << $urandom_range(71),
               "cold PTCM");
    repeat (4) @(posedge clk);
    stress_inject_busy = 0;
  end
  stress_cold_injections++;
endtask

task automatic stress_disturb();
  int total = stress_mix.irq + stress_mix.halt + stress_mix.inject_hot + stress_mix.inject_cold;
  while (!stress_stop_disturb) begin
    int pick;
    repeat ($urandom_range(30, 250)) @(posedge clk);
    if (stress_stop_disturb || stress_done() || test_errors != 0 || iss_check_errors != 0) break;
    pick = $urandom_range(total - 1);
    if (pick < stress_mix.irq) begin
      stress_interrupt();
      continue;
    end
    pick -= stress_mix.irq;
    if (pick < stress_mix.halt) begin
      stress_halt_line();
      continue;
    end
    pick -= stress_mix.halt;
    if (pick < stress_mix.inject_hot) stress_inject_hot();
    else stress_inject_cold();
  end
endtask

// END OF RUN
// Every TCM word still flipped is read once by DMA, which corrects and logs it.
task automatic stress_read_flips();
  /* verilator unroll_disable */
  for (int beat = 0; beat < 8192; beat++) begin
    if (iss_dword_flip[2*beat] == 0 && iss_dword_flip[2*beat+1] == 0) continue;
    void'(axi_read(8 * beat, 1, 3, AXI_INCR));
    axi_wait_idle();
    iss_dma_read(8 * beat);
  end
  /* verilator unroll_disable */
  for (int word = 0; word < 4096; word++) begin
    if (iss_pword_flip[word] == 0) continue;
    void'(axi_read(LDSP_AXI_PTCM_BASE + 8 * word, 1, 3, AXI_INCR));
    axi_wait_idle();
    iss_dma_read(LDSP_AXI_PTCM_BASE + 8 * word);
  end
  repeat (10) @(posedge clk);
endtask

task automatic test_stress(string flavour, int seed);
  longint started;
  int limit = 150000;
  logic [31:0] replays;
  prepare_memories(seed);
  void'($urandom(seed * 6151 + flavour.len()));
  case (flavour)
    "mem":
    stress_mix = '{hazard: 45, overlap: 30, transfer: 10, loop: 10, agu: 5, dma_ptcm: 30,
                   full_pct: 60, irq: 30, halt: 20, inject_hot: 30, inject_cold: 20};
    "branch":
    stress_mix = '{hazard: 15, overlap: 10, transfer: 50, loop: 25, agu: 0, dma_ptcm: 60,
                   full_pct: 40, irq: 30, halt: 20, inject_hot: 25, inject_cold: 25};
    default:
    stress_mix = '{hazard: 30, overlap: 20, transfer: 25, loop: 20, agu: 5, dma_ptcm: 50,
                   full_pct: 50, irq: 25, halt: 25, inject_hot: 25, inject_cold: 25};
  endcase
  max_cycles = 1_000_000;
  stress_program(160);

  reset_core();
  load_program();
  load_data();
  clear_trace();
  axi_abort();
  axi_gap_pct = 10;
  axi_stall_pct = 0;
  axi_check_data = 1;
  stress_cold_dtcm_used = '0;
  stress_cold_ptcm_used = '0;
  stress_dma_calibrate();

  inject_tell_model = 1;
  iss_check_on = 1;
  stress_busy_sum.delete();
  stress_recording = 1;
  start_core();
  started = cycle;
  stress_stop_dma = 0;
  stress_stop_disturb = 0;
  fork
    stress_dma_run();
    stress_disturb();
    begin
      while (!stress_done() && cycle - started < limit && test_errors == 0 &&
             iss_check_errors == 0)
        @(posedge clk);
      stress_stop_disturb = 1;
      stress_stop_dma = 1;
    end
  join
  if (test_errors == 0 && iss_check_errors == 0) wait_until_halted(limit);
  check(stress_done(), $sformatf("program did not reach its end within %0d cycles", limit));
  stress_recording = 0;
  axi_wait_idle();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  settle();

  stress_read_flips();
  compare_state();
  compare_ptcm(LDSP_AXI_PTCM_BASE, LDSP_AXI_PTCM_BASE + LDSP_AXI_PTCM_SIZE);
  expect_model_log("stress");
  read_apb(LDSP_APB_REPLAYS, replays);
  check(replays == iss_replays, $sformatf("REPLAYS %0d, model %0d", replays, iss_replays));
  check(iss_trap_cycle.size() == 0, $sformatf("%0d traps in a program that raises none",
                                              iss_trap_cycle.size()));
  check(stress_hold_total > 0, "no E1 hold in the whole run");
  inject_tell_model = 0;
  stress_penalties();
  $display("stress %s seed %0d: %0d bundles, %0d cycles, %0d E1 hold cycles, %0d DMA phases",
           flavour, seed, iss_commits, cycle - started, stress_hold_total, stress_dma_phases);
  $display("stress %s seed %0d: %0d interrupts raised and %0d taken, %0d halts, %0d upsets",
           flavour, seed, stress_irq_events, iss_irqs, stress_halt_events,
           stress_hot_injections + stress_cold_injections);
  $display("stress %s seed %0d: %0d upsets while halted, %0d while running, %0d replays",
           flavour, seed, stress_hot_injections, stress_cold_injections, iss_replays);
  $display("MEASURE stress_dma_max_wait %0d", stress_dma_worst);
endtask

// Names are stress_<flavour>_s<seed>, for example stress_branch_s4.
task automatic stress_test(input string name, output bit known);
  string flavour;
  int seed;
  int at = -1;
  known = 0;
  if (name.len() < 10 || name.substr(0, 6) != "stress_") return;
  /* verilator unroll_disable */
  for (int i = name.len() - 1; i > 7; i--)
  if (name.substr(i, i + 1) == "_s") begin
    at = i;
    break;
  end
  if (at < 0) return;
  flavour = name.substr(7, at - 1);
  seed = name.substr(at + 2, name.len() - 1).atoi();
  if (flavour != "mem" && flavour != "branch" && flavour != "mix") return;
  if (seed <= 0) return;
  known = 1;
  test_stress(flavour, seed);
endtask
