// STORE THEN LOAD
// Each case stores at its own 64-byte area above r9 and loads one, two or three bundles
// later. Store data changes before every store, so a load that misses the store reads the
// random old bytes and the commit checker sees it.
localparam int TIMING_DATA = 'h5800;  // r9 points here
localparam int TIMING_ODD = 'h6802;  // r10 points here, odd halfword

localparam int STORE_BYTE = 0;
localparam int STORE_HALF = 1;
localparam int STORE_WORD = 2;
localparam int STORE_VEC_EVEN = 3;
localparam int STORE_VEC_ODD = 4;

localparam int LOAD_SAME = 0;
localparam int LOAD_OVERLAP = 1;
localparam int LOAD_OTHER_BANK = 2;

function automatic logic [31:0] timing_store_syl(int size, int offset);
  case (size)
    STORE_BYTE: return asm_sb(1, 9, offset + 1);
    STORE_HALF: return asm_sh(1, 9, offset + 2);
    STORE_WORD: return asm_sw(1, 9, offset);
    STORE_VEC_EVEN: return asm_vst(1, 9, offset);
    default: return asm_vst(1, 9, offset + 2);
  endcase
endfunction

// Vector stores cover eight banks from offset, or nine from offset + 2, so the other-bank
// load sits just past the last word they touch.
function automatic logic [31:0] timing_load_syl(int size, int relation, int offset);
  case (size)
    STORE_BYTE:
    case (relation)
      LOAD_SAME: return asm_lbu(11, 9, offset + 1);
      LOAD_OVERLAP: return asm_lw(11, 9, offset);
      default: return asm_lw(11, 9, offset + 4);
    endcase
    STORE_HALF:
    case (relation)
      LOAD_SAME: return asm_lh(11, 9, offset + 2);
      LOAD_OVERLAP: return asm_lw(11, 9, offset);
      default: return asm_lhu(11, 9, offset + 10);
    endcase
    STORE_WORD:
    case (relation)
      LOAD_SAME: return asm_lw(11, 9, offset);
      LOAD_OVERLAP: return asm_lhu(11, 9, offset + 2);
      default: return asm_lw(11, 9, offset + 20);
    endcase
    STORE_VEC_EVEN:
    case (relation)
      LOAD_SAME: return asm_vld(11, 9, offset);
      LOAD_OVERLAP: return asm_vld(12, 9, offset + 6);
      default: return asm_lw(11, 9, offset + 32);
    endcase
    default:
    case (relation)
      LOAD_SAME: return asm_vld(11, 9, offset + 2);
      LOAD_OVERLAP: return asm_lhu(11, 9, offset + 32);
      default: return asm_lw(11, 9, offset + 36);
    endcase
  endcase
endfunction

function automatic void timing_new_store_data();
  void'(asm_b2(asm_addi(1, 1, 'h3b7), asm_vadd(1, 1, 3)));
  asm_filler(1);
endfunction

function automatic void timing_store_setup();
  asm_prologue();
  asm_li(1, $urandom);
  asm_li(9, TIMING_DATA);
  asm_li(10, TIMING_ODD);
  /* verilator unroll_disable */
  for (int v = 1; v <= 3; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  asm_filler(3);
endfunction

task automatic test_timing_store_load();
  int area = 0;
  timing_store_setup();
  /* verilator unroll_disable */
  for (int size = STORE_BYTE; size <= STORE_VEC_ODD; size++)
    for (int relation = LOAD_SAME; relation <= LOAD_OTHER_BANK; relation++)
      for (int distance = 1; distance <= 3; distance++) begin
        timing_new_store_data();
        void'(asm_b1(timing_store_syl(size, 'h40 * area)));
        asm_filler(distance - 1);
        void'(asm_b1(timing_load_syl(size, relation, 'h40 * area)));
        area++;
      end
  asm_filler(4);
  asm_end();
  run_program();
endtask

