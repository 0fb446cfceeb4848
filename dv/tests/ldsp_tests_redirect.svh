// REDIRECT MONITOR
// Every issued transfer is listed with the cycles between its redirect and its issue, and
// squashes, interrupts and halts are counted by whether a transfer was waiting in R.
localparam int REDIRECT_DATA = 'h5200;  // r8 area of these tests
localparam int REDIRECT_FAR = 'h3000;  // JR and CALLR targets

int redirect_pcs[$];
int redirect_waits[$];
int redirect_unchecked[$];  // transfers whose target may stall, left out of the penalty check
int redirect_early = 0;  // redirects sent before their bundle issued
int redirect_squash_same[2];  // squash, by replay, in the cycle a redirect would have left
int redirect_squash_wait[2];  // squash, by replay, while a sent transfer waited in R
int redirect_irq_wait = 0;
int redirect_halt_wait = 0;
longint redirect_sent_at = 0;

always @(posedge clk) begin
  if (rst_n) begin
    logic ready;
    logic sent;
    ready = u_core.sc_taken_r && !u_core.iss_stall_r;
    sent = u_core.u_scalar.sc_sent_q;
    if (u_core.sc_redirect_r) redirect_sent_at = cycle;
    if (u_core.iss_issue_r && u_core.sc_taken_r) begin
      redirect_pcs.push_back(int'(u_core.dec_pc_r));
      redirect_waits.push_back(int'(cycle - redirect_sent_at));
      if (cycle != redirect_sent_at) redirect_early++;
    end
    if (u_core.cm_squash && !halted && ready && !sent)
      redirect_squash_same[u_core.cm_replay]++;
    if (u_core.cm_squash && !halted && sent) redirect_squash_wait[u_core.cm_replay]++;
    if (u_core.cm_trc_irq && sent) redirect_irq_wait++;
    if (sent && u_core.u_commit.take_halt) redirect_halt_wait++;
  end
end

function automatic void redirect_clear();
  redirect_pcs.delete();
  redirect_waits.delete();
  redirect_early = 0;
  redirect_squash_same = '{0, 0};
  redirect_squash_wait = '{0, 0};
  redirect_irq_wait = 0;
  redirect_halt_wait = 0;
endfunction

// A transfer that waited w cycles in R after its redirect costs max(0, 2 - w) cycles at
// commit. Transfers and their targets must not stall, and nothing may squash.
function automatic int redirect_check_penalty();
  int checked = 0;
  int next = 0;
  /* verilator unroll_disable */
  for (int k = 0; k + 1 < iss_commit_pc.size(); k++) begin
    int wait_cycles;
    int want;
    if (next >= redirect_pcs.size()) break;
    if (int'(iss_commit_pc[k]) != redirect_pcs[next]) continue;
    wait_cycles = redirect_waits[next++];
    if (redirect_pcs[next-1] inside {redirect_unchecked}) continue;
    want = (wait_cycles >= 2) ? 0 : 2 - wait_cycles;
    check(iss_commit_cycle[k+1] - iss_commit_cycle[k] - 1 == want,
          $sformatf("transfer %04h waited %0d in R: penalty %0d cycles, expected %0d",
                    iss_commit_pc[k], wait_cycles, iss_commit_cycle[k+1] - iss_commit_cycle[k] - 1,
                    want));
    checked++;
  end
  return checked;
endfunction

task automatic redirect_run(int limit = 20000);
  redirect_clear();
  run_program(limit);
endtask

task automatic redirect_expect_early(int checked);
  $display("%0d transfers checked, %0d sent before issue", checked, redirect_early);
  check(redirect_early > 0, "no redirect left R before its bundle issued");
  check(checked > 0, "no transfer penalty was measured");
endtask

// HOLDS IN FRONT OF A TRANSFER
localparam int HOLD_OVERLAP = 0;  // load behind a store to the same word
localparam int HOLD_FULL = 1;  // store behind a run that fills the store buffer

// Bundles that leave the bundle before the transfer held in E1.
function automatic void redirect_hold(int kind, int index);
  int offset = 'h40 * (index % 8);
  if (kind == HOLD_OVERLAP) begin
    void'(asm_b1(asm_sw(20, 8, offset)));
    void'(asm_b1(asm_lw(21, 8, offset)));
  end else begin
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) void'(asm_b1(asm_vst(i % 4, 9, 36 * i + 'h400 * (index % 4))));
  end
