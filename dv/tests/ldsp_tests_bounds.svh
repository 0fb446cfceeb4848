// DATA TCM REPLAY UNDER BANK TRAFFIC
// The resumed program loads x in its seventh bundle, and y and the other word share x's bank.
// Event cycles count from the cycle after the access phase of the CTRL.RUN write, and an APB
// event at cycle n has its access phase in cycle n.
localparam int BOUNDS_X = 'h2134;  // bank 13
localparam int BOUNDS_Y = 'h400 + (BOUNDS_X & 'h3c);
localparam int BOUNDS_OTHER = BOUNDS_X + 'h100;
localparam int BOUNDS_PARK = BOUNDS_Y / 4 - 15;  // walk position at the resume
localparam int BOUNDS_DMA_LIMIT = 16;
localparam int BOUNDS_SCRUB_AT = 3;
localparam int BOUNDS_READ_AT = 10;
localparam int BOUNDS_WRITE_AT = 12;

localparam int BOUNDS_X_ERROR = 0;  // x flipped, beats to x
localparam int BOUNDS_OTHER_BEATS = 1;  // x flipped, beats to the other word
localparam int BOUNDS_REGISTER_ERROR = 2;  // r20 flipped, beats to x

string bounds_names[3] = '{"x", "other", "register"};

int bounds_dma_idle[5];
int bounds_dma_worst;
string bounds_dma_worst_case;

int bounds_load_at;
longint bounds_resume;  // stamp of cycle 0

function automatic void asm_bounds_load();
  asm_prologue();
  asm_li(20, BOUNDS_X);
  asm_end();
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) void'(asm_b1(asm_addi(1, 1, 1)));
  bounds_load_at = asm_b1(asm_lw(21, 20, 0));
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) void'(asm_b1(asm_addi(2, 2, 1)));
  asm_end();
endfunction