// FULL STORE BUFFER WITH A STORE IN E1
// Eight odd-halfword vector stores leave the buffer full of read-modify-write drains. The
// next store waits in E1 for an entry while the load behind it sits in R.
task automatic test_timing_store_load_full();
  int stores[$];
  int waited = 0;
  timing_store_setup();
  /* verilator unroll_disable */
  for (int size = STORE_BYTE; size <= STORE_VEC_ODD; size++)
    for (int relation = LOAD_SAME; relation <= LOAD_OTHER_BANK; relation++) begin
      int area = 'h40 * (3 * size + relation);
      timing_new_store_data();
      /* verilator unroll_disable */
      for (int i = 0; i < 8; i++)
      void'(asm_b1(asm_vst(2 + i % 2, 10, 36 * i + 'h400 * (relation % 2))));
      stores.push_back(asm_b1(timing_store_syl(size, area)));
      void'(asm_b1(timing_load_syl(size, relation, area)));
      void'(asm_b1(asm_add(20, 20, 11)));
    end
  asm_filler(4);
  asm_end();
  run_program();

  // a store that waits in E1 commits more than a cycle after the bundle before it
  /* verilator unroll_disable */
  for (int k = 1; k < iss_commit_pc.size(); k++)
    if (int'(iss_commit_pc[k]) inside {stores} && iss_commit_cycle[k] - iss_commit_cycle[k-1] > 1)
      waited++;
  $display("MEASURE store_load_full %0d of %0d stores waited", waited, stores.size());
  check(waited > 0, "no store waited behind the full buffer");
endtask

// BUNDLES UNDER TEST
// Each program halts after its setup, as the replay tests do, so that upsets are placed
// while the core is halted and costs are measured against the same run without them.
localparam int SOURCE_SRF = 0;  // reads r5
localparam int SOURCE_DTCM = 1;  // loads the word at r13 + 0x20
localparam int SOURCE_PTCM = 2;  // fetched from a flipped word
localparam int SOURCES = 3;

localparam int STALL_LOAD = 0;  // a load and its use in E1, two cycles in R
localparam int STALL_READOUT = 1;  // a read-out and its use in E1, two cycles in R
localparam int STALL_BASE = 2;  // a load and its use as a base, three cycles in R

function automatic void timing_setup();
  asm_prologue();
  asm_li(5, 32'h1357_9bdf);
  asm_li(13, REPLAY_DATA);
  asm_li(20, REPLAY_DATA + 'h800);
  asm_li(22, DATA_AREA + 'h200);
  void'(asm_b1(asm_sw(22, 8, 'h100)));
  /* verilator unroll_disable */
  for (int v = 1; v <= 4; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  void'(asm_b1(asm_vmul(1, 1, 2)));
  void'(asm_b1(asm_movi(19, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 19)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 19)));
  asm_replay_halt();
endfunction

function automatic string timing_source_name(int source);
  case (source)
    SOURCE_SRF: return "srf";
    SOURCE_DTCM: return "dtcm";
    default: return "ptcm";
  endcase
endfunction

// The bundle starts a line, so a flip in its program word is seen first by this bundle.
function automatic int timing_error_bundle(int source);
  asm_align_line(0);
  case (source)
    SOURCE_SRF: return asm_b1(asm_add(10, 5, 6));
    SOURCE_DTCM: return asm_b1(asm_lw(15, 13, 'h20));
    default: return asm_b1(asm_addi(16, 16, 3));
  endcase
endfunction

function automatic void timing_error_upset(int source, int at);
  case (source)
    SOURCE_SRF: replay_single(LDSP_ARR_SRF, 5, 72'h1 << 9);
    SOURCE_DTCM: replay_single(LDSP_ARR_DTCM, REPLAY_DATA + 'h20, 72'h1 << 17);
    default: replay_single(LDSP_ARR_PTCM, at, 72'h1 << 7);
  endcase
endfunction

function automatic void timing_stall(int kind);
  case (kind)
    STALL_LOAD: begin
      void'(asm_b1(asm_lw(21, 8, 'h40)));
      void'(asm_b1(asm_add(12, 21, 12)));
    end
    STALL_READOUT: begin
      void'(asm_b1(asm_vrd(9, 1, 3)));
      void'(asm_b1(asm_vadd(10, 9, 4)));
    end
    default: begin
      void'(asm_b1(asm_lw(21, 8, 'h100)));
      void'(asm_b1(asm_lw(23, 21, 'h4)));
    end
  endcase