endfunction

// Transfer kinds: BEQ, BNE, J, CALL, JR, CALLR, LOOPI, LOOP
localparam int XFER_KINDS = 8;

function automatic void redirect_transfer(int kind, int index);
  int at;
  int here;
  int far = REDIRECT_FAR + 'h40 * index;
  case (kind)
    0, 1, 2, 3: begin
      case (kind)
        0: at = asm_b1(asm_beq(0, 0, 0));
        1: at = asm_b2(asm_bne(10, 11, 0), asm_lsnop());
        2: at = asm_b1(asm_j(0));
        default: at = asm_b1(asm_call(0));
      endcase
      asm_filler(3);
      asm_patch(at, asm_here());
      void'(asm_b1(asm_addi(12, 12, 1)));
    end
    4, 5: begin
      // The target sits in its own area and comes back with J or with the link.
      here = asm_here();
      asm_org(far);
      void'(asm_b1(asm_addi(12, 12, 1)));
      void'(asm_b1(asm_addi(13, 13, 1)));
      if (kind == 4) begin
        at = asm_b1(asm_j(0));
      end else begin
        void'(asm_b1(asm_jr(31)));
      end
      asm_org(here);
      if (kind == 4) void'(asm_b1(asm_jr(5)));
      else void'(asm_b1(asm_callr(5)));
      if (kind == 4) asm_patch(at, asm_here());
      void'(asm_b1(asm_addi(14, 14, 1)));
    end
    default: begin
      at = (kind == 6) ? asm_b1(asm_loopi(index % 2, 2, 0)) : asm_b1(asm_loop(index % 2, 6, 0));
      void'(asm_b1(asm_addi(12, 12, 1)));
      void'(asm_b1(asm_addi(13, 13, 2)));
      asm_patch(at, asm_here());
      void'(asm_b1(asm_addi(14, 14, 1)));
    end
  endcase
endfunction

function automatic void redirect_setup();
  asm_prologue();
  asm_li(8, REDIRECT_DATA);
  asm_li(9, REDIRECT_DATA + 'h1002);
  void'(asm_b1(asm_movi(10, 3)));
  void'(asm_b1(asm_movi(11, 4)));
  void'(asm_b1(asm_movi(6, 2)));
endfunction

// JR and CALLR need their target in r5 well before the transfer.
function automatic void redirect_target_reg(int kind, int index);
  if (kind == 4 || kind == 5) asm_li(5, REDIRECT_FAR + 'h40 * index);
  asm_filler(4);
endfunction

// TRANSFER WHILE E1 HOLDS
task automatic test_redirect_hold(int holds[$], int kinds[$]);
  int index = 0;
  redirect_setup();
  /* verilator unroll_disable */
  foreach (holds[h])
  foreach (kinds[k]) begin
    /* verilator unroll_disable */
    for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
      redirect_target_reg(kinds[k], index);
      redirect_hold(holds[h], index);
      redirect_transfer(kinds[k], index);
      index++;
    end
  end
  asm_filler(4);
  asm_end();
  redirect_run();
  redirect_expect_early(redirect_check_penalty());
endtask

task automatic test_redirect_hold_overlap();
  test_redirect_hold('{HOLD_OVERLAP}, '{0, 1, 2, 3});
endtask

task automatic test_redirect_hold_full();
  test_redirect_hold('{HOLD_FULL}, '{0, 1, 2, 3});
endtask

task automatic test_redirect_hold_loop();
  test_redirect_hold('{HOLD_OVERLAP, HOLD_FULL}, '{6, 7});
endtask

task automatic test_redirect_hold_jr();
  test_redirect_hold('{HOLD_OVERLAP, HOLD_FULL}, '{4, 5});
endtask

// BANK CONFLICTS
// The load before each transfer meets a DMA beat on its bank at one of the swept offsets,
// so it holds in E1 in some runs and the transfer's redirect leaves early. The bank is
// decided a cycle ahead, so a beat that appears behind the first load of the run loses the
// decision to the second and wins it against the third. Three loads therefore lead the
// transfer, to put the hold on the load just ahead of it.
task automatic test_redirect_hold_bank();
  int checked = 0;
  int early = 0;
  hold_setup();
  /* verilator unroll_disable */
  for (int block = 0; block < 4; block++) begin
    int at;
    hold_marker();
    void'(asm_b1(hold_word(1)));
    void'(asm_b1(hold_word(2)));
    case (block)
      0: at = asm_b1(asm_beq(0, 0, 0));
      1: at = asm_b1(asm_j(0));
      2: at = asm_b1(asm_loopi(0, 2, 0));
      default: at = asm_b1(asm_call(0));
    endcase
    if (block == 2) void'(asm_b1(asm_addi(13, 13, 1)));
    else asm_filler(3);
    asm_patch(at, asm_here());
    void'(asm_b1(asm_addi(12, 12, 1)));
    void'(asm_nops(4));
  end
  asm_end();

  /* verilator unroll_disable */
  for (int offset = 0; offset < 16 && test_errors == 0 && iss_check_errors == 0; offset++) begin
    /* verilator unroll_disable */
    for (int write = 0; write < 2; write++) begin
      int seen = 0;
      redirect_clear();
      dma_setup();
      iss_check_on = 1;
      start_core();
      /* verilator unroll_disable */
      foreach (hold_markers[i]) begin
        hold_wait_commit(hold_markers[i], seen);
        repeat (offset) @(posedge clk);
        #1;
        if (write) void'(axi_write(HOLD_DMA_WORD + 'h40 * i, 1, 2, AXI_INCR));
        else void'(axi_read(HOLD_DMA_WORD + 'h40 * i, 1, 2, AXI_INCR));
      end
      wait_until_halted(4000);
      dma_finish();
      settle();
      compare_state();
      checked += redirect_check_penalty();
      early += redirect_early;
    end
  end
  redirect_early = early;
  redirect_expect_early(checked);
