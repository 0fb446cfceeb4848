// SHARED STEPS
localparam int DR2_DATA = 'h5000;  // r13 points here
localparam int DR2_BANK = 7;  // data TCM bank of the repair tests

int dr2_worst;
string dr2_worst_case;

task automatic dr2_axi_quiet();
  axi_abort();
  axi_clear_waits();
  axi_gap_pct   = 0;
  axi_stall_pct = 0;
endtask

// Runs the setup to its halt and plants the upsets, leaving the resume to the caller.
task automatic dr2_to_halt();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(4000);
  /* verilator unroll_disable */
  foreach (replay_upsets[i]) replay_upset(replay_upsets[i]);
  replay_first = iss_commit_cycle.size();
endtask

// The memory image takes a write when it is queued, so the end state is compared only once
// every burst has finished.
task automatic dr2_end_after_dma();
  wait_until_halted(4000);
  axi_wait_idle();
  replay_end();
endtask

task automatic dr2_start_plain();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
endtask

function automatic longint dr2_commit_after(int pc, int from);
  /* verilator unroll_disable */
  for (int i = from; i < iss_commit_pc.size(); i++)
  if (int'(iss_commit_pc[i]) == pc) return iss_commit_cycle[i];
  return -1;
endfunction

// Commit cycle of the bundle committed right after the first commit of pc.
function automatic longint dr2_commit_next(int pc, output int next_pc);
  /* verilator unroll_disable */
  for (int i = 0; i + 1 < iss_commit_pc.size(); i++)
  if (int'(iss_commit_pc[i]) == pc) begin
    next_pc = int'(iss_commit_pc[i+1]);
    return iss_commit_cycle[i+1];
  end
  next_pc = -1;
  return -1;
endfunction

function automatic void dr2_note_worst(string name, longint cost);
  if (cost > dr2_worst) begin
    dr2_worst = int'(cost);
    dr2_worst_case = name;
  end
endfunction

// SQUASHED STORE
// Each group has a load P, a store S four bundles behind it and a taken branch B right
// behind S. S stores P's data or stores through P's data as a pointer, so a squashed S that
// reached memory would leave the flipped bit, or a word at the flipped address.
localparam int DR2_POINTER = DR2_DATA + 'h200;

int dr2_loads[3];

function automatic void asm_dr2_squash_group(int group);
  int branch_at;
  case (group)
    0: dr2_loads[0] = asm_b1(asm_lw(20, 13, 'h10));
    1: dr2_loads[1] = asm_b1(asm_lw(22, 13, 'h20));
    default: dr2_loads[2] = asm_b1(asm_vld(2, 13, 'h40));
  endcase
  asm_filler(3);
  case (group)
    0: void'(asm_b1(asm_sw(20, 13, 'h100)));
    1: void'(asm_b1(asm_sw(16, 22, 0)));
    default: void'(asm_b1(asm_vst(2, 13, 'h400)));
  endcase
  branch_at = asm_b1(asm_beq(0, 0, 0));
  /* verilator unroll_disable */
  for (int i = 0; i < 3; i++) void'(asm_b1(asm_addi(15, 15, 1)));
  asm_patch(branch_at, asm_here());
  case (group)
    0: void'(asm_b1(asm_lw(21, 13, 'h100)));
    1: begin
      void'(asm_b1(asm_lw(23, 13, 'h200)));
      void'(asm_b1(asm_lw(17, 13, 'h300)));
    end
    default: void'(asm_b1(asm_vld(3, 13, 'h400)));
  endcase
  asm_filler(2);
endfunction

task automatic dr2_squash_run(string name);
  dr2_axi_quiet();
  dr2_to_halt();
  start_core();
  replay_end();

  // port view of every word a squashed store could reach
  void'(axi_read(DR2_DATA + 'h100, 1, 3, AXI_INCR));
  void'(axi_read(DR2_DATA + 'h200, 1, 3, AXI_INCR));
  void'(axi_read(DR2_DATA + 'h300, 1, 3, AXI_INCR));
  void'(axi_read(DR2_DATA + 'h400, 4, 3, AXI_INCR));
  axi_wait_idle();
  check(axi_errors == 0, $sformatf("%s: AXI read-back differs from the model", name));