endfunction

// D/R BUFFER FULL WHEN A SQUASH ARRIVES
// The bundle under test replays while a later bundle waits in R and the one behind it waits
// in D. Stepping the gap between them moves the replay decision and the squash across the
// cycles in which the buffer is full.
task automatic test_timing_dr_squash();
  /* verilator unroll_disable */
  for (int source = 0; source < SOURCES; source++)
    for (int kind = STALL_LOAD; kind <= STALL_BASE; kind++)
      for (int gap = 0; gap < 5; gap++) begin
        int at;
        string name;
        asm_clear();
        timing_setup();
        at = timing_error_bundle(source);
        asm_filler(gap);
        timing_stall(kind);
        void'(asm_b1(asm_addi(17, 17, 1)));
        asm_filler(6);
        asm_end();
        replay_baseline();
        timing_error_upset(source, at);
        name = $sformatf("dr_squash_%s_stall%0d_gap%0d", timing_source_name(source), kind, gap);
        replay_case(name);
      end
endtask

// D/R BUFFER FULL WHEN R REDIRECTS
// Every transfer kind right behind a bundle that waits in R, and transfers that wait in R
// themselves for a loaded operand. A transfer that does not wait itself must cost at most
// the two cycles of a taken branch.
localparam int TIMING_JR_TARGET = 'h3800;

int timing_checked_pcs[$];

function automatic void timing_expect_penalty(string what);
  /* verilator unroll_disable */
  foreach (timing_checked_pcs[n]) begin
    int pc = timing_checked_pcs[n];
    int found = 0;
    int cost;
    /* verilator unroll_disable */
    for (int k = 0; k + 1 < iss_commit_pc.size(); k++) begin
      if (int'(iss_commit_pc[k]) != pc) continue;
      found++;
      cost = int'(iss_commit_cycle[k+1] - iss_commit_cycle[k]) - 1;
      check(cost <= 2, $sformatf("%s: transfer at %04h cost %0d cycles", what, pc, cost));
    end
    check(found > 0, $sformatf("%s: transfer at %04h never committed", what, pc));
  end
endfunction

task automatic test_timing_dr_redirect();
  int index = 0;
  int at;
  timing_checked_pcs.delete();
  redirect_setup();
  asm_li(22, REDIRECT_DATA + 'h200);
  void'(asm_b1(asm_sw(22, 8, 'h100)));
  void'(asm_b1(asm_movi(7, 3)));
  void'(asm_b1(asm_sw(7, 8, 'h140)));
  asm_li(22, TIMING_JR_TARGET);
  void'(asm_b1(asm_sw(22, 8, 'h180)));
  /* verilator unroll_disable */
  for (int v = 1; v <= 4; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  void'(asm_b1(asm_vmul(1, 1, 2)));
  /* verilator unroll_disable */
  for (int kind = STALL_LOAD; kind <= STALL_BASE; kind++)
    for (int transfer = 0; transfer < XFER_KINDS; transfer++) begin
      redirect_target_reg(transfer, index);
      timing_stall(kind);
      timing_checked_pcs.push_back(asm_here());
      redirect_transfer(transfer, index);
      index++;
    end

  // transfers that wait in R for a loaded operand, with the next bundle in D
  void'(asm_b1(asm_lw(21, 8, 'h140)));
  at = asm_b1(asm_beq(21, 21, 0));
  asm_filler(3);
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(12, 12, 1)));
  void'(asm_b1(asm_lw(21, 8, 'h140)));
  at = asm_b1(asm_bne(21, 0, 0));
  asm_filler(2);
  asm_patch(at, asm_here());
  void'(asm_b1(asm_lw(21, 8, 'h180)));
  void'(asm_b1(asm_jr(21)));
  asm_filler(2);
  asm_org(TIMING_JR_TARGET);
  void'(asm_b1(asm_lw(21, 8, 'h140)));
  at = asm_b1(asm_loop(0, 21, 0));
  void'(asm_b1(asm_addi(18, 18, 1)));
  void'(asm_b1(asm_addi(19, 19, 2)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(15, 15, 1)));
  asm_filler(4);
  asm_end();
  run_program();
  timing_expect_penalty("dr_redirect");
  check(iss_sreg[18] == 3 && iss_sreg[19] == 6, $sformatf(
        "loop on a loaded count ran %0d passes", iss_sreg[18]));
