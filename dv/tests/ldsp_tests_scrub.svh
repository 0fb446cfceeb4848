// INJECTION MONITOR
// The model learns of every injection when ij_done fires, one step after the commit checker
// of that edge, because the flip lands after any write of the same cycle.
bit inject_tell_model = 0;
int inject_fired = 0;
logic [3:0] inject_last_array;
logic [15:0] inject_last_index;
logic [71:0] inject_last_mask;
longint inject_last_cycle;

function automatic void inject_notify(logic [3:0] array, logic [15:0] index, logic [71:0] mask);
  int at = int'(index);
  case (array)
    LDSP_ARR_PTCM: if (at < 'h8000) iss_flip_pword(at >> 3, mask);
    LDSP_ARR_SRF: if (at < LDSP_NSREG) iss_flip_sreg(at, mask[38:0]);
    LDSP_ARR_VRF: if (at < LDSP_NVREG * LDSP_GRANULES) iss_flip_vreg(at / 8, at % 8, mask[38:0]);
    LDSP_ARR_ACC: if (at < LDSP_NACC * LDSP_LANES) iss_flip_acc(at / 16, at % 16, mask[46:0]);
    LDSP_ARR_DTCM: iss_flip_dword(at >> 2, mask[38:0]);
    default: ;
  endcase
endfunction

always @(posedge clk) begin
  if (rst_n && u_core.ij_done === 1'b1) begin
    inject_fired++;
    inject_last_array = u_core.ij_array;
    inject_last_index = u_core.ij_index;
    inject_last_mask = u_core.ij_mask;
    inject_last_cycle = cycle;
    #1;
    if (inject_tell_model) inject_notify(inject_last_array, inject_last_index, inject_last_mask);
  end
end

// APB INJECTION
task automatic inject_arm(logic [3:0] array, int index, logic [71:0] mask);
  apb_write(LDSP_APB_INJ_ARRAY, {16'h0, mask[71:64], 4'h0, array});
  apb_write(LDSP_APB_INJ_INDEX, 32'(index));
  apb_write(LDSP_APB_INJ_MASK0, mask[31:0]);
  apb_write(LDSP_APB_INJ_MASK1, mask[63:32]);
  apb_write(LDSP_APB_INJ_ARM, 32'h1);
endtask

task automatic inject_wait_fired(string what, int limit = 200);
  logic [31:0] armed;
  bit slverr;
  int polls = 0;
  do begin
    apb_read(LDSP_APB_INJ_ARM, armed, slverr);
    polls++;
  end while (armed[0] && polls < limit);
  check(!armed[0], $sformatf("%s: INJ_ARM still reads 1", what));
endtask

task automatic inject_now(logic [3:0] array, int index, logic [71:0] mask, string what);
  int previous = inject_fired;
  inject_arm(array, index, mask);
  inject_wait_fired(what);
  check(inject_fired == previous + 1, $sformatf("%s: ij_done fired %0d times", what,
                                              inject_fired - previous));
  if (inject_fired > previous)
    check(inject_last_array == array && inject_last_index == 16'(index) &&
              inject_last_mask == mask,
          $sformatf("%s: ij_done reported array %0d index %0h mask %0h", what, inject_last_array,
                    inject_last_index, inject_last_mask));
endtask

// LOG CHECKS
task automatic read_apb(logic [11:0] addr, output logic [31:0] data);
  bit slverr;
  apb_read(addr, data, slverr);
  check(!slverr, $sformatf("read %03h answered PSLVERR", addr));
endtask

task automatic read_errcnt(logic [3:0] array, output logic [31:0] count);
  read_apb(LDSP_APB_ERRCNT0 + 12'(4 * array), count);
endtask

// ELOG against an event the test predicts itself, OVERFLOW ignored.
task automatic expect_elog(logic [31:0] info, logic [31:0] addr, logic [31:0] pc, string what);
  logic [31:0] seen;
  read_apb(LDSP_APB_ELOG_INFO, seen);
  check((seen & 32'h00ff_37f5) === (info & 32'h00ff_37f5),
        $sformatf("%s: ELOG_INFO %08h, expected %08h", what, seen, info));
  read_apb(LDSP_APB_ELOG_ADDR, seen);
  check(seen === addr, $sformatf("%s: ELOG_ADDR %08h, expected %08h", what, seen, addr));
  read_apb(LDSP_APB_ELOG_PC, seen);
  check(seen === pc, $sformatf("%s: ELOG_PC %08h, expected %08h", what, seen, pc));
endtask

// Trap record, log and counters against the model.
task automatic expect_model_log(string what);
  int previous = test_errors;
  apb_expect(LDSP_APB_TREC_INFO, iss_trec_info);
  apb_expect(LDSP_APB_TREC_ADDR, iss_trec_addr);
  apb_expect(LDSP_APB_TREC_PC, iss_trec_pc);
  apb_expect(LDSP_APB_ELOG_INFO, iss_elog_info);
  apb_expect(LDSP_APB_ELOG_ADDR, iss_elog_addr);
  apb_expect(LDSP_APB_ELOG_PC, iss_elog_pc);
  /* verilator unroll_disable */
  for (int a = 0; a < LDSP_NARRAYS; a++)
  apb_expect(LDSP_APB_ERRCNT0 + 12'(4 * a), iss_errcnt[a]);
  if (test_errors != previous) fail($sformatf("%s: log differs from the model", what));
endtask

// BACKDOOR WORDS
function automatic logic [38:0] dtcm_clean(int word);
  logic [31:0] data = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1],
                       iss_dmem[4*word]};
  return {secded_check(32, {32'h0, data})[6:0], data};
endfunction

function automatic logic [71:0] ptcm_clean(int word);
  logic [63:0] data = {iss_pmem[2*word+1], iss_pmem[2*word]};
  return {secded_check(64, data), data};
endfunction

// FINDING BUNDLES
// Address of the first syllable equal to syl, stop bit ignored, and the start of its bundle.
function automatic int find_syllable(logic [31:0] syl, int from = 0);
  /* verilator unroll_disable */
  for (int w = from >> 2; w < 8192; w++) if (iss_pmem[w][30:0] == syl[30:0]) return 4 * w;
  return -1;
endfunction

function automatic int bundle_of(int addr);
  while (addr > 0 && !iss_pmem[(addr>>2)-1][31]) addr -= 4;
  return addr;
endfunction

task automatic wait_commit_of(int pc, int times, string what, int limit = 100000);
  int seen = 0;
  int index = 0;
  int waited = 0;
  while (seen < times && waited < limit) begin
    @(posedge clk);
    #1;
    while (index < iss_commit_pc.size()) begin
      if (int'(iss_commit_pc[index]) == pc) seen++;
      index++;
    end
    waited++;
  end
  check(seen >= times, $sformatf("%s: bundle at %04h committed %0d times, not %0d", what, pc, seen,
                                 times));
endtask

// KERNELS WITH A CLOSING SWEEP
// The sweep reads every scalar, vector and accumulator once more before the halt, so a flip
// that nothing overwrote is found. r24 goes to SCRATCH first and then holds the base.
localparam int KERNEL_FIR = 0;
localparam int KERNEL_DOT = 1;
localparam int KERNEL_FFT = 2;
localparam int KERNEL_RANDOM = 3;
localparam int SWEEP_AREA = 'hf000;

int sweep_pc;
int kernel_halt_pc;

function automatic void asm_sweep();
  void'(asm_b1(asm_mtc(LDSP_CR_SCRATCH, 24)));
  asm_li(24, SWEEP_AREA);
  /* verilator unroll_disable */
  for (int r = 0; r < 32; r++) if (r != 24) void'(asm_b1(asm_sw(r, 24, 4 * r)));
  /* verilator unroll_disable */
  for (int v = 0; v < 16; v++) void'(asm_b1(asm_vst(v, 24, 128 + 32 * v)));
  /* verilator unroll_disable */
  for (int a = 0; a < 4; a++) begin
    void'(asm_b1(asm_vrd(0, a, 0)));
    void'(asm_b1(asm_vst(0, 24, 640 + 32 * a)));
  end
endfunction

function automatic void kernel_build(int kind, int bundles, int illegal);
  case (kind)
    KERNEL_FIR: begin
      asm_fir();
      kernel_zero(FIR_X - 'h100, 'h100);
      kernel_put("fir_x.hex", FIR_X, 1024);
      kernel_put("fir_h.hex", FIR_H, 64);
    end
    KERNEL_DOT: begin
      asm_dot();
      kernel_put("dot_x.hex", DOT_X, 512);
      kernel_put("dot_y.hex", DOT_Y, 512);
      kernel_put("dot_matrix.hex", DOT_MATRIX, 1024);
      kernel_put("dot_vector.hex", DOT_VECTOR, 64);
      kernel_put("dot_level.hex", DOT_LEVEL, 16);
    end
    KERNEL_FFT: begin
      asm_fft();
      kernel_put("fft_x.hex", FFT_X, 128);
      kernel_put("fft_coef1.hex", FFT_COEF1, 512);
      kernel_put("fft_coef2.hex", FFT_COEF2, 512);
      kernel_put("fft_coef3.hex", FFT_COEF3, 512);
      kernel_put("fft_shuffle.hex", FFT_SHUFFLE, 64);
    end
    default: begin
      random_mix = '{sb: 60, ls: 60, vm: 60, va: 60, control: 60, illegal: illegal};
      asm_random_program(bundles);
    end
  endcase
  asm_org(asm_here() - 4);
  sweep_pc = asm_here();
  asm_sweep();
  kernel_halt_pc = asm_here();
  asm_end();
endfunction

// Kernel outputs against NumPy, after compare_state has read the data TCM.
function automatic void kernel_outputs(int kind);
  case (kind)
    KERNEL_FIR: kernel_expect("fir_y.hex", FIR_Y, 1024);
    KERNEL_DOT: begin
      kernel_expect("dot_lanes.hex", DOT_OUT, 16);
      kernel_expect("dot_matvec.hex", DOT_OUT + 64, 16);
      kernel_expect("dot_saturated.hex", DOT_OUT + 96, 16);
    end
    KERNEL_FFT: kernel_expect("fft_y.hex", FFT_X, 128);
    default: ;
  endcase
endfunction

task automatic build_kernel(int kind, int bundles = 400, int illegal = 10);
  do_args = '{kind, bundles, illegal};
  do_service(DO_KERNEL_BUILD);
endtask

task automatic check_outputs(int kind);
  do_args[0] = kind;
  do_service(DO_KERNEL_OUTPUTS);
endtask

task automatic kernel_run_start(int kind, int seed, int bundles = 400, int illegal = 10);
  prepare_memories(seed);
  build_kernel(kind, bundles, illegal);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  inject_tell_model = 1;
  iss_check_on = 1;
  start_core();
endtask

// Ends the run and checks the end state and the log against the model. The kernel outputs
// are compared only when nothing trapped.
task automatic kernel_run_end(int kind, string what, bit model_log = 1);
  wait_until_halted(200000);
  settle();
  check(iss_commits > 0, $sformatf("%s: no bundle reached the commit checker", what));
  compare_state();
  if (iss_traps == 0) check_outputs(kind);
  if (model_log) expect_model_log(what);
  inject_tell_model = 0;
endtask

// INJECTION INTO EACH ARRAY
// Each flop or TCM word is flipped right after the last bundle that reads it for a while has
// committed, so no read in flight races the flip.
task automatic test_inject_srf();
  int at;
  max_cycles = 600000;

  // r2, the FIR output pointer, read once a pass by the store of body bundle 3
  kernel_run_start(KERNEL_FIR, 11);
  at = bundle_of(find_syllable(asm_vst_pm(8, 2, 0, 32)));
  wait_commit_of(at, 3, "FIR store");
  inject_now(LDSP_ARR_SRF, 2, 72'h1 << 17, "r2 one bit");
  kernel_run_end(KERNEL_FIR, "SRF one bit under FIR");
  check(iss_errcnt[LDSP_ARR_SRF] == 1, "model saw no SRF event");
  check(iss_traps == 0, "one-bit SRF flip trapped");

  // r9, the dot-product output base, poisoned during the first loop
  kernel_run_start(KERNEL_DOT, 12);
  at = bundle_of(find_syllable(asm_vmac(0, 1, 2)));
  wait_commit_of(at, 4, "dot loop");
  inject_now(LDSP_ARR_SRF, 9, (72'h1 << 3) | (72'h1 << 30), "r9 two bits");
  kernel_run_end(KERNEL_DOT, "SRF two bits under dot");
  check(iss_traps > 0, "two-bit SRF flip did not trap");

  // r25, the handler address, read only by the prologue and the sweep of a random program
  kernel_run_start(KERNEL_RANDOM, 13);
  repeat (300) @(posedge clk);
  inject_now(LDSP_ARR_SRF, 25, 72'h1 << 35, "r25 check bit");
  kernel_run_end(KERNEL_RANDOM, "SRF check bit under a random program");
endtask

task automatic test_inject_vrf();
  int at;
  max_cycles = 600000;

  // v14 granule 3 holds FIR taps 16 to 23, read by body bundles 32 to 47
  kernel_run_start(KERNEL_FIR, 21);
  at = bundle_of(find_syllable(asm_vm_bc(LDSP_VM_CMACI, 0, 3, 14, 7)));
  wait_commit_of(at, 2, "FIR tap 23");
  inject_now(LDSP_ARR_VRF, 14 * 8 + 3, 72'h1 << 6, "v14 one bit");
  kernel_run_end(KERNEL_FIR, "VRF one bit under FIR");
  check(iss_errcnt[LDSP_ARR_VRF] == 1, "model saw no VRF event");

  // v9 of the dot-product matrix product, last read by row step 31, then only by the sweep
  kernel_run_start(KERNEL_DOT, 22);
  at = bundle_of(find_syllable(asm_vm_bc(LDSP_VM_VMAC, 1, 2, 9, 15)));
  wait_commit_of(at, 1, "matrix step 31");
  inject_now(LDSP_ARR_VRF, 9 * 8 + 5, (72'h1 << 1) | (72'h1 << 33), "v9 two bits");
  kernel_run_end(KERNEL_DOT, "VRF two bits under dot");
  check(iss_traps > 0, "two-bit VRF flip did not trap");
endtask

task automatic test_inject_acc();
  int at;
  max_cycles = 600000;

  // a0 after its read-out, a1 after its read-out, both read again only by the sweep
  kernel_run_start(KERNEL_DOT, 31);
  at = find_syllable(asm_vrd(3, 0, 6));
  wait_commit_of(at, 1, "a0 read-out");
  inject_now(LDSP_ARR_ACC, 0 * 16 + 7, 72'h1 << 39, "a0 lane 7 one bit");
  kernel_run_end(KERNEL_DOT, "ACC one bit under dot");
  check(iss_errcnt[LDSP_ARR_ACC] == 1, "model saw no ACC event");

  kernel_run_start(KERNEL_DOT, 32);
  at = find_syllable(asm_vrd(5, 1, 12));
  wait_commit_of(at, 1, "a1 read-out");
  inject_now(LDSP_ARR_ACC, 1 * 16 + 12, (72'h1 << 4) | (72'h1 << 44), "a1 lane 12 two bits");
  kernel_run_end(KERNEL_DOT, "ACC two bits under dot");
  check(iss_traps > 0, "two-bit ACC flip did not trap");
endtask

task automatic test_inject_dtcm();
  int at;
  max_cycles = 600000;

  // a late FIR sample, read only in the last passes
  kernel_run_start(KERNEL_FIR, 41);
  at = bundle_of(find_syllable(asm_vst_pm(8, 2, 0, 32)));
  wait_commit_of(at, 1, "FIR store");
  inject_now(LDSP_ARR_DTCM, FIR_X + 'h7f0, 72'h1 << 21, "FIR sample one bit");
  kernel_run_end(KERNEL_FIR, "DTCM one bit under FIR");
  check(iss_errcnt[LDSP_ARR_DTCM] == 1, "model saw no DTCM event");

  // a matrix row of the dot product, poisoned during the first loop
  kernel_run_start(KERNEL_DOT, 42);
  at = bundle_of(find_syllable(asm_vmac(0, 1, 2)));
  wait_commit_of(at, 3, "dot loop");
  inject_now(LDSP_ARR_DTCM, DOT_MATRIX + 'h204, (72'h1 << 2) | (72'h1 << 37), "row two bits");
  kernel_run_end(KERNEL_DOT, "DTCM two bits under dot");
  check(iss_traps > 0, "two-bit DTCM flip did not trap");

  // a correctable word read back by DMA while the core runs
  kernel_run_start(KERNEL_FIR, 43);
  inject_now(LDSP_ARR_DTCM, 'hc008, 72'h1 << 38, "DMA word check bit");
  void'(axi_read('hc000, 2, 3, AXI_INCR));
  axi_wait_idle();
  check(axi_errors == 0, "DMA read of the injected word differs from the image");
  kernel_run_end(KERNEL_FIR, "DTCM check bit read by DMA", 0);
  read_data_now();
  check(dtcm_seen['hc008/4] === dtcm_clean('hc008 / 4), "DMA read left the word uncorrected");
endtask

task automatic test_inject_ptcm();
  int at;
  max_cycles = 600000;

  // a word of the sweep, fetched once after the FIR loop
  kernel_run_start(KERNEL_FIR, 51);
  at = bundle_of(find_syllable(asm_vst_pm(8, 2, 0, 32)));
  wait_commit_of(at, 2, "FIR store");
  inject_now(LDSP_ARR_PTCM, (sweep_pc + 16) & ~7, 72'h1 << 40, "sweep word one bit");
  kernel_run_end(KERNEL_FIR, "PTCM one bit under FIR");
  check(iss_errcnt[LDSP_ARR_PTCM] == 1, "model saw no PTCM event");
  check(read_pword((sweep_pc + 16) / 8) === ptcm_clean((sweep_pc + 16) / 8),
        "fetched PTCM word not repaired");

  // a check bit of the same word, with MASK2, and two bits in a later dot-product word
  kernel_run_start(KERNEL_DOT, 52);
  at = bundle_of(find_syllable(asm_vmac(0, 1, 2)));
  wait_commit_of(at, 2, "dot loop");
  inject_now(LDSP_ARR_PTCM, (kernel_halt_pc - 8) & ~7, 72'h1 << 69, "sweep word MASK2");
  inject_now(LDSP_ARR_PTCM, sweep_pc & ~7, (72'h1 << 12) | (72'h1 << 50), "sweep word two bits");
  kernel_run_end(KERNEL_DOT, "PTCM under dot");
  check(iss_traps > 0, "two-bit PTCM flip did not trap");
endtask

// FETCH BUFFER, STORE BUFFER, PIPELINE AND CONTROL WORDS
// The model knows none of these, so the log is predicted here. A fetch-buffer word that is
// never decoded or a store-buffer entry that is empty takes the flip without effect, so the
// tests flip every entry and require at least one event.
task automatic test_inject_fbuf();
  logic [31:0] count;
  logic [31:0] info;
  max_cycles = 600000;
  kernel_run_start(KERNEL_FIR, 61);
  repeat (400) @(posedge clk);
  /* verilator unroll_disable */
  for (int entry = 0; entry < 8; entry++) begin
    inject_now(LDSP_ARR_FBUF, entry, 72'h1 << (3 + 9 * entry), $sformatf("fetch word %0d", entry));
    repeat (37) @(posedge clk);
  end
  kernel_run_end(KERNEL_FIR, "FBUF one bit under FIR", 0);
  check(iss_traps == 0, "a one-bit fetch-buffer flip trapped");
  read_errcnt(LDSP_ARR_PTCM, count);
  $display("fetch-buffer flips: %0d of 8 decoded", count);
  check(count >= 1 && count <= 8, $sformatf("%0d PTCM events for 8 fetch-buffer flips", count));
  read_apb(LDSP_APB_ELOG_INFO, info);
  check(info[7:4] == LDSP_ARR_PTCM && info[10:8] == LDSP_SRC_FETCH && !info[2],
        $sformatf("fetch-buffer flip logged as %08h", info));
  read_errcnt(LDSP_ARR_FBUF, count);
  check(count == 0, "an event logged under FBUF");
  apb_expect(LDSP_APB_TREC_INFO, 32'h0);

  // two bits trap, and with r26 at zero the handler returns to the bundle, which runs clean
  prepare_memories(62);
  build_kernel(KERNEL_FIR);
  asm_word(find_syllable(asm_movi(26, 4)), asm_movi(26, 0) | 32'h8000_0000);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  start_core();
  repeat (600) @(posedge clk);
  /* verilator unroll_disable */
  for (int entry = 0; entry < 8; entry++) begin
    inject_now(LDSP_ARR_FBUF, entry, 72'h3 << (5 * entry), $sformatf("fetch word %0d", entry));
    repeat (41) @(posedge clk);
  end
  wait_until_halted(100000);
  settle();
  read_data_now();
  check_outputs(KERNEL_FIR);
  read_apb(LDSP_APB_TREC_INFO, info);
  check(info[0] && info[2] && info[7:4] == LDSP_ARR_PTCM && info[10:8] == LDSP_SRC_FETCH,
        $sformatf("two-bit fetch-buffer flip left TREC_INFO %08h", info));
  check(u_core.u_srf.srf_mem_q[29][31:0] >= 1, "the handler never ran");
  check(!fatal, "fetch-buffer flip ended in a fatal halt");
endtask

// Back-to-back odd-halfword vector stores keep the buffer full.
function automatic void asm_store_stream(int count);
  int at;
  asm_prologue();
  asm_li(2, 'h6002);
  void'(asm_b1(asm_vld(1, 8, 0)));
  at = asm_b1(asm_loopi(0, count, 0));
  void'(asm_b2(asm_vst_pm(1, 2, 0, 34), asm_vadd(1, 1, 1)));
  asm_patch(at, asm_here());
  asm_filler(4);
  asm_end();
endfunction

task automatic stbuf_run(bit two_bits, int seed);
  logic [31:0] count;
  logic [31:0] info;
  logic [31:0] addr;
  int poisoned = 0;
  prepare_memories(seed);
  asm_store_stream(150);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  repeat (60) @(posedge clk);
  /* verilator unroll_disable */
  for (int entry = 0; entry < 8; entry++) begin
    logic [71:0] mask = two_bits ? (72'h3 << 32) : (72'h1 << (4 * entry + 1));
    inject_now(LDSP_ARR_STBUF, entry * 16 + entry, mask, $sformatf("entry %0d", entry));
    repeat (13) @(posedge clk);
  end
  wait_until_halted(20000);
  settle();
  compare_state();
  check(iss_traps == 0, "a store-buffer flip trapped");
  read_errcnt(LDSP_ARR_STBUF, count);
  $display("store-buffer flips: %0d of 8 drained", count);
  check(count >= 1 && count <= 8, $sformatf("%0d STBUF events for 8 flips", count));
  read_apb(LDSP_APB_ELOG_INFO, info);
  read_apb(LDSP_APB_ELOG_ADDR, addr);
  check(info[7:4] == LDSP_ARR_STBUF && info[10:8] == LDSP_SRC_DRAIN && info[2] == two_bits,
        $sformatf("store-buffer flip logged as %08h", info));
  check(addr < 8, $sformatf("store-buffer ELOG_ADDR %0h is not an entry index", addr));
  apb_expect(LDSP_APB_STATUS, {29'h0, two_bits, 2'b01}, 32'h7);

  // two flipped check bits leave the data intact and the word poisoned
  read_data_now();
  /* verilator unroll_disable */
  for (int word = 'h6000 / 4; word < 'h8000 / 4; word++) begin
    logic [38:0] clean = dtcm_clean(word);
    if (dtcm_seen[word] === clean) continue;
    if (two_bits && dtcm_seen[word] === (clean ^ {7'h64, 32'h0})) poisoned++;
    else fail($sformatf("store area word %04h holds %010h, clean %010h", 4 * word,
                        dtcm_seen[word], clean));
  end
  if (two_bits)
    check(poisoned == int'(count), $sformatf("%0d poisoned words for %0d STBUF events", poisoned,
                                             count));
endtask

task automatic test_inject_stbuf();
  max_cycles = 400000;
  stbuf_run(0, 71);
  stbuf_run(1, 72);
endtask

// Every parity register, one flip each, half of them with two mask bits, in a loop of
// four-slot bundles so that every stage of every unit holds a bundle in every cycle.
task automatic test_inject_pipe();
  int index[$];
  int at;
  logic [31:0] count;
  max_cycles = 600000;
  /* verilator unroll_disable */
  for (int stage = 0; stage <= 4; stage++) index.push_back(stage);
  /* verilator unroll_disable */
  for (int unit = 1; unit <= 4; unit++)
  for (int stage = 1; stage <= 4; stage++) index.push_back(unit * 8 + stage);
  prepare_memories(81);
  asm_prologue();
  asm_li(4, 1500);
  at = asm_b1(asm_loop(0, 4, 0));
  void'(asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 4), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)));
  void'(asm_b4(asm_add(12, 12, 10), asm_vld(5, 8, 34), asm_vmac(1, 5, 2), asm_vxor(6, 3, 5)));
  asm_patch(at, asm_here());
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  repeat (100) @(posedge clk);
  /* verilator unroll_disable */
  foreach (index[i]) begin
    inject_now(LDSP_ARR_PIPE, index[i], (i % 2) ? 72'h3 << i : 72'h1 << i,
               $sformatf("parity %0d", index[i]));
    repeat (20) @(posedge clk);
    check(!halted, $sformatf("program ended before parity injection %0d", i));
  end
  wait_until_halted(20000);
  settle();
  compare_state();
  check(iss_refetches == index.size(), $sformatf("%0d refetches for %0d parity flips",
                                                 iss_refetches, index.size()));
  read_errcnt(LDSP_ARR_PIPE, count);
  check(count == index.size(), $sformatf("ERRCNT PIPE %0d for %0d flips", count, index.size()));
  begin
    logic [31:0] info;
    read_apb(LDSP_APB_ELOG_INFO, info);
    check(info[0] && !info[2] && info[7:4] == LDSP_ARR_PIPE && info[10:8] == LDSP_SRC_CHECK,
          $sformatf("parity flip logged as %08h", info));
    apb_expect(LDSP_APB_ELOG_ADDR, 0);
    apb_expect(LDSP_APB_TREC_INFO, 0);
  end
endtask

task automatic test_inject_ctrl();
  int words[5] = '{LDSP_CR_LC0, 18, LDSP_CR_TVEC, 17, LDSP_CR_STATUS};
  logic [31:0] count;
  max_cycles = 600000;
  kernel_run_start(KERNEL_FIR, 91);
  repeat (300) @(posedge clk);
  /* verilator unroll_disable */
  foreach (words[i]) begin
    logic [71:0] mask = 72'h1 << (7 * i + 2);
    inject_now(LDSP_ARR_CTRL, words[i], mask, $sformatf("control word %0d", words[i]));
    repeat (150) @(posedge clk);
  end
  kernel_run_end(KERNEL_FIR, "CTRL one bit under FIR", 0);
  read_errcnt(LDSP_ARR_CTRL, count);
  check(count == 5, $sformatf("ERRCNT CTRL %0d for 5 one-bit flips", count));
  expect_elog(log_info(0, LDSP_ARR_CTRL, LDSP_SRC_CHECK, 0, flip_syndrome(32, 72'h1 << 30)), 0,
              0, "last control word");
  apb_expect(LDSP_APB_TREC_INFO, 32'h0);
  check(err_irq === 1'b0, "a corrected control word set err_irq_o");

  // SCRATCH under a random program, which reads it with MFC
  kernel_run_start(KERNEL_RANDOM, 92);
  repeat (200) @(posedge clk);
  inject_now(LDSP_ARR_CTRL, 17, 72'h1 << 20, "SCRATCH");
  kernel_run_end(KERNEL_RANDOM, "CTRL under a random program", 0);
  read_errcnt(LDSP_ARR_CTRL, count);
  check(count == 1, $sformatf("ERRCNT CTRL %0d for a SCRATCH flip", count));

  // two bits in LC0 end in the fatal halt
  kernel_run_start(KERNEL_FIR, 93);
  repeat (300) @(posedge clk);
  iss_check_on = 0;
  inject_now(LDSP_ARR_CTRL, LDSP_CR_LC0, 72'h3 << 8, "LC0 two bits");
  wait_until_halted(200);
  repeat (5) @(posedge clk);
  check(fatal === 1'b1 && err_irq === 1'b1, "two-bit LC0 flip did not end in a fatal halt");
  apb_expect(LDSP_APB_STATUS, 32'h7, 32'h7);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_CTRL, 1);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_NONE, 1);
endtask

// ARMING, DISARMING AND TARGETS OUTSIDE THE ARRAYS
task automatic test_inject_arm();
  logic [3:0] arrays[12] = '{
      LDSP_ARR_NONE, LDSP_ARR_SRF, LDSP_ARR_VRF, LDSP_ARR_ACC, LDSP_ARR_FBUF, LDSP_ARR_PIPE,
      LDSP_ARR_PIPE, LDSP_ARR_PIPE, LDSP_ARR_STBUF, LDSP_ARR_STBUF, LDSP_ARR_CTRL, LDSP_ARR_PTCM
  };
  int outside[12] = '{5, 32, 128, 64, 8, 5, 1 * 8 + 0, 5 * 8 + 1, 8 * 16, 10, 19, 'h8000};
  max_cycles = 400000;
  prepare_memories(101);
  build_kernel(KERNEL_DOT);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  inject_tell_model = 1;

  // a PIPE injection waits while halted and is disarmed
  inject_arm(LDSP_ARR_PIPE, 2, 72'h1);
  repeat (20) @(posedge clk);
  apb_expect(LDSP_APB_INJ_ARM, 32'h1);
  apb_write(LDSP_APB_INJ_ARM, 32'h0);
  apb_expect(LDSP_APB_INJ_ARM, 32'h0);
  apb_expect(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_PIPE});

  // outside every array: fires at once and changes nothing
  /* verilator unroll_disable */
  foreach (arrays[i]) begin
    int previous = inject_fired;
    inject_arm(arrays[i], outside[i], 72'h1 << 3);
    inject_wait_fired($sformatf("array %0d index %0h", arrays[i], outside[i]), 3);
    check(inject_fired <= previous + 1, "one injection fired twice");
  end

  // a rewrite while armed retargets the injection: PIPE first, then r17, which only the
  // sweep reads, before it fires. Index 17 is also a PIPE stage, so it waits until then.
  inject_arm(LDSP_ARR_PIPE, 3, 72'h1);
  apb_write(LDSP_APB_INJ_INDEX, 17);
  apb_write(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_SRF});
  inject_wait_fired("retargeted injection", 3);
  check(inject_last_array == LDSP_ARR_SRF && inject_last_index == 17,
        $sformatf("the retargeted injection hit array %0d index %0d, not r17", inject_last_array,
                  inject_last_index));

  iss_check_on = 1;
  start_core();
  kernel_run_end(KERNEL_DOT, "after disarm and out-of-range injections");
  check(iss_refetches == 0, "a disarmed PIPE injection fired");
  check(iss_errcnt[LDSP_ARR_SRF] == 1, "r17 flip not seen by the model");
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PIPE, 0);
endtask

// SCRUBBER
localparam logic [31:0] SCRUB_DEN = 32'h1;
localparam logic [31:0] SCRUB_PEN = 32'h2;

task automatic scrub_wait_pass(bit program_walk, int passes, int limit);
  logic [31:0] count;
  int waited = 0;
  do begin
    repeat (100) @(posedge clk);
    waited += 100;
    read_apb(APB_SCRUB_PASS, count);
  end while ((program_walk ? count[31:16] : count[15:0]) < 16'(passes) && waited < limit);
  check((program_walk ? count[31:16] : count[15:0]) >= 16'(passes),
        $sformatf("%s walk did not finish %0d passes in %0d cycles", program_walk ? "program" :
                  "data", passes, limit));
endtask

task automatic scrub_prepare(int seed);
  prepare_memories(seed);
  asm_prologue();
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
endtask

// Correctable words at both ends and inside, one uncorrectable and one poisoned word.
task automatic test_scrub_dtcm();
  int fixed[5] = '{0, 1, 'h1234, 'h2ff1, 16383};
  logic [38:0] masks[5] = '{39'h1, 39'h1 << 38, 39'h1 << 20, 39'h1 << 31, 39'h1 << 32};
  int bad[2] = '{'h800, 'h3001};
  logic [31:0] stat;
  logic [31:0] start;
  logic [31:0] first;
  logic [31:0] later;
  max_cycles = 400000;
  scrub_prepare(111);
  /* verilator unroll_disable */
  foreach (fixed[i]) begin
    flip_dtcm(fixed[i], masks[i]);
    iss_flip_dword(fixed[i], masks[i]);
  end
  flip_dtcm(bad[0], 39'h3 << 10);
  iss_flip_dword(bad[0], 39'h3 << 10);
  flip_dtcm(bad[1], {7'h64, 32'h0});
  iss_flip_dword(bad[1], {7'h64, 32'h0});

  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  scrub_wait_pass(0, 1, 40000);
  read_apb(LDSP_APB_SCRUB_STAT, stat);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  check(stat[28] && stat[30] && !stat[29] && !stat[31],
        $sformatf("SCRUB_STAT %08h after a data pass with fixes and poison", stat));
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'd7);
  check(err_irq === 1'b1, "uncorrectable word found by the scrubber did not set err_irq_o");
  apb_expect(LDSP_APB_STATUS, 32'h5, 32'h7);

  // corrected words hold their clean code, the others are untouched
  read_data_now();
  /* verilator unroll_disable */
  foreach (fixed[i]) begin
    check(dtcm_seen[fixed[i]] === dtcm_clean(fixed[i]),
          $sformatf("word %04h not rewritten clean: %010h", 4 * fixed[i], dtcm_seen[fixed[i]]));
    iss_dword_flip[fixed[i]] = '0;
  end
  check(dtcm_seen[bad[0]] === (dtcm_clean(bad[0]) ^ (39'h3 << 10)),
        "double flip changed by the scrubber");
  check(dtcm_seen[bad[1]] === (dtcm_clean(bad[1]) ^ {7'h64, 32'h0}),
        "poisoned word changed by the scrubber");

  // the last finding in walk order is the last word
  expect_elog(log_info(0, LDSP_ARR_DTCM, LDSP_SRC_SCRUB, 0, flip_syndrome(32, {33'h0, masks[4]})),
              4 * 16383, 0, "last word");
  apb_expect(LDSP_APB_ELOG_INFO, 32'h3, 32'h3);
  apb_expect(LDSP_APB_TREC_INFO, 32'h0);

  // a second pass finds only the two bad words, one with UE
  apb_write(LDSP_APB_ELOG_CLR, 32'h7);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  read_apb(LDSP_APB_SCRUB_STAT, stat);
  check(stat[31:28] == 0, $sformatf("a write of SCRUB_CTRL left flags %0h", stat[31:28]));
  scrub_wait_pass(0, 2, 40000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'd9);
  expect_elog(log_info(1, LDSP_ARR_DTCM, LDSP_SRC_SCRUB, 0, 8'h64), 4 * bad[1], 0, "poison");

  // a cleared enable stops the walk, and setting it resumes where it stopped
  apb_write(APB_SCRUB_PASS, 32'h0);
  apb_expect(APB_SCRUB_PASS, 32'h0);
  read_apb(LDSP_APB_SCRUB_STAT, start);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  repeat (500) @(posedge clk);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  read_apb(LDSP_APB_SCRUB_STAT, first);
  repeat (200) @(posedge clk);
  read_apb(LDSP_APB_SCRUB_STAT, later);
  check(first[13:0] == later[13:0], $sformatf("DPOS moved from %0d to %0d while disabled",
                                              first[13:0], later[13:0]));
  check(int'(first[13:0]) - int'(start[13:0]) >= 495 &&
            int'(first[13:0]) - int'(start[13:0]) <= 510,
        $sformatf("DPOS went from %0d to %0d in about 500 cycles at INTERVAL 0", start[13:0],
                  first[13:0]));
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN | 32'h0003_0000);
  repeat (400) @(posedge clk);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  read_apb(LDSP_APB_SCRUB_STAT, later);
  check(int'(later[13:0]) - int'(first[13:0]) >= 95 && int'(later[13:0]) - int'(first[13:0]) <= 105,
        $sformatf("DPOS went from %0d to %0d in 400 cycles at INTERVAL 3", first[13:0],
                  later[13:0]));
  check(later[25:16] == 0, "the data walk moved PPOS");
  compare_state();
endtask

task automatic test_scrub_ptcm();
  int fixed[4] = '{0, 7, 'h2a5, 4095};
  logic [71:0] masks[4] = '{72'h1 << 63, 72'h1 << 64, 72'h1 << 71, 72'h1 << 5};
  int bad[2] = '{'h401, 'h7fe};
  logic [31:0] stat;
  logic [31:0] start;
  max_cycles = 400000;
  scrub_prepare(121);
  foreach (fixed[i]) upset_ptcm(fixed[i], masks[i]);
  upset_ptcm(bad[0], 72'h3 << 40);
  upset_ptcm(bad[1], {8'h5b, 64'h0});

  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_PEN);
  scrub_wait_pass(1, 1, 12000);
  read_apb(LDSP_APB_SCRUB_STAT, stat);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  check(stat[29] && stat[31] && !stat[28] && !stat[30] && stat[13:0] == 0,
        $sformatf("SCRUB_STAT %08h after a program pass", stat));
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PTCM, 32'd6);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'd0);
  check(err_irq === 1'b1, "uncorrectable program word did not set err_irq_o");
  /* verilator unroll_disable */
  foreach (fixed[i]) begin
    check(read_pword(fixed[i]) === ptcm_clean(fixed[i]),
          $sformatf("program word %0d not rewritten clean: %018h", fixed[i], read_pword(fixed[i])));
    iss_pword_flip[fixed[i]] = '0;
  end
  check(read_pword(bad[0]) === (ptcm_clean(bad[0]) ^ (72'h3 << 40)),
        "double flip changed by the program walk");
  check(read_pword(bad[1]) === (ptcm_clean(bad[1]) ^ {8'h5b, 64'h0}),
        "poisoned program word changed by the program walk");
  expect_elog(log_info(0, LDSP_ARR_PTCM, LDSP_SRC_SCRUB, 0, flip_syndrome(64, masks[3])),
              8 * 4095, 0, "last program word");

  // PPOS shows bits 11:2 of the next word index
  apb_write(APB_SCRUB_PASS, 32'h0);
  read_apb(LDSP_APB_SCRUB_STAT, start);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_PEN);
  repeat (2000) @(posedge clk);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  read_apb(LDSP_APB_SCRUB_STAT, stat);
  check(int'(stat[25:16]) - int'(start[25:16]) >= 498 &&
            int'(stat[25:16]) - int'(start[25:16]) <= 503,
        $sformatf("PPOS went from %0d to %0d in about 2000 cycles", start[25:16], stat[25:16]));
  apb_expect(APB_SCRUB_PASS, 32'h0);

  // both walks side by side, while a program runs from the program TCM
  apb_write(APB_SCRUB_PASS, 32'h0);
  apb_write(LDSP_APB_ELOG_CLR, 32'h7);
  kernel_run_start(KERNEL_FIR, 122);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN | SCRUB_PEN);
  wait_until_halted(100000);
  settle();
  scrub_wait_pass(0, 1, 60000);
  scrub_wait_pass(1, 1, 60000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  compare_state();
  check_outputs(KERNEL_FIR);
endtask

// PASS TIME
// SCRUB_PASS is polled back to back, so each figure is good to one APB access.
task automatic scrub_time_pass(bit program_walk, output longint cycles);
  logic [31:0] count;
  logic [15:0] start_count;
  longint start;
  read_apb(APB_SCRUB_PASS, count);
  start_count = program_walk ? count[31:16] : count[15:0];
  start = cycle;
  do read_apb(APB_SCRUB_PASS, count);
  while ((program_walk ? count[31:16] : count[15:0]) == start_count && cycle - start < 2_000_000);
  start = cycle;
  start_count++;
  do read_apb(APB_SCRUB_PASS, count);
  while ((program_walk ? count[31:16] : count[15:0]) == start_count && cycle - start < 2_000_000);
  cycles = cycle - start;
endtask

task automatic test_scrub_pass_time();
  longint data_idle;
  longint program_idle;
  longint data_busy;
  longint program_busy;
  longint program_slow;
  real rate;
  max_cycles = 3_000_000;
  scrub_prepare(131);

  // no traffic
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN | SCRUB_PEN);
  scrub_time_pass(1, program_idle);
  scrub_time_pass(0, data_idle);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_PEN | 32'h0001_0000);
  scrub_time_pass(1, program_slow);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  $display("SCRUB_PASS_CYCLES dtcm %0d idle", data_idle);
  $display("SCRUB_PASS_CYCLES ptcm %0d idle", program_idle);
  $display("SCRUB_PASS_CYCLES ptcm %0d idle INTERVAL 1", program_slow);
  check(data_idle >= 16384 - 4 && data_idle <= 16384 + 4,
        $sformatf("idle data pass took %0d cycles, not 16384", data_idle));
  check(program_idle >= 4096 - 4 && program_idle <= 4096 + 4,
        $sformatf("idle program pass took %0d cycles, not 4096", program_idle));
  check(program_slow >= 8192 - 4 && program_slow <= 8192 + 4,
        $sformatf("program pass at INTERVAL 1 took %0d cycles, not 8192", program_slow));

  // continuous unaligned vector traffic and a DMA stream on both TCMs
  asm_clear();
  asm_vector_traffic(120000);
  dma_setup();
  iss_check_on = 1;
  start_core();
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN | SCRUB_PEN);
  fork
    begin
      scrub_time_pass(1, program_busy);
      scrub_time_pass(0, data_busy);
    end
    begin
      while (!halted && cycle < max_cycles - 10000) begin
        if (axi_idle()) begin
          void'(axi_read(DMA_DTCM_FREE + 'h100 * $urandom_range(63), 16, 3, AXI_INCR));
          void'(axi_write(DMA_DTCM_FREE + 'h4000 + 'h100 * $urandom_range(63) + 2, 16, 3,
                          AXI_INCR, 50));
          void'(axi_write(DMA_PTCM_FREE + 'h40 * $urandom_range(255), 8, 3, AXI_INCR, 50));
        end
        @(posedge clk);
        if (data_busy != 0) break;
      end
    end
  join
  $display("SCRUB_PASS_CYCLES dtcm %0d traffic", data_busy);
  $display("SCRUB_PASS_CYCLES ptcm %0d traffic", program_busy);
  check(!halted, "vector traffic ended before the passes were timed");
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  dma_finish();
  apb_write(LDSP_APB_CTRL, 32'h2);
  end_traffic();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
endtask

// REQUESTS THAT MEET
// The scrubber, a draining sub-word store and a partial DMA write on one word. The walk at
// INTERVAL 0 reaches word w about w cycles after its enable, so stepping the word steps the
// scrubber's arrival against the store's drain and the DMA beat. Each trial flips one bit of
// the word when the bundle ahead of the store commits, after the store's check read and
// before its drain, so whichever request reads first finds it correctable. The store writes byte 0, DMA bytes 2 and 3, and the flip sits
// in byte 1, so every order ends in one value.
function automatic void asm_meet_store(int addr, bit busy_bank = 0);
  asm_prologue();
  asm_li(1, addr);
  asm_li(5, 32'h5a);
  void'(asm_b1(asm_loopi(0, 40, 1)));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b1(asm_sb(5, 1, 0)));
  if (busy_bank) begin
    /* verilator unroll_disable */
    for (int row = 1; row <= 12; row++) void'(asm_b1(asm_lw(6, 1, 64 * row)));
  end
  asm_filler(30);
  asm_end();
endfunction

// With busy_bank set, loads of other rows of the word's bank follow the store. They take
// the bank in E1 at a higher rank than the drain, the DMA beat and the walk, so all three
// wait on it together until the beat's second try or the drain's age wins it.
task automatic meet_trial(int word, int dma_delay, bit with_scrub, string what,
                          bit busy_bank = 0);
  int store_at;
  axi_burst burst;
  logic [31:0] count;
  prepare_memories(1000 + word + 7 * dma_delay);
  asm_meet_store(4 * word, busy_bank);
  store_at = find_syllable(asm_sb(5, 1, 0));
  reset_core();
  load_program();
  load_data();
  clear_trace();
  axi_abort();
  axi_clear_waits();
  axi_gap_pct = 0;
  axi_stall_pct = 0;
  iss_check_on = 1;
  if (with_scrub) apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  start_core();
  wait_commit_of(store_at - 4, 40, what, 5000);
  flip_dtcm(word, 39'h1 << 9);
  repeat (dma_delay) @(posedge clk);
  burst = axi_new(1'b1, 4 * (word & ~1), 1, 3, AXI_INCR);
  burst.data.push_back({$urandom, $urandom});
  burst.strb.push_back((word & 1) ? 8'hc0 : 8'h0c);
  axi_queue_write(burst);
  axi_wait_idle();
  wait_until_halted(5000);
  settle();
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  check(axi_errors == 0, $sformatf("%s: write response differs", what));
  compare_state();
  read_data_now();
  check(dtcm_seen[word] === dtcm_clean(word),
        $sformatf("%s: word holds %010h, expected %010h", what, dtcm_seen[word], dtcm_clean(word)));
  read_errcnt(LDSP_ARR_DTCM, count);
  check(count >= 1 && count <= 3, $sformatf("%s: %0d DTCM events for one flip", what, count));
  apb_expect(LDSP_APB_ELOG_INFO, 32'h1, 32'h5);
  check(err_irq === 1'b0, $sformatf("%s: err_irq_o set", what));
  check(iss_traps == 0, $sformatf("%s: trap", what));
endtask

task automatic test_scrub_meet_drain_dma();
  int base = -1;
  max_cycles = 2_000_000;

  // find when the store commits after the enable, then walk the scrubber across it
  prepare_memories(141);
  asm_meet_store('h4000);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  begin
    longint enabled = cycle;
    int store_at = find_syllable(asm_sb(5, 1, 0));
    start_core();
    wait_commit_of(store_at, 1, "calibration", 5000);
    base = int'(cycle - enabled);
  end
  wait_until_halted(5000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  $display("store commits %0d cycles after the scrubber enable", base);
  /* verilator unroll_disable */
  for (int step = -2; step <= 10; step++)
  for (int dma_delay = 0; dma_delay <= 4; dma_delay += 2)
  meet_trial(base + step, dma_delay, 1, $sformatf("word %0d, DMA after %0d", base + step,
                                                  dma_delay));
  meet_trial(base + 3, 0, 0, "no scrubber");
  /* verilator unroll_disable */
  for (int step = -2; step <= 10; step++)
  for (int dma_delay = 0; dma_delay <= 4; dma_delay += 2)
  meet_trial(base + step, dma_delay, 1, $sformatf("word %0d, DMA after %0d, bank busy",
                                                  base + step, dma_delay), 1);
endtask

// A load of a correctable word replays and its repair meets the scrubber on the same word.
task automatic test_scrub_meet_repair();
  int base;
  int load_at;
  max_cycles = 2_000_000;
  prepare_memories(151);
  asm_prologue();
  asm_li(1, 'h4000);
  void'(asm_b1(asm_loopi(0, 40, 1)));
  void'(asm_b1(asm_addi(10, 10, 1)));
  load_at = asm_b1(asm_lw(12, 1, 0));
  void'(asm_b1(asm_add(13, 12, 12)));
  asm_filler(20);
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  begin
    longint enabled = cycle;
    start_core();
    wait_commit_of(load_at, 1, "calibration", 5000);
    base = int'(cycle - enabled);
  end
  wait_until_halted(5000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);

  // the load address follows the walk, from before the load to after its repair
  /* verilator unroll_disable */
  for (int step = -14; step <= 6; step++) begin
    int word = base + step;
    logic [31:0] count;
    logic [31:0] replays;
    string what = $sformatf("word %0d", word);
    asm_org(0);
    asm_prologue();
    asm_li(1, 4 * word);
    void'(asm_b1(asm_loopi(0, 40, 1)));
    void'(asm_b1(asm_addi(10, 10, 1)));
    load_at = asm_b1(asm_lw(12, 1, 0));
    void'(asm_b1(asm_add(13, 12, 12)));
    asm_filler(20);
    asm_end();
    reset_core();
    load_program();
    load_data();
    flip_dtcm(word, 39'h1 << 14);
    clear_trace();
      iss_check_on = 1;
    apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
    start_core();
    wait_until_halted(5000);
    settle();
    apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
    compare_state();
    read_data_now();
    check(dtcm_seen[word] === dtcm_clean(word),
          $sformatf("%s: word holds %010h, expected %010h", what, dtcm_seen[word],
                    dtcm_clean(word)));
    read_errcnt(LDSP_ARR_DTCM, count);
    read_apb(LDSP_APB_REPLAYS, replays);
    check(count >= 1 && count <= 2, $sformatf("%s: %0d DTCM events", what, count));
    check(replays <= 1 && count >= replays, $sformatf("%s: %0d replays for %0d events", what,
                                                      replays, count));
    check(iss_traps == 0, $sformatf("%s: trap", what));
  end
endtask

// A DMA write to a program word, and to a data word, that the scrubber is fixing (DR-3).
task automatic test_scrub_dma_write();
  max_cycles = 2_000_000;
  /* verilator unroll_disable */
  for (int program_side = 0; program_side < 2; program_side++)
  for (int partial = 0; partial < 2; partial++)
  for (int delay = 0; delay <= 12; delay++) begin
    int word = program_side ? 'h480 : 'h2100;
    logic [31:0] addr = program_side ? LDSP_AXI_PTCM_BASE + 8 * word : 4 * word;
    string what = $sformatf("%s word %0h, %s write, delay %0d", program_side ? "program" : "data",
                            word, partial ? "partial" : "full", delay);
    axi_burst burst;
    longint enabled;
    scrub_prepare(161 + delay);
    axi_abort();
    axi_clear_waits();
    axi_gap_pct = 0;
    axi_stall_pct = 0;
    if (program_side) write_pword(word, read_pword(word) ^ (72'h1 << 33));
    else flip_dtcm(word, 39'h1 << 17);
    apb_write(LDSP_APB_SCRUB_CTRL, program_side ? SCRUB_PEN : SCRUB_DEN);
    enabled = cycle;
    while (cycle - enabled < longint'(word - 10 + delay)) @(posedge clk);
    burst = axi_new(1'b1, addr & ~32'h7, 1, 3, AXI_INCR);
    burst.data.push_back({$urandom, $urandom});
    if (program_side) burst.strb.push_back(partial ? 8'h3c : 8'hff);
    else burst.strb.push_back((word & 1) ? (partial ? 8'h60 : 8'hf0) : (partial ? 8'h06 : 8'h0f));
    axi_queue_write(burst);
    axi_wait_idle();
    repeat (40) @(posedge clk);
    apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
    check(axi_errors == 0, $sformatf("%s: write response differs", what));
    if (program_side) begin
      check(read_pword(word) === ptcm_clean(word),
            $sformatf("%s: word %018h, expected %018h", what, read_pword(word), ptcm_clean(word)));
    end else begin
      read_data_now();
      check(dtcm_seen[word] === dtcm_clean(word),
            $sformatf("%s: word %010h, expected %010h", what, dtcm_seen[word], dtcm_clean(word)));
    end
    check(err_irq === 1'b0, $sformatf("%s: err_irq_o set", what));
  end
endtask

// DMA WAIT AND THROUGHPUT WITH THE SCRUBBER AND WITH INJECTIONS
// The idle latency is measured with the core halted and the scrubber off, as dma_wait does,
// and the loaded figures with the scrubber at INTERVAL 0 on both TCMs, or with correctable
// flips injected into the words just ahead of the core's load pointer.
task automatic dma_wait_measure(string label, bit scrub, bit inject);
  int loaded[5];
  int more[5];
  int worst = 0;
  real read_rate;
  real write_rate;
  real both_rate;
  real rate;
  int injections = 0;
  bit stop = 0;
  logic [31:0] replays;
  max_cycles = 3_000_000;
  asm_vector_traffic(40000);
  dma_setup();
  dma_stream(1, 1, 8, rate);
  dma_latency(dma_idle);
  inject_tell_model = inject;
  iss_check_on = 1;
  if (scrub) apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN | SCRUB_PEN);
  start_core();
  repeat (200) @(posedge clk);
  fork
    begin
      dma_stream(1, 0, 64, read_rate);
      dma_latency(loaded);
      dma_stream(0, 1, 64, write_rate);
      dma_latency(more);
      /* verilator unroll_disable */
      foreach (more[i]) if (more[i] > loaded[i]) loaded[i] = more[i];
      dma_stream(1, 1, 64, both_rate);
      dma_latency(more);
      /* verilator unroll_disable */
      foreach (more[i]) if (more[i] > loaded[i]) loaded[i] = more[i];
      stop = 1;
    end
    begin
      // about 40 loads ahead of r11 in the circular buffer at 0x4000
      while (inject && !stop) begin
        int ahead = int'(iss_sreg[11]) + 34 * 40;
        if (ahead >= 'h4800) ahead -= 'h800;
        inject_now(LDSP_ARR_DTCM, ahead & ~3, 72'h1 << $urandom_range(38), "traffic word");
        injections++;
        repeat (150) @(posedge clk);
      end
    end
  join
  check(!halted, "core stopped before the measurement ended");
  /* verilator unroll_disable */
  foreach (loaded[i]) if (loaded[i] - dma_idle[i] > worst) worst = loaded[i] - dma_idle[i];
  rate = (read_rate < write_rate) ? read_rate : write_rate;
  read_apb(LDSP_APB_REPLAYS, replays);
  $display("dma %s: read %.1f MB/s, write %.1f MB/s, both %.1f MB/s, %0d injections, %0d replays",
           label, read_rate, write_rate, both_rate, injections, replays);
  $display("MEASURE dma_max_wait_%s %0d", label, worst);
  $display("MEASURE dma_throughput_%s_mbps %.1f", label, rate);
  check(worst <= 16, $sformatf("%s: a DMA beat waited %0d cycles, more than 16", label, worst));
  check(rate >= 128.0, $sformatf("%s: DMA throughput %.1f MB/s, below 128", label, rate));
  if (inject) check(replays >= 1, "no replay under the injections");
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  dma_finish();
  apb_write(LDSP_APB_CTRL, 32'h2);
  end_traffic();
  inject_tell_model = 0;
  if (inject) expect_model_log("injections under traffic");
endtask

// FORMER WEAKNESSES
// Partial DMA writes to one program word, back to back, while a loop takes a branch in every
// pass. The redirect after each branch may wait at most three cycles for the bank.
task automatic test_weak_ptcm_redirect();
  int at;
  int branch_at;
  int worst = 0;
  int branches = 0;
  max_cycles = 1_000_000;
  prepare_memories(171);
  asm_prologue();
  at = asm_b1(asm_loopi(0, 300, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  branch_at = asm_b1(asm_beq(0, 0, 0));
  void'(asm_b1(asm_addi(11, 11, 1)));
  asm_patch(branch_at, asm_here());
  void'(asm_b1(asm_addi(12, 12, 1)));
  asm_patch(at, asm_here());
  asm_end();
  dma_setup();
  iss_check_on = 1;
  start_core();
  while (!halted) begin
    if (axi_w_q.size() < 2) begin
      axi_burst burst = axi_new(1'b1, DMA_PTCM_FREE + 'h100, 16, 3, AXI_FIXED);
      /* verilator unroll_disable */
      for (int n = 0; n < 16; n++) begin
        burst.data.push_back({$urandom, $urandom});
        burst.strb.push_back(8'h0f);
      end
      axi_queue_write(burst);
    end
    @(posedge clk);
  end
  axi_wait_idle();
  settle();
  compare_state();
  /* verilator unroll_disable */
  for (int i = 0; i + 1 < iss_commit_pc.size(); i++)
  if (int'(iss_commit_pc[i]) == branch_at) begin
    int gap = int'(iss_commit_cycle[i+1] - iss_commit_cycle[i]) - 1;
    branches++;
    if (gap > worst) worst = gap;
  end
  $display("taken branches %0d, worst cycles to the target under partial DMA writes %0d", branches,
           worst);
  $display("MEASURE redirect_wait_partial_dma %0d", worst - 2);
  check(branches >= 290, $sformatf("only %0d taken branches", branches));
  check(worst - 2 <= 3, $sformatf("a redirect fetch waited %0d cycles beyond the branch cost",
                                  worst - 2));
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
endtask

// Two odd-halfword vector stores in a row, whose four edge words are poisoned after the
// stores' check reads and before their drains.
task automatic test_weak_drain_poison();
  int store_at;
  int words[4] = '{'h6000 / 4, 'h6020 / 4, 'h6040 / 4, 'h6060 / 4};
  logic [31:0] info;
  max_cycles = 200000;
  prepare_memories(181);
  asm_prologue();
  asm_li(1, 'h6002);
  void'(asm_b1(asm_vld(1, 8, 0)));
  void'(asm_b1(asm_vld(2, 8, 64)));
  asm_filler(4);
  store_at = asm_b1(asm_vst(1, 1, 0));
  void'(asm_b1(asm_vst(2, 1, 64)));
  asm_filler(30);
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_commit_of(store_at, 1, "first store", 2000);
  foreach (words[i]) flip_dtcm(words[i], {7'h64, 32'h0});
  wait_until_halted(2000);
  settle();
  compare_state();
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'd4);
  read_apb(LDSP_APB_ELOG_INFO, info);
  check(info[0] && info[1] && info[2] && info[7:4] == LDSP_ARR_DTCM &&
            info[10:8] == LDSP_SRC_DRAIN, $sformatf("drain poison logged as %08h", info));
  check(err_irq === 1'b1, "drain poison did not set err_irq_o");
  read_data_now();
  foreach (words[i])
  check(dtcm_seen[words[i]] === (dtcm_clean(words[i]) ^ {7'h64, 32'h0}),
        $sformatf("edge word %04h: %010h is not the merged data with the poison code",
                  4 * words[i], dtcm_seen[words[i]]));
endtask

// Two control words flipped in the same cycle, both corrected and both counted.
task automatic test_weak_ctrl_two();
  logic [31:0] count;
  logic [31:0] info;
  max_cycles = 400000;
  kernel_run_start(KERNEL_FIR, 191);
  repeat (500) @(posedge clk);
  #1;
  upset_ctrl(17, 39'h1 << 6);
  upset_ctrl(LDSP_CR_TVEC, 39'h1 << 9);
  repeat (300) @(posedge clk);
  #1;
  upset_ctrl(LDSP_CR_LC0, 39'h1 << 33);
  upset_ctrl(18, 39'h1 << 2);
  kernel_run_end(KERNEL_FIR, "two control words", 0);
  read_errcnt(LDSP_ARR_CTRL, count);
  check(count == 4, $sformatf("ERRCNT CTRL %0d after two pairs of one-cycle flips", count));
  read_apb(LDSP_APB_ELOG_INFO, info);
  check(info[1:0] == 2'b11 && info[7:4] == LDSP_ARR_CTRL && !info[2],
        $sformatf("ELOG_INFO %08h after two flips in one cycle", info));
  apb_expect(LDSP_APB_TREC_INFO, 32'h0);
endtask

// DISPATCH
task automatic scrub_test(input string name, output bit known);
  known = 1;
  case (name)
    "inject_srf": test_inject_srf();
    "inject_vrf": test_inject_vrf();
    "inject_acc": test_inject_acc();
    "inject_dtcm": test_inject_dtcm();
    "inject_ptcm": test_inject_ptcm();
    "inject_fbuf": test_inject_fbuf();
    "inject_stbuf": test_inject_stbuf();
    "inject_pipe": test_inject_pipe();
    "inject_ctrl": test_inject_ctrl();
    "inject_arm": test_inject_arm();
    "scrub_dtcm": test_scrub_dtcm();
    "scrub_ptcm": test_scrub_ptcm();
    "scrub_pass_time": test_scrub_pass_time();
    "scrub_meet_drain_dma": test_scrub_meet_drain_dma();
    "scrub_meet_repair": test_scrub_meet_repair();
    "scrub_dma_write": test_scrub_dma_write();
    "dma_wait_scrub": dma_wait_measure("scrub", 1, 0);
    "dma_wait_inject": dma_wait_measure("inject", 0, 1);
    "weak_ptcm_redirect": test_weak_ptcm_redirect();
    "weak_drain_poison": test_weak_drain_poison();
    "weak_ctrl_two": test_weak_ctrl_two();
    default: known = 0;
  endcase
endtask