endtask

task automatic test_dr2_squash_side_effects();
  string names[3] = '{"store_data", "store_pointer", "vector_store"};
  int words[3] = '{DR2_DATA + 'h10, DR2_DATA + 'h20, DR2_DATA + 'h48};
  logic [71:0] masks[3] = '{72'h1 << 3, 72'h1 << 8, 72'h1 << 17};
  e1time_put_word(DR2_DATA + 'h20, DR2_POINTER);
  asm_prologue();
  asm_li(13, DR2_DATA);
  asm_li(16, 32'h5a5a_0f0f);
  asm_replay_halt();
  /* verilator unroll_disable */
  for (int group = 0; group < 3; group++) asm_dr2_squash_group(group);
  asm_end();

  replay_upsets.delete();
  dr2_squash_run("baseline");
  replay_base = replay_span;
  check(iss_replays == 0, "the baseline run replayed");

  /* verilator unroll_disable */
  for (int group = 0; group < 3; group++) begin
    replay_single(LDSP_ARR_DTCM, words[group], masks[group]);
    dr2_squash_run(names[group]);
    replay_cost({"squash_", names[group]});
    check(iss_replays == 1 && iss_traps == 0, $sformatf(
          "%s: %0d replays, %0d traps, expected one replay", names[group], iss_replays, iss_traps));
    check(replay_stamp(dr2_loads[group]) > 0, $sformatf("%s: P did not commit", names[group]));
    expect_error_records();
  end
  replay_upsets.delete();
endtask

// DRAIN RATE
// Group n is n aligned vector stores in a row, then a load of the last word stored. With one
// drain per cycle every added store adds one cycle from the first store's commit to the
// load's commit.
task automatic test_dr2_drain_rate();
  int firsts[9];
  int loads[9];
  longint figure[9];
  asm_prologue();
  asm_li(13, DR2_DATA + 'h800);
  /* verilator unroll_disable */
  for (int v = 0; v < 8; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  asm_filler(4);
  /* verilator unroll_disable */
  for (int n = 1; n <= 8; n++) begin
    /* verilator unroll_disable */
    for (int i = 0; i < n; i++) begin
      int at = asm_b1(asm_vst(i, 13, 'h100 * n + 32 * i));
      if (i == 0) firsts[n] = at;
    end
    loads[n] = asm_b1(asm_lw(20, 13, 'h100 * n + 32 * (n - 1) + 28));
    asm_filler(16);
  end

  // read back every stored line
  /* verilator unroll_disable */
  for (int n = 1; n <= 8; n++)
    for (int i = 0; i < n; i++) void'(asm_b1(asm_vld(8 + i, 13, 'h100 * n + 32 * i)));
  asm_end();
  run_program();

  /* verilator unroll_disable */
  for (int n = 1; n <= 8; n++) begin
    longint from = dr2_commit_after(firsts[n], 0);
    longint to = dr2_commit_after(loads[n], 0);
    if (from < 0 || to < 0) begin
      fail($sformatf("group of %0d stores did not commit", n));
      continue;
    end
    figure[n] = to - from;
    $display("MEASURE dr2_drain_stores%0d %0d", n, figure[n]);
  end
  if (test_errors != 0) return;
  $display("MEASURE dr2_drain_first_commit_to_load %0d", figure[8]);
  /* verilator unroll_disable */
  for (int n = 2; n <= 8; n++) begin
    longint growth = figure[n] - figure[1];
    check(growth <= n - 1, $sformatf(
          "%0d stores: the load waited %0d cycles more than behind one", n, growth));
  end
endtask

// DATA TCM REPAIR AGAINST THE SCRUBBER AND DMA
// P is a vector load whose word in bank DR2_BANK is correctable. A correctable word of the
// same bank sits early in the data walk, and the walk is enabled a chosen number of cycles
// before the resume, which moves its fix across P's C cycle. A FIXED partial DMA write and
// a FIXED DMA read on other rows of the bank are queued at each offset around the detection.
localparam int DR2_P_OFFSET = 'h14;  // P reads words 0x5014 to 0x5030
localparam int DR2_P_WORD = DR2_DATA + 'h1c;  // bank 7

int dr2_p_at;
int dr2_scrub_word;  // word index of the walk's correctable word
longint dr2_resume_stamp;

task automatic dr2_repair_run(int lead, int offset, longint detect, bit with_error, bit expect_fix,
                              output longint span, output longint p_commit);
  logic [31:0] stat;
  string where = $sformatf("lead %0d offset %0d error %0d", lead, offset, with_error);
  replay_upsets.delete();
  if (with_error) replay_add(LDSP_ARR_DTCM, DR2_P_WORD, 72'h1 << 21);
  dr2_axi_quiet();
  dr2_to_halt();
  upset_dtcm(dr2_scrub_word, 39'h1 << 6);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  repeat (lead) @(posedge clk);
  dr2_resume_stamp = iss_cycle;
  start_core();

  // partial write, then read, both FIXED on bank DR2_BANK
  if (offset > -1000) begin
    axi_burst burst;
    replay_wait_stamp(detect + offset);
    burst = axi_new(1'b1, DMA_DTCM_FREE + 4 * DR2_BANK - 4, 4, 3, AXI_FIXED);
    /* verilator unroll_disable */
    for (int beat = 0; beat < 4; beat++) begin
      burst.data.push_back({$urandom, $urandom});
      burst.strb.push_back(8'h60);
    end
    axi_queue_write(burst);
    void'(axi_read(DMA_DTCM_FREE + 'h40 + 4 * DR2_BANK - 4, 4, 3, AXI_FIXED));
  end
  dr2_end_after_dma();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  read_apb(LDSP_APB_SCRUB_STAT, stat);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  if (expect_fix) check(stat[28], $sformatf("%s: the walk fixed no word", where));
  check(iss_traps == 0, $sformatf("%s: trap", where));
  check(iss_replays == (with_error ? 1 : 0), $sformatf("%s: %0d replays", where, iss_replays));
  span = replay_span;
  p_commit = dr2_commit_after(dr2_p_at, replay_first);
endtask

task automatic test_dr2_dtcm_repair_dma();
  int first_lead;
  int resume_to_detect;
  longint span;
  longint detect;
  max_cycles = 1_000_000;
  dr2_worst = 0;
  dr2_worst_case = "";
  asm_prologue();
  asm_li(13, DR2_DATA);
  asm_replay_halt();
  asm_filler(6);
  dr2_p_at = asm_b1(asm_vld(1, 13, DR2_P_OFFSET));
  void'(asm_b1(asm_vadd(2, 1, 1)));
  asm_filler(12);
  asm_end();

  // calibration, with the walk's word far beyond its reach
  dr2_scrub_word = 16 * 200 + DR2_BANK;
  dr2_repair_run(0, -1000, 0, 0, 0, span, detect);
  check(detect > 0, "P did not commit in the calibration run");
  if (detect <= 0) return;
  resume_to_detect = int'(detect - dr2_resume_stamp);

  // The walk reads word k about k cycles after its enable and fixes a correctable one a few
  // cycles later, so the leads below move the fix across P's C cycle.
  dr2_scrub_word = DR2_BANK + 16 * ((resume_to_detect + 15) / 16 + 1);
  first_lead = dr2_scrub_word - resume_to_detect - 1;
  $display("dr2_dtcm_repair_dma: resume to detection %0d, walk word %0d, leads from %0d",
           resume_to_detect, dr2_scrub_word, first_lead);
  /* verilator unroll_disable */
  for (int lead = first_lead; lead < first_lead + 9; lead++) begin
    longint lead_detect;
    dr2_repair_run(lead, -1000, 0, 0, 1, span, lead_detect);
    if (lead_detect <= 0) begin
      fail($sformatf("lead %0d: P did not commit", lead));
      continue;
    end
    /* verilator unroll_disable */
    for (int offset = -3; offset <= 2; offset++) begin
      longint base_span;
      longint error_span;
      string  name = $sformatf("dtcm_repair_lead%0d_offset%0d", lead, offset);
      dr2_repair_run(lead, offset, lead_detect, 0, 1, base_span, detect);
      dr2_repair_run(lead, offset, lead_detect, 1, 1, error_span, detect);
      replay_base = base_span;
      replay_span = error_span;
      replay_cost(name);
      dr2_note_worst(name, error_span - base_span);
    end
  end
  $display("MEASURE dr2_dtcm_repair_dma_worst %0d (%s)", dr2_worst, dr2_worst_case);
endtask

// PROGRAM TCM REPAIR AND THE NEXT BUNDLE
// A starts at syllable 2 of an even line L with its first program word correctable and ends
// in L + 1, and B runs from L + 1 into L + 2. The cost is the shift of B's commit. A partial
// DMA beat on L's bank is queued at each offset around the detection.
task automatic dr2_ptcm_run(int offset, longint detect, bit with_error, int a_at, int b_at,
                            output longint b_commit, output longint a_commit);
  replay_upsets.delete();
  if (with_error) replay_add(LDSP_ARR_PTCM, a_at, 72'h1 << 9);
  dr2_axi_quiet();
  dr2_to_halt();
  start_core();
  if (offset > -1000) begin
    axi_burst burst;
    replay_wait_stamp(detect + offset);
    burst = axi_new(1'b1, DMA_PTCM_FREE + 'h400, 1, 3, AXI_INCR);
    burst.data.push_back({$urandom, $urandom});
    burst.strb.push_back(8'h3c);
    axi_queue_write(burst);
  end
  dr2_end_after_dma();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  check(iss_traps == 0 && iss_replays == (with_error ? 1 : 0), $sformatf(
        "offset %0d: %0d replays, %0d traps", offset, iss_replays, iss_traps));
  b_commit = dr2_commit_after(b_at, replay_first);
  a_commit = dr2_commit_after(a_at, replay_first);
  if (with_error) expect_error_records();
endtask

task automatic test_dr2_ptcm_repair_next();
  int a_at;
  int b_at;
  longint b_base;
  longint b_error;
  longint detect;
  longint unused;
  dr2_worst = 0;
  dr2_worst_case = "";
  asm_prologue();
  asm_replay_halt();
  asm_filler(3);
  while (((asm_here() >> 4) & 1) != 0 || ((asm_here() >> 2) & 3) != 2)
    void'(asm_b1(asm_addi(24, 24, 1)));
  a_at = asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 0), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4));
  b_at = asm_b4(asm_addi(12, 12, 1), asm_lw(14, 8, 4), asm_vmac(1, 1, 2), asm_vadd(5, 5, 4));
  asm_filler(6);
  asm_end();

  // without DMA
  dr2_ptcm_run(-1000, 0, 0, a_at, b_at, b_base, detect);
  check(b_base > 0 && detect > 0, "A or B did not commit");
  if (b_base <= 0 || detect <= 0) return;
  dr2_ptcm_run(-1000, 0, 1, a_at, b_at, b_error, unused);
  replay_base = b_base;
  replay_span = b_error;
  replay_cost("ptcm_next_no_dma");
  dr2_note_worst("ptcm_next_no_dma", b_error - b_base);

  // with a partial beat on the even line bank
  /* verilator unroll_disable */
  for (int offset = -6; offset <= 3; offset++) begin
    string name = $sformatf("ptcm_next_dma_offset%0d", offset);
    dr2_ptcm_run(offset, detect, 0, a_at, b_at, b_base, unused);
    dr2_ptcm_run(offset, detect, 1, a_at, b_at, b_error, unused);
    replay_base = b_base;
    replay_span = b_error;
    replay_cost(name);
    dr2_note_worst(name, b_error - b_base);
  end
  compare_ptcm(DMA_PTCM_FREE + 'h400, DMA_PTCM_FREE + 'h410);
  $display("MEASURE dr2_ptcm_repair_next_worst %0d (%s)", dr2_worst, dr2_worst_case);
endtask

// BRANCH HELD BETWEEN D AND R
// Kind 0 is a branch that consumes the load right ahead of it, so it waits in R. In kind 1
// the branch follows a consumer of the load and waits behind it, and in kind 2 it sits one
// bundle further back. Full-beat DMA writes stream into the program TCM all the while.
task automatic test_dr2_branch_in_buffer();
  int loads[$];
  int branches[$];
  int targets[$];
  int kinds[$];
  int stream = 0;
  int waited = 0;
  asm_prologue();
  asm_filler(8);
  /* verilator unroll_disable */
  for (int kind = 0; kind < 3; kind++) begin
    /* verilator unroll_disable */
    for (int slot = 0; slot < 4; slot++) begin
      /* verilator unroll_disable */
      for (int to = 0; to < 4; to++) begin
        int load_at;
        int at;
        asm_align_line((slot + 3 - kind) % 4);
        load_at = asm_b1(asm_lw(5, 8, 4 * (slot + 4 * to)));
        if (kind >= 1) void'(asm_b1(asm_add(6, 5, 5)));
        if (kind == 2) void'(asm_b1(asm_addi(7, 7, 1)));
        at = (kind == 0) ? asm_b1(asm_beq(5, 5, 0)) : asm_b1(asm_beq(0, 0, 0));
        asm_filler(3);
        asm_align_line(to);
        asm_patch(at, asm_here());
        loads.push_back(load_at);
        branches.push_back(at);
        targets.push_back(asm_here());
        kinds.push_back(kind);
        asm_filler(4);
      end
    end
  end
  asm_end();

  dr2_axi_quiet();
  dr2_start_plain();
  while (!halted && waited < 20000) begin
    if (axi_w_q.size() < 2) begin
      void'(axi_write(DMA_PTCM_FREE + 128 * (stream % 32), 16, 3, AXI_INCR, 100));
      stream++;
    end
    @(posedge clk);
    waited++;
  end
  wait_until_halted(100);
  axi_wait_idle();
  settle();
  compare_state();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_FREE + 4096);
  check(axi_bytes_written > 0, "no DMA beat reached the program TCM");
  $display("dr2_branch_in_buffer: %0d bytes written by DMA", axi_bytes_written);

  /* verilator unroll_disable */
  foreach (branches[i]) begin
    int next_pc;
    int after_load;
    longint load_commit = dr2_commit_after(loads[i], 0);
    longint branch_commit = dr2_commit_after(branches[i], 0);
    longint target_commit = dr2_commit_next(branches[i], next_pc);
    longint second = dr2_commit_next(loads[i], after_load);
    string where = $sformatf("kind %0d branch %04h to %04h", kinds[i], branches[i], targets[i]);
    if (load_commit < 0 || branch_commit < 0 || target_commit < 0) begin
      fail($sformatf("%s: not committed", where));
      continue;
    end
    check(second - load_commit >= 2, $sformatf("%s: no load-use stall behind the load", where));
    check(next_pc == targets[i], $sformatf("%s: went to %04h", where, next_pc));
    check(target_commit - branch_commit - 1 == 2, $sformatf(
          "%s: penalty %0d cycles, expected 2", where, target_commit - branch_commit - 1));
  end
endtask

// SQUASHES AND HOLDS BACK TO BACK
// Nine bundles in a row each read one upset register, so each replays once right after the
// one before. The bundles load from banks 0 to 3, where FIXED DMA writes and reads run
// without a pause, and a loop behind the storm keeps loading there.
task automatic dr2_storm_run(int phase);
  int count = 0;
  int waited = 0;
  int holds = hold_cycles;
  replay_upsets.delete();
  replay_add(LDSP_ARR_SRF, 1, 72'h1 << 4);
  replay_add(LDSP_ARR_SRF, 2, 72'h1 << 33);
  replay_add(LDSP_ARR_SRF, 3, 72'h1 << 17);
  replay_add(LDSP_ARR_VRF, 1 * 8 + 2, 72'h1 << 9);
  replay_add(LDSP_ARR_VRF, 2 * 8 + 5, 72'h1 << 36);
  replay_add(LDSP_ARR_ACC, 1 * 16 + 3, 72'h1 << 41);
  replay_add(LDSP_ARR_SRF, 4, 72'h1 << 0);
  replay_add(LDSP_ARR_SRF, 5, 72'h1 << 22);
  replay_add(LDSP_ARR_SRF, 6, 72'h1 << 38);
  dr2_axi_quiet();
  dr2_to_halt();
  start_core();
  repeat (phase) @(posedge clk);
  while (!halted && waited < 20000) begin
    if (axi_w_q.size() < 2) begin
      axi_burst burst = axi_new(1'b1, DMA_DTCM_FREE + 'h40 + 'h40 * (count % 4), 8, 3, AXI_FIXED);
      /* verilator unroll_disable */
      for (int beat = 0; beat < 8; beat++) begin
        burst.data.push_back({$urandom, $urandom});
        burst.strb.push_back(8'h0c);
      end
      axi_queue_write(burst);
    end
    if (axi_ar_q.size() + axi_r_q.size() < 2)
      void'(axi_read(DMA_DTCM_FREE + 'h400 + 'h48 + 'h40 * (count % 4), 8, 3, AXI_FIXED));
    count++;
    @(posedge clk);
    waited++;
  end
  dr2_end_after_dma();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  check(hold_cycles > holds, $sformatf("phase %0d: E1 never held", phase));
  check(iss_traps == 0, $sformatf("phase %0d: %0d traps", phase, iss_traps));
  check(iss_replays == 9, $sformatf("phase %0d: %0d replays, expected 9", phase, iss_replays));
  check(iss_refetches == 0, $sformatf("phase %0d: %0d refetches", phase, iss_refetches));
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PIPE, 0);
  expect_error_records();
endtask

task automatic test_dr2_bubble_parity();
  int at;
  asm_prologue();
  asm_li(13, DR2_DATA);
  /* verilator unroll_disable */
  for (int r = 1; r <= 6; r++) asm_li(r, $urandom);
  /* verilator unroll_disable */
  for (int v = 1; v <= 6; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  void'(asm_b1(asm_vmul(1, 1, 2)));
  asm_replay_halt();

  // one upset register per bundle
  void'(asm_b2(asm_addi(10, 1, 1), asm_lw(20, 13, 'h40)));
  void'(asm_b2(asm_addi(11, 2, 1), asm_lw(21, 13, 'h44)));
  void'(asm_b2(asm_addi(12, 3, 1), asm_lw(22, 13, 'h48)));
  void'(asm_b2(asm_vadd(8, 1, 5), asm_lw(23, 13, 'h4c)));
  void'(asm_b2(asm_vsub(9, 6, 2), asm_vld(10, 13, 'h40)));
  void'(asm_b2(asm_vmac(1, 5, 6), asm_lw(20, 13, 'h50)));
  void'(asm_b2(asm_add(14, 4, 24), asm_lw(21, 13, 'h54)));
  void'(asm_b2(asm_sw(5, 13, 'h80), asm_addi(15, 15, 1)));
  void'(asm_b2(asm_addi(16, 6, 1), asm_lw(22, 13, 'h58)));

  // loads behind the storm
  at = asm_b1(asm_loopi(0, 16, 0));
  void'(asm_b2(asm_addi(17, 17, 1), asm_lw(20, 13, 'h40)));
  void'(asm_b2(asm_vadd(11, 11, 5), asm_vld(12, 13, 'h44)));
  void'(asm_b2(asm_add(18, 18, 20), asm_sw(17, 13, 'h60)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_vrd(13, 1, 2)));
  asm_filler(4);
  asm_end();
  /* verilator unroll_disable */
  for (int phase = 0; phase < 4; phase++) dr2_storm_run(phase);
