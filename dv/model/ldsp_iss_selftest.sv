module ldsp_iss_selftest;

  import ldsp_iss_pkg::*;

  `include "ldsp_asm.svh"

  int errors = 0;

  // HELPERS
  function automatic void expect_eq(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      $display("ISS SELFTEST %s: expected %0h, seen %0h", what, expected, seen);
      errors++;
    end
  endfunction

  iss_result_t last;

  // Every bundle goes through this one call site to keep the model inlined once.
  function automatic int run_steps(int limit);
    int steps = 0;
    while (!iss_halted && steps < limit) begin
      last = iss_step();
      steps++;
    end
    return steps;
  endfunction

  function automatic int run_program(int limit);
    int steps;
    iss_reset(0);
    iss_run();
    steps = run_steps(limit);
    if (!iss_halted) begin
      $display("ISS SELFTEST program did not halt");
      errors++;
    end
    return steps;
  endfunction

  function automatic logic [255:0] ramp(int start, int step);
    logic [255:0] v;
    for (int i = 0; i < 16; i++) v[16*i+:16] = 16'(start + step * i);
    return v;
  endfunction

  // SECDED TABLE
  task automatic check_columns();
    logic [7:0] expected[32] = '{
        8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13, 8'h15, 8'h16, 8'h19,
        8'h1a, 8'h1c, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2a, 8'h2c,
        8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
        8'h4a, 8'h4c, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62};
    for (int j = 0; j < 32; j++) expect_eq($sformatf("column %0d", j), column_of(32, j), expected[j]);
    expect_eq("poison32 unused", syndrome_correctable(32, 8'h64), 0);
    expect_eq("double flip", syndrome_correctable(32, flip_syndrome(32, 72'h3)), 0);
    expect_eq("single flip", syndrome_correctable(32, flip_syndrome(32, 72'h1 << 35)), 1);
    expect_eq("k64 last column", column_of(64, 63), 8'h57);
  endtask

  // SCALAR ALU
  task automatic test_alu();
    int steps;
    asm_clear();
    void'(asm_b2(asm_movi(1, 100), asm_lsnop()));
    void'(asm_b1(asm_movi(2, -7)));
    void'(asm_b1(asm_add(3, 1, 2)));
    void'(asm_b1(asm_mul(4, 1, 2)));
    void'(asm_b1(asm_srai(5, 2, 1)));
    void'(asm_b1(asm_srli(6, 2, 28)));
    void'(asm_b1(asm_slt(7, 2, 1)));
    void'(asm_b1(asm_sltu(8, 2, 1)));
    void'(asm_b1(asm_movhi(1, 16'hbeef)));
    void'(asm_b1(asm_xori(9, 1, -1)));
    void'(asm_b1(asm_min(10, 1, 2)));
    void'(asm_b1(asm_halt()));
    steps = run_program(100);
    expect_eq("alu steps", steps, 12);
    expect_eq("add", iss_sreg[3], 93);
    expect_eq("mul", iss_sreg[4], 32'hffff_fd44);
    expect_eq("srai", iss_sreg[5], 32'hffff_fffc);
    expect_eq("srli", iss_sreg[6], 15);
    expect_eq("slt", iss_sreg[7], 1);
    expect_eq("sltu", iss_sreg[8], 0);
    expect_eq("movhi", iss_sreg[1], 32'hbeef_0064);
    expect_eq("xori", iss_sreg[9], 32'(~32'hbeef_0064));
    expect_eq("min", iss_sreg[10], 32'hbeef_0064);
    expect_eq("halt iss_pc", iss_pc, 52);
  endtask

  // LOOPS AND BRANCHES
  task automatic test_loops();
    int setup;
    int inner;
    int branch;
    int call_at;
    asm_clear();
    setup = asm_b1(asm_loopi(0, 3, 0));
    inner = asm_b1(asm_loopi(1, 4, 0));
    void'(asm_b1(asm_addi(1, 1, 1)));
    asm_patch(inner, asm_here());
    void'(asm_b1(asm_addi(2, 2, 1)));
    asm_patch(setup, asm_here());
    void'(asm_b1(asm_movi(3, 5)));
    branch = asm_b1(asm_addi(4, 4, 3));
    void'(asm_b1(asm_addi(3, 3, -1)));
    void'(asm_b2(asm_bne(3, 0, 0), asm_lsnop()));
    asm_patch(asm_here() - 8, branch);
    call_at = asm_b1(asm_call(0));
    void'(asm_b1(asm_halt()));
    asm_patch(call_at, asm_here());
    void'(asm_b1(asm_addi(5, 31, 0)));
    void'(asm_b1(asm_loopi(0, 0, 1)));
    void'(asm_b1(asm_addi(6, 6, 1)));
    void'(asm_b1(asm_jr(31)));
    void'(run_program(500));
    expect_eq("inner count", iss_sreg[1], 12);
    expect_eq("outer count", iss_sreg[2], 3);
    expect_eq("branch loop", iss_sreg[4], 15);
    expect_eq("link", iss_sreg[5], call_at + 4);
    expect_eq("zero-count loop skipped", iss_sreg[6], 0);
    expect_eq("lc0 after", iss_creg[LDSP_CR_LC0], 0);
  endtask

  // MEMORY
  task automatic test_memory();
    asm_clear();
    for (int a = 0; a < 65536; a++) iss_dmem[a] = 8'(a * 7);
    void'(asm_b1(asm_movi(1, 32'h1002)));
    void'(asm_b1(asm_movi(2, 32'h8081)));
    void'(asm_b2(asm_sw(2, 1, 2), asm_nop()));
    void'(asm_b1(asm_lb(3, 1, 2)));
    void'(asm_b1(asm_lbu(4, 1, 2)));
    void'(asm_b1(asm_lh(5, 1, 2)));
    void'(asm_b1(asm_vld(1, 1, 0)));
    void'(asm_b1(asm_vst(1, 1, 62)));
    void'(asm_b1(asm_lw(6, 1, 2)));
    void'(asm_b1(asm_halt()));
    void'(run_program(100));
    expect_eq("lb", iss_sreg[3], 32'hffff_ff81);
    expect_eq("lbu", iss_sreg[4], 32'h81);
    expect_eq("lh", iss_sreg[5], 32'hffff_8081);
    expect_eq("vld lane1", iss_vreg[1][31:16], 16'h8081);
    expect_eq("vst moved", {iss_dmem[16'h1043], iss_dmem[16'h1042], iss_dmem[16'h1041], iss_dmem[16'h1040]},
              {iss_dmem[16'h1005], iss_dmem[16'h1004], iss_dmem[16'h1003], iss_dmem[16'h1002]});
    expect_eq("lw", iss_sreg[6], 32'h0000_8081);
  endtask

  // POST-MODIFY
  task automatic test_agu();
    asm_clear();
    void'(asm_b1(asm_movi(1, 16'h100)));
    void'(asm_b1(asm_mtc(LDSP_CR_AB0, 1)));
    void'(asm_b1(asm_movi(1, 12)));
    void'(asm_b1(asm_mtc(LDSP_CR_AL0, 1)));
    void'(asm_b1(asm_movi(1, 16'h1)));
    void'(asm_b1(asm_mtc(LDSP_CR_AM0, 1)));
    void'(asm_b1(asm_movi(2, 16'h108)));
    void'(asm_b1(asm_lw_pm(3, 2, 0, 4)));
    void'(asm_b1(asm_movi(1, 16'h32)));
    void'(asm_b1(asm_mtc(LDSP_CR_AM1, 1)));
    void'(asm_b1(asm_movi(4, 16'h200)));
    void'(asm_b1(asm_lh_pm(5, 4, 1, 4)));
    void'(asm_b1(asm_lh_pm(5, 4, 1, 4)));
    void'(asm_b1(asm_lh_pm(5, 4, 1, 4)));
    void'(asm_b1(asm_halt()));
    void'(run_program(100));
    expect_eq("circular wrap", iss_sreg[2], 16'h100);
    expect_eq("bit reverse", iss_sreg[4], 16'h206);
  endtask

  // MAC AND READ-OUT
  task automatic test_mac();
    asm_clear();
    iss_vreg[0] = '0;
    void'(asm_b1(asm_movi(1, 5)));
    void'(asm_b1(asm_vbcast(1, 1)));
    void'(asm_b1(asm_movi(1, 1)));
    void'(asm_b1(asm_vbcast(2, 1)));
    void'(asm_b2(asm_vmul(0, 1, 2), asm_vanop()));
    void'(asm_b1(asm_vrd(3, 0, 1)));
    void'(asm_b1(asm_movi(1, 7)));
    void'(asm_b1(asm_vbcast(1, 1)));
    void'(asm_b1(asm_vmul(0, 1, 2)));
    void'(asm_b1(asm_vrd(4, 0, 1)));
    void'(asm_b1(asm_movi(1, -5)));
    void'(asm_b1(asm_vbcast(1, 1)));
    void'(asm_b1(asm_vmul(0, 1, 2)));
    void'(asm_b1(asm_vrd(5, 0, 1)));
    void'(asm_b1(asm_movi(1, -32768)));
    void'(asm_b1(asm_vbcast(1, 1)));
    void'(asm_b1(asm_vmul(1, 1, 1)));
    void'(asm_b1(asm_vmac(1, 1, 1)));
    void'(asm_b1(asm_vrd(6, 1, 0)));
    void'(asm_b1(asm_vrd(7, 1, 16)));
    void'(asm_b1(asm_halt()));
    void'(run_program(100));
    expect_eq("2.5 to 2", iss_vreg[3][15:0], 2);
    expect_eq("3.5 to 4", iss_vreg[4][15:0], 4);
    expect_eq("-2.5 to -2", iss_vreg[5][15:0], 16'hfffe);
    expect_eq("saturate", iss_vreg[6][15:0], 16'h7fff);
    expect_eq("2^31 >> 16", iss_vreg[7][15:0], 16'h7fff);
    expect_eq("acc lane", iss_acc[1][39:0], 40'h00_8000_0000);
  endtask

  // COMPLEX MAC
  task automatic test_complex();
    logic [255:0] a = '0;
    logic [255:0] b = '0;
    asm_clear();
    a[15:0] = 3;
    a[31:16] = 4;
    b[15:0] = 2;
    b[31:16] = -1;
    iss_vreg[1] = a;
    iss_vreg[2] = b;
    void'(asm_b2(asm_cmulr(0, 1, 2, 0), asm_vanop()));
    void'(asm_b1(asm_cmuli(0, 1, 2, 0)));
    void'(asm_b1(asm_cmacr(0, 1, 2, 1)));
    void'(asm_b1(asm_cmaci(0, 1, 2, 1)));
    void'(asm_b1(asm_halt()));
    iss_pc = 0;
    iss_halted = 0;
    void'(run_steps(5));
    expect_eq("re", iss_acc[0][39:0], 10 + 2);
    expect_eq("im", iss_acc[0][79:40], 5 + 11);
  endtask

  // TRAPS
  task automatic test_traps();
    int handler;
    asm_clear();
    void'(asm_b1(asm_movi(1, 16'h400)));
    void'(asm_b1(asm_mtc(LDSP_CR_TVEC, 1)));
    void'(asm_b1(asm_trap(7)));
    void'(asm_b2(asm_lsnop(), asm_add(2, 2, 2)));
    void'(asm_b1(asm_movi(3, 32'h2_0000)));
    void'(asm_b1(asm_lw(4, 3, 0)));
    void'(asm_b1(asm_halt()));
    asm_org(16'h400);
    handler = asm_b1(asm_addi(10, 10, 1));
    void'(asm_b1(asm_mfc(11, LDSP_CR_EPC)));
    void'(asm_b1(asm_addi(11, 11, 4)));
    void'(asm_b1(asm_mtc(LDSP_CR_EPC, 11)));
    void'(asm_b1(asm_mfc(12, LDSP_CR_CAUSE)));
    void'(asm_b1(asm_rft()));
    void'(run_program(100));
    expect_eq("two traps", iss_sreg[10], 2);
    expect_eq("last cause", iss_sreg[12], LDSP_CAUSE_ADDRESS);
    expect_eq("iss_pc", iss_pc, 32);
  endtask

  // ECC AND FATAL
  task automatic test_ecc();
    asm_clear();
    void'(asm_b1(asm_addi(2, 5, 1)));
    iss_reset(0);
    iss_run();
    iss_flip_sreg(5, 39'h3);
    void'(run_steps(1));
    expect_eq("ecc trap", last.cause, LDSP_CAUSE_ECC);
    expect_eq("trec info", iss_trec_info,
              {8'h0, 8'(column_of(32, 0) ^ column_of(32, 1)), 4'h0, 1'b0, LDSP_SRC_OPERAND,
               LDSP_ARR_SRF, 4'b0101});
    expect_eq("trec addr", iss_trec_addr, 5);
    void'(run_steps(1));
    expect_eq("iss_fatal", last.fatal, 1);
    expect_eq("halted", iss_halted, 1);
  endtask

  // REPLAY
  task automatic test_replay();
    logic [7:0] syn_srf = flip_syndrome(32, 72'h1 << 4);
    logic [7:0] syn_acc = flip_syndrome(40, 72'h1 << 44);
    asm_clear();
    void'(asm_b1(asm_addi(2, 5, 1)));
    void'(asm_b3(asm_addi(3, 5, 2), asm_vmac(0, 1, 2), asm_vadd(4, 1, 1)));
    void'(asm_b1(asm_lw(6, 7, 'h100)));
    void'(asm_b1(asm_halt()));

    // one correctable operand commits after one replay
    iss_reset(0);
    iss_run();
    iss_sreg[5] = 40;
    iss_flip_sreg(5, 39'h1 << 4);
    void'(run_steps(1));
    expect_eq("replayed commit", last.commit, 1);
    expect_eq("replays", last.replays, 1);
    expect_eq("replayed result", iss_sreg[2], 41);
    expect_eq("repaired", iss_srf_flip[5], 0);
    expect_eq("elog info", iss_elog_info, log_info(0, LDSP_ARR_SRF, LDSP_SRC_OPERAND, 0, syn_srf));
    expect_eq("elog pc", iss_elog_pc, 0);
    expect_eq("no trec", iss_trec_info, 0);
    expect_eq("errcnt", iss_errcnt[LDSP_ARR_SRF], 1);
    expect_eq("replay count", iss_replays, 1);

    // three correctable words in one bundle, the third traps with UE clear
    iss_flip_sreg(5, 39'h1 << 4);
    iss_flip_vreg(1, 3, 39'h1 << 35);
    iss_flip_acc(0, 9, 47'h1 << 44);
    void'(run_steps(1));
    expect_eq("third error traps", last.trap, 1);
    expect_eq("third error cause", last.cause, LDSP_CAUSE_ECC);
    expect_eq("replays before the trap", last.replays, 2);
    expect_eq("trec of the third", iss_trec_info,
              log_info(0, LDSP_ARR_ACC, LDSP_SRC_OPERAND, LDSP_SLOT_VM, syn_acc));
    expect_eq("trec addr", iss_trec_addr, 9);
    expect_eq("replay count 3", iss_replays, 3);
    expect_eq("overflow", iss_elog_info[1], 1);
    expect_eq("acc left flipped", iss_acc_flip[0][9], 47'h1 << 44);

    // a second flip of the same word before its repair makes the replay trap
    iss_reset(0);
    iss_run();
    iss_pc = 4;
    iss_flip_sreg(5, 39'h1 << 4);
    iss_flip_during_replay(LDSP_ARR_SRF, 5, 72'h1 << 9);
    void'(run_steps(1));
    expect_eq("second upset traps", last.cause, LDSP_CAUSE_ECC);
    expect_eq("second upset replays", last.replays, 1);
    expect_eq("second upset ue", iss_trec_info[2], 1);
    expect_eq("second upset count", iss_errcnt[LDSP_ARR_SRF], 2);

    // data read errors behind a correctable operand are secondary
    iss_reset(0);
    iss_run();
    iss_pc = 16;
    iss_sreg[7] = 'h200;
    iss_flip_sreg(7, 39'h1 << 2);
    iss_flip_dword('h304 / 4, 39'h3);
    void'(run_steps(1));
    expect_eq("secondary commit", last.commit, 1);
    expect_eq("secondary log", iss_errcnt[LDSP_ARR_DTCM], 0);

    // correctable load word, then a DMA read that logs and rewrites
    iss_flip_dword('h300 / 4, 39'h1 << 31);
    iss_pc = 16;
    void'(run_steps(1));
    expect_eq("load replay", last.replays, 1);
    expect_eq("load log", iss_elog_addr, 'h300);
    iss_flip_dword('h204 / 4, 39'h1 << 38);
    iss_dma_read('h204);
    expect_eq("dma log", iss_elog_info,
              log_info(0, LDSP_ARR_DTCM, LDSP_SRC_DMA, 0, 8'h40) | 32'h2);
    expect_eq("dma addr", iss_elog_addr, 'h204);
    expect_eq("dma rewrite", iss_dword_flip['h204 / 4], 0);
    iss_flip_pword(3, 72'h1 << 70);
    iss_dma_read(LDSP_AXI_PTCM_BASE + 'h18);
    expect_eq("dma program log", iss_elog_addr, 'h18);
    expect_eq("dma program rewrite", iss_pword_flip[3], 0);
  endtask

  // ILLEGAL BUNDLES
  task automatic test_illegal();
    int starts[7] = '{0, 8, 16, 28, 32, 36, 52};
    asm_clear();
    void'(asm_b2(asm_nop(), asm_nop()));
    void'(asm_b2(asm_addi(1, 0, 1), asm_lw_pm(1, 2, 0, 4)));
    void'(asm_b3(asm_vadd(1, 0, 0), asm_vld(2, 0, 0), asm_vrd(3, 0, 0)));
    void'(asm_b1(asm_vrd(3, 0, 40)));
    void'(asm_b1(asm_mtc(LDSP_CR_CYCLE, 0)));
    asm_word(36, asm_nop() | 32'h0000_0001);
    asm_word(40, asm_lsnop());
    asm_word(44, asm_vmnop());
    asm_word(48, asm_vanop());
    asm_word(52, asm_vmnop() | 32'h8000_0040);
    foreach (starts[k]) begin
      iss_reset(0);
      iss_run();
      iss_pc = 15'(starts[k]);
      void'(run_steps(1));
      expect_eq($sformatf("illegal %0d", k), last.cause, LDSP_CAUSE_ILLEGAL);
    end
  endtask

  initial begin
    iss_clear_memories();
    check_columns();
    test_alu();
    test_loops();
    test_memory();
    test_agu();
    test_mac();
    test_complex();
    test_traps();
    test_ecc();
    test_replay();
    test_illegal();
    if (errors == 0) $display("TEST iss_selftest PASS\nPASS");
    else $display("TEST iss_selftest FAIL %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
