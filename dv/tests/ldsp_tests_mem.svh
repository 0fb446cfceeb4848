// VECTOR ACCESSES
// Every halfword offset inside 64 bytes reaches every start bank and both halves of a word.
task automatic test_mem_vector_offsets();
  asm_prologue();
  asm_li(1, 'h5000);
  asm_li(2, 'h6000);
  /* verilator unroll_disable */
  for (int offset = 0; offset < 64; offset += 2) begin
    void'(asm_b1(asm_vld(1, 1, offset)));
    void'(asm_b1(asm_vst(1, 2, 3 * offset)));
    void'(asm_b1(asm_vld(2, 2, 3 * offset)));
    void'(asm_b1(asm_vxor(3, 2, 1)));
  end
  asm_li(3, 'h6800);
  /* verilator unroll_disable */
  for (int offset = 0; offset < 64; offset += 2) begin
    void'(asm_b1(asm_vld_x(4, 1, 9)));
    void'(asm_b1(asm_addi(9, 9, 2)));
    void'(asm_b1(asm_vst_pm(4, 3, 0, 34)));
  end
  asm_end();
  run_program();
endtask

// SCALAR ACCESSES
task automatic test_mem_scalar_sizes();
  asm_prologue();
  asm_li(1, 'h5000);
  asm_li(2, 'h5800);
  /* verilator unroll_disable */
  for (int offset = 0; offset < 8; offset++) begin
    void'(asm_b1(asm_lb(10, 1, offset)));
    void'(asm_b1(asm_lbu(11, 1, offset)));
    void'(asm_b1(asm_sb(10, 2, offset)));
    if (offset % 2 == 0) begin
      void'(asm_b1(asm_lh(12, 1, offset)));
      void'(asm_b1(asm_lhu(13, 1, offset)));
      void'(asm_b1(asm_sh(12, 2, 16 + offset)));
    end
    if (offset % 4 == 0) begin
      void'(asm_b1(asm_lw(14, 1, offset)));
      void'(asm_b1(asm_sw(14, 2, 32 + offset)));
    end
  end

  // indexed and post-modified forms
  void'(asm_b1(asm_movi(3, 6)));
  void'(asm_b2(asm_lh_x(15, 1, 3), asm_addi(16, 16, 1)));
  void'(asm_b1(asm_lbu_x(17, 1, 3)));
  void'(asm_b1(asm_movi(5, 4)));
  void'(asm_b1(asm_sw_x(15, 2, 5)));
  void'(asm_b1(asm_lw_x(18, 2, 0)));
  void'(asm_b1(asm_sb_x(17, 2, 3)));
  void'(asm_b1(asm_sh_x(15, 2, 0)));
  asm_li(4, 'h5100);
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) begin
    void'(asm_b1(asm_lb_pm(19, 4, 0, 1)));
    void'(asm_b1(asm_lbu_pm(20, 4, 0, 3)));
    void'(asm_b1(asm_lh_pm(21, 4, 0, -2)));
    void'(asm_b1(asm_lhu_pm(22, 4, 0, 6)));
    void'(asm_b1(asm_lw_pm(23, 4, 0, 2)));
    void'(asm_b1(asm_addi(4, 4, 2)));
    void'(asm_b1(asm_sb_pm(19, 4, 0, 3)));
    void'(asm_b1(asm_addi(4, 4, 1)));
    void'(asm_b1(asm_sh_pm(21, 4, 0, 4)));
    void'(asm_b1(asm_sw_pm(23, 4, 0, 8)));
  end
  asm_end();
  run_program();
endtask

// POST-MODIFY MODES
task automatic test_mem_agu();
  asm_prologue();
  asm_li(1, 32'h1);
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 1)));
  asm_li(1, 'h5000);
  void'(asm_b1(asm_mtc(LDSP_CR_AB0, 1)));
  void'(asm_b1(asm_movi(1, 40)));
  void'(asm_b1(asm_mtc(LDSP_CR_AL0, 1)));
  asm_li(1, 32'h42);
  void'(asm_b1(asm_mtc(LDSP_CR_AM1, 1)));
  asm_li(2, 'h5010);
  asm_li(3, 'h5400);
  /* verilator unroll_disable */
  for (int i = 0; i < 24; i++) begin
    void'(asm_b1(asm_lh_pm(10, 2, 0, 6)));
    void'(asm_b1(asm_lb_pm(11, 3, 1, 8)));
    void'(asm_b1(asm_sh_pm(10, 2, 0, -14)));
  end
  void'(asm_b1(asm_vld_pm(1, 2, 0, 2)));
  void'(asm_b1(asm_vst_pm(1, 3, 1, 8)));
  asm_end();
  run_program();
endtask

// STORES THEN OVERLAPPING LOADS
task automatic test_mem_store_load();
  asm_prologue();
  asm_li(1, 'h5000);
  /* verilator unroll_disable */
  for (int i = 1; i < 8; i++) asm_li(9 + i, $urandom);
  /* verilator unroll_disable */
  for (int gap = 0; gap < 3; gap++) begin
    void'(asm_b1(asm_sw(10, 1, 0)));
    asm_filler(gap);
    void'(asm_b1(asm_lw(20, 1, 0)));
    void'(asm_b1(asm_sb(11, 1, 5)));
    asm_filler(gap);
    void'(asm_b1(asm_lw(21, 1, 4)));
    void'(asm_b1(asm_sh(12, 1, 10)));
    asm_filler(gap);
    void'(asm_b1(asm_lbu(22, 1, 11)));
    void'(asm_b1(asm_vst(1, 1, 34)));
    asm_filler(gap);
    void'(asm_b1(asm_lh(23, 1, 40)));
    void'(asm_b1(asm_vld(2, 1, 30)));
    void'(asm_b1(asm_vst(2, 1, 64)));
    asm_filler(gap);
    void'(asm_b1(asm_vld(3, 1, 66)));
    void'(asm_b2(asm_sw(13, 1, 96), asm_vadd(4, 3, 2)));
    void'(asm_b1(asm_vld(5, 1, 94)));
    void'(asm_b1(asm_addi(1, 1, 128)));
  end
  asm_end();
  run_program();
endtask

// STORE BUFFER
// Odd-halfword vector stores touch nine words and need two partial words each, so a run of
// them fills the buffer and holds E1.
task automatic test_mem_store_buffer();
  asm_prologue();
  asm_li(1, 'h5002);
  asm_li(2, 'h6006);
  /* verilator unroll_disable */
  for (int i = 0; i < 14; i++) void'(asm_b1(asm_vst(i % 8, 1, 36 * i)));
  /* verilator unroll_disable */
  for (int i = 0; i < 10; i++) void'(asm_b2(asm_vst(i % 8, 2, 32 * i), asm_addi(10, 10, 1)));
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) void'(asm_b1(asm_vld(8 + i, 1, 36 * i)));
  void'(asm_b1(asm_lw(11, 2, 2)));
  asm_end();
  hold_cycles = 0;
  run_program();
  check(hold_cycles > 0, "the store buffer never held E1");
endtask

// DATA ECC
// Uncorrectable and correctable words under loads, a sub-word store and a full-word store;
// the full-word store replaces the word, so the load behind it reads clean data. The
// uncorrectable reads trap and the two correctable ones replay.
task automatic test_mem_ecc();
  asm_prologue();
  asm_li(1, 'h5000);
  void'(asm_b1(asm_lw(10, 1, 0)));
  void'(asm_b1(asm_lh(11, 1, 6)));
  void'(asm_b1(asm_sb(11, 1, 9)));
  void'(asm_b1(asm_vld(1, 1, 14)));
  void'(asm_b1(asm_sw(12, 1, 20)));
  void'(asm_b1(asm_lw(13, 1, 20)));
  void'(asm_b1(asm_vst(1, 1, 64)));
  void'(asm_b1(asm_vld(2, 1, 66)));
  void'(asm_b1(asm_lw(14, 1, 24)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  upset_dtcm('h5000 / 4, 39'h00_0000_0011);
  upset_dtcm('h5004 / 4, 39'h40_0000_0000);
  upset_dtcm('h5008 / 4, 39'h00_8000_0001);
  upset_dtcm('h5014 / 4, 39'h00_0000_0300);
  upset_dtcm('h5018 / 4, 39'h00_0001_0000);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);
  settle();
  compare_state();
  check(iss_traps == 3, $sformatf("%0d traps, expected 3", iss_traps));
  u_apb.expect_read(LDSP_APB_REPLAYS, 2);
  expect_error_records();
endtask

task automatic mem_test(input string name, output bit known);
  known = 1;
  case (name)
    "mem_vector_offsets": test_mem_vector_offsets();
    "mem_scalar_sizes": test_mem_scalar_sizes();
    "mem_agu": test_mem_agu();
    "mem_store_load": test_mem_store_load();
    "mem_store_buffer": test_mem_store_buffer();
    "mem_ecc": test_mem_ecc();
    default: known = 0;
  endcase
endtask