endtask

// DMA AGAINST A FULL STORE BUFFER
// Odd-halfword vector stores, each with two partial words, fill the buffer while a vector
// load stream runs beside them. FIXED partial writes go to bank 3 and FIXED reads to
// bank 12, both banks that the streams reach on every pass.
localparam int DR2_STORE_BASE = DR2_DATA + 'h1002;
localparam int DR2_LOAD_BASE = DR2_DATA + 'h2400;
localparam int DR2_PASSES = 40;

function automatic void dr2_starve_queue(int count);
  if (axi_w_q.size() < 2) begin
    axi_burst burst = axi_new(1'b1, DMA_DTCM_FREE + 'h0c + 'h40 * (count % 8), 16, 3, AXI_FIXED);
    /* verilator unroll_disable */
    for (int beat = 0; beat < 16; beat++) begin
      burst.data.push_back({$urandom, $urandom});
      burst.strb.push_back(8'h60);
    end
    axi_queue_write(burst);
  end
  if (axi_ar_q.size() + axi_r_q.size() < 2)
    void'(axi_read(DMA_DTCM_FREE + 'h800 + 'h30 + 'h40 * (count % 8), 16, 3, AXI_FIXED));
endfunction

task automatic test_dr2_dma_starve();
  int at;
  int idle[5];
  int loaded[5];
  int worst = 0;
  int count = 0;
  longint alone;
  longint limit;
  longint start;
  string names[5] = '{"AW", "W", "AR", "R", "B"};
  asm_prologue();
  asm_li(1, DR2_STORE_BASE);
  asm_li(2, DR2_LOAD_BASE);
  /* verilator unroll_disable */
  for (int v = 1; v <= 4; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  at = asm_b1(asm_loopi(0, DR2_PASSES, 0));
  void'(asm_b1(asm_vst_pm(1, 1, 0, 34)));
  void'(asm_b1(asm_vst_pm(2, 1, 0, 34)));
  void'(asm_b1(asm_vld_pm(5, 2, 0, 32)));
  void'(asm_b1(asm_vst_pm(3, 1, 0, 34)));
  void'(asm_b1(asm_vld_pm(6, 2, 0, 32)));
  asm_patch(at, asm_here());
  asm_filler(4);
  asm_end();

  // the program alone
  dr2_axi_quiet();
  dr2_start_plain();
  start = cycle;
  wait_until_halted(20000);
  alone = cycle - start;
  settle();
  compare_state();

  // idle latency of the same bursts, core halted
  dr2_axi_quiet();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  /* verilator unroll_disable */
  for (int n = 0; n < 4; n++) dr2_starve_queue(n);
  axi_wait_idle();
  dma_latency(idle);

  // Every access of the loop may wait for one outranking beat of each channel, and a beat
  // waits at most 16 cycles, so the run may take 2 x 16 cycles more per access.
  limit = alone + 2 * 16 * 5 * DR2_PASSES;
  dr2_axi_quiet();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  start = cycle;
  while (!halted && cycle - start < limit) begin
    dr2_starve_queue(count);
    count++;
    @(posedge clk);
  end
  check(halted, $sformatf("core did not halt within %0d cycles (%0d alone)", limit, alone));
  $display("MEASURE dr2_dma_starve_run %0d cycles, %0d alone", cycle - start, alone);
  axi_wait_idle();
  settle();
  compare_state();
  check(axi_errors == 0, "AXI responses differ from the memory image");
  check(iss_traps == 0, "trap");
  dma_latency(loaded);
  /* verilator unroll_disable */
  foreach (loaded[i]) begin
    $display("dr2_dma_starve %s: idle %0d, loaded %0d", names[i], idle[i], loaded[i]);
    if (loaded[i] - idle[i] > worst) worst = loaded[i] - idle[i];
  end
  $display("MEASURE dr2_dma_starve_max_wait %0d", worst);
  check(worst <= 16, $sformatf("a DMA beat waited %0d cycles, more than 16", worst));
endtask

// DISPATCH
task automatic review2_test(input string name, output bit known);
  known = 1;
  case (name)
    "dr2_squash_side_effects": test_dr2_squash_side_effects();
    "dr2_drain_rate": test_dr2_drain_rate();
    "dr2_dtcm_repair_dma": test_dr2_dtcm_repair_dma();
    "dr2_ptcm_repair_next": test_dr2_ptcm_repair_next();
    "dr2_branch_in_buffer": test_dr2_branch_in_buffer();
    "dr2_bubble_parity": test_dr2_bubble_parity();
    "dr2_dma_starve": test_dr2_dma_starve();
    default: known = 0;
  endcase
endtask
