// SHARED PROGRAM PIECES
// r25 to r29 belong to the trap handler: r26 holds the bytes to skip after a trap, r27 and r28
// receive EPC and CAUSE, and r29 counts traps and interrupts.
localparam int HANDLER_PC = 'h7000;
localparam int DATA_AREA = 'h4000;  // r8 points here

// Full 32-bit constant in two bundles: the low half zero-extended, then the high half.
function automatic void asm_li(int rd, logic [31:0] value);
  void'(asm_b1(asm_movi(rd, {2'b00, value[15:0]})));
  void'(asm_b1(asm_movhi(rd, value[31:16])));
endfunction

function automatic void asm_filler(int count);
  /* verilator unroll_disable */
  for (int i = 0; i < count; i++) void'(asm_b1(asm_addi(24, 24, 1)));
endfunction

// Places the handler, then points TVEC at it from the start of the program. An interrupt
// returns to EPC, a trap skips r26 bytes past it.
function automatic void asm_prologue();
  int resume = asm_here();
  asm_org(HANDLER_PC);
  void'(asm_b1(asm_mfc(28, LDSP_CR_CAUSE)));
  void'(asm_b1(asm_mfc(27, LDSP_CR_EPC)));
  void'(asm_b1(asm_addi(29, 29, 1)));
  void'(asm_b1(asm_blt(28, 0, 2)));
  void'(asm_b1(asm_add(27, 27, 26)));
  void'(asm_b1(asm_mtc(LDSP_CR_EPC, 27)));
  void'(asm_b1(asm_rft()));
  asm_org(resume);
  asm_li(25, HANDLER_PC);
  void'(asm_b1(asm_mtc(LDSP_CR_TVEC, 25)));
  void'(asm_b1(asm_movi(26, 4)));
  asm_li(8, DATA_AREA);
endfunction

function automatic void asm_skip_next(int bytes);
  void'(asm_b1(asm_movi(26, bytes)));
endfunction

function automatic void asm_end();
  void'(asm_b1(asm_halt()));
endfunction

// Bundle of the given syllables with the slot order rotated, so every slot is seen first.
function automatic int asm_rotated(logic [31:0] syls[$], int rotate);
  logic [31:0] order[$];
  /* verilator unroll_disable */
  for (int k = 0; k < syls.size(); k++) order.push_back(syls[(k+rotate)%syls.size()]);
  return asm_bundle(order);
endfunction

// Pads with one-syllable bundles until the cursor sits at the given syllable of a line.
function automatic void asm_align_line(int syllable);
  while (((asm_here() >> 2) & 3) != syllable) void'(asm_b1(asm_addi(24, 24, 1)));
endfunction

