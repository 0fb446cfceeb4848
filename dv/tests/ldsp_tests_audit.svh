// STRICT COMMIT CHECK
// A test named audit_strict_<name> runs <name> and fails in the cycle of its first
// commit-checker mismatch, so the log shows the failure where it happened.
bit audit_strict = 0;
bit audit_latched = 0;

always @(posedge clk) begin
  if (audit_strict && !audit_latched && iss_check_errors != 0) begin
    audit_latched = 1;
    fail($sformatf("commit checker during the run: %s", iss_check_message));
  end
end

// BANK MEETINGS
// Cycles in which the named requesters ask for one data TCM bank together, and cycles in
// which a replay is detected while a program TCM line bank is held by a read-modify-write.
bit audit_watch = 0;
int audit_drain_dma_scrub = 0;
int audit_drain_scrub = 0;
int audit_dma_scrub = 0;
int audit_drain_dma = 0;
int audit_repair_scrub = 0;
int audit_repair_fix = 0;
int audit_fix_dma = 0;
int audit_program_repair_dma = 0;
int audit_replay_held = 0;
int audit_replay_held_next = 0;
bit audit_replay_last = 0;

always @(posedge clk) begin
  if (rst_n && audit_watch) begin
    logic [15:0] drain;
    logic [15:0] dma;
    logic [15:0] scrub;
    logic [15:0] repair;
    drain = u_core.u_dtcm.ls_drn_next_req ? u_core.u_dtcm.ls_drn_next_bank : 16'h0;
    dma = (u_core.u_dtcm.axi_dt_req && u_core.u_dtcm.axi_dt_we) ? u_core.u_dtcm.dma_mask : 16'h0;
    scrub = u_core.u_dtcm.scr_dt_req ? u_core.u_dtcm.scr_mask : 16'h0;
    repair = u_core.u_dtcm.rp_dt_req ? u_core.u_dtcm.rep_mask : 16'h0;
    if ((drain & dma & scrub) != 0) audit_drain_dma_scrub++;
    if ((drain & scrub) != 0) audit_drain_scrub++;
    if ((dma & scrub) != 0) audit_dma_scrub++;
    if ((drain & dma) != 0) audit_drain_dma++;
    if ((repair & scrub) != 0) audit_repair_scrub++;
    if ((repair & u_core.u_dtcm.sfix_v) != 0) audit_repair_fix++;
    if ((u_core.u_dtcm.sfix_v & dma) != 0) audit_fix_dma++;
    if (u_core.u_ptcm.rep_req && u_core.u_ptcm.axi_pt_req) audit_program_repair_dma++;
    if (u_core.u_ptcm.cm_replay && u_core.u_ptcm.hold != 2'b00) audit_replay_held++;
    if (audit_replay_last && u_core.u_ptcm.hold != 2'b00) audit_replay_held_next++;
    audit_replay_last = u_core.u_ptcm.cm_replay;
  end
end

function automatic void audit_expect_three(string label);
  $display("MEASURE %s %0d (drain and scrub %0d, DMA and scrub %0d, drain and DMA %0d)", label,
           audit_drain_dma_scrub, audit_drain_scrub, audit_dma_scrub, audit_drain_dma);
  check(audit_drain_dma_scrub > 0, $sformatf(
        "no cycle with the scrubber, a DMA write and a drain on one bank (pairs %0d %0d %0d)",
        audit_drain_scrub, audit_dma_scrub, audit_drain_dma));
endfunction

// The scrubber, a partial DMA write and a draining byte store on one word, with the
// meeting counted.
task automatic test_audit_meet_three();
  audit_watch = 1;
  test_scrub_meet_drain_dma();
  audit_watch = 0;
  audit_expect_three("meet_drain_dma_scrub");
endtask

// A loop of byte stores to byte 0 of one word, a stream of FIXED partial DMA writes to bytes
// 2 and 3 of the same word, and the data walk at INTERVAL 0 reaching that word while both
// run. The walk ranks last, so its read waits on the bank while drains and DMA beats meet
// it there. The word ends with the last store's byte, the last beat's bytes and its own byte
// 1, under a clean code.
task automatic test_audit_meet_direct();
  int word = 'h300;
  int at;
  logic [31:0] count;
  max_cycles = 400000;
  prepare_memories(241);
  asm_prologue();
  asm_li(1, 4 * word);
  asm_li(5, 32'h11);
  at = asm_b1(asm_loopi(0, 500, 0));
  void'(asm_b1(asm_sb(5, 1, 0)));
  void'(asm_b1(asm_addi(5, 5, 3)));
  asm_patch(at, asm_here());
  asm_filler(20);
  asm_end();
  dma_setup();
  iss_check_on = 1;
  audit_watch = 1;
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  start_core();
  while (!halted) begin
    if (axi_w_q.size() < 2) begin
      axi_burst burst = axi_new(1'b1, 4 * (word & ~1), 16, 3, AXI_FIXED);
      /* verilator unroll_disable */
      for (int n = 0; n < 16; n++) begin
        burst.data.push_back({$urandom, $urandom});
        burst.strb.push_back((word & 1) ? 8'hc0 : 8'h0c);
      end
      axi_queue_write(burst);
    end
    @(posedge clk);
  end
  axi_wait_idle();
  settle();
  audit_watch = 0;
  scrub_wait_pass(0, 1, 40000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  check(axi_errors == 0, "AXI responses differ from the memory image");
  compare_state();
  read_data_now();
  check(dtcm_seen[word] === dtcm_clean(word),
        $sformatf("word holds %010h, expected %010h", dtcm_seen[word], dtcm_clean(word)));
  read_errcnt(LDSP_ARR_DTCM, count);
  check(count == 0, $sformatf("%0d DTCM events on a clean word", count));
  check(err_irq === 1'b0, "err_irq_o set");
  check(iss_traps == 0, "trap");
  audit_expect_three("meet_direct_drain_dma_scrub");
endtask

// A replay repair and the scrubber on one word, with the meeting counted.
task automatic test_audit_meet_repair();
  audit_watch = 1;
  test_scrub_meet_repair();
  audit_watch = 0;
  $display("MEASURE meet_repair_scrub %0d read, %0d fix", audit_repair_scrub, audit_repair_fix);
  check(audit_repair_scrub + audit_repair_fix > 0,
        "no cycle with a replay repair and the scrubber on one bank");
endtask

// A DMA write to a program word that the scrubber is repairing, with the cycles counted in
// which the DMA beat and the repair ask for the program TCM together. The data side of the
// same test is counted against a pending scrubber fix on the beat's bank, as a figure only.
task automatic test_audit_scrub_dma_overlap();
  audit_watch = 1;
  test_scrub_dma_write();
  audit_watch = 0;
  $display("MEASURE scrub_repair_dma %0d program, %0d data", audit_program_repair_dma,
           audit_fix_dma);
  check(audit_program_repair_dma > 0, "no DMA beat met the repair of a program word");
endtask

// The program TCM sweep, with the detection counted while a partial DMA write holds a bank.
task automatic test_audit_ptcm_hold();
  audit_watch = 1;
  test_replay_ptcm_dma();
  audit_watch = 0;
  $display("MEASURE replay_with_ptcm_hold %0d at the detection, %0d in the cycle after",
           audit_replay_held, audit_replay_held_next);
  check(audit_replay_held > 0, $sformatf(
        "no replay detected while a program TCM bank was held (%0d in the cycle after)",
        audit_replay_held_next));
endtask

// STORE-BUFFER WORDS
// Every bit of the address and mask word and one bit of every data word, each a case of
// its own with its cost. Which entry holds a store at a given cycle is not visible at the
// ports, so the injection is moved a cycle at a time until the drain logs it, and the model
// is told of the event after the run.
task automatic audit_stbuf_case(string name, int entry, int field, logic [38:0] mask);
  bit logged = 0;
  /* verilator unroll_disable */
  for (int delay = 30; delay < 46 && !logged; delay++) begin
    logic [31:0] count;
    bit slverr;
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    replay_resume();
    repeat (delay) @(posedge clk);
    u_apb.write_ok(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_STBUF});
    u_apb.write_ok(LDSP_APB_INJ_INDEX, 32'(entry * 16 + field));
    u_apb.write_ok(LDSP_APB_INJ_MASK0, mask[31:0]);
    u_apb.write_ok(LDSP_APB_INJ_MASK1, {25'h0, mask[38:32]});
    u_apb.write_ok(LDSP_APB_INJ_ARM, 32'h1);
    replay_end();
    u_apb.read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_STBUF, count, slverr);
    logged = count != 0;
    if (logged) iss_stbuf_event(entry, mask);
    expect_error_records();
    check(iss_check_errors == 0, $sformatf("%s delay %0d: %s", name, delay, iss_check_message));
    check(err_irq === 1'b0, $sformatf("%s: err_irq_o set by a corrected entry", name));
    if (logged) begin
      $display("%s logged with the injection %0d cycles after the resume", name, delay);
      replay_cost(name);
    end
  end
  check(logged, $sformatf("%s: entry %0d field %0d never logged", name, entry, field));
endtask

task automatic test_audit_stbuf_words();
  asm_prologue();
  asm_li(1, REPLAY_DATA + 'h2);
  /* verilator unroll_disable */
  for (int v = 0; v < 8; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  asm_replay_halt();
  /* verilator unroll_disable */
  for (int i = 0; i < 40; i++) void'(asm_b1(asm_vst(i % 8, 1, 36 * i)));
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) void'(asm_b1(asm_vld(8 + i, 1, 36 * i)));
  asm_end();
  replay_stbuf_case("", 0, 0, '0, 0);
  /* verilator unroll_disable */
  for (int b = 0; b < 39; b++)
  audit_stbuf_case($sformatf("stbuf_meta_bit%0d", b), b % 8, 9, 39'h1 << b);
  /* verilator unroll_disable */
  for (int field = 0; field < 9; field++)
  audit_stbuf_case($sformatf("stbuf_data_field%0d", field), (field + 3) % 8, field,
                   39'h1 << (4 * field + 1));
endtask

// ACCUMULATOR LANES
// Every lane of a0 under a MAC and every lane of a1 under a read-out, check bits included.
task automatic test_audit_acc_lanes();
  asm_replay_vector();
  replay_baseline();
  /* verilator unroll_disable */
  for (int lane = 0; lane < 16; lane++) begin
    replay_single(LDSP_ARR_ACC, lane, 72'h1 << ((11 * lane + 2) % 47));
    replay_case($sformatf("acc0_mac_lane%0d", lane));
    check(iss_check_errors == 0, $sformatf("a0 lane %0d: %s", lane, iss_check_message));
  end
  /* verilator unroll_disable */
  for (int lane = 0; lane < 16; lane++) begin
    replay_single(LDSP_ARR_ACC, 16 + lane, 72'h1 << ((5 * lane + 7) % 47));
    replay_case($sformatf("acc1_readout_lane%0d", lane));
    check(iss_check_errors == 0, $sformatf("a1 lane %0d: %s", lane, iss_check_message));
  end
endtask

// RANDOM PROGRAMS WITH ONE UPSET IN EVERY ARRAY
// Each array takes three single-bit upsets at random places and cycles of random
// programs, and up to twelve until one is found. A random program seldom holds a store in
// a given entry, so the store buffer takes up to forty, each in an address and mask word,
// which every occupied entry checks. Every run must end as the model does, and at least
// one upset of each array must be found and logged. The voted flops and valid bits that
// follow the arrays in the campaign table log nothing by design, so the tmr_ tests take them.
task automatic test_audit_random_arrays(int seed);
  int found[CAMPAIGN_OLD_ARRAYS];
  campaign_build_table();
  void'($urandom(seed * 7919 + 3));
  /* verilator unroll_disable */
  for (int pick = 0; pick < CAMPAIGN_OLD_ARRAYS; pick++) begin
    bit stbuf = campaign_table[pick].array == LDSP_ARR_STBUF;
    int limit = stbuf ? 40 : 12;
    found[pick] = 0;
    /* verilator unroll_disable */
    for (int draw = 0; draw < 3 || (found[pick] == 0 && draw < limit); draw++) begin
      int run_seed = 20000 + 100 * seed + 10 * pick + draw;
      int word = stbuf ? 10 * $urandom_range(7) + 9 :
          $urandom_range(campaign_table[pick].words - 1);
      int bit_index = $urandom_range(campaign_table[pick].width - 1);
      int share = $urandom_range(999_999);
      logic [3:0] logged = campaign_table[pick].array == LDSP_ARR_FBUF ?
          LDSP_ARR_PTCM : campaign_table[pick].array;
      logic [31:0] count;
      campaign_run(run_seed, 3, pick, word, bit_index, -1, share);
      check(iss_check_errors == 0, $sformatf("%s draw %0d: %s", campaign_table[pick].name, draw,
                                             iss_check_message));
      read_errcnt(logged, count);
      if (count != 0) found[pick]++;
    end
    $display("audit random seed %0d: %s upsets found %0d", seed, campaign_table[pick].name,
             found[pick]);
    check(found[pick] > 0, $sformatf("no upset in %s was found in %0d runs",
                                     campaign_table[pick].name, limit));
  end
endtask

// RESET IN THE PROGRAM WALK AND IN A PROGRAM TCM INJECTION
// The program walk at INTERVAL 7 is cut at each cycle around one correctable word, and a
// program TCM injection at each cycle after its arming. The word must hold its old or its
// new code, and the scrubber and injection registers read 0.
task automatic test_audit_reset_program();
  int word = 'h41;
  logic [71:0] flip = 72'h1 << 45;
  logic [31:0] stat;
  bit slverr;
  max_cycles = 400000;
  asm_prologue();
  asm_end();
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  for (int offset = 0; offset < 40; offset += 3) begin
    logic [71:0] clean = ptcm_clean(word);
    logic [71:0] seen;
    int waited = 0;
    write_pword(word, clean ^ flip);
    apb_write(LDSP_APB_SCRUB_CTRL, 32'h0007_0002);
    do begin
      apb_read(LDSP_APB_SCRUB_STAT, stat, slverr);
      waited++;
    end while (int'(stat[25:16]) < (word >> 2) && waited < 10000);
    repeat (offset) @(posedge clk);
    apb_hold_reset(2);
    #1 rst_n = 1'b1;
    iss_reset(boot_pc);
    seen = read_pword(word);
    check(seen === clean || seen === (clean ^ flip),
          $sformatf("reset %0d cycles into the program walk at word %0d left %018h (clean %018h)",
                    offset, word, seen, clean));
    apb_expect(LDSP_APB_SCRUB_CTRL, 32'h0);
    apb_expect(LDSP_APB_SCRUB_STAT, 32'h0);
    apb_expect(APB_SCRUB_PASS, 32'h0);
    apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PTCM, 32'h0);
    write_pword(word, clean);
  end

  /* verilator unroll_disable */
  for (int offset = 0; offset < 6; offset++) begin
    logic [71:0] clean = ptcm_clean(word);
    logic [71:0] seen;
    reset_core();
    apb_write(LDSP_APB_INJ_ARRAY, {16'h0, flip[71:64], 4'h0, LDSP_ARR_PTCM});
    apb_write(LDSP_APB_INJ_INDEX, 32'(8 * word));
    apb_write(LDSP_APB_INJ_MASK0, flip[31:0]);
    apb_write(LDSP_APB_INJ_MASK1, flip[63:32]);
    fork
      apb_write(LDSP_APB_INJ_ARM, 32'h1);
      begin
        repeat (offset + 1) @(posedge clk);
        apb_hold_reset(2);
        #1 rst_n = 1'b1;
        iss_reset(boot_pc);
      end
    join
    repeat (3) @(posedge clk);
    seen = read_pword(word);
    check(seen === clean || seen === (clean ^ flip),
          $sformatf("reset %0d cycles after arming a program word left %018h (clean %018h)",
                    offset, seen, clean));
    apb_expect(LDSP_APB_INJ_ARM, 32'h0);
    apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PTCM, 32'h0);
    write_pword(word, clean);
  end

  // a run from the first cycle after the last reset ends as the model does
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(5000);
  settle();
  compare_state();
endtask

// DISPATCH
task automatic audit_test(input string name, output bit known);
  known = 1;
  if (name.len() > 13 && name.substr(0, 12) == "audit_strict_") begin
    string inner = name.substr(13, name.len() - 1);
    audit_strict = 1;
    replay_test(inner, known);
    if (!known) scrub_test(inner, known);
    if (!known) inject_test(inner, known);
    if (!known) apb_test(inner, known);
    return;
  end
  replay_worst = -1000;
  replay_worst_case = "";
  case (name)
    "audit_meet_three": test_audit_meet_three();
    "audit_meet_direct": test_audit_meet_direct();
    "audit_meet_repair": test_audit_meet_repair();
    "audit_ptcm_hold": test_audit_ptcm_hold();
    "audit_scrub_dma_overlap": test_audit_scrub_dma_overlap();
    "audit_stbuf_words": test_audit_stbuf_words();
    "audit_acc_lanes": test_audit_acc_lanes();
    "audit_random_arrays_s1": test_audit_random_arrays(1);
    "audit_random_arrays_s2": test_audit_random_arrays(2);
    "audit_reset_program": test_audit_reset_program();
    default: known = 0;
  endcase
  if (known && replay_worst_case != "")
    $display("REPLAY_WORST %s %0d %s", name, replay_worst, replay_worst_case);
endtask
