// SHARED STEPS
task automatic review_start();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
endtask

task automatic review_finish(int limit = 20000);
  wait_until_halted(limit);
  settle();
  compare_state();
endtask

// The program halts once before its loop, so each upset lands in a run resumed by APB.
task automatic review_resume();
  wait_until_halted(2000);
  u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
endtask

// FRONT-END LOOP COUNTS
// Stage 0 is the fetch copy, 1 the aligner copy, 2 the R copy, all of level 0.
function automatic logic [31:0] review_count(int stage);
  case (stage)
    0: return u_core.u_fetch.u_loop.g_level[0].fetch_count_q;
    1: return u_core.u_fetch.u_loop.g_level[0].align_count_q;
    default: return u_core.u_fetch.u_loop.g_level[0].issue_count_q;
  endcase
endfunction

task automatic review_set_count(int stage, logic [31:0] value);
  case (stage)
    0: u_core.u_fetch.u_loop.g_level[0].fetch_count_q = value;
    1: u_core.u_fetch.u_loop.g_level[0].align_count_q = value;
    default: u_core.u_fetch.u_loop.g_level[0].issue_count_q = value;
  endcase
endtask

// Forty iterations of a four-bundle body. The branch form redirects from R on every pass,
// which reloads the fetch and aligner counts from the R copy.
function automatic void asm_review_count_loop(bit with_branch);
  int at;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 40, 0));
  void'(asm_b2(asm_addi(10, 10, 1), asm_lw(20, 8, 0)));
  if (with_branch) void'(asm_b2(asm_beq(0, 0, 2), asm_lsnop()));
  else void'(asm_b1(asm_addi(13, 13, 1)));
  void'(asm_b1(asm_add(11, 11, 10)));
  void'(asm_b1(asm_addi(12, 12, 3)));
  asm_patch(at, asm_here());
  asm_filler(4);
  asm_end();
endfunction

task automatic review_count_run(int stage, logic [31:0] from, logic [31:0] to, bit with_branch);
  int waited = 0;
  logic [31:0] count;
  string name = $sformatf("stage %0d count %0d to %0d", stage, from, to);
  asm_clear();
  asm_review_count_loop(with_branch);
  review_start();
  count = review_count(stage);
  while (count != from && waited < 5000) begin
    @(posedge clk);
    #1;
    count = review_count(stage);
    waited++;
  end
  check(count == from, $sformatf("%s: count never reached %0d", name, from));
  review_set_count(stage, to);
  review_finish();
  check(iss_commits > 160, $sformatf("%s: only %0d bundles committed", name, iss_commits));

  // only the aligner and R copies steer the committed path
  if (stage == 0) return;
  check(iss_refetches >= 1, $sformatf("%s: no refetch", name));
  u_apb.expect_read(LDSP_APB_ELOG_INFO, log_info(0, LDSP_ARR_CTRL, LDSP_SRC_CHECK, 0, 0),
                    32'h0000_07f5);
  u_apb.expect_read(LDSP_APB_TREC_INFO, 0);
endtask

task automatic test_review_loop_count_upset();
  review_count_run(0, 20, 4, 0);
  review_count_run(1, 20, 4, 0);
  review_count_run(1, 20, 30, 0);
  review_count_run(2, 20, 4, 1);
endtask

// COMMITTED CONTROL STATE
// Word 6 is LC0 and word 18 the committed PC.
task automatic review_flip_creg(int word, logic [38:0] mask);
  u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] =
      u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] ^ mask;
endtask

function automatic void asm_review_ctrl_program();
  int at;
  asm_prologue();
  asm_filler(2);
  asm_end();
  at = asm_b1(asm_loopi(0, 60, 0));
  void'(asm_b2(asm_addi(10, 10, 1), asm_lw(20, 8, 0)));
  void'(asm_b1(asm_add(11, 11, 10)));
  void'(asm_b1(asm_addi(12, 12, 3)));
  void'(asm_b1(asm_addi(13, 13, 5)));
  asm_patch(at, asm_here());
  asm_filler(4);
  asm_end();
endfunction

task automatic review_expect_ctrl_log(logic [38:0] mask, string what);
  logic [7:0] syndrome = flip_syndrome(32, {33'h0, mask});
  u_apb.expect_read(LDSP_APB_ELOG_INFO, log_info(0, LDSP_ARR_CTRL, LDSP_SRC_CHECK, 0, syndrome));
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, 0);
  u_apb.expect_read(LDSP_APB_ELOG_PC, 0);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_CTRL, 1);
  u_apb.expect_read(LDSP_APB_TREC_INFO, 0);
  check(err_irq === 1'b0, $sformatf("%s: err_irq_o set by a corrected word", what));
endtask

// Waits for a change of the word so that a flip lands just after the core wrote it.
task automatic review_after_write(int word);
  logic [38:0] previous = u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word];
  int waited = 0;
  while (u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] === previous && waited < 500) begin
    @(posedge clk);
    #1;
    waited++;
  end
  check(waited < 500, $sformatf("control word %0d never changed", word));