endtask

// SQUASH AROUND AN EARLY REDIRECT
// An older bundle traps or replays in the cycle in which the transfer's redirect would leave,
// or in one of the cycles in which the sent transfer waits for the hold. The squash wins, and
// the transfer is fetched and resolved again.
task automatic test_redirect_squash();
  int ce_words[$];
  int index = 0;
  redirect_setup();
  /* verilator unroll_disable */
  for (int replay = 0; replay < 2; replay++) begin
    /* verilator unroll_disable */
    for (int place = 0; place < 5; place++) begin
      /* verilator unroll_disable */
      for (int kind = 0; kind < 3; kind++) begin
        int word = (REDIRECT_DATA + 'h800 + 'h40 * index) / 4;
        logic [31:0] squasher = replay ? asm_lw(22, 8, 'h800 + 'h40 * index) : asm_trap(1);
        asm_filler(4);
        // place 0 to 2 puts the squasher 3, 2 or 1 bundles ahead of the held load, place 3
        // makes the store itself the squasher, and place 4 puts it 4 bundles ahead, because
        // the squash acts one cycle after the decision
        if (place == 4) begin
          void'(asm_b1(squasher));
          asm_filler(1);
        end
        if (place == 0) void'(asm_b1(squasher));
        void'(asm_b1(asm_sw(20, 8, 'h40 * (index % 8))));
        if (place == 1) void'(asm_b1(squasher));
        if (place == 2) void'(asm_b1(squasher));
        else asm_filler(1);
        if (place == 3) begin
          if (replay) void'(asm_b1(asm_sb(20, 8, 'h800 + 'h40 * index + 1)));
          else void'(asm_b1(asm_trap(1)));
        end
        void'(asm_b1(asm_lw(21, 8, 'h40 * (index % 8))));
        redirect_transfer(kind, index);
        if (replay) ce_words.push_back(word);
        index++;
      end
    end
  end
  asm_filler(4);
  asm_end();

  redirect_clear();
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  foreach (ce_words[i]) upset_dtcm(ce_words[i], 39'h1 << (i % 32));
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(20000);
  settle();
  compare_state();
  $display("squash in the redirect cycle: %0d by trap, %0d by replay; while waiting: %0d, %0d",
           redirect_squash_same[0], redirect_squash_same[1], redirect_squash_wait[0],
           redirect_squash_wait[1]);
  check(redirect_early > 0, "no redirect left R before its bundle issued");
  check(redirect_squash_same[0] > 0, "no trap in the cycle of a redirect");
  check(redirect_squash_same[1] > 0, "no replay in the cycle of a redirect");
  check(redirect_squash_wait[0] > 0, "no trap while a sent transfer waited");
  check(redirect_squash_wait[1] > 0, "no replay while a sent transfer waited");
endtask

// INTERRUPT AND HALT WHILE A TRANSFER WAITS
// A loop whose body holds a transfer behind a held load; the interrupt line and the halt
// request rise at every cycle of a window.
// For the upsets the loop setup is kept clear of the restart after MTC, and a second branch
// waits in R for the load before it.
function automatic void redirect_wait_program(bit for_upsets = 0);
  int at;
  int skip;
  redirect_setup();
  void'(asm_b1(asm_movi(1, 8'h05)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 1)));
  void'(asm_b1(asm_movi(1, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 1)));
  if (for_upsets) asm_filler(6);
  at = asm_b1(asm_loopi(0, 12, 0));
  void'(asm_b1(asm_sw(20, 8, 0)));
  void'(asm_b1(asm_lw(21, 8, 0)));
  skip = asm_b1(asm_beq(0, 0, 0));
  asm_filler(2);
  asm_patch(skip, asm_here());
  void'(asm_b1(asm_addi(20, 20, 3)));
  if (for_upsets) begin
    void'(asm_b1(asm_lw(22, 8, 4)));
    skip = asm_b1(asm_beq(22, 22, 0));
    asm_filler(2);
    asm_patch(skip, asm_here());
    void'(asm_b1(asm_addi(23, 23, 1)));
  end
  asm_patch(at, asm_here());
  asm_filler(4);
  asm_end();