// Steps the data walk to word with the core halted. Each enable window moves the walk by its
// length plus a fixed amount, which the first window measures.
task automatic bounds_park_walk(int word);
  logic [31:0] stat;
  bit slverr;
  int window = word / 2;
  int from = 0;
  /* verilator unroll_disable */
  for (int pass = 0; pass < 2 && window > 0; pass++) begin
    u_apb.write_ok(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
    repeat (window) @(posedge clk);
    u_apb.write_ok(LDSP_APB_SCRUB_CTRL, 32'h0);
    u_apb.read(LDSP_APB_SCRUB_STAT, stat, slverr);
    window = word - int'(stat[13:0]) - (int'(stat[13:0]) - from - window);
    from   = int'(stat[13:0]);
  end
  check(from == word, $sformatf("data walk parked at word %0d, not %0d", from, word));
endtask

// Back-to-back APB writes have their access phases three cycles apart, so the walk can be
// enabled at cycle -4 or earlier, before the run request, or at cycle 2 or later.
task automatic bounds_resume_with_walk(int scrub_at);
  if (scrub_at <= -4) begin
    u_apb.write_ok(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
    repeat (-4 - scrub_at) @(posedge clk);
  end
  u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
  bounds_resume = iss_cycle;
endtask

task automatic bounds_scrub_enable(int at);
  if (at < 2) return;
  repeat (at - 2) @(posedge clk);
  u_apb.write_ok(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
endtask

// VALID rises in cycle at.
task automatic bounds_dma_read(int word_addr, int at);
  repeat (at - 1) @(posedge clk);
  #1;
  void'(axi_read(word_addr & ~7, 1, 3, AXI_INCR));
endtask

// The beat writes the byte value already there, so the load returns the same value whichever
// of the two reaches the word first. The memory image clears the flip of a merged word when
// the burst is queued, and the flip is put back for the model's load.
task automatic bounds_dma_write(int word_addr, int at);
  axi_burst burst;
  int lane = (word_addr & 4) + 1;
  logic [38:0] flip;
  repeat (at - 1) @(posedge clk);
  #1;
  flip  = iss_dword_flip[word_addr/4];
  burst = axi_new(1'b1, word_addr & ~7, 1, 3, AXI_INCR);
  burst.data.push_back(64'(iss_dmem[(word_addr&~7)+lane]) << (8 * lane));
  burst.strb.push_back(8'h1 << lane);
  axi_queue_write(burst);
  iss_dword_flip[word_addr/4] = flip;
endtask

function automatic int bounds_target(int variant);
  return (variant == BOUNDS_OTHER_BEATS) ? BOUNDS_OTHER : BOUNDS_X;
endfunction

// Port latencies of the same two beats with the core halted and the walk off.
task automatic bounds_measure_idle(int variant);
  dr2_axi_quiet();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  bounds_dma_read(bounds_target(variant), 1);
  bounds_dma_write(bounds_target(variant), 3);
  axi_wait_idle();
  dma_latency(bounds_dma_idle);
endtask

task automatic bounds_dtcm_run(int variant, bit with_error, int scrub_at, int read_at, int write_at,
                               output longint cycles, output longint load_commit);
  logic [31:0] count;
  bit slverr;
  int loaded[5];
  string where = $sformatf(
      "%s error %0d at %0d/%0d/%0d", bounds_names[variant], with_error, scrub_at, read_at, write_at
  );
  replay_upsets.delete();
  if (with_error && variant == BOUNDS_REGISTER_ERROR) replay_add(LDSP_ARR_SRF, 20, 72'h1 << 13);
  else if (with_error) replay_add(LDSP_ARR_DTCM, BOUNDS_X, 72'h1 << 19);
  dr2_axi_quiet();
  dr2_to_halt();
  bounds_park_walk(BOUNDS_PARK);
  upset_dtcm(BOUNDS_Y / 4, 39'h1 << 11);
  u_apb.write_ok(LDSP_APB_CYCLES, 32'h0);

  // resume with the three events
  bounds_resume_with_walk(scrub_at);
  fork
    bounds_scrub_enable(scrub_at);
    bounds_dma_read(bounds_target(variant), read_at);
    bounds_dma_write(bounds_target(variant), write_at);
  join
  dr2_end_after_dma();
  check(axi_errors == 0, $sformatf("%s: AXI responses differ from the memory image", where));
  u_apb.read(LDSP_APB_CYCLES, count, slverr);
  cycles = longint'(count);
  load_commit = dr2_commit_after(bounds_load_at, replay_first) - bounds_resume;
  check(iss_traps == 0, $sformatf("%s: trap", where));
  check(iss_replay_marks <= int'(with_error), {where, ": replayed"});

  dma_latency(loaded);
  /* verilator unroll_disable */
  foreach (loaded[i])
    if (loaded[i] - bounds_dma_idle[i] > bounds_dma_worst) begin
      bounds_dma_worst = loaded[i] - bounds_dma_idle[i];
      bounds_dma_worst_case = where;
    end
endtask

// One placement, with and without the error.
task automatic bounds_dtcm_case(int variant, int scrub_at, int read_at, int write_at,
                                output bit replayed);
  string name = $sformatf(
      "%s_scrub%0d_read%0d_write%0d", bounds_names[variant], scrub_at, read_at, write_at
  );
  longint base;
  longint with_error;
  longint detect;
  longint commit;
  bounds_dtcm_run(variant, 0, scrub_at, read_at, write_at, base, detect);
  bounds_dtcm_run(variant, 1, scrub_at, read_at, write_at, with_error, commit);
  replayed = iss_replay_marks == 1;
  $display("bounds_dtcm %s: load commits at cycle %0d, %0d with the error, CYCLES %0d and %0d",
           name, detect, commit, base, with_error);
  $fflush();
  replay_base = base;
  replay_span = with_error;
  replay_cost(name);
  dr2_note_worst(name, with_error - base);
endtask

// The DMA pair moves over the detection and the read-to-write gap changes, so the rewrite of
// x, the partial write and the repair change order. The walk's enable moves its fix of y
// across the replayed access. +BOUNDS_WIDE sweeps the placements for x more finely.
task automatic bounds_dtcm_sweep(int variant);
  bit replayed;
  int scrubs[$] = '{-7, -5, 3};
  int reads[$] = '{8, 10, 12, 14};
  int gaps[$] = '{-2, 1, 4};
  if (variant == BOUNDS_X_ERROR && $test$plusargs("BOUNDS_WIDE")) begin
    scrubs = '{-10, -8, -7, -6, -5, -4, 3};
    reads  = '{7, 8, 9, 10, 11, 12, 13, 14};
    gaps   = '{-2, 0, 1, 2, 4};
  end
  bounds_measure_idle(variant);
  bounds_dtcm_case(variant, BOUNDS_SCRUB_AT, BOUNDS_READ_AT, BOUNDS_WRITE_AT, replayed);
  check(replayed, $sformatf("%s: no replay at the events of the case", bounds_names[variant]));
  /* verilator unroll_disable */
  foreach (scrubs[i])
    foreach (reads[j])
      foreach (gaps[k])
        if (reads[j] + gaps[k] >= 1)
          bounds_dtcm_case(variant, scrubs[i], reads[j], reads[j] + gaps[k], replayed);
endtask

task automatic test_bounds_dtcm_replay_traffic();
  max_cycles = 20_000_000;
  dr2_worst = 0;
  dr2_worst_case = "";
  bounds_dma_worst = 0;
  bounds_dma_worst_case = "";
  asm_bounds_load();
  bounds_dtcm_sweep(BOUNDS_X_ERROR);
  bounds_dtcm_sweep(BOUNDS_OTHER_BEATS);
  bounds_dtcm_sweep(BOUNDS_REGISTER_ERROR);
  $display("MEASURE bounds_dtcm_replay_traffic_worst %0d (%s)", dr2_worst, dr2_worst_case);
  $display("MEASURE bounds_dtcm_replay_traffic_dma_wait %0d (%s)", bounds_dma_worst,
           bounds_dma_worst_case);
  check(bounds_dma_worst <= BOUNDS_DMA_LIMIT, $sformatf(
        "a DMA beat waited %0d cycles (%s)", bounds_dma_worst, bounds_dma_worst_case));
endtask

// CORRECTABLE PROGRAM WORDS FETCHED CLOSE TOGETHER
// Each flipped word must be logged once and repaired once, so the run replays twice.
function automatic void asm_bounds_resume_at(int pc);
  asm_prologue();
  while (asm_here() != pc - 4) void'(asm_b1(asm_addi(24, 24, 1)));
  asm_end();
endfunction

task automatic bounds_two_words_case(string name, int first_word, int second_word);
  logic [31:0] count;
  replay_upsets.delete();
  replay_add(LDSP_ARR_PTCM, first_word, 72'h1 << 9);
  replay_add(LDSP_ARR_PTCM, second_word, 72'h1 << 44);
  replay_start();
  replay_end();
  check(iss_replays == 2 && iss_traps == 0, $sformatf(
        "%s: the model gives %0d replays and %0d traps", name, iss_replays, iss_traps));
  read_apb(LDSP_APB_REPLAYS, count);
  check(count == 2, $sformatf("%s: REPLAYS %0d, expected 2", name, count));
  read_errcnt(LDSP_ARR_PTCM, count);
  check(count == 2, $sformatf("%s: %0d PTCM events for two flipped words", name, count));
  expect_model_log(name);
  check(read_pword(first_word / 8) === ptcm_clean(first_word / 8), {name, ": first word kept"});
  check(read_pword(second_word / 8) === ptcm_clean(second_word / 8), {name, ": second word kept"});
endtask

task automatic test_bounds_ptcm_two_words();
  int first;

  // one-syllable bundle at 0x58, four syllables from 0x5c to 0x68
  asm_clear();
  asm_bounds_resume_at('h58);
  void'(asm_b1(asm_nop()));
  void'(asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 0), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)));
  asm_filler(6);
  asm_end();
  bounds_two_words_case("input A", 'h58, 'h68);

  // two-syllable bundles in consecutive words, resumed at the first or two bundles ahead
  /* verilator unroll_disable */
  for (int half = 0; half < 2; half++) begin
    /* verilator unroll_disable */
    for (int lead = 0; lead <= 2; lead += 2) begin
      asm_clear();
      asm_bounds_resume_at('h80 + 8 * half - 4 * lead);
      void'(asm_nops(lead));
      first = asm_b2(asm_addi(10, 10, 1), asm_lw(11, 8, 0));
      void'(asm_b2(asm_addi(12, 12, 1), asm_vadd(5, 5, 4)));
      asm_filler(6);
      asm_end();
      bounds_two_words_case($sformatf("input B at %04h, %0d bundles ahead", first, lead), first,
                            first + 8);
    end
  end
endtask

// PROGRAM WALK UNDER A HARDWARE LOOP
// The walk is granted a word at most 16 cycles after the last at INTERVAL 0, and it may slow
// a loop by at most one cycle in 16. Body bundle k adds to v(2+k), so only a one-bundle body
// stalls, for one cycle on the VADD result of the previous pass.
localparam int BOUNDS_LOOP_COUNT = 4000;
localparam int BOUNDS_WINDOW = 2000;
localparam int BOUNDS_GRANT_GAP = 16;

function automatic int asm_bounds_loop(int bundles, int syllable);
  int at;
  int body;
  asm_clear();
  asm_prologue();
  /* verilator unroll_disable */
  for (int v = 2; v <= 6; v++) void'(asm_b1(asm_vld(v, 8, 32 * v)));
  asm_li(5, BOUNDS_LOOP_COUNT);
  asm_align_line((syllable + 3) % 4);
  at   = asm_b1(asm_loop(0, 5, 0));
  body = asm_here();
  /* verilator unroll_disable */
  for (int k = 0; k < bundles; k++)
  void'(asm_b2(asm_addi(1 + k, 1 + k, 1), asm_vadd(2 + k, 2 + k, 2 + bundles)));
  asm_patch(at, asm_here());
  asm_filler(2);
  asm_end();
  return body;
endfunction

function automatic longint bounds_last_commit(int pc);
  /* verilator unroll_disable */
  for (int i = iss_commit_pc.size() - 1; i >= 0; i--)
  if (int'(iss_commit_pc[i]) == pc) return iss_commit_cycle[i];
  return -1;
endfunction

task automatic bounds_loop_run(string name, int bundles, int body, bit walk, output longint cycles);
  logic [31:0] first;
  logic [31:0] last;
  logic [31:0] count;
  bit slverr;
  longint first_at;
  longint window;
  longint from;
  longint to;
  int rows;
  int floor_rows;
  int spacing = (bundles == 1) ? 2 : 1;
  longint expected;
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  if (walk) u_apb.write_ok(LDSP_APB_SCRUB_CTRL, SCRUB_PEN);
  start_core();

  // PPOS over the window
  wait_commit_of(body, 10, name);
  u_apb.read(LDSP_APB_SCRUB_STAT, first, slverr);
  first_at = cycle;
  repeat (BOUNDS_WINDOW) @(posedge clk);
  u_apb.read(LDSP_APB_SCRUB_STAT, last, slverr);
  window = cycle - first_at;
  check(!halted, $sformatf("%s: the loop ended inside the window", name));
  rows = (int'(last[25:16]) - int'(first[25:16]) + 1024) % 1024;
  floor_rows = int'(window) / BOUNDS_GRANT_GAP / 4;
  $display("bounds_ptcm_scrub_loop %s walk %0d: PPOS %0d to %0d in %0d cycles", name, walk,
           first[25:16], last[25:16], window);
  if (walk)
    check(rows >= floor_rows, $sformatf(
          "%s: PPOS moved %0d rows from %0d in %0d cycles", name, rows, first[25:16], window));

  wait_until_halted(20 * BOUNDS_LOOP_COUNT * bundles);
  settle();
  compare_state();
  u_apb.read(LDSP_APB_CYCLES, count, slverr);
  cycles = longint'(count);
  from = dr2_commit_after(body, 0);
  to = bounds_last_commit(body + 8 * (bundles - 1));
  expected = spacing * (BOUNDS_LOOP_COUNT * bundles - 1);
  if (!walk)
    check(to - from == expected, $sformatf(
          "%s: %0d cycles from the first to the last body bundle, expected %0d",
          name,
          to - from,
          expected
          ));
endtask

task automatic test_bounds_ptcm_scrub_loop();
  int syllables[3] = '{0, 2, 3};
  max_cycles = 4_000_000;
  /* verilator unroll_disable */
  for (int bundles = 1; bundles <= 4; bundles++) begin
    /* verilator unroll_disable */
    for (int i = 0; i < ((bundles == 1) ? 3 : 1); i++) begin
      string name = $sformatf("%0d-bundle body at syllable %0d", bundles, syllables[i]);
      int body = asm_bounds_loop(bundles, syllables[i]);
      longint plain;
      longint walked;
      bounds_loop_run(name, bundles, body, 0, plain);
      bounds_loop_run(name, bundles, body, 1, walked);
      $display("MEASURE bounds_ptcm_scrub_loop_cost_%0d_%0d %0d", bundles, syllables[i],
               walked - plain);
      check(walked - plain <= plain / BOUNDS_GRANT_GAP, $sformatf(
            "%s: CYCLES %0d with the walk, %0d without", name, walked, plain));
    end
  end
endtask

// DISPATCH
task automatic bounds_test(input string name, output bit known);
  known = 1;
  case (name)
    "bounds_dtcm_replay_traffic": test_bounds_dtcm_replay_traffic();
    "bounds_ptcm_two_words": test_bounds_ptcm_two_words();
    "bounds_ptcm_scrub_loop": test_bounds_ptcm_scrub_loop();
    default: known = 0;
  endcase
endtask
