// SMALL DEFECT CASES
// Legality, error ranking, parity events, drain withdrawal, APB in reset and loop-body
// extraction, each from its rule in the specifications.

// LOOP BODY OF ONE LINE WITHOUT A STOP BIT
// The whole body is one four-syllable bundle at a line start with no stop bit, so it must
// trap as illegal at its first commit.
localparam int DEFECTS_LOOP_START = 'h010;
localparam int DEFECTS_LOOP_HANDLER = 'h300;
localparam int DEFECTS_HANG_LIMIT = 1000;

function automatic void asm_defects_loop(int level, int count);
  asm_clear();
  void'(asm_b1(asm_movi(30, 'hf000)));
  void'(asm_b1(asm_movi(1, DEFECTS_LOOP_HANDLER)));
  void'(asm_b1(asm_mtc(LDSP_CR_TVEC, 1)));
  void'(asm_b1(asm_loopi(level, count, 4)));
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) asm_word(DEFECTS_LOOP_START + 4 * k, 32'h0000_0000);
  asm_org(DEFECTS_LOOP_START + 16);
  asm_end();
  asm_org(DEFECTS_LOOP_HANDLER);
  asm_end();
endfunction

task automatic test_defects_loop_body_line();
  int counts[3] = '{1, 2, 5};
  max_cycles = int'(cycle) + 6 * (DEFECTS_HANG_LIMIT + 500);
  /* verilator unroll_disable */
  for (int level = 0; level < 2; level++) begin
    /* verilator unroll_disable */
    foreach (counts[c]) begin
      string name = $sformatf("level %0d count %0d", level, counts[c]);
      int waited = 0;
      asm_defects_loop(level, counts[c]);
      reset_core();
      load_program();
      load_data();
      clear_trace();
      iss_check_on = 1;
      start_core();
      while (!halted && waited < DEFECTS_HANG_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (!halted) begin
        logic [31:0] pc;
        logic [31:0] bundles;
        bit slverr;
        u_apb.read(LDSP_APB_PC, pc, slverr);
        u_apb.read(LDSP_APB_BUNDLES, bundles, slverr);
        fail($sformatf(
             "%s: no trap after %0d cycles, PC %04h, BUNDLES %0d", name, waited, pc, bundles));
        continue;
      end
      settle();
      compare_state();
      check(
          iss_traps == 1 && iss_creg[LDSP_CR_CAUSE] == 32'(LDSP_CAUSE_ILLEGAL) &&
                iss_creg[LDSP_CR_EPC] == DEFECTS_LOOP_START,
          $sformatf(
          "%s: model took %0d traps, CAUSE %0h, EPC %04h",
          name,
          iss_traps,
          iss_creg[LDSP_CR_CAUSE],
          iss_creg[LDSP_CR_EPC]
          ));
      u_apb.expect_read(LDSP_APB_PC, DEFECTS_LOOP_HANDLER + 4);
      u_apb.expect_read(LDSP_APB_BUNDLES, iss_commits);
    end
  end
endtask

// VM NOP WITH BIT 6 SET
task automatic test_defects_vm_nop_bit6();
  logic [31:0] bad_nop = asm_vmnop() | 32'h0000_0040;
  asm_prologue();
  asm_illegal('{bad_nop});
  asm_illegal('{bad_nop, asm_addi(1, 2, -1)});
  asm_illegal('{asm_addi(1, 2, -1), bad_nop});
  asm_end();
  run_program();
  check(iss_traps == 3, $sformatf("model took %0d traps, expected 3", iss_traps));
endtask

// ONE ERROR RANKED AMONG READS OF ONE CLASS
// The correctable read comes first in port, granule or address order, so a design that
// takes the first failing read replays instead of trapping on the uncorrectable one.
localparam int DEFECTS_LOAD_AT = 'h402;
localparam int DEFECTS_STORE_AT = 'h502;
localparam logic [38:0] DEFECTS_ONE_FLIP = 39'h1 << 5;
localparam logic [38:0] DEFECTS_TWO_FLIPS = 39'h3 << 7;

task automatic defects_ecc_case(string name, int elog_addr = -1);
  logic [31:0] addr;
  bit slverr;
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  foreach (replay_upsets[i]) replay_upset(replay_upsets[i]);
  replay_upsets.delete();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(3000);
  settle();
  compare_state();
  check(iss_traps == 1 && iss_replays == 0 && iss_replay_marks == 0, $sformatf(
        "%s: %0d traps, %0d model replays, %0d replays seen, expected one trap and no replay",
        name,
        iss_traps,
        iss_replays,
        iss_replay_marks
        ));
  if (elog_addr >= 0) begin
    u_apb.read(LDSP_APB_ELOG_ADDR, addr, slverr);
    check(iss_elog_addr == 32'(elog_addr) && addr == 32'(elog_addr), $sformatf(
          "%s: ELOG_ADDR %0h, model %0h, expected %0h", name, addr, iss_elog_addr, elog_addr));
  end
  expect_error_records();
endtask

task automatic test_defects_rank_data_ue();
  asm_prologue();
  asm_li(3, DEFECTS_LOAD_AT);
  asm_li(4, DEFECTS_STORE_AT);
  void'(asm_b1(asm_vld(6, 3, 0)));
  void'(asm_b1(asm_vst(6, 4, 0)));
  asm_end();

  // load words 0x400 to 0x420
  replay_add(LDSP_ARR_DTCM, 'h400, 72'(DEFECTS_ONE_FLIP));
  replay_add(LDSP_ARR_DTCM, 'h410, 72'(DEFECTS_TWO_FLIPS));
  defects_ecc_case("vld", 'h410);

  // store check reads 0x500 and 0x520
  replay_add(LDSP_ARR_DTCM, 'h500, 72'(DEFECTS_ONE_FLIP));
  replay_add(LDSP_ARR_DTCM, 'h520, 72'(DEFECTS_TWO_FLIPS));
  defects_ecc_case("vst", 'h520);
endtask

task automatic test_defects_rank_operand_ue();
  asm_prologue();
  void'(asm_b1(asm_add(11, 1, 2)));
  asm_skip_next(8);
  void'(asm_b2(asm_addi(12, 3, 1), asm_vbcast(9, 4)));
  asm_skip_next(4);
  void'(asm_b1(asm_vadd(10, 4, 5)));
  void'(asm_b1(asm_vadd(11, 6, 7)));
  asm_end();

  // scalar ports of one slot
  replay_add(LDSP_ARR_SRF, 1, 72'(DEFECTS_ONE_FLIP));
  replay_add(LDSP_ARR_SRF, 2, 72'(DEFECTS_TWO_FLIPS));
  defects_ecc_case("add_two_ports", 2);

  // scalar ports of two slots
  replay_add(LDSP_ARR_SRF, 3, 72'(DEFECTS_ONE_FLIP));
  replay_add(LDSP_ARR_SRF, 4, 72'(DEFECTS_TWO_FLIPS));
  defects_ecc_case("addi_beside_vbcast", 4);

  // two vector registers
  replay_add(LDSP_ARR_VRF, 4 * 8 + 0, 72'(DEFECTS_ONE_FLIP));
  replay_add(LDSP_ARR_VRF, 5 * 8 + 0, 72'(DEFECTS_TWO_FLIPS));
  defects_ecc_case("vadd_two_registers", 5 * 8 + 0);

  // two granules of one vector register
  replay_add(LDSP_ARR_VRF, 6 * 8 + 1, 72'(DEFECTS_ONE_FLIP));
  replay_add(LDSP_ARR_VRF, 6 * 8 + 6, 72'(DEFECTS_TWO_FLIPS));
  defects_ecc_case("vadd_two_granules", 6 * 8 + 6);
endtask

// PARITY FLIP OF THE HELD SB E1 REGISTER
// Byte stores hold E1, and one injected flip must give one event and one refetch at every
// arming cycle. The arming cycles count from the run request, so the program has no
// prologue ahead of the stores.
localparam int DEFECTS_PIPE_SB_E1 = 1 * 8 + 1;

task automatic test_defects_parity_held_e1();
  void'(asm_b1(asm_movi(3, 'h100)));
  /* verilator unroll_disable */
  for (int i = 0; i < 20; i++)
    void'(asm_b4(asm_addi(4, 4, 1), asm_sb_pm(6, 3, 0, 1), asm_vmac(0, 1, 2), asm_vadd(1, 1, 2)));
  asm_end();
  /* verilator unroll_disable */
  for (int delay = 8; delay <= 20; delay++) begin
    logic [31:0] count;
    logic [31:0] info;
    bit slverr;
    longint run_at;
    longint fired_at = -1;
    int fired = 0;
    int holds;
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    u_apb.write_ok(LDSP_APB_INJ_ARRAY, 32'(LDSP_ARR_PIPE));
    u_apb.write_ok(LDSP_APB_INJ_INDEX, 32'(DEFECTS_PIPE_SB_E1));
    u_apb.write_ok(LDSP_APB_INJ_MASK0, 32'h1);
    holds = hold_cycles;
    u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
    run_at = cycle;
    repeat (delay - 3) @(posedge clk);
    fork
      u_apb.write_ok(LDSP_APB_INJ_ARM, 32'h1);
      repeat (40) begin
        @(posedge clk);
        if (u_core.ij_done) begin
          fired++;
          fired_at = cycle - run_at;
        end
      end
    join
    wait_until_halted(3000);
    settle();
    compare_state();
    u_apb.read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PIPE, count, slverr);
    u_apb.read(LDSP_APB_ELOG_INFO, info, slverr);
    $display("parity arm at %0d: fired at %0d, ERRCNT[PIPE] %0d, %0d refetches, ELOG_INFO %08h",
             delay, fired_at, count, iss_refetches, info);
    check(hold_cycles > holds, $sformatf("arm at %0d: E1 never held", delay));
    check(fired == 1, $sformatf("arm at %0d: injection fired %0d times", delay, fired));
    check(count == 1 && iss_refetches == 1 && (info & 32'h7f7) == 32'h731, $sformatf(
          "arm at %0d: ERRCNT[PIPE] %0d, %0d refetches, ELOG_INFO %08h, expected 1, 1, 00000731",
          delay,
          count,
          iss_refetches,
          info
          ));
    check(iss_traps == 0, $sformatf("arm at %0d: %0d traps", delay, iss_traps));
    u_apb.expect_read(LDSP_APB_INJ_ARM, 32'h0);
    u_apb.expect_read(LDSP_APB_BUNDLES, iss_commits);
  end
endtask

// UNCORRECTABLE ADDRESS AND MASK WORD OF A WAITING ENTRY
// The entry is dropped without a write. The model does not see store-buffer events, so the
// test finds the store that was not written, checks that it is the only one, and then tells
// the model of the event and the lost store. The arming cycles count from the run request.
localparam int DEFECTS_STORE_BASE = 'h800;
localparam int DEFECTS_STORES = 40;
localparam logic [38:0] DEFECTS_META_FLIPS = 39'h3 << 11;

task automatic test_defects_drop_uncorrectable_entry();
  int at;
  int drops = 0;
  void'(asm_b1(asm_movi(8, DEFECTS_STORE_BASE)));
  void'(asm_b1(asm_movi(7, 'h1357)));
  at = asm_b1(asm_loopi(0, DEFECTS_STORES, 0));
  void'(asm_b2(asm_sw_pm(7, 8, 0, 4), asm_addi(7, 7, 11)));
  void'(asm_b1(asm_vld(2, 0, 'h40)));
  asm_patch(at, asm_here());
  asm_end();
  /* verilator unroll_disable */
  for (int delay = 12; delay <= 24; delay++) begin
    int entry = (3 * delay) % 8;
    int first = DEFECTS_STORE_BASE / 4;
    logic [31:0] old_words[DEFECTS_STORES];
    int lost[$];
    logic [31:0] count;
    logic [31:0] info;
    bit slverr;
    longint run_at;
    longint fired_at = -1;
    lost.delete();
    reset_core();
    load_program();

    // fresh words under the stores, so a dropped one keeps a value the program never writes
    /* verilator unroll_disable */
    for (int a = DEFECTS_STORE_BASE; a < DEFECTS_STORE_BASE + 4 * DEFECTS_STORES; a++)
    iss_dmem[a] = 8'($urandom);
    load_data();
    /* verilator unroll_disable */
    for (int i = 0; i < DEFECTS_STORES; i++)
    old_words[i] = {
      iss_dmem[4*(first+i)+3],
      iss_dmem[4*(first+i)+2],
      iss_dmem[4*(first+i)+1],
      iss_dmem[4*(first+i)]
    };
    clear_trace();
    iss_check_on = 1;
    u_apb.write_ok(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_STBUF});
    u_apb.write_ok(LDSP_APB_INJ_INDEX, 32'(entry * 16 + 9));
    u_apb.write_ok(LDSP_APB_INJ_MASK0, DEFECTS_META_FLIPS[31:0]);
    u_apb.write_ok(LDSP_APB_INJ_MASK1, {25'h0, DEFECTS_META_FLIPS[38:32]});
    u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
    run_at = cycle;
    repeat (delay - 3) @(posedge clk);
    fork
      u_apb.write_ok(LDSP_APB_INJ_ARM, 32'h1);
      repeat (10) begin
        @(posedge clk);
        if (u_core.ij_done) fired_at = cycle - run_at;
      end
    join
    wait_until_halted(3000);
    settle();

    // find the store that was not written
    read_data_now();
    /* verilator unroll_disable */
    for (int i = 0; i < DEFECTS_STORES; i++) begin
      int word = first + i;
      logic [31:0] expected = {
        iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1], iss_dmem[4*word]
      };
      if (dtcm_seen[word][31:0] === expected) continue;
      if (dtcm_seen[word][31:0] === old_words[i]) lost.push_back(i);
      else
        fail($sformatf(
             "arm at %0d: store word %04h holds %08h, expected %08h or its old %08h",
             delay,
             4 * word,
             dtcm_seen[word][31:0],
             expected,
             old_words[i]
             ));
    end
    u_apb.read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_STBUF, count, slverr);
    u_apb.read(LDSP_APB_ELOG_INFO, info, slverr);
    $display(
        "stbuf arm at %0d entry %0d: fired at %0d, ERRCNT[STBUF] %0d, ELOG_INFO %08h, %0d lost",
        delay, entry, fired_at, count, info, lost.size());
    check(count <= 1 && lost.size() == int'(count), $sformatf(
          "arm at %0d entry %0d: ERRCNT[STBUF] %0d with %0d stores lost",
          delay,
          entry,
          count,
          lost.size()
          ));
    check(err_irq === (count != 0), $sformatf(
          "arm at %0d: err_irq_o %b after %0d events", delay, err_irq, count));

    // tell the model
    if (count != 0) begin
      drops++;
      iss_stbuf_event(entry, DEFECTS_META_FLIPS);
      /* verilator unroll_disable */
      foreach (lost[k]) begin
        /* verilator unroll_disable */
        for (int b = 0; b < 4; b++) iss_dmem[4*(first+lost[k])+b] = old_words[lost[k]][8*b+:8];
      end
    end
    compare_state();
    expect_error_records();
    u_apb.expect_read(LDSP_APB_INJ_ARM, 32'h0);
  end
  check(drops > 0, "no arming cycle hit an occupied entry");
endtask

// APB WHILE RST_N IS LOW
// A transfer in reset must end with PSLVERR and no effect, or wait with PREADY low until the
// reset ends and then complete normally. Each case starts the transfer in reset or cuts its
// access phase with reset, and releases reset a few cycles later.
localparam int DEFECTS_RESET_CYCLES = 6;
localparam logic [31:0] DEFECTS_BOOT = 32'h0000_4444;

task automatic defects_apb_cut(string name, bit write, logic [11:0] addr, bit cut_access);
  logic [31:0] rdata = '0;
  bit slverr = 0;
  bit done = 0;
  bit in_reset = 0;
  fork
    begin
      @(posedge clk);
      #1;
      u_apb.psel = 1'b1;
      u_apb.penable = 1'b0;
      u_apb.pwrite = write;
      u_apb.paddr = addr;
      u_apb.pwdata = DEFECTS_BOOT;
      @(posedge clk);
      #1;
      u_apb.penable = 1'b1;
      if (cut_access) begin
        #(HALF_PERIOD);
        rst_n = 1'b0;
        iss_check_on = 0;
      end
      repeat (DEFECTS_RESET_CYCLES + 20) begin
        @(posedge clk);
        if (pready === 1'b1) begin
          done = 1;
          in_reset = !rst_n;
          rdata = prdata;
          slverr = pslverr;
          break;
        end
      end
      #1;
      u_apb.psel = 1'b0;
      u_apb.penable = 1'b0;
      u_apb.pwrite = 1'b0;
    end
    begin
      if (cut_access) repeat (2) @(posedge clk);
      repeat (DEFECTS_RESET_CYCLES) @(posedge clk);
      #1;
      rst_n = 1'b1;
      iss_reset(boot_pc);
    end
  join
  check(done, $sformatf("%s: transfer never completed", name));
  check(!done || !in_reset || slverr, $sformatf(
        "%s: accepted while rst_n was low, PREADY 1 and PSLVERR 0 (PRDATA %08h)", name, rdata));
  check(!done || in_reset || !slverr, $sformatf("%s: PSLVERR after the reset ended", name));
  if (!write && done && !in_reset)
    check(rdata === LDSP_ID_VALUE, $sformatf("%s: ID read after reset gave %08h", name, rdata));
  if (write) apb_expect(LDSP_APB_BOOT, (done && !in_reset) ? DEFECTS_BOOT : 32'h0);
  apb_write(LDSP_APB_BOOT, 32'h0);
endtask

task automatic defects_apb_run(string name);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_commits > 100, $sformatf("%s: only %0d bundles", name, iss_commits));
  apb_expect(LDSP_APB_BUNDLES, iss_commits);
endtask

// Restarts the program from BOOT and leaves it running in its loop.
task automatic defects_apb_traffic();
  reset_core();
  clear_trace();
  iss_check_on = 1;
  start_core();
  repeat (60) @(posedge clk);
  check(!halted, "program halted before the reset");
endtask

task automatic test_defects_apb_in_reset();
  logic [31:0] data;
  bit slverr;
  int at;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 100, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  asm_patch(at, asm_here());
  asm_end();
  reset_core();
  load_program();
  load_data();

  // reset alone
  apb_hold_reset(2);
  defects_apb_cut("ID read in reset", 1'b0, LDSP_APB_ID, 1'b0);
  defects_apb_run("after the ID read in reset");
  apb_hold_reset(2);
  defects_apb_cut("BOOT write in reset", 1'b1, LDSP_APB_BOOT, 1'b0);
  defects_apb_run("after the BOOT write in reset");
  apb_hold_reset(3);
  apb_first_access(1'b0, LDSP_APB_ID, 32'h0, data, slverr);
  check(!slverr && data === LDSP_ID_VALUE, $sformatf("first-cycle read of ID gave %08h", data));
  defects_apb_run("after the first-cycle ID read");

  // reset in mid-traffic, cutting an access phase
  defects_apb_traffic();
  defects_apb_cut("ID read cut by reset", 1'b0, LDSP_APB_ID, 1'b1);
  defects_apb_run("after the cut ID read");
  defects_apb_traffic();
  defects_apb_cut("BOOT write cut by reset", 1'b1, LDSP_APB_BOOT, 1'b1);
  defects_apb_run("after the cut BOOT write");

  // reset in mid-traffic, then CTRL.RUN in the first cycle
  defects_apb_traffic();
  apb_hold_reset(3);
  clear_trace();
  iss_check_on = 1;
  apb_first_access(1'b1, LDSP_APB_CTRL, 32'h1, data, slverr);
  check(!slverr, "first-cycle write of CTRL.RUN answered PSLVERR");
  repeat (20) if (halted) @(posedge clk);
  check(!halted, "core did not start after the first-cycle CTRL.RUN");
  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_commits > 100, $sformatf("only %0d bundles after the first-cycle run", iss_commits));
  apb_expect(LDSP_APB_BUNDLES, iss_commits);
endtask

task automatic defects_test(input string name, output bit known);
  known = 1;
  case (name)
    "defects_loop_body_line": test_defects_loop_body_line();
    "defects_vm_nop_bit6": test_defects_vm_nop_bit6();
    "defects_rank_data_ue": test_defects_rank_data_ue();
    "defects_rank_operand_ue": test_defects_rank_operand_ue();
    "defects_parity_held_e1": test_defects_parity_held_e1();
    "defects_drop_uncorrectable_entry": test_defects_drop_uncorrectable_entry();
    "defects_apb_in_reset": test_defects_apb_in_reset();
    default: known = 0;
  endcase
endtask
