// PARITY INJECTION BEHIND EMPTY SLOTS
// The injection is armed while the core is halted, ahead of six bundles without an operation in
// the target slot. It must wait for the bundle that has one, refetch it and log it there.
function automatic int asm_weak_slot_program(bit ls);
  int at;
  asm_prologue();
  asm_end();
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) void'(asm_b1(ls ? asm_addi(10, 10, 1) : asm_vadd(3, 3, 4)));
  at = asm_b1(ls ? asm_lw(11, 8, 8) : asm_addi(12, 12, 5));
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) void'(asm_b1(ls ? asm_addi(10, 10, 1) : asm_vadd(5, 5, 4)));
  asm_end();
  return at;
endfunction

task automatic weak_slot_case(bit ls, int stage, int at);
  int fired = 0;
  string what = $sformatf("%s parity at stage %0d", ls ? "LS" : "SB", stage);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(4000);
  u_apb.write_ok(LDSP_APB_INJ_ARRAY, 32'(LDSP_ARR_PIPE));
  u_apb.write_ok(LDSP_APB_INJ_INDEX, 32'((ls ? LDSP_PAR_UNIT_LS : LDSP_PAR_UNIT_SB) * 8 + stage));
  u_apb.write_ok(LDSP_APB_INJ_MASK0, 32'h0000_0001);
  u_apb.write_ok(LDSP_APB_INJ_ARM, 32'h1);
  repeat (10) @(posedge clk);
  u_apb.expect_read(LDSP_APB_INJ_ARM, 32'h1);
  fork
    start_core();
    begin
      repeat (200) begin
        @(posedge clk);
        if (u_core.ij_done) fired++;
      end
    end
  join
  wait_until_halted(2000);
  settle();
  compare_state();
  check(fired == 1, $sformatf("%s: the injection fired %0d times", what, fired));
  check(iss_refetches == 1, $sformatf("%s: %0d refetches, expected 1", what, iss_refetches));
  u_apb.expect_read(LDSP_APB_INJ_ARM, 32'h0);
  u_apb.expect_read(LDSP_APB_ELOG_INFO, log_info(
                    0, LDSP_ARR_PIPE, LDSP_SRC_CHECK, ls ? LDSP_SLOT_LS : LDSP_SLOT_SB, 0));
  u_apb.expect_read(LDSP_APB_ELOG_PC, 32'(at));
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 12'(4 * LDSP_ARR_PIPE), 32'h1);
endtask

task automatic test_weak_pipe_slot();
  int at;
  /* verilator unroll_disable */
  for (int unit = 0; unit < 2; unit++) begin
    asm_clear();
    at = asm_weak_slot_program(unit == 1);
    /* verilator unroll_disable */
    for (int stage = LDSP_PAR_STAGE_E1; stage <= LDSP_PAR_STAGE_C; stage++)
    weak_slot_case(unit == 1, stage, at);
  end
endtask

// KEPT ACCUMULATOR LANES
// CMULR keeps the odd lanes of a1 and CMULI the even lanes of a2, and read-outs of both follow.
// An upset in a kept lane is read by the complex operation and replayed there, while an upset in
// a replaced lane is overwritten without a report, one bit or two.
function automatic void asm_weak_complex();
  asm_prologue();
  void'(asm_b1(asm_vld(1, 8, 0)));
  void'(asm_b1(asm_vld(2, 8, 64)));
  void'(asm_b1(asm_vmul(1, 1, 2)));
  void'(asm_b1(asm_vmul(2, 2, 1)));
  asm_replay_halt();
  void'(asm_b1(asm_cmulr(1, 1, 2, 0)));
  void'(asm_b1(asm_cmuli(2, 2, 1, 1)));
  asm_filler(3);
  void'(asm_b1(asm_vrd(9, 1, 4)));
  void'(asm_b1(asm_vrd(10, 2, 4)));
  asm_filler(2);
  asm_end();
endfunction

task automatic test_weak_acc_kept_lane();
  asm_weak_complex();
  replay_baseline();
  replay_single(LDSP_ARR_ACC, 1 * 16 + 3, 72'h1 << 17);
  replay_case("a1 odd lane kept by CMULR");
  replay_single(LDSP_ARR_ACC, 1 * 16 + 15, 72'h1 << 42);
  replay_case("a1 odd lane check bit kept by CMULR");
  replay_single(LDSP_ARR_ACC, 2 * 16 + 4, 72'h1 << 30);
  replay_case("a2 even lane kept by CMULI");
  replay_single(LDSP_ARR_ACC, 1 * 16 + 6, 72'h1 << 9);
  replay_case("a1 even lane replaced by CMULR", 0);
  replay_single(LDSP_ARR_ACC, 1 * 16 + 6, 72'h1 << 9 | 72'h1 << 33);
  replay_case("a1 even lane replaced by CMULR, two bits", 0);
  replay_single(LDSP_ARR_ACC, 2 * 16 + 9, 72'h1 << 2 | 72'h1 << 45);
  replay_case("a2 odd lane replaced by CMULI, two bits", 0);
endtask

// E3 LOAD WORDS
// One bit of every word that a load uses is flipped in the E3 register, after the E2 check.
// The E3 correction must still deliver the stored data, silently. A vector load at an odd
// halfword of bank 12 uses nine words across the row wrap, and two bits of its first unused
// word are flipped as well.
localparam int WEAK_E3_VECTOR = 'h72;
localparam int WEAK_E3_WORD = 'h14;
localparam int WEAK_E3_BYTE = 'h27;

task automatic weak_flip_e3(int offset, int words, int first_bit, bit unused_too);
  logic [15:0] addr = 16'(DATA_AREA + offset);
  int bank = int'(addr[5:2]);
  int waited = 0;
  while (!(u_core.u_lsu.ls_v_e3 && u_core.u_lsu.ls_addr_e3 == addr) && waited < 1000) begin
    @(posedge clk);
    #1;
    waited++;
  end
  check(waited < 1000, $sformatf("the load of %04h never reached E3", addr));
  /* verilator unroll_disable */
  for (int j = 0; j < words; j++) begin
    int at = ((bank + j) % LDSP_DBANKS) * LDSP_DCODE_W + (first_bit + 5 * j) % LDSP_DCODE_W;
    u_core.u_lsu.ls_raw_e3[at] = ~u_core.u_lsu.ls_raw_e3[at];
  end
  if (unused_too) begin
    int at = ((bank + words) % LDSP_DBANKS) * LDSP_DCODE_W;
    u_core.u_lsu.ls_raw_e3[at+1]  = ~u_core.u_lsu.ls_raw_e3[at+1];
    u_core.u_lsu.ls_raw_e3[at+20] = ~u_core.u_lsu.ls_raw_e3[at+20];
  end
endtask

task automatic test_weak_e3_correct();
  asm_prologue();
  asm_replay_halt();
  void'(asm_b1(asm_vld(3, 8, WEAK_E3_VECTOR)));
  asm_filler(2);
  void'(asm_b1(asm_lw(11, 8, WEAK_E3_WORD)));
  asm_filler(2);
  void'(asm_b1(asm_lb(12, 8, WEAK_E3_BYTE)));
  void'(asm_b1(asm_vadd(4, 3, 3)));
  void'(asm_b1(asm_add(13, 11, 12)));
  asm_filler(2);
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(4000);
  fork
    start_core();
    begin
      weak_flip_e3(WEAK_E3_VECTOR, 9, 3, 1);
      weak_flip_e3(WEAK_E3_WORD, 1, 17, 0);
      weak_flip_e3(WEAK_E3_BYTE, 1, 30, 0);
    end
  join
  wait_until_halted(2000);
  settle();
  compare_state();
  check(iss_replays == 0 && iss_traps == 0 && iss_refetches == 0,
        "a flip in the E3 register was replayed, refetched or trapped");
  u_apb.expect_read(LDSP_APB_ELOG_INFO, 32'h0);
endtask

// DISPATCH
task automatic weak3_test(input string name, output bit known);
  known = 1;
  case (name)
    "weak_pipe_slot": test_weak_pipe_slot();
    "weak_acc_kept_lane": test_weak_acc_kept_lane();
    "weak_e3_correct": test_weak_e3_correct();
    default: known = 0;
  endcase
endtask