endtask

// D/R BUFFER FULL WHEN AN INTERRUPT IS RAISED
// Four bundles that wait in R, each with a bundle behind it, and the line raised at every
// cycle from twelve before the first of them commits to four after the last one commits.
task automatic test_timing_dr_irq();
  int first_at;
  int last_at;
  longint first;
  longint last;
  asm_clear();
  timing_setup();
  asm_filler(12);
  first_at = asm_here();
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) begin
    last_at = asm_here();
    timing_stall(i % 3);
    void'(asm_b1(asm_addi(17, 17, 1)));
  end
  asm_filler(6);
  asm_end();
  replay_baseline();
  first = replay_stamp(first_at);
  last  = replay_stamp(last_at);
  check(first > 0 && last > first, "baseline did not commit the stalled bundles");
  /* verilator unroll_disable */
  for (longint stamp = first - 12; stamp <= last + 4; stamp++) begin
    replay_upsets.delete();
    replay_start();
    replay_wait_stamp(stamp);
    u_irq.set_line(0, 1'b1);
    fork
      begin
        wait (iss_irqs > 0 || halted);
        u_irq.set_line(0, 1'b0);
      end
    join_none
    replay_end();
    check(iss_irqs == 1, $sformatf("irq at %0d: %0d interrupts", stamp - first, iss_irqs));
    check(iss_traps == iss_irqs, $sformatf("irq at %0d: %0d traps", stamp - first, iss_traps));
    check(iss_check_errors == 0, $sformatf("irq at %0d: %s", stamp - first, iss_check_message));
  end
endtask

// D/R BUFFER FULL AT A LOOP END
// The last bundle of an inner loop waits in R on its final pass while D holds the bundle
// after the loop. The loads step through memory, so every pass reads a new word.
task automatic test_timing_dr_loop_end();
  int at;
  int outer;
  asm_clear();
  timing_setup();
  asm_li(20, REPLAY_DATA + 'h800);
  asm_li(21, REPLAY_DATA + 'h900);

  // single loop, the use of the load ends it
  at = asm_b1(asm_loopi(0, 4, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b1(asm_lw_pm(11, 20, 0, 4)));
  void'(asm_b1(asm_add(12, 12, 11)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(17, 17, 1)));

  // single loop, a read-out use ends it
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_vmac(1, 1, 2)));
  void'(asm_b1(asm_vrd(9, 1, 3)));
  void'(asm_b1(asm_vadd(10, 9, 10)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_vadd(11, 10, 4)));

  // the waiting bundle is next to last, the last one sits in D
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_lw_pm(11, 20, 0, 4)));
  void'(asm_b1(asm_add(12, 12, 11)));
  void'(asm_b1(asm_addi(13, 13, 1)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(17, 17, 1)));

  // a load used as the next base ends the inner loop, both levels end on it
  outer = asm_b1(asm_loopi(1, 3, 0));
  at = asm_b1(asm_loopi(0, 2, 0));
  void'(asm_b1(asm_addi(14, 14, 1)));
  void'(asm_b1(asm_lw(22, 8, 'h100)));
  void'(asm_b1(asm_lw(23, 22, 'h8)));
  asm_patch(at, asm_here());
  asm_patch(outer, asm_here());
  void'(asm_b1(asm_addi(17, 17, 1)));

  // the inner loop ends one bundle before the outer one
  outer = asm_b1(asm_loopi(1, 3, 0));
  at = asm_b1(asm_loopi(0, 2, 0));
  void'(asm_b1(asm_lw_pm(11, 21, 0, 4)));
  void'(asm_b1(asm_add(15, 15, 11)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(16, 16, 1)));
  asm_patch(outer, asm_here());
  void'(asm_b1(asm_addi(17, 17, 1)));
  asm_filler(4);
  asm_end();

  replay_upsets.delete();
  replay_start();
  replay_end();
  check(iss_creg[LDSP_CR_LC0] == 0 && iss_creg[LDSP_CR_LC1] == 0, "loop counts left non-zero");
  check(iss_sreg[17] == 4, $sformatf("%0d loops left, expected 4", iss_sreg[17]));
  check(iss_sreg[14] == 6 && iss_sreg[16] == 3, $sformatf(
        "nested loops ran %0d and %0d passes", iss_sreg[14], iss_sreg[16]));