endtask

task automatic test_review_ctrl_upset();
  logic [38:0] one_flip = 39'h1 << 3;
  logic [38:0] two_flips = 39'h1 << 3 | 39'h1 << 17;
  asm_review_ctrl_program();

  // committed PC while halted, then resume from it
  review_start();
  wait_until_halted(2000);
  repeat (3) @(posedge clk);
  #1 review_flip_creg(18, one_flip);
  repeat (10) @(posedge clk);
  review_expect_ctrl_log(one_flip, "committed PC");
  u_apb.expect_read(LDSP_APB_PC, {17'h0, iss_pc});
  u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
  review_finish();
  review_expect_ctrl_log(one_flip, "committed PC");

  // LC0 in the middle of the loop
  review_start();
  review_resume();
  repeat (30) @(posedge clk);
  review_after_write(LDSP_CR_LC0);
  review_flip_creg(LDSP_CR_LC0, one_flip);
  review_finish();
  review_expect_ctrl_log(one_flip, "LC0");

  // LE0 while the loop runs
  review_start();
  review_resume();
  repeat (30) @(posedge clk);
  #1 review_flip_creg(LDSP_CR_LE0, 39'h1 << 4);
  review_finish();
  review_expect_ctrl_log(39'h1 << 4, "LE0");

  // two flips in LC0 end in the fatal halt
  review_start();
  review_resume();
  repeat (30) @(posedge clk);
  review_after_write(LDSP_CR_LC0);
  iss_check_on = 0;
  review_flip_creg(LDSP_CR_LC0, two_flips);
  wait_until_halted(200);
  repeat (5) @(posedge clk);
  check(fatal === 1'b1, "two_flips flip in LC0: fatal_o not set");
  check(err_irq === 1'b1, "two_flips flip in LC0: err_irq_o not set");
  u_apb.expect_read(LDSP_APB_STATUS, 32'h7, 32'h7);
  u_apb.expect_read(LDSP_APB_ELOG_INFO, 32'h0000_0703, 32'h0000_0703);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_CTRL, 1);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_NONE, 1);
endtask

// SECONDARY ERRORS
// r4 holds 0x1000 with bit 13 flipped, and the word at 0x3000 is uncorrectable. The load
// replays on the register error, and the replay reads 0x1000 from the repaired register.
task automatic test_review_addr_reg_ce();
  int load_at;
  logic [31:0] info = log_info(
      0, LDSP_ARR_SRF, LDSP_SRC_OPERAND, LDSP_SLOT_LS, flip_syndrome(32, 72'h1 << 13)
  );
  asm_prologue();
  asm_li(4, 'h1000);
  asm_end();
  load_at = asm_b1(asm_lw(13, 4, 0));
  asm_filler(2);
  asm_end();
  review_start();
  wait_until_halted(2000);
  upset_srf(4, 39'h1 << 13);
  upset_dtcm('h3000 / 4, 39'h3);
  u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
  review_finish();
  check(iss_traps == 0, $sformatf("%0d traps, expected none", iss_traps));
  u_apb.expect_read(LDSP_APB_TREC_INFO, 0);
  u_apb.expect_read(LDSP_APB_ELOG_INFO, info);
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, 4);
  u_apb.expect_read(LDSP_APB_ELOG_PC, load_at);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 0);
  u_apb.expect_read(LDSP_APB_REPLAYS, 1);
endtask

// A correctable flip clears the stop bit of a two-syllable bundle that fills one program
// word, so the bundle runs on into an uncorrectable word in the next line. The first word
// decides, so the bundle replays and runs with its stop bit, and only the next bundle traps.
task automatic test_review_stop_bit_ce();
  int bundle_at;
  logic [31:0] info = log_info(
      1, LDSP_ARR_PTCM, LDSP_SRC_FETCH, LDSP_SLOT_SB, flip_syndrome(64, 72'h3 << 20)
  );
  asm_prologue();
  asm_skip_next(8);
  asm_align_line(2);
  bundle_at = asm_b2(asm_addi(11, 11, 1), asm_lw(20, 8, 0));
  void'(asm_b2(asm_addi(12, 12, 1), asm_lsnop()));
  asm_filler(2);
  asm_end();
  reset_core();
  load_program();
  load_data();
  upset_ptcm(bundle_at / 8, 72'h1 << 63);
  upset_ptcm(bundle_at / 8 + 1, 72'h3 << 20);
  clear_trace();
  iss_check_on = 1;
  start_core();
  review_finish();
  check(iss_traps == 1, $sformatf("%0d traps, expected 1", iss_traps));
  u_apb.expect_read(LDSP_APB_TREC_INFO, info);
  u_apb.expect_read(LDSP_APB_TREC_ADDR, bundle_at + 8);
  u_apb.expect_read(LDSP_APB_TREC_PC, bundle_at + 8);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PTCM, 2);
  u_apb.expect_read(LDSP_APB_REPLAYS, 1);
endtask

// BRANCH OUT OF A LOOP
// Twenty iterations, body from one line into a later one, and a branch to the bundle just
// past the loop end. The LOOPI offset puts the loop end at every syllable of its line.
task automatic test_review_loop_branch_exit();
  asm_prologue();
  /* verilator unroll_disable */
  for (int offset = 0; offset < 4; offset++) begin
    /* verilator unroll_disable */
    for (int position = 1; position <= 5; position += 2) begin
      /* verilator unroll_disable */
      for (int exit_pass = 1; exit_pass <= 7; exit_pass += 6) begin
        int at;
        int branch_at;
        void'(asm_b1(asm_movi(9, exit_pass)));
        void'(asm_b1(asm_movi(10, 0)));
        asm_align_line(offset);
        at = asm_b1(asm_loopi(0, 20, 0));
        void'(asm_b1(asm_addi(10, 10, 1)));
        /* verilator unroll_disable */
        for (int b = 1; b <= 5; b++) begin
          if (b == position) branch_at = asm_b2(asm_beq(10, 9, 0), asm_lw(21, 8, 0));
          else void'(asm_b2(asm_addi(10 + b, 10 + b, 1), asm_lw(20, 8, 4 * b)));
        end
        asm_patch(at, asm_here());
        asm_patch(branch_at, asm_here());
        void'(asm_b1(asm_addi(16, 16, 1)));
        void'(asm_b1(asm_add(17, 17, 10)));
      end
    end
  end
  asm_end();
  run_program();
  check(iss_sreg[16] == 24, $sformatf("%0d loop exits, expected 24", iss_sreg[16]));
endtask

// TRAP RECORD
// A load traps on an uncorrectable word at 0x0100, and a DMA read of a poisoned word at
// 0x2000 is logged previous the handler's successor reads TREC.
task automatic test_review_trap_record();
  int load_at;
  int at;
  logic [31:0] trap_info = log_info(
      1, LDSP_ARR_DTCM, LDSP_SRC_LOAD, LDSP_SLOT_LS, flip_syndrome(32, 72'h3)
  );
  logic [31:0] dma_info = log_info(1, LDSP_ARR_DTCM, LDSP_SRC_DMA, 0, 8'h64);
  asm_prologue();
  asm_li(5, 'h100);
  load_at = asm_b1(asm_lw(13, 5, 0));
  at = asm_b1(asm_loopi(0, 200, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_mfc(20, LDSP_CR_TREC_INFO)));
  void'(asm_b1(asm_mfc(21, LDSP_CR_TREC_ADDR)));
  void'(asm_b1(asm_mfc(22, LDSP_CR_TREC_PC)));
  asm_end();
  axi_abort();
  axi_clear_waits();
  axi_gap_pct   = 0;
  axi_stall_pct = 0;
  reset_core();
  load_program();
  load_data();
  upset_dtcm('h100 / 4, 39'h3);
  upset_dtcm('h2000 / 4, {7'h64, 32'h0});
  clear_trace();
  iss_check_on = 1;
  start_core();
  begin
    int waited = 0;
    while (iss_traps == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
  end
  check(iss_traps == 1, "the load did not trap");
  void'(axi_read('h2000, 1, 2, AXI_INCR));
  axi_wait_idle();
  review_finish();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  check(iss_sreg[20] == trap_info, $sformatf("TREC_INFO read by MFC %08h", iss_sreg[20]));
  u_apb.expect_read(LDSP_APB_TREC_INFO, trap_info);
  u_apb.expect_read(LDSP_APB_TREC_ADDR, 'h100);
  u_apb.expect_read(LDSP_APB_TREC_PC, load_at);
  u_apb.expect_read(LDSP_APB_ELOG_INFO, dma_info | 32'h2);
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, 'h2000);
  u_apb.expect_read(LDSP_APB_ELOG_PC, 0);
  u_apb.expect_read(LDSP_APB_STATUS, 32'h5, 32'h7);
  check(err_irq === 1'b1, "err_irq_o not set by the DMA read of poison");
endtask

// DISPATCH
task automatic review_test(input string name, output bit known);
  known = 1;
  case (name)
    "review_loop_count_upset": test_review_loop_count_upset();
    "review_ctrl_upset": test_review_ctrl_upset();
    "review_addr_reg_ce": test_review_addr_reg_ce();
    "review_stop_bit_ce": test_review_stop_bit_ce();
    "review_loop_branch_exit": test_review_loop_branch_exit();
    "review_trap_record": test_review_trap_record();
    default: known = 0;
  endcase
endtask
