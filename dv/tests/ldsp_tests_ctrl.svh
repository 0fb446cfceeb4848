// SHARED STEPS
// Cycle of the next replay and the PC of its bundle, seen just after the edge that starts it.
task automatic ctrl_wait_replay(output longint at, output logic [14:0] pc, input int limit = 3000);
  int waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!u_core.cm_trc_replay && waited < limit);
  check(u_core.cm_trc_replay === 1'b1, "no replay seen");
  at = cycle;
  pc = u_core.cm_trc_pc;
endtask

task automatic ctrl_wait_commit(output longint at, input int limit = 100);
  int waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!u_core.cm_commit_c && waited < limit);
  check(u_core.cm_commit_c === 1'b1, "no commit after the replay");
  at = cycle;
endtask

task automatic ctrl_start();
  reset_core();
  load_program();
  load_data();
endtask

task automatic ctrl_expect_replay_log(logic [31:0] info, int addr, int pc, int replays);
  u_apb.expect_read(LDSP_APB_ELOG_INFO, info);
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, addr);
  u_apb.expect_read(LDSP_APB_ELOG_PC, pc);
  u_apb.expect_read(LDSP_APB_TREC_INFO, 0);
  u_apb.expect_read(LDSP_APB_REPLAYS, replays);
  check(err_irq === 1'b0, "err_irq_o set by a correctable error");
endtask

// CORRECTABLE SCALAR REGISTER READ
// r5 and r6 each hold one flipped bit. The first reader of r5 replays once, and so does the
// end bundle of a single-pass inner loop that reads r6 while the outer loop is active. Both
// registers are rewritten clean and the program ends without a trap.
task automatic test_ctrl_replay_srf();
  logic [38:0] mask5 = 39'h1 << 9;
  logic [38:0] mask6 = 39'h1 << 35;
  logic [31:0] info6 = log_info(
      0, LDSP_ARR_SRF, LDSP_SRC_OPERAND, LDSP_SLOT_SB, flip_syndrome(32, {33'h0, mask6})
  );
  logic [14:0] replay_pc;
  longint replay_at;
  longint commit_at;
  int read_at;
  int loop_end_at;
  int outer_at;
  int at;
  asm_prologue();
  asm_filler(3);
  read_at = asm_b1(asm_add(11, 5, 10));
  void'(asm_b1(asm_addi(12, 11, 7)));
  outer_at = asm_b1(asm_loopi(1, 2, 0));
  void'(asm_b1(asm_addi(16, 16, 1)));
  at = asm_b1(asm_loopi(0, 1, 0));
  void'(asm_b1(asm_addi(13, 13, 1)));
  loop_end_at = asm_b1(asm_add(14, 6, 13));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(17, 17, 1)));
  asm_patch(outer_at, asm_here());
  void'(asm_b1(asm_add(15, 14, 5)));
  asm_end();
  ctrl_start();
  upset_srf(5, mask5);
  upset_srf(6, mask6);
  clear_trace();
  iss_check_on = 1;
  fork
    start_core();
  join_none
  ctrl_wait_replay(replay_at, replay_pc);
  check(replay_pc == 15'(read_at), $sformatf("replay at %04h, expected %04h", replay_pc, read_at));
  ctrl_wait_commit(commit_at);
  check(commit_at - replay_at == 9, $sformatf(
        "replayed bundle committed %0d cycles after the replay", commit_at - replay_at));
  check(u_core.cm_trc_pc == 15'(read_at), "the first commit after the replay is another bundle");
  ctrl_wait_replay(replay_at, replay_pc);
  check(replay_pc == 15'(loop_end_at), $sformatf(
        "second replay at %04h, expected %04h", replay_pc, loop_end_at));
  wait_until_halted(2000);
  settle();
  compare_state();
  check(iss_traps == 0, $sformatf("%0d traps, expected none", iss_traps));
  check(iss_sreg[16] == 2 && iss_sreg[17] == 2, "the outer loop did not run twice");
  check(u_core.u_srf.srf_mem_q[5] === {secded_check(32, {32'h0, iss_sreg[5]}) [6:0], iss_sreg[5]},
        "r5 was not rewritten clean");
  check(u_core.u_srf.srf_mem_q[6] === {secded_check(32, {32'h0, iss_sreg[6]}) [6:0], iss_sreg[6]},
        "r6 was not rewritten clean");
  ctrl_expect_replay_log(info6 | 32'h2, 6, loop_end_at, 2);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_SRF, 2);
endtask

// INTERRUPT AND HALT DURING A REPLAY
// Each request arrives after the replay has started and before the replayed bundle reaches
// C. It must wait until that bundle has committed and act before the next one, so the
// interrupt saves, and the halt leaves, the PC of the bundle after the replayed one.
function automatic void asm_ctrl_hold_program();
  asm_prologue();
  void'(asm_b1(asm_movi(1, 8'h01)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 1)));
  void'(asm_b1(asm_movi(1, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 1)));
  asm_filler(4);
  void'(asm_b1(asm_add(11, 5, 10)));
  asm_filler(12);
  asm_end();
endfunction

task automatic ctrl_hold_run(int kind);
  string what = (kind == 0) ? "interrupt" : (kind == 1) ? "halt_i" : "CTRL.HALT";
  logic [14:0] replay_pc;
  longint replay_at;
  ctrl_start();
  upset_srf(5, 39'h1 << 20);
  clear_trace();
  iss_check_on = 1;
  fork
    start_core();
  join_none
  ctrl_wait_replay(replay_at, replay_pc);
  case (kind)
    0: begin
      u_irq.wait_cycles(3);
      u_irq.set_line(0, 1'b1);
    end
    1: #1 halt_in = 1'b1;
    default: u_apb.write_ok(LDSP_APB_CTRL, 32'h2);
  endcase

  if (kind == 0) begin
    wait (iss_irqs > 0 || (halted && iss_commits > 0));
    u_irq.set_line(0, 1'b0);
  end else begin
    wait_until_halted(100);
    repeat (3) @(posedge clk);
    u_apb.expect_read(LDSP_APB_PC, {17'h0, replay_pc + 15'd4});
    check(iss_pc == replay_pc + 15'd4, $sformatf(
          "%s: halted at %04h, expected %04h", what, iss_pc, replay_pc + 15'd4));
    #1 halt_in = 1'b0;
    repeat (4) @(posedge clk);
    #1 run_in = 1'b1;
    repeat (4) @(posedge clk);
    #1 run_in = 1'b0;
  end
  wait_until_halted(2000);
  settle();
  compare_state();
  // The checker counts a taken interrupt as a trap.
  check(iss_traps == iss_irqs, $sformatf("%s: %0d traps, expected none", what, iss_traps - iss_irqs
        ));
  if (kind == 0) begin
    check(iss_irqs == 1, $sformatf("%0d interrupts taken, expected 1", iss_irqs));
    check(iss_sreg[27] == 32'(replay_pc) + 4, $sformatf(
          "interrupt EPC %04h, expected %04h", iss_sreg[27], replay_pc + 15'd4));
  end
  u_apb.expect_read(LDSP_APB_REPLAYS, 1);
endtask

task automatic test_ctrl_replay_hold();
  asm_ctrl_hold_program();
  ctrl_hold_run(0);
  ctrl_hold_run(1);
  ctrl_hold_run(2);
endtask

// DISPATCH
task automatic ctrl_test(input string name, output bit known);
  known = 1;
  case (name)
    "ctrl_replay_srf": test_ctrl_replay_srf();
    "ctrl_replay_hold": test_ctrl_replay_hold();
    default: known = 0;
  endcase
endtask