endtask

// TWO BUNDLES READ ONE UPSET REGISTER
// Both bundles read r5 in R with its flag set, and only the first may replay. The line is
// raised around the cycle in which C decides the replay, stamped from the run without it.
task automatic timing_one_replay(string what, int first_at, int second_at);
  int first = replay_commit_index(first_at);
  int second = replay_commit_index(second_at);
  check(iss_replays == 1, $sformatf("%s: model replays %0d", what, iss_replays));
  check(iss_replay_marks == 1, $sformatf("%s: %0d replays in the trace", what, iss_replay_marks));
  check(iss_errcnt[LDSP_ARR_SRF] == 1, $sformatf(
        "%s: %0d scalar file events", what, iss_errcnt[LDSP_ARR_SRF]));
  check(iss_elog_info[1:0] == 2'b01, $sformatf("%s: ELOG_INFO %08h", what, iss_elog_info));
  check(first >= 0 && second >= 0, $sformatf("%s: a bundle did not commit", what));
  if (first >= 0 && second >= 0) begin
    int replays_first = iss_commit_replays[first];
    int replays_second = iss_commit_replays[second];
    check(replays_first == 1 && replays_second == 0, $sformatf(
          "%s: bundles committed after %0d and %0d replays", what, replays_first, replays_second));
  end
  check(iss_traps == iss_irqs, $sformatf("%s: %0d traps", what, iss_traps - iss_irqs));
  expect_error_records();
endtask

task automatic test_timing_double_read();
  string pairs[3] = '{"alu_alu", "alu_store", "alu_broadcast"};
  /* verilator unroll_disable */
  for (int pair = 0; pair < 3; pair++) begin
    int first_at;
    int second_at;
    longint detect;
    asm_clear();
    timing_setup();
    first_at = timing_error_bundle(SOURCE_SRF);
    case (pair)
      0: second_at = asm_b1(asm_add(11, 5, 7));
      1: second_at = asm_b1(asm_sw(5, 8, 'h60));
      default: second_at = asm_b2(asm_vbcast(6, 5), asm_addi(12, 5, 1));
    endcase
    asm_filler(6);
    asm_end();
    replay_baseline();
    detect = replay_stamp(first_at);
    check(detect > 0, "baseline did not commit the first bundle");

    timing_error_upset(SOURCE_SRF, first_at);
    replay_case({"double_read_", pairs[pair]});
    timing_one_replay(pairs[pair], first_at, second_at);

    /* verilator unroll_disable */
    for (int offset = -2; offset <= 2; offset++) begin
      string what = $sformatf("%s, irq at %0d", pairs[pair], offset);
      timing_error_upset(SOURCE_SRF, first_at);
      replay_start();
      replay_wait_stamp(detect + offset);
      u_irq.set_line(0, 1'b1);
      fork
        begin
          wait (iss_irqs > 0 || halted);
          u_irq.set_line(0, 1'b0);
        end
      join_none
      replay_end();
      check(iss_irqs == 1, $sformatf("%s: %0d interrupts", what, iss_irqs));
      timing_one_replay(what, first_at, second_at);
      if (offset >= 0) replay_expect_first_after(what, first_at, iss_irq_cycle);
    end
  end
endtask

// PROGRAM TCM BANKS HELD AT THE DETECTION
// A fetched word error while the scrubber fixes words of one line bank and a FIXED burst of
// partial DMA writes holds the other. The flipped words are put in the design only, so the
// model knows nothing of them, and the walk is placed by its position at the detection in a
// run without them. The code under test sits far above the walk, because the walk would
// otherwise fix the upset of the bundle under test before it is fetched. Fetch leaves the
// banks to the walk in few cycles of the run, so the walk is started at the halt and runs
// alone for HELD_LEAD words before the resume, to be well clear of the setup code at the
// detection. Which bank is held in which cycle is seen from the program TCM words, which
// change in the cycle after each write.
localparam int HELD_WINDOW = 48;  // program words in the scrubber's window
localparam int HELD_LEAD = 200;  // cycles of walk at the halt, one word each
localparam int HELD_CODE = 'h6000;  // beyond the walk for the whole run
localparam int HELD_DMA_WORD = (DMA_PTCM_FREE - LDSP_AXI_PTCM_BASE) / 8;

bit held_watch = 0;
int held_dma_bank = 0;
int held_words[$];
longint held_fix_stamps[$];
longint held_dma_stamps[$];
logic [71:0] held_dma_last;

always @(posedge clk) begin
  if (held_watch) begin
    #1;
    /* verilator unroll_disable */
    foreach (held_words[i])
    if (held_words[i] >= 0 && read_pword(held_words[i]) === ptcm_clean(held_words[i])) begin
      held_fix_stamps.push_back(iss_cycle);
      held_words[i] = -1;
    end
  end
end

always @(posedge clk) begin
  if (held_watch) begin
    logic [71:0] seen;
    #1;
    seen = read_pword(HELD_DMA_WORD + 2 * held_dma_bank);
    if (seen !== held_dma_last) held_dma_stamps.push_back(iss_cycle);
    held_dma_last = seen;
  end
end

function automatic bit held_near(longint stamps[$], longint detect);
  /* verilator unroll_disable */
  foreach (stamps[i]) if (stamps[i] >= detect - 3 && stamps[i] <= detect + 3) return 1;
  return 0;
endfunction

function automatic string held_list(longint stamps[$], longint detect);
  string text = "";
  /* verilator unroll_disable */
  foreach (stamps[i])
  if (stamps[i] >= detect - 8 && stamps[i] <= detect + 8)
    text = {text, $sformatf(" %0d", stamps[i] - detect)};
  return text;
endfunction

task automatic held_scrub_start();
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_PEN);
  repeat (HELD_LEAD) @(posedge clk);
endtask

task automatic held_run(bit with_error, int bundle_at, int window, int scrub_bank, longint dma_at);
  axi_burst burst;
  int flipped = 0;
  logic [31:0] count;
  logic [31:0] expected;
  replay_upsets.delete();
  if (with_error) replay_add(LDSP_ARR_PTCM, bundle_at, 72'h1 << 9);
  axi_abort();
  axi_clear_waits();
  axi_gap_pct   = 0;
  axi_stall_pct = 0;
  reset_core();
  load_program();
  load_data();
  held_words.delete();
  held_fix_stamps.delete();
  held_dma_stamps.delete();
  if (dma_at > 0) begin
    /* verilator unroll_disable */
    for (int word = window; word < window + HELD_WINDOW; word++)
    if (((word >> 1) & 1) == scrub_bank) begin
      write_pword(word, read_pword(word) ^ (72'h1 << (word % 72)));
      held_words.push_back(word);
      flipped++;
    end
  end
  held_dma_bank = 1 - scrub_bank;
  held_dma_last = read_pword(HELD_DMA_WORD + 2 * held_dma_bank);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(4000);
  /* verilator unroll_disable */
  foreach (replay_upsets[i]) replay_upset(replay_upsets[i]);
  replay_first = iss_commit_cycle.size();
  held_watch   = 1;
  held_scrub_start();
  start_core();
  if (dma_at > 0) begin
    replay_wait_stamp(dma_at);
    burst = axi_new(1'b1, DMA_PTCM_FREE + 16 * held_dma_bank, 16, 3, AXI_FIXED);
    /* verilator unroll_disable */
    for (int beat = 0; beat < 16; beat++) begin
      burst.data.push_back({$urandom, $urandom});
      burst.strb.push_back(8'h3c);
    end
    axi_queue_write(burst);
  end
  replay_end();
  axi_wait_idle();
  repeat (2 * HELD_WINDOW) @(posedge clk);
  held_watch = 0;
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  check(axi_errors == 0, "AXI responses differ from the memory image");
  check(held_words.size() == flipped, "flipped word list changed");
  /* verilator unroll_disable */
  foreach (held_words[i])
    check(held_words[i] < 0, $sformatf("program word %0d not fixed by the walk", held_words[i]));
  read_errcnt(LDSP_ARR_PTCM, count);
  expected = iss_errcnt[LDSP_ARR_PTCM] + flipped;
  check(count == expected, $sformatf(
        "ERRCNT PTCM %0d, expected %0d with %0d scrubber fixes", count, expected, flipped));
  apb_expect(LDSP_APB_REPLAYS, iss_replays);
  apb_expect(LDSP_APB_TREC_INFO, iss_trec_info);
endtask

task automatic test_timing_ptcm_hold();
  int bundle_at;
  int at;
  longint detect;
  int position = 0;
  int code_end;
  int covered[2] = '{0, 0};
  logic [31:0] stat;
  max_cycles = 2_000_000;
  asm_clear();
  asm_prologue();
  at = asm_b1(asm_j(0));
  code_end = asm_here() / 8;
  asm_org(HELD_CODE);
  asm_patch(at, HELD_CODE);
  asm_replay_halt();
  at = asm_b1(asm_loopi(0, 80, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b1(asm_addi(11, 11, 2)));
  asm_patch(at, asm_here());
  asm_filler(3);
  asm_align_line(0);
  bundle_at = asm_b2(asm_addi(12, 12, 1), asm_lw(13, 8, 0));
  asm_filler(6);
  asm_end();

  // detection stamp and walk position, with no other traffic
  held_run(0, bundle_at, 0, 0, -1);
  detect = replay_stamp(bundle_at);
  check(detect > 0, "bundle under test did not commit");
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(4000);
  held_scrub_start();
  start_core();
  stat = 0;
  while (iss_cycle < detect) begin
    bit slverr;
    apb_read(LDSP_APB_SCRUB_STAT, stat, slverr);
    if (iss_cycle <= detect) position = 4 * int'(stat[25:16]);
  end
  wait_until_halted(4000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  $display("program walk at word %0d when the bundle at %04h reaches C", position, bundle_at);
  check(position - 20 > code_end, $sformatf(
        "program walk at word %0d, too close to the code", position));

  /* verilator unroll_disable */
  for (int scrub_bank = 0; scrub_bank < 2; scrub_bank++)
    for (int offset = -10; offset <= 3; offset++) begin
      string name = $sformatf(
          "ptcm_hold_scrub%0d_dma%0d_offset%0d", scrub_bank, 1 - scrub_bank, offset
      );
      longint real_detect;
      int window = (position + offset - 8) & ~3;
      held_run(0, bundle_at, window, scrub_bank, detect + offset);
      replay_base = replay_span;
      real_detect = replay_stamp(bundle_at);
      held_run(1, bundle_at, window, scrub_bank, detect + offset);
      replay_cost(name);
      check(iss_replays == 1 && iss_traps == 0, $sformatf(
            "%s: %0d replays, %0d traps", name, iss_replays, iss_traps));
      $display("%s: fixes written at%s, DMA writes at%s", name, held_list(
               held_fix_stamps, real_detect), held_list(held_dma_stamps, real_detect));
      if (held_near(held_fix_stamps, real_detect) && held_near(held_dma_stamps, real_detect))
        covered[scrub_bank]++;
    end
  $display("MEASURE ptcm_hold runs with both banks written near the detection: %0d and %0d",
           covered[0], covered[1]);
  check(covered[0] > 0 && covered[1] > 0,
        "no run had a scrubber fix and a DMA write on the two line banks near the detection");
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_FREE + 'h40);
endtask

// TAKEN BRANCH IN R AGAINST A SQUASH FROM C
// The bundle under test replays, and a taken transfer some bundles later is in R when C
// decides the replay, or when the squash acts. The last kind waits in R for a loaded
// operand, so it is there over several cycles.
function automatic void timing_branch(int kind);
  int at;
  case (kind)
    0: at = asm_b1(asm_beq(0, 0, 0));
    1: at = asm_b1(asm_j(0));
    2: at = asm_b1(asm_loopi(0, 2, 0));
    default: begin
      void'(asm_b1(asm_lw(21, 8, 'h40)));
      at = asm_b1(asm_beq(21, 21, 0));
    end
  endcase
  if (kind == 2) begin
    void'(asm_b1(asm_addi(12, 12, 1)));
    void'(asm_b1(asm_addi(13, 13, 2)));
  end else begin
    asm_filler(3);
  end
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(14, 14, 1)));
endfunction

task automatic test_timing_branch_squash();
  string kinds[4] = '{"beq", "j", "loopi", "beq_wait"};
  /* verilator unroll_disable */
  for (int source = 0; source < SOURCES; source++)
    for (int kind = 0; kind < 4; kind++)
      for (int gap = 0; gap < 6; gap++) begin
        int at;
        asm_clear();
        timing_setup();
        at = timing_error_bundle(source);
        asm_filler(gap);
        timing_branch(kind);
        asm_filler(4);
        asm_end();
        replay_baseline();
        timing_error_upset(source, at);
        replay_case($sformatf(
                    "branch_squash_%s_%s_gap%0d", timing_source_name(source), kinds[kind], gap));
      end
endtask

// DISPATCH
task automatic timing_test(input string name, output bit known);
  known = 1;
  replay_worst = -1000;
  replay_worst_case = "";
  case (name)
    "timing_store_load": test_timing_store_load();
    "timing_store_load_full": test_timing_store_load_full();
    "timing_dr_squash": test_timing_dr_squash();
    "timing_dr_redirect": test_timing_dr_redirect();
    "timing_dr_irq": test_timing_dr_irq();
    "timing_dr_loop_end": test_timing_dr_loop_end();
    "timing_double_read": test_timing_double_read();
    "timing_ptcm_hold": test_timing_ptcm_hold();
    "timing_branch_squash": test_timing_branch_squash();
    default: known = 0;
  endcase
  if (known && replay_worst_case != "")
    $display("REPLAY_WORST %s %0d %s", name, replay_worst, replay_worst_case);
endtask
