// OPERAND UPSETS THAT STEER THE FIRST PASS
// Each flipped bit is chosen so that the uncorrected operand would send the bundle's first pass
// somewhere else: the other branch direction, another jump target, an address that faults, a
// poisoned word or a word under DMA, a stray store, or another loop count. The replay must
// leave exactly the model's state, log and counters whatever that first pass did.
localparam int RAWREAD_DATA = 'h5000;  // r13 points here
localparam int RAWREAD_JR = 'h1000;
localparam int RAWREAD_CALLR = 'h1200;
localparam int RAWREAD_DMA = DMA_DTCM_FREE + 'h140;  // raw target of the DMA case

bit rawread_stream_on;
int rawread_bursts;
int rawread_run_cycles;  // cycles with the core running, and write beats taken in them
int rawread_run_beats;

// The trace must show the model's replays, and the core must end halted at the model's PC
// with the model's error interrupt.
task automatic rawread_end_state(string name);
  check(iss_replay_marks == int'(iss_replays), $sformatf(
        "%s: %0d replays in the trace, model %0d", name, iss_replay_marks, iss_replays));
  check(err_irq === iss_errirq && fatal === 1'b0, $sformatf(
        "%s: err_irq_o %b fatal_o %b, model error interrupt %b", name, err_irq, fatal, iss_errirq));
  u_apb.expect_read(LDSP_APB_STATUS, {29'h0, iss_errirq, 2'b01}, 32'h7);
  u_apb.expect_read(LDSP_APB_PC, {17'h0, iss_pc});
endtask

task automatic rawread_case(string name, int replays = 1);
  replay_case(name, replays);
  rawread_end_state(name);
endtask

// BRANCH DECISIONS
// The fall-through path and the target path each add to their own register and store to
// their own word before they meet.
function automatic void asm_rawread_paths(int branch_at, int index);
  int jump_at;
  void'(asm_b2(asm_addi(10, 10, 3 + index), asm_sw(10, 13, 8 * index)));
  jump_at = asm_b1(asm_j(0));
  asm_patch(branch_at, asm_here());
  void'(asm_b2(asm_addi(11, 11, 5 + index), asm_sw(11, 13, 8 * index + 4)));
  asm_patch(jump_at, asm_here());
endfunction

task automatic test_rawread_branch();
  asm_prologue();
  asm_li(13, RAWREAD_DATA);
  asm_li(1, 'h1234);
  asm_li(2, 'h1234);
  asm_li(3, 'h1234);
  asm_li(4, 'h1334);
  asm_li(5, 7);
  asm_li(6, 6);
  asm_li(7, -5);
  asm_li(9, 3);
  asm_li(14, 2);
  asm_li(15, 5);
  asm_li(16, 'h100);
  asm_li(17, 32'h8000_0000);
  asm_li(18, 'h10);
  asm_li(19, 'h20);
  asm_replay_halt();
  asm_rawread_paths(asm_b1(asm_beq(1, 2, 0)), 0);
  asm_rawread_paths(asm_b1(asm_beq(3, 4, 0)), 1);
  asm_rawread_paths(asm_b2(asm_lw(20, 13, 'h80), asm_bne(5, 6, 0)), 2);
  asm_rawread_paths(asm_b3(asm_vadd(1, 1, 2), asm_blt(7, 9, 0), asm_lw(21, 13, 'h84)), 3);
  asm_rawread_paths(asm_b1(asm_bge(14, 15, 0)), 4);
  asm_rawread_paths(asm_b1(asm_bltu(16, 17, 0)), 5);
  asm_rawread_paths(asm_b1(asm_bgeu(18, 19, 0)), 6);
  asm_filler(2);
  asm_end();
  replay_baseline();

  // taken on the stored value, not taken on the raw one
  replay_single(LDSP_ARR_SRF, 1, 72'h1 << 4);
  rawread_case("beq_taken_rs1");
  replay_single(LDSP_ARR_SRF, 6, 72'h1 << 0);
  rawread_case("bne_taken_rs2");
  replay_single(LDSP_ARR_SRF, 7, 72'h1 << 31);
  rawread_case("blt_taken_sign");
  replay_single(LDSP_ARR_SRF, 17, 72'h1 << 31);
  rawread_case("bltu_taken_high_bit");

  // not taken on the stored value, taken on the raw one
  replay_single(LDSP_ARR_SRF, 4, 72'h1 << 8);
  rawread_case("beq_not_taken_rs2");
  replay_single(LDSP_ARR_SRF, 15, 72'h1 << 31);
  rawread_case("bge_not_taken_sign");
  replay_single(LDSP_ARR_SRF, 19, 72'h1 << 5);
  rawread_case("bgeu_not_taken");
endtask

// REGISTER JUMPS
// JR goes to 0x1000, which calls 0x1200 through CALLR. The code at 0x1040 and 0x1240 does
// other work, and memory at 0x3000 and 0x5200 is empty, so a jump there is illegal.
task automatic test_rawread_jump();
  asm_prologue();
  asm_li(13, RAWREAD_DATA);
  asm_li(7, RAWREAD_JR);
  asm_li(9, RAWREAD_CALLR);
  asm_replay_halt();
  void'(asm_b1(asm_jr(7)));
  asm_org(RAWREAD_JR);
  void'(asm_b2(asm_addi(10, 10, 'h11), asm_sw(10, 13, 0)));
  void'(asm_b1(asm_callr(9)));
  asm_org(RAWREAD_JR + 'h40);
  void'(asm_b2(asm_addi(12, 12, 'h33), asm_sw(12, 13, 8)));
  asm_end();
  asm_org(RAWREAD_CALLR);
  void'(asm_b2(asm_addi(11, 11, 'h22), asm_sw(11, 13, 4)));
  asm_filler(2);
  asm_end();
  asm_org(RAWREAD_CALLR + 'h40);
  void'(asm_b2(asm_addi(12, 12, 'h44), asm_sw(12, 13, 12)));
  asm_end();
  replay_baseline();
  replay_single(LDSP_ARR_SRF, 7, 72'h1 << 6);
  rawread_case("jr_to_other_code");
  replay_single(LDSP_ARR_SRF, 7, 72'h1 << 2);
  rawread_case("jr_into_bundle");
  replay_single(LDSP_ARR_SRF, 7, 72'h1 << 13);
  rawread_case("jr_to_empty_memory");
  replay_single(LDSP_ARR_SRF, 9, 72'h1 << 6);
  rawread_case("callr_to_other_code");
  replay_single(LDSP_ARR_SRF, 9, 72'h1 << 9);
  rawread_case("callr_to_jr_target");
  replay_single(LDSP_ARR_SRF, 9, 72'h1 << 14);
  rawread_case("callr_to_empty_memory");
endtask

// LOAD ADDRESSES
// The raw base or index faults, or reaches a word that holds two flipped bits and that the
// program never reads.
task automatic test_rawread_load();
  asm_prologue();
  asm_li(1, 'h5100);
  asm_li(2, 'h5200);
  asm_li(3, 'h7ff0);
  asm_li(4, 'h5300);
  asm_li(5, 'h5400);
  asm_li(6, 'h40);
  asm_li(14, 'h5500);
  asm_li(15, 'h5600);
  asm_replay_halt();
  void'(asm_b1(asm_lw(20, 1, 'h10)));
  void'(asm_b1(asm_lw(21, 2, 0)));
  void'(asm_b1(asm_vld(1, 3, 0)));
  void'(asm_b1(asm_lh(22, 4, 2)));
  void'(asm_b1(asm_lw_x(23, 5, 6)));
  void'(asm_b2(asm_addi(10, 20, 1), asm_vld(2, 14, 0)));
  void'(asm_b1(asm_lbu(12, 15, 3)));
  void'(asm_b1(asm_add(11, 12, 21)));
  asm_filler(2);
  asm_end();
  replay_baseline();

  // address exception on the raw value
  replay_single(LDSP_ARR_SRF, 1, 72'h1 << 16);
  rawread_case("word_base_above_range");
  replay_single(LDSP_ARR_SRF, 2, 72'h1 << 1);
  rawread_case("word_base_misaligned");
  replay_single(LDSP_ARR_SRF, 3, 72'h1 << 15);
  rawread_case("vector_base_past_end");
  replay_single(LDSP_ARR_SRF, 4, 72'h1 << 31);
  rawread_case("half_base_negative");
  replay_single(LDSP_ARR_SRF, 6, 72'h1 << 0);
  rawread_case("word_index_misaligned");

  // uncorrectable word at the raw address
  replay_single(LDSP_ARR_SRF, 14, 72'h1 << 12);
  replay_add(LDSP_ARR_DTCM, 'h4510, 72'h3 << 6);
  rawread_case("vector_base_to_uncorrectable");
  replay_single(LDSP_ARR_SRF, 15, 72'h1 << 11);
  replay_add(LDSP_ARR_DTCM, 'h5e00, 72'h3 << 20);
  rawread_case("byte_base_to_uncorrectable");
endtask

// LOAD UNDER A DMA STREAM
// FIXED bursts of partial writes keep read-modify-writes going on the two raw target words
// from before the resume until the halt. The stored bases point at the same banks below the
// DMA area.
task automatic rawread_stream();
  int count = 0;
  rawread_run_cycles = 0;
  rawread_run_beats  = 0;
  while (rawread_stream_on) begin
    @(negedge clk);
    if (!halted) begin
      rawread_run_cycles++;
      if (s_axi_wvalid && s_axi_wready) rawread_run_beats++;
    end
    if (axi_w_q.size() < 2) begin
      axi_burst burst = axi_new(1'b1, RAWREAD_DMA + 'h40 * (count % 2), 8, 3, AXI_FIXED);
      /* verilator unroll_disable */
      for (int beat = 0; beat < 8; beat++) begin
        burst.data.push_back({$urandom, $urandom});
        burst.strb.push_back(8'h66);
      end
      axi_queue_write(burst);
      count++;
    end
    @(posedge clk);
    #1;
  end
  rawread_bursts = count;
endtask

task automatic rawread_dma_case(string name, int replays);
  dr2_axi_quiet();
  dr2_to_halt();
  rawread_stream_on = 1;
  fork
    rawread_stream();
    begin
      repeat (30) @(posedge clk);
      start_core();
      wait_until_halted(4000);
      rawread_stream_on = 0;
    end
  join
  axi_wait_idle();
  replay_end();
  check(axi_errors == 0, $sformatf("%s: AXI responses differ from the memory image", name));
  $display("rawread %s: %0d bursts, %0d write beats in %0d running cycles", name, rawread_bursts,
           rawread_run_beats, rawread_run_cycles);
  check(rawread_run_beats * 8 >= rawread_run_cycles, $sformatf(
        "%s: %0d write beats in %0d running cycles", name, rawread_run_beats, rawread_run_cycles));
  check(int'(iss_replays) == replays, $sformatf(
        "%s: model replays %0d, expected %0d", name, iss_replays, replays));
  check(iss_traps == 0, $sformatf("%s: %0d traps", name, iss_traps));
  expect_error_records();
  rawread_end_state(name);
  replay_upsets.delete();
endtask

task automatic test_rawread_load_dma();
  asm_prologue();
  asm_li(16, RAWREAD_DMA & 'h7fff);
  asm_li(17, (RAWREAD_DMA + 'h40) & 'h7fff);
  asm_replay_halt();
  asm_filler(6);
  void'(asm_b1(asm_lw(20, 16, 0)));
  void'(asm_b1(asm_add(21, 20, 20)));
  asm_filler(3);
  void'(asm_b1(asm_vld(3, 17, 0)));
  void'(asm_b1(asm_vadd(4, 3, 3)));
  asm_filler(3);
  asm_end();
  replay_upsets.delete();
  rawread_dma_case("dma_stream_no_upset", 0);
  replay_single(LDSP_ARR_SRF, 16, 72'h1 << 15);
  rawread_dma_case("word_base_into_dma_stream", 1);
  replay_single(LDSP_ARR_SRF, 17, 72'h1 << 15);
  rawread_dma_case("vector_base_into_dma_stream", 1);
endtask

// STORES
// Every raw target that is a legal address is read back later in the program, and the end
// state compares the whole data TCM with the model.
task automatic test_rawread_store();
  asm_prologue();
  asm_li(1, 'h5800);
  asm_li(2, 'h5a00);
  asm_li(3, 'h5b00);
  asm_li(4, 'h5c00);
  asm_li(5, 'h5d00);
  asm_li(6, 'h5d80);
  asm_li(7, 'h5f00);
  asm_li(9, 8);
  asm_li(16, 32'hdead_beef);
  asm_li(17, 'h5a);
  asm_li(18, 'h7654);
  void'(asm_b1(asm_vld(1, 8, 'h40)));
  asm_replay_halt();
  void'(asm_b1(asm_sw(16, 1, 'h20)));
  void'(asm_b1(asm_sb(17, 1, 'h31)));
  void'(asm_b1(asm_sh(18, 2, 'h40)));
  void'(asm_b1(asm_sw(16, 3, 0)));
  void'(asm_b1(asm_vst(1, 4, 0)));
  void'(asm_b1(asm_sb(17, 5, 1)));
  void'(asm_b1(asm_sw_pm(16, 6, 0, 4)));
  void'(asm_b1(asm_sw_x(16, 7, 9)));

  // read back
  void'(asm_b1(asm_lw(20, 1, 'h120)));
  void'(asm_b1(asm_lw(21, 4, 'h200)));
  void'(asm_b1(asm_vld(5, 4, 'h200)));
  void'(asm_b1(asm_lw(22, 5, 0)));
  void'(asm_b1(asm_lw(23, 7, 0)));
  void'(asm_b1(asm_lw(12, 2, 'h40)));
  void'(asm_b1(asm_lw(14, 1, 'h30)));
  void'(asm_b1(asm_lw(15, 6, 0)));
  asm_filler(2);
  asm_end();
  replay_baseline();

  // data
  replay_single(LDSP_ARR_SRF, 16, 72'h1 << 0);
  rawread_case("word_store_data");
  replay_single(LDSP_ARR_SRF, 17, 72'h1 << 3);
  rawread_case("byte_store_data");
  replay_single(LDSP_ARR_SRF, 18, 72'h1 << 15);
  rawread_case("half_store_data");

  // address
  replay_single(LDSP_ARR_SRF, 1, 72'h1 << 8);
  rawread_case("word_store_to_read_word");
  replay_single(LDSP_ARR_SRF, 2, 72'h1 << 0);
  rawread_case("half_store_misaligned");
  replay_single(LDSP_ARR_SRF, 3, 72'h1 << 24);
  rawread_case("word_store_above_range");
  replay_single(LDSP_ARR_SRF, 4, 72'h1 << 9);
  rawread_case("vector_store_to_read_words");
  replay_single(LDSP_ARR_SRF, 5, 72'h1 << 4);
  replay_add(LDSP_ARR_DTCM, 'h5d10, 72'h3 << 9);
  rawread_case("byte_store_check_read_uncorrectable");
  replay_single(LDSP_ARR_SRF, 6, 72'h1 << 7);
  rawread_case("post_modify_store_pointer");
  replay_single(LDSP_ARR_SRF, 9, 72'h1 << 3);
  rawread_case("indexed_store_index");
endtask

// LOOP COUNTS
// Each loop body stores through its own post-modified pointer, so the number of passes shows
// in memory as well as in the counting register.
task automatic test_rawread_loop();
  int at;
  int outer;
  asm_prologue();
  asm_li(1, 4);
  asm_li(2, 5);
  asm_li(3, 3);
  asm_li(4, 0);
  asm_li(20, RAWREAD_DATA);
  asm_li(21, RAWREAD_DATA + 'h100);
  asm_li(22, RAWREAD_DATA + 'h200);
  asm_li(23, RAWREAD_DATA + 'h300);
  asm_replay_halt();
  at = asm_b1(asm_loop(0, 1, 0));
  void'(asm_b2(asm_addi(10, 10, 1), asm_sw_pm(10, 20, 0, 4)));
  asm_patch(at, asm_here());
  at = asm_b1(asm_loop(0, 2, 0));
  void'(asm_b1(asm_addi(11, 11, 3)));
  void'(asm_b2(asm_add(12, 12, 11), asm_sw_pm(12, 21, 0, 4)));
  asm_patch(at, asm_here());
  outer = asm_b1(asm_loop(1, 3, 0));
  at = asm_b1(asm_loopi(0, 2, 0));
  void'(asm_b2(asm_addi(14, 14, 1), asm_sw_pm(14, 22, 0, 4)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_addi(15, 15, 1)));
  asm_patch(outer, asm_here());
  at = asm_b1(asm_loop(0, 4, 0));
  void'(asm_b2(asm_addi(16, 16, 1), asm_sw_pm(16, 23, 0, 4)));
  asm_patch(at, asm_here());
  asm_filler(2);
  asm_end();
  replay_baseline();
  replay_single(LDSP_ARR_SRF, 1, 72'h1 << 2);
  rawread_case("count_four_raw_zero");
  replay_single(LDSP_ARR_SRF, 2, 72'h1 << 2);
  rawread_case("count_five_raw_one");
  replay_single(LDSP_ARR_SRF, 3, 72'h1 << 1);
  rawread_case("outer_count_three_raw_one");
  replay_single(LDSP_ARR_SRF, 4, 72'h1 << 3);
  rawread_case("count_zero_raw_eight");
  check(iss_creg[LDSP_CR_LC0] == 0 && iss_creg[LDSP_CR_LC1] == 0, "loop counts left non-zero");
endtask

// FORWARDED OPERANDS
// The register of each consumer holds a flipped word, and the bundle before it (or two before
// it) writes the register, so the forward replaces the read. Nothing may be logged or
// replayed. The last case reads a flipped register with no producer in flight and must replay.
task automatic test_rawread_forward();
  int at;
  asm_prologue();
  asm_li(13, RAWREAD_DATA);
  asm_li(2, 'h55);
  asm_li(6, 'h1234);
  asm_li(7, 'h31);
  asm_li(12, RAWREAD_JR);
  void'(asm_b1(asm_sw(12, 13, 'h300)));
  /* verilator unroll_disable */
  for (int v = 1; v <= 9; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  void'(asm_b1(asm_vmul(1, 1, 2)));
  asm_replay_halt();

  // scalar results to R consumers, one stall
  void'(asm_b1(asm_movi(1, 'h55)));
  at = asm_b1(asm_beq(1, 2, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_movi(3, RAWREAD_DATA + 'h100)));
  void'(asm_b1(asm_lw(20, 3, 0)));
  void'(asm_b1(asm_movi(17, RAWREAD_DATA + 'h200)));
  void'(asm_b2(asm_addi(18, 17, 1), asm_lw(19, 17, 4)));
  void'(asm_b1(asm_movi(16, 3)));
  at = asm_b1(asm_loop(0, 16, 0));
  void'(asm_b1(asm_addi(11, 11, 1)));
  asm_patch(at, asm_here());

  // MUL and MOVHI sources in E1
  void'(asm_b1(asm_mul(5, 6, 7)));
  void'(asm_b1(asm_add(9, 5, 6)));
  void'(asm_b1(asm_movi(21, 5)));
  void'(asm_b1(asm_movhi(21, 'h1234)));

  // load results to a store and a jump
  void'(asm_b1(asm_lw(15, 13, 'h304)));
  void'(asm_b1(asm_sw(15, 13, 'h308)));
  void'(asm_b1(asm_lw(14, 13, 'h300)));
  void'(asm_b1(asm_jr(14)));
  asm_org(RAWREAD_JR);

  // two bundles apart
  void'(asm_b1(asm_movi(22, RAWREAD_DATA + 'h10)));
  void'(asm_b1(asm_addi(24, 24, 1)));
  void'(asm_b1(asm_lw(23, 22, 0)));

  // vector results, and an accumulator two bundles apart
  void'(asm_b1(asm_vld(10, 13, 'h40)));
  void'(asm_b1(asm_vadd(11, 10, 3)));
  void'(asm_b1(asm_vadd(12, 4, 5)));
  void'(asm_b1(asm_vmul(0, 12, 5)));
  void'(asm_b1(asm_addi(24, 24, 1)));
  void'(asm_b1(asm_vmac(0, 5, 12)));
  void'(asm_b1(asm_vrd(13, 1, 2)));
  void'(asm_b1(asm_vst(13, 13, 'h400)));

  // accumulator results in the next bundle
  void'(asm_b1(asm_vmul(2, 6, 7)));
  void'(asm_b1(asm_vmac(2, 7, 6)));
  void'(asm_b1(asm_vmul(3, 6, 7)));
  void'(asm_b1(asm_vrd(14, 3, 4)));
  asm_filler(2);
  asm_end();
  replay_baseline();

  replay_single(LDSP_ARR_SRF, 1, 72'h1 << 9);
  rawread_case("forward_branch_operand", 0);
  replay_single(LDSP_ARR_SRF, 3, 72'h1 << 16);
  rawread_case("forward_load_base", 0);
  replay_single(LDSP_ARR_SRF, 17, 72'h1 << 3);
  rawread_case("forward_two_readers", 0);
  replay_single(LDSP_ARR_SRF, 16, 72'h1 << 1);
  rawread_case("forward_loop_count", 0);
  replay_single(LDSP_ARR_SRF, 5, 72'h1 << 20);
  rawread_case("forward_mul_result", 0);
  replay_single(LDSP_ARR_SRF, 21, 72'h1 << 2);
  rawread_case("forward_movhi_destination", 0);
  replay_single(LDSP_ARR_SRF, 15, 72'h1 << 30);
  rawread_case("forward_store_data", 0);
  replay_single(LDSP_ARR_SRF, 14, 72'h1 << 13);
  rawread_case("forward_jr_target", 0);
  replay_single(LDSP_ARR_SRF, 22, 72'h1 << 16);
  rawread_case("forward_base_two_apart", 0);
  replay_single(LDSP_ARR_VRF, 10 * 8 + 3, 72'h1 << 7);
  rawread_case("forward_vector_load", 0);
  replay_single(LDSP_ARR_VRF, 12 * 8 + 0, 72'h1 << 15);
  rawread_case("forward_vector_alu", 0);
  replay_single(LDSP_ARR_VRF, 13 * 8 + 7, 72'h1 << 31);
  rawread_case("forward_readout_to_store", 0);
  replay_single(LDSP_ARR_ACC, 2 * 16 + 5, 72'h1 << 12);
  rawread_case("forward_accumulate", 0);
  replay_single(LDSP_ARR_ACC, 3 * 16 + 9, 72'h1 << 39);
  rawread_case("forward_readout", 0);
  replay_single(LDSP_ARR_ACC, 0 * 16 + 0, 72'h1 << 3);
  rawread_case("forward_accumulate_two_apart", 0);
  replay_single(LDSP_ARR_SRF, 6, 72'h1 << 4);
  rawread_case("no_forward_replays");
endtask

// DISPATCH
task automatic rawread_test(input string name, output bit known);
  known = 1;
  replay_worst = -1000;
  replay_worst_case = "";
  case (name)
    "rawread_branch": test_rawread_branch();
    "rawread_jump": test_rawread_jump();
    "rawread_load": test_rawread_load();
    "rawread_load_dma": test_rawread_load_dma();
    "rawread_store": test_rawread_store();
    "rawread_loop": test_rawread_loop();
    "rawread_forward": test_rawread_forward();
    default: known = 0;
  endcase
  if (known && replay_worst_case != "")
    $display("REPLAY_WORST %s %0d %s", name, replay_worst, replay_worst_case);
endtask