// ALU
task automatic test_scalar_alu();
  asm_prologue();
  /* verilator unroll_disable */
  for (int r = 1; r < 24; r++) asm_li(r, $urandom);
  asm_li(1, 32'h8000_0000);
  asm_li(2, 32'h7fff_ffff);
  asm_li(3, 32'hffff_ffff);
  asm_li(4, 0);
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) begin
    int rs1 = 1 + i;
    int rs2 = 23 - i;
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
  asm_end();
  run_program();
endtask

// BRANCHES AND JUMPS
task automatic test_scalar_branch();
  logic [31:0] values[4] = '{32'hffff_ffff, 32'h1, 32'h8000_0000, 32'h0};
  int at;
  int call_at;
  asm_prologue();
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) asm_li(1 + i, values[i]);
  asm_li(5, 1);
  /* verilator unroll_disable */
  for (int a = 1; a <= 5; a++) begin
    /* verilator unroll_disable */
    for (int b = 1; b <= 5; b++) begin
      void'(asm_b1(asm_beq(a, b, 2)));
      void'(asm_b1(asm_addi(10, 10, 1)));
      void'(asm_b1(asm_bne(a, b, 2)));
      void'(asm_b1(asm_addi(11, 11, 1)));
      void'(asm_b1(asm_blt(a, b, 2)));
      void'(asm_b1(asm_addi(12, 12, 1)));
      void'(asm_b1(asm_bge(a, b, 2)));
      void'(asm_b1(asm_addi(13, 13, 1)));
      void'(asm_b1(asm_bltu(a, b, 2)));
      void'(asm_b1(asm_addi(14, 14, 1)));
      void'(asm_b1(asm_bgeu(a, b, 2)));
      void'(asm_b1(asm_addi(15, 15, 1)));
    end
  end

  // backward branch and jump
  void'(asm_b1(asm_movi(6, 3)));
  at = asm_b1(asm_addi(6, 6, -1));
  void'(asm_b2(asm_addi(16, 16, 1), asm_lsnop()));
  void'(asm_b1(asm_bne(6, 0, (at - asm_here()) / 4)));
  at = asm_b1(asm_j(0));
  void'(asm_b1(asm_addi(17, 17, 1)));
  asm_patch(at, asm_here());

  // calls through both forms
  call_at = asm_b1(asm_call(0));
  at = asm_b1(asm_j(0));
  asm_patch(call_at, asm_here());
  void'(asm_b1(asm_addi(18, 31, 0)));
  void'(asm_b2(asm_jr(31), asm_lsnop()));
  asm_patch(at, asm_here());
  asm_li(7, asm_here() + 16);
  void'(asm_b1(asm_callr(7)));
  void'(asm_b1(asm_addi(19, 31, 0)));
  at = asm_b1(asm_j(0));
  void'(asm_b1(asm_addi(20, 20, 1)));
  void'(asm_b1(asm_jr(31)));
  asm_patch(at, asm_here());

  // JR drops the low two bits
  asm_li(8, asm_here() + 12 + 3);
  void'(asm_b1(asm_jr(8)));
  void'(asm_b1(asm_addi(21, 21, 1)));
  void'(asm_b1(asm_addi(22, 22, 1)));
  asm_end();
  run_program();
endtask

// DEPENDENT PAIRS
// Producer classes: 0 ALU, 1 MUL, 2 load, 3 post-modified pointer, 4 VALU scalar.
// Consumers: 0 add (E1), 1 store data (E1), 2 load base (E1), 3 VALU scalar source (E1),
// 4 branch (R), 5 JR (R), 6 LOOP count (R).
function automatic int producer_bundles(int kind);
  return (kind == 2 || kind == 3) ? 3 : 4;
endfunction

function automatic void asm_producer(int kind, int rd, logic [31:0] value, int slot_addr);
  case (kind)
    0: begin
      void'(asm_b1(asm_addi(23, 0, 0)));
      asm_li(9, value);
      void'(asm_b1(asm_addi(rd, 9, 0)));
    end
    1: begin
      asm_li(9, value);
      void'(asm_b1(asm_movi(23, 1)));
      void'(asm_b1(asm_mul(rd, 9, 23)));
    end
    2: begin
      /* verilator unroll_disable */
      for (int k = 0; k < 4; k++) iss_dmem[slot_addr+k] = value[8*k+:8];
      asm_li(9, slot_addr);
      void'(asm_b1(asm_lw(rd, 9, 0)));
    end
    3: begin
      asm_li(rd, value - 4);
      void'(asm_b1(asm_lw_pm(9, rd, 0, 4)));
    end
    default: begin
      asm_li(9, value);
      void'(asm_b1(asm_vbcast(9, 9)));
      void'(asm_b1(asm_vext(rd, 9, 5)));
    end
  endcase
endfunction

task automatic test_scalar_hazard();
  int slot_addr = DATA_AREA;
  asm_prologue();
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 0)));
  /* verilator unroll_disable */
  for (int consumer = 0; consumer < 7; consumer++) begin
    /* verilator unroll_disable */
    for (int kind = 0; kind < 5; kind++) begin
      /* verilator unroll_disable */
      for (int distance = 1; distance <= 4; distance++) begin
        logic [31:0] value;
        int producer_end;
        int rd = 10 + distance;

        // The consumed value must be usable: an address, a jump target or a small count.
        // The producer is the last bundle emitted by asm_producer, so the consumer lands
        // exactly distance bundles later.
        case (consumer)
          2: value = DATA_AREA + 'h100 + 4 * distance;
          5: value = asm_here() + 4 * (producer_bundles(kind) + distance);
          6: value = 4;
          default: value = ($urandom & 32'h0000_7ffc) | 32'h100;
        endcase
        asm_producer(kind, rd, value, slot_addr);
        slot_addr += 4;
        asm_filler(distance - 1);
        producer_end = asm_here();
        case (consumer)
          0: void'(asm_b1(asm_add(20, rd, rd)));
          1: begin
            void'(asm_b1(asm_sw(rd, 8, 'h800 + 4 * distance)));
          end
          2: void'(asm_b1(asm_lw(20, rd, 0)));
          3: void'(asm_b1(asm_vbcast(3, rd)));
          4: begin
            void'(asm_b1(asm_beq(rd, 0, 2)));
            void'(asm_b1(asm_addi(21, 21, 1)));
          end
          5: begin
            if (producer_end + 4 != value) fail($sformatf("hazard layout: jr target %04h", value));
            void'(asm_b1(asm_jr(rd)));
          end
          default: begin
            void'(asm_b1(asm_loop(0, rd, 1)));
            void'(asm_b1(asm_addi(22, 22, 1)));
          end
        endcase
      end
    end
  end
  asm_end();
  run_program(40000);
endtask

// BUNDLE LENGTHS AND LINE OFFSETS
task automatic test_scalar_bundles();
  asm_prologue();
    void'(asm_b1(asm_movi(2, 3)));
  /* verilator unroll_disable */
  for (int len = 1; len <= 4; len++) begin
    /* verilator unroll_disable */
    for (int offset = 0; offset < 4; offset++) begin
      /* verilator unroll_disable */
      for (int rotate = 0; rotate < len; rotate++) begin
        logic [31:0] syls[$];
        asm_align_line(offset);
        syls.push_back(asm_addi(10, 10, len));
        if (len > 1) syls.push_back(asm_lw(11, 8, 4 * offset));
        if (len > 2) syls.push_back(asm_vadd(1, 1, 2));
        if (len > 3) syls.push_back(asm_vmac(0, 1, 1));
        void'(asm_rotated(syls, rotate));
      end
    end
  end
  asm_end();
  run_program();
endtask