endfunction

task automatic test_redirect_irq_halt();
  int irq_runs = 0;
  int halt_runs = 0;
  redirect_wait_program();
  /* verilator unroll_disable */
  for (int delay = 0; delay < 40; delay++) begin
    redirect_clear();
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    fork
      begin
        u_irq.wait_cycles(40 + delay);
        u_irq.set_line(0, 1'b1);
        wait (iss_irqs > 0 || (halted && iss_commits > 0));
        u_irq.set_line(0, 1'b0);
      end
    join_none
    start_core();
    wait_until_halted(5000);
    settle();
    compare_state();
    irq_runs += redirect_irq_wait;
  end

  /* verilator unroll_disable */
  for (int delay = 0; delay < 24; delay++) begin
    redirect_clear();
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    repeat (40 + delay) @(posedge clk);
    #1 halt_in = 1'b1;
    wait_until_halted(200);
    #1 halt_in = 1'b0;
    repeat (4) @(posedge clk);
    start_core();
    wait_until_halted(5000);
    settle();
    compare_state();
    halt_runs += redirect_halt_wait;
  end
  $display("interrupts taken while a transfer waited: %0d, halts: %0d", irq_runs, halt_runs);
  check(irq_runs > 0, "no interrupt was taken while a sent transfer waited in R");
  check(halt_runs > 0, "no halt was taken while a sent transfer waited in R");
endtask

// TARGET IN THE LINE BEING FETCHED
// Forward and backward transfers whose target is in the transfer's own line, the next line
// or the one after, from every syllable, with and without a hold in front.
task automatic test_redirect_fetch_line();
  redirect_setup();
  /* verilator unroll_disable */
  for (int held = 0; held < 2; held++) begin
    /* verilator unroll_disable */
    for (int from = 0; from < 4; from++) begin
      /* verilator unroll_disable */
      for (int distance = 1; distance <= 8; distance++) begin
        int at;
        if (held) redirect_hold(HOLD_OVERLAP, from + distance);
        asm_align_line(from);
        at = asm_b1(asm_j(0));
        asm_filler(distance - 1);
        asm_patch(at, asm_here());
        void'(asm_b1(asm_addi(12, 12, 1)));
      end
      // backward, to the bundle before the transfer in its own line
      if (from > 0) begin
        int top;
        int at;
        void'(asm_b1(asm_movi(15, 2)));
        asm_align_line(from - 1);
        top = asm_b1(asm_addi(15, 15, -1));
        if (held) begin
          void'(asm_b1(asm_sw(20, 8, 0)));
          void'(asm_b1(asm_lw(21, 8, 0)));
        end
        at = asm_b1(asm_bne(15, 0, 0));
        asm_patch(at, top);
        void'(asm_b1(asm_addi(12, 12, 1)));
      end
    end
  end
  asm_filler(4);
  asm_end();
  redirect_run();
  redirect_expect_early(redirect_check_penalty());
endtask

// RESET WHILE A TRANSFER WAITS
// Reset lands in a cycle in which a sent transfer waits in R, then the program runs again
// from reset and the run is requested in the first cycle after it. Reset drops committed
// stores that have not drained, so the end state is compared only after the last run.
// The flag is sampled after the clock edge has settled. Sampled at the edge, it still
// shows a transfer that issues on that edge, and reset would then find R empty.
task automatic test_redirect_reset();
  int landed = 0;
  redirect_wait_program();
  /* verilator unroll_disable */
  for (int stop = 0; stop < 6; stop++) begin
    int waited = 0;
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    repeat (20 + 7 * stop) @(posedge clk);
    #1;
    while (!u_core.u_scalar.sc_sent_q && waited < 400) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (u_core.u_scalar.sc_sent_q) landed++;
    reset_core(2 + stop % 3);
    check(u_core.u_scalar.sc_sent_q === 1'b0, "the redirect flag survived reset");
  end
  check(landed == 6, $sformatf("reset met a waiting transfer in %0d of 6 runs", landed));

  #1 rst_n = 1'b0;
  iss_check_on = 0;
  repeat (3) @(posedge clk);
  #1 rst_n = 1'b1;
  iss_reset(boot_pc);
  clear_trace();
  iss_check_on = 1;
  u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
  wait_until_halted(5000);
  settle();
  compare_state();
endtask

// CHAINS OF TRANSFERS
// A jump to a jump to a jump, with and without a hold in front, and one-bundle self-loops
// whose next instance reaches R while the previous one still holds in E1. The store loop's
// branch waits for the pointer of the held store, so its penalty is not checked.
task automatic test_redirect_chain();
  redirect_unchecked.delete();
  redirect_setup();
  asm_li(16, REDIRECT_DATA + 'h600);
  asm_li(17, REDIRECT_DATA + 'h600 + 4 * 5);
  asm_li(18, REDIRECT_DATA + 'h1402);
  asm_li(19, REDIRECT_DATA + 'h1402 + 36 * 8);
  /* verilator unroll_disable */
  for (int held = 0; held < 2; held++) begin
    /* verilator unroll_disable */
    for (int spacing = 0; spacing < 3; spacing++) begin
      int first;
      int second;
      int third;
      if (held) redirect_hold(HOLD_OVERLAP, spacing);
      first = asm_b1(asm_j(0));
      asm_filler(spacing);
      asm_patch(first, asm_here());
      second = asm_b1(asm_j(0));
      asm_filler(spacing + 1);
      asm_patch(second, asm_here());
      third = asm_b2(asm_beq(0, 0, 0), asm_lsnop());
      asm_filler(2);
      asm_patch(third, asm_here());
      void'(asm_b1(asm_addi(12, 12, 1)));
    end
  end

  // self-loops: six loads stepping r16, then eight stores that fill the buffer
  begin
    int self;
    self = asm_b2(asm_lw_pm(20, 16, 0, 4), asm_bne(16, 17, 0));
    asm_patch(self, self);
    void'(asm_b1(asm_addi(12, 12, 1)));
    self = asm_b2(asm_vst_pm(1, 18, 0, 36), asm_bne(18, 19, 0));
    asm_patch(self, self);
    redirect_unchecked.push_back(self);
    void'(asm_b1(asm_addi(12, 12, 1)));
  end
  asm_filler(4);
  asm_end();
  redirect_run();
  redirect_expect_early(redirect_check_penalty());
endtask

// SOFTWARE LOOP WITH A FRESH BASE
// The branch shares its bundle with a load whose base the bundle before has just written.
// The redirect waits only for the branch operand, so an iteration of three bundles takes
// five cycles whatever the base costs.
task automatic test_redirect_sw_loop();
  int tops[$];
  redirect_setup();
  /* verilator unroll_disable */
  for (int vector = 0; vector < 2; vector++) begin
    int top;
    int at;
    asm_li(1, REDIRECT_DATA);
    void'(asm_b1(asm_movi(4, 64)));
    void'(asm_b1(asm_movi(3, 10)));
    asm_filler(4);
    top = asm_b1(asm_addi(3, 3, -1));
    tops.push_back(top);
    void'(asm_b1(asm_add(1, 1, 4)));
    if (vector) at = asm_b2(asm_vld(2, 1, 0), asm_bne(3, 0, 0));
    else at = asm_b2(asm_lw(20, 1, 0), asm_bne(3, 0, 0));
    asm_patch(at, top);
    asm_filler(2);
  end
  asm_end();
  redirect_run();
  /* verilator unroll_disable */
  foreach (tops[t]) begin
    longint last = -1;
    int periods = 0;
    /* verilator unroll_disable */
    for (int k = 0; k < iss_commit_pc.size(); k++) begin
      if (int'(iss_commit_pc[k]) != tops[t]) continue;
      if (last >= 0) begin
        check(iss_commit_cycle[k] - last == 5,
              $sformatf("loop at %04h: iteration of %0d cycles, expected 5", tops[t],
                        iss_commit_cycle[k] - last));
        periods++;
      end
      last = iss_commit_cycle[k];
    end
    check(periods == 9, $sformatf("loop at %04h: %0d iterations measured", tops[t], periods));
  end
endtask

// UPSETS IN THE TARGETS AND THE FLAG
// A flipped target or fall-through PC in R is caught by the parity of the D to R register,
// a redirect dropped by a flag set in error by the PC check at C, and either refetches.
task automatic redirect_upset_run(int what);
  int waited = 0;
  bit done = 0;
  bit waiting = 0;
  redirect_clear();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  repeat (30) @(posedge clk);
  while (!done && waited < 2000) begin
    logic [5:0] opcode;
    @(posedge clk);
    #1;
    waited++;
    opcode = u_core.dec_sb_syl_r[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
    if (!u_core.dec_v_r || !u_core.dec_sb_v_r) begin
      waiting = 0;
      continue;
    end
    case (what)
      0: if (opcode == LDSP_SB_BEQ && !u_core.u_scalar.sc_sent_q) begin
        u_core.u_decode.target_q = u_core.u_decode.target_q ^ (30'h1 << 20);
        done = 1;
      end
      1: if (opcode == LDSP_SB_LOOPI && !u_core.u_scalar.sc_sent_q) begin
        u_core.u_decode.target_q = u_core.u_decode.target_q ^ 30'h10;
        done = 1;
      end
      // the flag is set in error in the second cycle in which the branch waits
      // for its operand, so the bound checker sees a flag of a bundle that
      // stays in R
      2: begin
        if (waiting && opcode == LDSP_SB_BEQ && !u_core.iss_sb_ready_r) begin
          u_core.u_scalar.sc_sent_q = 1'b1;
          done = 1;
        end
        waiting = opcode == LDSP_SB_BEQ && !u_core.iss_sb_ready_r && !u_core.iss_issue_r;
      end
      default: ;
    endcase
  end
  check(done, $sformatf("upset %0d found no bundle to act on", what));
  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_refetches >= 1, $sformatf("upset %0d caused no refetch", what));
endtask

task automatic test_redirect_upset();
  redirect_wait_program(1);
  /* verilator unroll_disable */
  for (int what = 0; what < 3; what++) redirect_upset_run(what);
endtask

task automatic redirect_test(input string name, output bit known);
  known = 1;
  case (name)
    "redirect_hold_bank": test_redirect_hold_bank();
    "redirect_hold_overlap": test_redirect_hold_overlap();
    "redirect_hold_full": test_redirect_hold_full();
    "redirect_hold_loop": test_redirect_hold_loop();
    "redirect_hold_jr": test_redirect_hold_jr();
    "redirect_squash": test_redirect_squash();
    "redirect_irq_halt": test_redirect_irq_halt();
    "redirect_fetch_line": test_redirect_fetch_line();
    "redirect_reset": test_redirect_reset();
    "redirect_chain": test_redirect_chain();
    "redirect_sw_loop": test_redirect_sw_loop();
    "redirect_upset": test_redirect_upset();
    default: known = 0;
  endcase
endtask
