// PARITY INJECTION THROUGH APB
// Every parity register is flipped once by INJ_ARM while a straight-line
// program runs, and each flip must refetch and log PIPE exactly as an upset does.
task automatic test_inject_parity();
  int targets[$] = '{0, 1, 2, 3, 4, 9, 10, 11, 12, 17, 18, 19, 20, 25, 26, 27, 28, 33, 34, 35, 36};
  asm_prologue();
  /* verilator unroll_disable */
  for (int i = 0; i < 100; i++)
  void'(asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 4 * (i % 8)), asm_vmac(0, 1, 2),
               asm_vadd(3, 3, 4)));
  asm_end();
  /* verilator unroll_disable */
  foreach (targets[n]) begin
    int fired = 0;
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    repeat (20) @(posedge clk);
    u_apb.write_ok(LDSP_APB_INJ_ARRAY, 32'(LDSP_ARR_PIPE));
    u_apb.write_ok(LDSP_APB_INJ_INDEX, 32'(targets[n]));
    u_apb.write_ok(LDSP_APB_INJ_MASK0, 32'h0000_0100);
    fork
      u_apb.write_ok(LDSP_APB_INJ_ARM, 32'h1);
      begin
        repeat (20) begin
          @(posedge clk);
          if (u_core.ij_done) fired++;
        end
      end
    join
    wait_until_halted(2000);
    settle();
    compare_state();
    check(fired == 1, $sformatf("parity injection %0d fired %0d times", targets[n], fired));
    check(iss_refetches >= 1, $sformatf("parity injection %0d caused no refetch", targets[n]));
    u_apb.expect_read(LDSP_APB_INJ_ARM, 32'h0);
    u_apb.expect_read(LDSP_APB_ELOG_INFO, {20'h0, 4'(LDSP_ARR_PIPE), 4'h1}, 32'hf1);
  end
endtask

// SCRUBBER WALKS
// Both walks first run at the lowest rank beside a program with loads, stores
// and vector operations, which must commit exactly as the model does. They
// then run over clean TCMs at INTERVAL 0 with the core halted, so a data pass
// takes 16,384 cycles and a program pass 4,096, and the program walk finds
// one correctable and one uncorrectable word.
task automatic test_scrub_walk();
  logic [31:0] value;
  bit slverr;
  asm_prologue();
  /* verilator unroll_disable */
  for (int i = 0; i < 200; i++)
  void'(asm_b4(asm_addi(10, 10, 1), i % 3 == 0 ? asm_sw(10, 8, 4 * (i % 16)) :
               asm_lw(11, 8, 4 * (i % 16)), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  u_apb.write_ok(LDSP_APB_SCRUB_CTRL, 32'h0000_0003);
  start_core();
  wait_until_halted(4000);
  settle();
  compare_state();
  u_apb.read(LDSP_APB_SCRUB_STAT, value, slverr);
  check(value[13:0] != 14'd0 && value[25:16] != 10'd0, $sformatf("SCRUB_STAT %h", value));

  reset_core();
  load_program();
  load_data();
  upset_ptcm(100, 72'h1 << 37);
  upset_ptcm(2000, 72'h3 << 66);
  u_apb.write_ok(LDSP_APB_SCRUB_CTRL, 32'h0000_0003);
  repeat (16384 + 50) @(posedge clk);
  u_apb.expect_read(LDSP_APB_SCRUB_STAT, 32'ha000_0000, 32'hf000_0000);
  u_apb.write_ok(LDSP_APB_SCRUB_CTRL, 32'h0000_0000);
  u_apb.read(LDSP_APB_SCRUB_PASS, value, slverr);
  check(value == 32'h0004_0001, $sformatf("SCRUB_PASS %h after one data pass", value));
  u_apb.read(LDSP_APB_SCRUB_STAT, value, slverr);
  check(value[31:28] == 4'd0, "a write of SCRUB_CTRL left a flag set");
  check(value[13:0] > 14'd50 && value[13:0] < 14'd80, $sformatf("data position %0d", value[13:0]));
  u_apb.write_ok(LDSP_APB_SCRUB_PASS, 32'h0);
  u_apb.expect_read(LDSP_APB_SCRUB_PASS, 32'h0);
endtask

task automatic inject_test(input string name, output bit known);
  known = 1;
  case (name)
    "inject_parity": test_inject_parity();
    "scrub_walk": test_scrub_walk();
    default: known = 0;
  endcase
endtask