// BRANCH PENALTY
// Every branch and target syllable offset; the target must commit exactly three cycles
// after the branch, one for the bundle spacing and two for the penalty.
task automatic test_scalar_branch_penalty();
  int branches[$];
  int targets[$];
  asm_prologue();
  asm_filler(8);
  /* verilator unroll_disable */
  for (int kind = 0; kind < 2; kind++) begin
    /* verilator unroll_disable */
    for (int from = 0; from < 4; from++) begin
      /* verilator unroll_disable */
      for (int to = 0; to < 4; to++) begin
        int at;
        asm_align_line(from);
        at = (kind == 0) ? asm_b1(asm_j(0)) : asm_b2(asm_lsnop(), asm_beq(0, 0, 0));
        asm_filler(3);
        asm_align_line(to);
        asm_patch(at, asm_here());
        branches.push_back(at);
        targets.push_back(asm_here());
        asm_filler(4);
      end
    end
  end
  asm_end();
  run_program();
  /* verilator unroll_disable */
  foreach (branches[i]) begin
    int found = 0;
    /* verilator unroll_disable */
    for (int k = 0; k + 1 < iss_commit_pc.size(); k++) begin
      if (iss_commit_pc[k] != 15'(branches[i])) continue;
      found = 1;
      check(iss_commit_pc[k+1] == 15'(targets[i]), $sformatf("branch at %04h went to %04h",
                                                            branches[i], iss_commit_pc[k+1]));
      check(iss_commit_cycle[k+1] - iss_commit_cycle[k] - 1 == 2,
            $sformatf("branch %04h to %04h: penalty %0d cycles, expected 2", branches[i],
                      targets[i], iss_commit_cycle[k+1] - iss_commit_cycle[k] - 1));
    end
    check(found == 1, $sformatf("branch at %04h not committed", branches[i]));
  end
endtask

// HARDWARE LOOPS
// Body of the given number of bundles, each of the given length, with an optional taken
// branch or loop setup at one body position.
function automatic void asm_loop_body(int bundles, int len, int special, int position);
  /* verilator unroll_disable */
  for (int b = 0; b < bundles; b++) begin
    logic [31:0] syls[$];
    if (b == position && special == 1) syls.push_back(asm_beq(0, 0, len));
    else if (b == position && special == 2) syls.push_back(asm_loopi(1, 2, len));
    else syls.push_back(asm_addi(10 + b, 10 + b, 1));
    if (len > 1) syls.push_back(asm_lw(20, 8, 4 * b));
    if (len > 2) syls.push_back(asm_vadd(1, 1, 2));
    if (len > 3) syls.push_back(asm_vmac(0, 1, 1));
    void'(asm_bundle(syls));
  end
endfunction

task automatic test_scalar_loops();
  asm_prologue();
  
  // single level: 1 to 4 bundles, spans of one to three lines, counts 1 to 3
  /* verilator unroll_disable */
  for (int bundles = 1; bundles <= 4; bundles++) begin
    /* verilator unroll_disable */
    for (int len = 1; len <= 4; len++) begin
      /* verilator unroll_disable */
      for (int count = 1; count <= 3; count++) begin
        int at;
        if (bundles * len > 12) continue;
        asm_align_line((bundles + len + count) % 4);
        at = asm_b1(asm_loopi(0, count, 0));
        asm_loop_body(bundles, len, 0, -1);
        asm_patch(at, asm_here());
        void'(asm_b1(asm_addi(23, 23, 1)));
      end
    end
  end

  // count from a register, and a count of zero
  /* verilator unroll_disable */
  for (int count = 0; count <= 3; count++) begin
    int at;
    void'(asm_b1(asm_movi(2, count)));
    at = asm_b1(asm_loop(0, 2, 0));
    asm_loop_body(2, 2, 0, -1);
    asm_patch(at, asm_here());
  end

  // nested, with separate and shared ends
  /* verilator unroll_disable */
  for (int outer = 1; outer <= 3; outer++) begin
    /* verilator unroll_disable */
    for (int inner = 1; inner <= 3; inner++) begin
      /* verilator unroll_disable */
      for (int shared = 0; shared < 2; shared++) begin
        int outer_at;
        int inner_at;
        outer_at = asm_b1(asm_loopi(1, outer, 0));
        void'(asm_b1(asm_addi(14, 14, 1)));
        inner_at = asm_b1(asm_loopi(0, inner, 0));
        asm_loop_body(1 + shared, 1 + inner % 2, 0, -1);
        asm_patch(inner_at, asm_here());
        if (!shared) void'(asm_b1(asm_addi(15, 15, 1)));
        asm_patch(outer_at, asm_here());
      end
    end
  end

  // taken branch and loop setup at every body position
  /* verilator unroll_disable */
  for (int special = 1; special <= 2; special++) begin
    /* verilator unroll_disable */
    for (int position = 0; position < 4; position++) begin
      /* verilator unroll_disable */
      for (int len = 1; len <= 2; len++) begin
        int at;
        at = asm_b1(asm_loopi(0, 3, 0));
        asm_loop_body(4, len, special, position);
        asm_patch(at, asm_here());
        void'(asm_b1(asm_addi(16, 16, 1)));
        void'(asm_b1(asm_addi(17, 17, 1)));
      end
    end
  end
  asm_end();
  run_program(40000);
endtask

// A branch inside the body leaves for the bundle that follows the loop end in the same line.
task automatic test_scalar_loop_exit();
  asm_prologue();
  /* verilator unroll_disable */
  for (int position = 0; position < 3; position++) begin
    /* verilator unroll_disable */
    for (int offset = 0; offset < 4; offset++) begin
      int at;
      int branch_at;
      asm_align_line(offset);
      at = asm_b1(asm_loopi(0, 3, 0));
      /* verilator unroll_disable */
      for (int b = 0; b < 3; b++) begin
        if (b == position) branch_at = asm_b2(asm_lw(11, 8, 0), asm_bne(8, 0, 0));
        else void'(asm_b1(asm_addi(12, 12, 1)));
      end
      asm_patch(at, asm_here());
      asm_patch(branch_at, asm_here());
      void'(asm_b1(asm_addi(13, 13, 1)));
      void'(asm_b1(asm_addi(14, 14, 1)));
    end
  end
  asm_end();
  run_program();
endtask

// ILLEGAL BUNDLES
function automatic void asm_illegal(logic [31:0] syls[$]);
  asm_skip_next(4 * syls.size());
  void'(asm_bundle(syls));
endfunction

task automatic test_scalar_illegal();
  asm_prologue();

  // no stop bit in four syllables
  asm_skip_next(16);
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) begin
    asm_word(asm_here(), asm_syl(2'(k), 6'h00, 23'h0));
    asm_org(asm_here() + 4);
  end

  // two syllables of one slot
  asm_illegal('{asm_addi(1, 1, 1), asm_addi(2, 2, 1)});
  asm_illegal('{asm_lw(1, 0, 0), asm_vmnop(), asm_lw(2, 0, 4)});
  asm_illegal('{asm_vmac(0, 1, 2), asm_vmac(1, 1, 2)});
  asm_illegal('{asm_vadd(1, 1, 2), asm_nop(), asm_vanop()});

  // reserved opcodes
  asm_illegal('{asm_syl(LDSP_SLOT_SB, 6'h0e, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_SB, 6'h1b, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_SB, 6'h2c, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_SB, 6'h3f, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_LS, 6'h07, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_LS, 6'h08, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_LS, 6'h0d, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_LS, 6'h35, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_LS, 6'h10, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_VM, 6'h0c, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_VM, 6'h3f, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_VA, 6'h0d, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_VA, 6'h13, 23'h0)});
  asm_illegal('{asm_syl(LDSP_SLOT_VA, 6'h21, 23'h0)});

  // must-be-zero fields
  asm_illegal('{asm_add(1, 2, 3) | 32'h1});
  asm_illegal('{asm_movhi(1, 5) | 32'h0002_0000});
  asm_illegal('{asm_lw_x(1, 2, 3) | 32'h80});
  asm_illegal('{asm_vmac(0, 1, 2) | 32'h40});
  asm_illegal('{asm_vrd(1, 0, 3) | (32'h1 << 17)});
  asm_illegal('{asm_vrd(1, 0, 3) | 32'h80});
  asm_illegal('{asm_aclr(0) | (32'h1 << 20)});
  asm_illegal('{asm_vsll(1, 2, 3) | 32'h10});
  asm_illegal('{asm_vsra(1, 2, 3) | 32'h20});

  // two writes to one scalar register
  asm_illegal('{asm_addi(5, 5, 1), asm_lw(5, 0, 0)});
  asm_illegal('{asm_addi(6, 6, 1), asm_lw_pm(7, 6, 0, 4)});
  asm_illegal('{asm_addi(8, 8, 1), asm_vrsum(8, 1)});
  asm_illegal('{asm_call(2), asm_lw(31, 0, 0)});
  asm_illegal('{asm_lw(9, 0, 0), asm_vext(9, 1, 0)});

  // vector write count and duplicates
  asm_illegal('{asm_vld(1, 0, 0), asm_vadd(2, 1, 1), asm_vrd(3, 0, 0)});
  asm_illegal('{asm_vld(4, 0, 0), asm_vadd(4, 1, 1)});
  asm_illegal('{asm_vrd(5, 0, 0), asm_vmov(5, 1)});
  asm_illegal('{asm_vld(6, 0, 0), asm_vrd(6, 0, 0)});

  // control register index
  asm_illegal('{asm_mfc(1, 26)});
  asm_illegal('{asm_mfc(1, 31)});
  asm_illegal('{asm_mtc(27, 1)});
  /* verilator unroll_disable */
  for (int cr = LDSP_CR_IRQPEND; cr <= LDSP_CR_CYCLE; cr++) asm_illegal('{asm_mtc(cr, 1)});

  // read-out shift, loop length, pointer equal to data register, vector rt[4]
  asm_illegal('{asm_vrd(1, 0, 40)});
  asm_illegal('{asm_vrd(1, 0, 63)});
  asm_illegal('{asm_loopi(0, 2, 0)});
  asm_illegal('{asm_loop(1, 2, 0)});
  asm_illegal('{asm_lw_pm(3, 3, 0, 4)});
  asm_illegal('{asm_lb_pm(4, 4, 1, -1)});
  asm_illegal('{asm_vld(16, 0, 0)});
  asm_illegal('{asm_vst(17, 0, 0)});
  asm_illegal('{asm_vld_pm(18, 1, 0, 32)});

  // still legal: a store whose pointer is its data register, unused fields set
  asm_li(2, DATA_AREA);
  void'(asm_b1(asm_sw_pm(2, 2, 0, 4)));
  asm_li(3, asm_here() + 12);
  void'(asm_b1(asm_jr(3) | 32'h007c_0fff));
  asm_end();
  run_program();
endtask

// EXCEPTIONS
task automatic test_scalar_exceptions();
  asm_prologue();
  asm_li(1, DATA_AREA + 2);
  asm_li(2, 32'h0001_0000);
  asm_li(3, 32'hffff_fffc);
  asm_li(4, 32'h0000_fff0);
  asm_li(5, 32'h0000_fffc);
  asm_li(6, DATA_AREA + 1);

  // misaligned, out of range, ending past the top
  void'(asm_b1(asm_lw(10, 1, 0)));
  void'(asm_b1(asm_sw(10, 1, 0)));
  void'(asm_b1(asm_lh(10, 6, 0)));
  void'(asm_b1(asm_sh(10, 6, 0)));
  void'(asm_b1(asm_vld(1, 6, 0)));
  void'(asm_b1(asm_vst(1, 6, 0)));
  void'(asm_b1(asm_lb(10, 2, 0)));
  void'(asm_b1(asm_sb(10, 2, -1)));
  void'(asm_b1(asm_lw(10, 3, 0)));
  void'(asm_b1(asm_vld(1, 4, 0)));
  void'(asm_b1(asm_vld(1, 4, -2)));
  void'(asm_b1(asm_lw(10, 5, 0)));
  void'(asm_b1(asm_lw_x(10, 5, 1)));
  void'(asm_b1(asm_lw_pm(10, 1, 0, 4)));
  void'(asm_b1(asm_sw_pm(10, 1, 0, 4)));
  void'(asm_b1(asm_vst(2, 4, 14)));

  // priorities within one bundle
  asm_skip_next(8);
  void'(asm_b2(asm_trap(1), asm_lw(10, 1, 0)));
  asm_skip_next(12);
  void'(asm_b3(asm_trap(2), asm_lw(10, 1, 0), asm_vrd(1, 0, 45)));
  asm_skip_next(4);
  void'(asm_b1(asm_trap(255)));

  // traps inside a loop, at a middle and at the last body bundle
  begin
    int at = asm_b1(asm_loopi(0, 3, 0));
    void'(asm_b1(asm_addi(11, 11, 1)));
    void'(asm_b1(asm_trap(3)));
    void'(asm_b1(asm_addi(12, 12, 1)));
    asm_patch(at, asm_here());
    at = asm_b1(asm_loopi(0, 2, 0));
    void'(asm_b1(asm_addi(13, 13, 1)));
    void'(asm_b1(asm_lw(10, 1, 0)));
    asm_patch(at, asm_here());
  end
  asm_end();
  run_program();
  check(iss_traps >= 20, $sformatf("only %0d traps taken", iss_traps));
endtask

// FATAL HALT
task automatic test_scalar_fatal();
  asm_li(1, 'h6000);
  void'(asm_b1(asm_mtc(LDSP_CR_TVEC, 1)));
  void'(asm_b1(asm_trap(9)));
  asm_org('h6000);
  void'(asm_b2(asm_addi(1, 1, 1), asm_addi(2, 2, 1)));
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  repeat (5) @(posedge clk);
  check(fatal === 1'b1, "fatal_o not set");
  check(err_irq === 1'b1, "err_irq_o not set");
  check(iss_fatal, "model did not reach the fatal halt");
  u_apb.expect_read(LDSP_APB_STATUS, 32'h7, 32'h7);
  u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
  repeat (20) @(posedge clk);
  check(halted === 1'b1, "core left the fatal halt on CTRL.RUN");
endtask

// INTERRUPTS
// One program per interrupt delay, so every bundle of the loop and every cycle of the stall
// sees the line rise.
function automatic void asm_irq_program();
  int at;
  asm_prologue();
  void'(asm_b1(asm_movi(1, 8'h05)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 1)));
  void'(asm_b1(asm_movi(1, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 1)));
  asm_li(2, DATA_AREA);
  at = asm_b1(asm_loopi(0, 4, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_lw(11, 2, 0), asm_addi(12, 12, 1)));
  void'(asm_b1(asm_add(13, 11, 11)));
  void'(asm_b1(asm_mul(14, 13, 13)));
  void'(asm_b1(asm_add(15, 14, 10)));
  asm_patch(at, asm_here());
  asm_filler(4);
  asm_end();
endfunction

task automatic run_with_interrupt(int line, int delay);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  fork
    begin
      u_irq.wait_cycles(delay);
      u_irq.set_line(line, 1'b1);
      wait (iss_irqs > 0 || (halted && iss_commits > 0));
      u_irq.set_line(line, 1'b0);
    end
  join_none
  start_core();
  wait_until_halted(5000);
  settle();
  compare_state();
endtask

task automatic test_scalar_irq();
  int taken = 0;
  asm_irq_program();
  /* verilator unroll_disable */
  for (int delay = 0; delay < 60; delay++) begin
    run_with_interrupt(delay % 3 == 0 ? 2 : 0, delay);
    taken += iss_irqs;
  end
  check(taken >= 30, $sformatf("only %0d of 60 runs took the interrupt", taken));
  u_irq.set_line(1, 1'b1);
  run_with_interrupt(0, 12);
  check(iss_irqs == 1, "a disabled line interrupted");
  u_irq.clear_all();
endtask

// HALT AND RUN
task automatic halt_and_resume(bit by_line);
  if (by_line) begin
    #1 halt_in = 1'b1;
  end else begin
    u_apb.write_ok(LDSP_APB_CTRL, 32'h2);
  end
  wait_until_halted(200);
  repeat (3) @(posedge clk);
  u_apb.expect_read(LDSP_APB_STATUS, 32'h1, 32'h3);
  u_apb.expect_read(LDSP_APB_PC, {17'h0, iss_pc});
  if (by_line) begin
    #1 halt_in = 1'b0;
    repeat (4) @(posedge clk);
    #1 run_in = 1'b1;
    repeat (4) @(posedge clk);
    #1 run_in = 1'b0;
  end else begin
    u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
  end
  repeat (10) @(posedge clk);
  check(!halted, "core did not resume");
endtask

task automatic test_scalar_halt_run();
  int at;
  asm_prologue();
  asm_li(2, DATA_AREA);
  at = asm_b1(asm_loopi(0, 300, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_lw(11, 2, 0), asm_addi(12, 12, 3)));
  void'(asm_b1(asm_add(13, 11, 12)));
  asm_patch(at, asm_here());
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  u_apb.expect_read(LDSP_APB_STATUS, 32'h1, 32'h3);
  start_core();
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) begin
    repeat (37 + 13 * i) @(posedge clk);
    halt_and_resume(i % 2);
  end
  wait_until_halted(5000);
  settle();
  compare_state();
  u_apb.expect_read(LDSP_APB_PC, {17'h0, iss_pc});
  u_apb.expect_read(LDSP_APB_BUNDLES, iss_commits);
endtask

// ECC UPSETS

task automatic expect_error_records();
  u_apb.expect_read(LDSP_APB_TREC_INFO, iss_trec_info);
  u_apb.expect_read(LDSP_APB_TREC_ADDR, iss_trec_addr);
  u_apb.expect_read(LDSP_APB_TREC_PC, iss_trec_pc);
  u_apb.expect_read(LDSP_APB_ELOG_INFO, iss_elog_info);
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, iss_elog_addr);
  u_apb.expect_read(LDSP_APB_ELOG_PC, iss_elog_pc);
  /* verilator unroll_disable */
  for (int a = 0; a < LDSP_NARRAYS; a++)
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 12'(4 * a), iss_errcnt[a]);
  u_apb.expect_read(LDSP_APB_REPLAYS, iss_replays);
endtask

task automatic test_scalar_ecc_srf();
  asm_prologue();
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b1(asm_add(11, 5, 10)));
  void'(asm_b1(asm_movi(5, 77)));
  void'(asm_b1(asm_add(12, 5, 10)));
  asm_skip_next(8);
  void'(asm_b2(asm_lw(13, 8, 0), asm_addi(14, 6, 1)));
  void'(asm_b1(asm_movi(6, 1)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  upset_srf(5, 39'h00_0000_0003);
  upset_srf(6, 39'h01_0000_0000);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  settle();
  compare_state();
  check(iss_traps == 1, $sformatf("%0d traps, expected 1", iss_traps));
  check(iss_replays == 1, $sformatf("%0d replays, expected 1", iss_replays));
  expect_error_records();
endtask

task automatic test_scalar_ecc_fetch();
  int first;
  int second;
  asm_prologue();
  asm_filler(3);
  asm_align_line(0);
  first = asm_here();
  asm_filler(2);
  void'(asm_b1(asm_addi(11, 11, 1)));
  asm_skip_next(8);
  asm_align_line(2);
  second = asm_b2(asm_addi(12, 12, 1), asm_lw(13, 8, 0));
  asm_skip_next(4);
  asm_end();
  reset_core();
  load_program();
  load_data();
  upset_ptcm(first / 8, 72'h0_0000_0000_0000_0005);
  upset_ptcm(second / 8, 72'h0_0000_0000_8000_0000);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  settle();
  compare_state();
  check(iss_traps == 2, $sformatf("%0d traps, expected 2", iss_traps));
  check(iss_replays == 1, $sformatf("%0d replays, expected 1", iss_replays));
  expect_error_records();
endtask

// PARITY UPSETS
task automatic test_scalar_parity();
  string names[$] = '{"dec_r", "iss_e1", "iss_e2", "iss_e3", "iss_c", "sc_e1", "sc_e2", "sc_e3",
                      "sc_c", "ls_e1", "ls_e2", "ls_e3", "ls_c", "vm_e1", "vm_e2", "vm_e3", "vm_c",
                      "va_e1", "va_e2", "va_e3", "va_c"};
  asm_prologue();
  /* verilator unroll_disable */
  for (int i = 0; i < 60; i++)
  void'(asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 4 * (i % 8)), asm_vmac(0, 1, 2),
               asm_vadd(3, 3, 4)));
  asm_end();
  /* verilator unroll_disable */
  foreach (names[n]) begin
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    repeat (25) @(posedge clk);
    upset_parity(names[n]);
    wait_until_halted(2000);
    settle();
    compare_state();
    check(iss_refetches >= 1, $sformatf("parity upset in %s caused no refetch", names[n]));
    u_apb.expect_read(LDSP_APB_ELOG_INFO, {20'h0, 4'(LDSP_ARR_PIPE), 4'h1}, 32'hf1);
  end
endtask

// LOOP CORNERS
// HALT, MTC and RFT in a loop-end bundle, a bundle straddling the loop end, and a jump back
// into the loop-end bundle after the body was left early.
task automatic test_scalar_loop_corners();
  int at;
  int movi_at;
  int branch_at;
  int end_at;
  int out_at;
  asm_prologue();

  // MFC of a loop count right behind its setup and its loop-back must be exact
  at = asm_b1(asm_loopi(1, 2, 0));
  void'(asm_b1(asm_mfc(2, LDSP_CR_LC1)));
  void'(asm_b1(asm_mfc(3, LDSP_CR_LS1)));
  asm_patch(at, asm_here());

  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_addi(11, 11, 1), asm_halt()));
  asm_patch(at, asm_here());

  void'(asm_b1(asm_movi(5, 1)));
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(12, 12, 1)));
  void'(asm_b2(asm_mtc(LDSP_CR_LC0, 5), asm_lw(13, 8, 0)));
  asm_patch(at, asm_here());
  asm_filler(3);
  void'(asm_b1(asm_mfc(14, LDSP_CR_LC0)));

  movi_at = asm_b1(asm_movi(6, 0));
  void'(asm_b1(asm_mtc(LDSP_CR_EPC, 6)));
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(15, 15, 1)));
  void'(asm_b2(asm_rft(), asm_lw(16, 8, 4)));
  asm_patch(at, asm_here());
  asm_word(movi_at, asm_movi(6, asm_here() + 4) | 32'h8000_0000);
  void'(asm_b1(asm_addi(17, 17, 1)));
  void'(asm_b1(asm_addi(18, 18, 1)));

  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(19, 19, 1)));
  void'(asm_b2(asm_addi(20, 20, 1), asm_lw(21, 8, 8)));
  asm_patch(at, asm_here() - 4);
  void'(asm_b1(asm_addi(22, 22, 1)));

  void'(asm_b1(asm_movi(7, 1)));
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(23, 23, 1)));
  branch_at = asm_b1(asm_bne(7, 0, 0));
  end_at = asm_b2(asm_addi(24, 24, 1), asm_lw(9, 8, 12));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_j(3)));
  out_at = asm_b1(asm_movi(7, 0));
  void'(asm_b1(asm_j(0)));
  asm_patch(asm_here() - 4, end_at);
  asm_patch(branch_at, out_at);
  asm_end();

  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  for (int stop = 0; stop < 3; stop++) begin
    wait_until_halted(2000);
    repeat (5) @(posedge clk);
    start_core();
  end
  wait_until_halted(2000);
  settle();
  compare_state();
  check(iss_sreg[10] == 3, $sformatf("HALT loop ran %0d passes", iss_sreg[10]));
endtask

// PROGRAM COUNTER WRAP
// Boots from BOOT near the top of program memory; a loop body and its last bundle run across
// the wrap to address 0, and a jump goes back across it.
task automatic test_scalar_pc_wrap();
  int at;
  int jump_at;
  int back;
  asm_org('h7f00);
  asm_prologue();
  while (asm_here() != 'h7fe8) void'(asm_b1(asm_addi(24, 24, 1)));
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(12, 12, 1)));
  void'(asm_b1(asm_addi(13, 13, 1)));
  void'(asm_b1(asm_addi(14, 14, 1)));
  void'(asm_b1(asm_addi(17, 17, 1)));
  void'(asm_b2(asm_addi(15, 15, 1), asm_lw(16, 8, 0)));
  asm_patch(at, asm_here());
  void'(asm_b3(asm_addi(18, 18, 1), asm_lsnop(), asm_vanop()));
  jump_at = asm_b1(asm_j(0));
  asm_org('h7d00);
  back = asm_b1(asm_addi(19, 19, 1));
  void'(asm_b2(asm_call(0), asm_lsnop()));
  asm_patch(back + 4, 'h0040);
  asm_end();
  asm_org('h0040);
  void'(asm_b1(asm_addi(20, 31, 0)));
  void'(asm_b1(asm_jr(31)));
  asm_patch(jump_at, back);

  boot_pc = 15'h7f00;
  reset_core();
  load_program();
  load_data();
  u_apb.write_ok(LDSP_APB_BOOT, 32'h7f00);
  u_apb.expect_read(LDSP_APB_BOOT, 32'h7f00);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  settle();
  compare_state();
  boot_pc = '0;
  check(iss_sreg[15] == 3, $sformatf("wrapping loop ran %0d passes", iss_sreg[15]));
endtask

// APB REGISTERS AND COUNTERS
task automatic test_scalar_apb();
  int at;
  logic [31:0] cycles;
  bit slverr;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 20, 0));
  void'(asm_b2(asm_vmac(0, 1, 2), asm_addi(10, 10, 1)));
  void'(asm_b1(asm_lw(11, 8, 0)));
  void'(asm_b1(asm_add(12, 11, 11)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_vrd(3, 0, 2)));
  asm_end();

  reset_core();
  u_apb.expect_read(LDSP_APB_ID, LDSP_ID_VALUE);
  u_apb.expect_read(LDSP_APB_CTRL, 32'h0);
  u_apb.expect_read(LDSP_APB_STATUS, 32'h1, 32'hf);
  u_apb.expect_read(LDSP_APB_BOOT, 32'h0);
  u_apb.write_ok(LDSP_APB_BOOT, 32'hffff_ffff);
  u_apb.expect_read(LDSP_APB_BOOT, 32'h7ffc);
  u_apb.write_ok(LDSP_APB_BOOT, 32'h0);
  u_apb.write(LDSP_APB_ID, 32'h1, slverr);
  check(slverr, "write to ID gave no PSLVERR");
  u_apb.write(LDSP_APB_STATUS, 32'h1, slverr);
  check(slverr, "write to STATUS gave no PSLVERR");
  u_apb.write(LDSP_APB_PC, 32'h1, slverr);
  check(slverr, "write to PC gave no PSLVERR");
  u_apb.expect_read(12'h018, 32'h0, 32'hffff_ffff, 1);
  u_apb.expect_read(LDSP_APB_SCRUB_CTRL, 32'h0);
  u_apb.expect_read(LDSP_APB_SCRUB_STAT, 32'h0);
  u_apb.expect_read(LDSP_APB_SCRUB_PASS, 32'h0);
  u_apb.write(LDSP_APB_SCRUB_STAT, 32'h1, slverr);
  check(slverr, "write to SCRUB_STAT gave no PSLVERR");
  u_apb.expect_read(LDSP_APB_INJ_ARRAY, 32'h0);
  u_apb.expect_read(LDSP_APB_INJ_ARM, 32'h0);
  u_apb.expect_read(12'h0d4, 32'h0, 32'hffff_ffff, 1);
  u_apb.expect_read(LDSP_APB_REPLAYS, 32'h0);

  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  settle();
  compare_state();
  u_apb.expect_read(LDSP_APB_BUNDLES, iss_commits);
  u_apb.expect_read(LDSP_APB_MACBUSY, 21);
  u_apb.read(LDSP_APB_CYCLES, cycles, slverr);
  check(cycles >= iss_commits && cycles < iss_commits + 200,
        $sformatf("CYCLES %0d for %0d bundles", cycles, iss_commits));
  u_apb.expect_read(LDSP_APB_PC, {17'h0, iss_pc});
  u_apb.write_ok(LDSP_APB_BUNDLES, 32'h0);
  u_apb.write_ok(LDSP_APB_CYCLES, 32'h0);
  u_apb.expect_read(LDSP_APB_BUNDLES, 32'h0);
  u_apb.expect_read(LDSP_APB_CYCLES, 32'h0);
  u_apb.expect_read(LDSP_APB_MACBUSY, 21);
endtask

// ISSUE RATE
// Straight-line bundles of each length must commit one per cycle once fetch has caught up.
task automatic test_scalar_issue_rate();
  int first[4];
  int last[4];
  asm_prologue();
  /* verilator unroll_disable */
  for (int len = 1; len <= 4; len++) begin
    asm_filler(6);
    /* verilator unroll_disable */
    for (int i = 0; i < 24; i++) begin
      logic [31:0] syls[$];
      syls.push_back(asm_addi(10 + len, 10 + len, 1));
      if (len > 1) syls.push_back(asm_lw(20, 8, 4 * (i % 16)));
      if (len > 2) syls.push_back(asm_vadd(8 + len, len, 2));
      if (len > 3) syls.push_back(asm_vmac(0, 1, 2));
      if (i == 8) first[len-1] = asm_here();
      if (i == 23) last[len-1] = asm_here();
      void'(asm_bundle(syls));
    end
  end
  asm_end();
  run_program();
  /* verilator unroll_disable */
  for (int len = 1; len <= 4; len++) begin
    longint start = -1;
    longint stop = -1;
    /* verilator unroll_disable */
    foreach (iss_commit_pc[k]) begin
      if (iss_commit_pc[k] == 15'(first[len-1])) start = iss_commit_cycle[k];
      if (iss_commit_pc[k] == 15'(last[len-1])) stop = iss_commit_cycle[k];
    end
    check(stop - start == 15, $sformatf("%0d-syllable bundles: 16 took %0d cycles", len,
                                        stop - start + 1));
  end
endtask

// CHECKER SANITY
// The model runs a program that differs from the loaded one in one immediate, so the commit
// checker must report a mismatch; the test passes only if it does.
task automatic test_scalar_checker();
  int at;
  asm_prologue();
  void'(asm_b1(asm_addi(10, 10, 5)));
  at = asm_b1(asm_addi(11, 10, 7));
  void'(asm_b1(asm_add(12, 11, 10)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  iss_pmem[at>>2] = asm_addi(11, 10, 8) | 32'h8000_0000;
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  check(iss_check_errors > 0, "the commit checker missed a wrong result");
  iss_check_errors = 0;
endtask

// RESET
task automatic test_scalar_reset();
  int at;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 400, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_mul(11, 10, 10), asm_vadd(1, 1, 2)));
  void'(asm_b1(asm_vmac(1, 1, 1)));
  asm_patch(at, asm_here());
  asm_end();
  /* verilator unroll_disable */
  for (int stop = 0; stop < 3; stop++) begin
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    repeat (50 + 77 * stop) @(posedge clk);
    reset_core(2 + stop);
    compare_state();
  end

  // run requested in the first cycle after reset, once by APB and once by the line
  /* verilator unroll_disable */
  for (int by_line = 0; by_line < 2; by_line++) begin
    #1 rst_n = 1'b0;
    iss_check_on = 0;
    if (by_line) run_in = 1'b1;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    iss_reset(boot_pc);
    clear_trace();
    iss_check_on = 1;
    if (!by_line) u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
    wait_until_halted(5000);
    #1 run_in = 1'b0;
    settle();
    compare_state();
  end
endtask

// DISPATCH
task automatic scalar_test(input string name, output bit known);
  known = 1;
  case (name)
    "scalar_alu": test_scalar_alu();
    "scalar_branch": test_scalar_branch();
    "scalar_hazard": test_scalar_hazard();
    "scalar_bundles": test_scalar_bundles();
    "scalar_branch_penalty": test_scalar_branch_penalty();
    "scalar_loops": test_scalar_loops();
    "scalar_loop_exit": test_scalar_loop_exit();
    "scalar_illegal": test_scalar_illegal();
    "scalar_exceptions": test_scalar_exceptions();
    "scalar_fatal": test_scalar_fatal();
    "scalar_irq": test_scalar_irq();
    "scalar_halt_run": test_scalar_halt_run();
    "scalar_ecc_srf": test_scalar_ecc_srf();
    "scalar_ecc_fetch": test_scalar_ecc_fetch();
    "scalar_parity": test_scalar_parity();
    "scalar_reset": test_scalar_reset();
    "scalar_issue_rate": test_scalar_issue_rate();
    "scalar_checker": test_scalar_checker();
    "scalar_loop_corners": test_scalar_loop_corners();
    "scalar_pc_wrap": test_scalar_pc_wrap();
    "scalar_apb": test_scalar_apb();
    default: known = 0;
  endcase
endtask
