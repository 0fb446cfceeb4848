// REPLAY RUNS
// Every program here halts once after its setup. The upsets of a case land while the core is
// halted there, and the cost of a case is the span from the first to the last commit after the
// resume, less the span of the same run without upsets. Stamps are checker cycles counted
// from the end of reset, so a run repeats the stamps of its baseline up to the first error.
localparam int REPLAY_LIMIT = 12;  // cycles one correctable error may add
localparam int REPLAY_DATA = 'h5000;  // r13 points here

iss_upset_t replay_upsets[$];
int replay_first;  // first commit after the resume
longint replay_span;
longint replay_base;
int replay_worst;
string replay_worst_case;

function automatic iss_upset_t upset_of(logic [3:0] array, int index, logic [71:0] mask);
  iss_upset_t upset;
  upset.array = array;
  upset.index = index;
  upset.mask = mask;
  return upset;
endfunction

function automatic void replay_add(logic [3:0] array, int index, logic [71:0] mask);
  replay_upsets.push_back(upset_of(array, index, mask));
endfunction

// Flips the stored code word in the design only.
task automatic replay_flip_core(iss_upset_t upset);
  case (upset.array)
    LDSP_ARR_SRF: u_core.u_srf.srf_mem_q[upset.index] ^= upset.mask[38:0];
    LDSP_ARR_VRF: u_core.u_vrf.vrf_mem_q[upset.index] ^= upset.mask[38:0];
    LDSP_ARR_ACC: u_core.u_acc.acc_mem_q[upset.index] ^= upset.mask[46:0];
    LDSP_ARR_DTCM: flip_dtcm_word(upset.index / 4, upset.mask[38:0]);
    default: write_pword(upset.index / 8, read_pword(upset.index / 8) ^ upset.mask);
  endcase
endtask

task automatic replay_upset(iss_upset_t upset);
  replay_flip_core(upset);
  iss_flip(upset.array, upset.index, upset.mask);
endtask

// A flip that lands between the detection and the repair of a replay.
task automatic replay_upset_during(iss_upset_t upset);
  replay_flip_core(upset);
  iss_flip_during_replay(upset.array, upset.index, upset.mask);
endtask

// Returns with the checker stamp of the running cycle at target, just after its edge.
task automatic replay_wait_stamp(longint target);
  int waited = 0;
  while (iss_cycle < target && waited < 5000) begin
    @(posedge clk);
    #1;
    waited++;
  end
  check(iss_cycle == target, $sformatf("stamp %0d passed before the action at %0d", iss_cycle,
                                       target));
endtask

function automatic longint replay_stamp(int pc);
  /* verilator unroll_disable */
  for (int i = replay_first; i < iss_commit_pc.size(); i++)
  if (int'(iss_commit_pc[i]) == pc) return iss_commit_cycle[i];
  return -1;
endfunction

// SETUP AND BODY
task automatic replay_start(int limit = 4000);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  replay_resume(limit);
endtask

task automatic replay_resume(int limit = 4000);
  wait_until_halted(limit);
  /* verilator unroll_disable */
  foreach (replay_upsets[i]) replay_upset(replay_upsets[i]);
  replay_first = iss_commit_cycle.size();
  start_core();
endtask

task automatic replay_end(int limit = 4000);
  wait_until_halted(limit);
  settle();
  compare_state();
  replay_span = 0;
  if (iss_commit_cycle.size() > replay_first)
    replay_span = iss_commit_cycle[$] - iss_commit_cycle[replay_first];
endtask

task automatic replay_baseline();
  replay_upsets.delete();
  replay_start();
  replay_end();
  replay_base = replay_span;
  check(iss_replays == 0, "the baseline run replayed");
endtask

// A run with more than one correctable error may take the limit once per error, and only
// single errors count for the worst case.
task automatic replay_cost(string name, int errors = 1);
  longint cost = replay_span - replay_base;
  $display("REPLAY_COST %s %0d", name, cost);
  check(cost <= errors * REPLAY_LIMIT, $sformatf(
        "%s: %0d correctable errors added %0d cycles, more than %0d", name, errors, cost,
        errors * REPLAY_LIMIT));
  if (errors == 1 && cost > replay_worst) begin
    replay_worst = int'(cost);
    replay_worst_case = name;
  end
endtask

// One run with the upsets given, expecting the replays the model predicts and no trap.
task automatic replay_case(string name, int replays = 1);
  replay_start();
  replay_end();
  replay_cost(name);
  check(iss_replays == replays, $sformatf("%s: model replays %0d, expected %0d", name,
                                          iss_replays, replays));
  check(iss_traps == 0, $sformatf("%s: %0d traps", name, iss_traps));
  expect_error_records();
  replay_upsets.delete();
endtask

function automatic void replay_single(logic [3:0] array, int index, logic [71:0] mask);
  replay_upsets.delete();
  replay_add(array, index, mask);
endfunction

// Body start: the halt, then two bundles so that the first commit after the resume is clean.
function automatic void asm_replay_halt();
  asm_end();
  void'(asm_nops(2));
endfunction

// FETCHED WORDS
// A four-syllable bundle at the start of a line, one that crosses a line, and a loop body.
task automatic test_replay_fetch();
  int four_at;
  int cross_at;
  int body_at;
  int at;
  asm_prologue();
  asm_replay_halt();
  asm_align_line(0);
  four_at = asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 0), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4));
  asm_filler(1);
  asm_align_line(2);
  cross_at = asm_b4(asm_vadd(5, 5, 4), asm_addi(12, 12, 2), asm_vmac(1, 1, 2), asm_lw(13, 8, 4));
  asm_align_line(1);
  at = asm_b1(asm_loopi(0, 5, 0));
  body_at = asm_b2(asm_addi(14, 14, 1), asm_lw(15, 8, 8));
  void'(asm_b1(asm_add(16, 16, 14)));
  asm_patch(at, asm_here());
  asm_filler(2);
  asm_end();
  replay_baseline();

  replay_single(LDSP_ARR_PTCM, four_at, 72'h1 << 5);
  replay_case("fetch_syllable0");
  replay_single(LDSP_ARR_PTCM, four_at, 72'h1 << 39);
  replay_case("fetch_syllable1");
  replay_single(LDSP_ARR_PTCM, four_at + 8, 72'h1 << 12);
  replay_case("fetch_syllable2");
  replay_single(LDSP_ARR_PTCM, four_at + 8, 72'h1 << 60);
  replay_case("fetch_syllable3");
  replay_single(LDSP_ARR_PTCM, four_at + 8, 72'h1 << 67);
  replay_case("fetch_check_bit");
  replay_single(LDSP_ARR_PTCM, cross_at, 72'h1 << 20);
  replay_case("fetch_cross_first_line");
  replay_single(LDSP_ARR_PTCM, cross_at + 8, 72'h1 << 50);
  replay_case("fetch_cross_second_line");
  replay_single(LDSP_ARR_PTCM, body_at, 72'h1 << 3);
  replay_case("fetch_loop_body");
endtask

// SCALAR READ PORTS
// Each register is read by exactly one bundle of the body, in the port its name gives.
localparam int REPLAY_JR_TARGET = 'h1000;

task automatic test_replay_srf();
  int ports[17] = '{1, 2, 3, 4, 5, 6, 9, 13, 14, 15, 16, 17, 18, 19, 22, 23, 7};
  string names[17] = '{"sb_rs1", "sb_rs2", "sb_imm_rs1", "movhi_rd", "branch_rs1", "branch_rs2",
                       "loop_count", "ls_base", "ls_index_base", "ls_index", "ls_store_data",
                       "va_bcast", "mtc", "va_select", "va_insert", "ls_pointer", "jr_target"};
  int at;
  asm_prologue();
  asm_li(1, 11);
  asm_li(2, 22);
  asm_li(3, 33);
  asm_li(4, 'h5678);
  asm_li(5, 7);
  asm_li(6, 7);
  asm_li(7, REPLAY_JR_TARGET);
  asm_li(9, 2);
  asm_li(13, REPLAY_DATA);
  asm_li(14, REPLAY_DATA + 'h20);
  asm_li(15, 'h10);
  asm_li(16, 32'hdead_beef);
  asm_li(17, 'h1234);
  asm_li(18, 'h55);
  asm_li(19, 'ha5a5);
  asm_li(22, 'h77);
  asm_li(23, REPLAY_DATA + 'h100);
  asm_replay_halt();
  void'(asm_b1(asm_add(11, 1, 2)));
  void'(asm_b1(asm_addi(12, 3, 5)));
  void'(asm_b1(asm_movhi(4, 'h1234)));
  void'(asm_b2(asm_beq(5, 6, 2), asm_lsnop()));
  at = asm_b1(asm_loop(0, 9, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_lw(20, 13, 4)));
  void'(asm_b1(asm_lw_x(21, 14, 15)));
  void'(asm_b1(asm_sw(16, 13, 8)));
  void'(asm_b1(asm_vbcast(5, 17)));
  void'(asm_b1(asm_mtc(LDSP_CR_SCRATCH, 18)));
  void'(asm_b1(asm_vsel(6, 1, 2, 19)));
  void'(asm_b1(asm_vins(7, 1, 22, 3)));
  void'(asm_b1(asm_lw_pm(10, 23, 0, 4)));
  void'(asm_b1(asm_jr(7)));
  asm_org(REPLAY_JR_TARGET);
  asm_filler(2);
  asm_end();
  replay_baseline();
  /* verilator unroll_disable */
  foreach (ports[i]) begin
    replay_single(LDSP_ARR_SRF, ports[i], 72'h1 << ((5 * i + 1) % 39));
    replay_case({"srf_", names[i]});
  end
endtask

// VECTOR AND ACCUMULATOR READS
// v1 and v2 feed the MAC, v3 and v4 the vector ALU and v5 a store. a2 is read by a MAC and a1
// by a read-out.
function automatic void asm_replay_vector();
  asm_prologue();
  /* verilator unroll_disable */
  for (int v = 1; v <= 7; v++) void'(asm_b1(asm_vld(v, 8, 34 * v)));
  void'(asm_b1(asm_vmul(1, 1, 2)));
  void'(asm_b1(asm_vmul(2, 3, 6)));
  asm_replay_halt();
  void'(asm_b1(asm_vmac(0, 1, 2)));
  void'(asm_b1(asm_vadd(8, 3, 4)));
  void'(asm_b1(asm_vst(5, 8, 'h400)));
  void'(asm_b1(asm_vmac(2, 6, 7)));
  void'(asm_b1(asm_vrd(9, 1, 3)));
  asm_filler(2);
  asm_end();
endfunction

task automatic test_replay_vrf();
  string ports[5] = '{"vm_va", "vm_vb", "va_va", "va_vb", "ls_store"};
  asm_replay_vector();
  replay_baseline();
  /* verilator unroll_disable */
  for (int port = 0; port < 5; port++)
  for (int granule = 0; granule < 8; granule++) begin
    replay_single(LDSP_ARR_VRF, (port + 1) * 8 + granule, 72'h1 << ((4 * granule + 3 * port) % 39));
    replay_case($sformatf("vrf_%s_granule%0d", ports[port], granule));
  end
endtask

task automatic test_replay_acc();
  asm_replay_vector();
  replay_baseline();
  /* verilator unroll_disable */
  for (int lane = 0; lane < 16; lane++) begin
    replay_single(LDSP_ARR_ACC, 2 * 16 + lane, 72'h1 << ((3 * lane) % 47));
    replay_case($sformatf("acc_mac_lane%0d", lane));
  end
  /* verilator unroll_disable */
  for (int lane = 0; lane < 16; lane += 5) begin
    replay_single(LDSP_ARR_ACC, 16 + lane, 72'h1 << (40 + lane % 7));
    replay_case($sformatf("acc_readout_lane%0d", lane));
  end
endtask

// LOADS AT EVERY START BANK
// Word load b reads bank b, and vector load b starts in bank b, at an odd halfword for odd b.
function automatic int replay_word_load(int bank);
  return 'h44 * bank;
endfunction

function automatic int replay_vector_load(int bank);
  return 'h400 + 'h44 * bank + 2 * (bank % 2);
endfunction

task automatic test_replay_load();
  asm_prologue();
  asm_li(13, REPLAY_DATA);
  asm_replay_halt();
  /* verilator unroll_disable */
  for (int bank = 0; bank < 16; bank++) begin
    void'(asm_b1(asm_lw(14 + bank % 8, 13, replay_word_load(bank))));
    void'(asm_b1(asm_vld(bank % 8, 13, replay_vector_load(bank))));
  end
  asm_filler(2);
  asm_end();
  replay_baseline();
  /* verilator unroll_disable */
  for (int bank = 0; bank < 16; bank++) begin
    int word = (REPLAY_DATA + replay_word_load(bank)) & ~3;
    replay_single(LDSP_ARR_DTCM, word, 72'h1 << ((7 * bank + 2) % 39));
    replay_case($sformatf("load_word_bank%0d", bank));
  end
  /* verilator unroll_disable */
  for (int bank = 0; bank < 16; bank++) begin
    int word = ((REPLAY_DATA + replay_vector_load(bank)) & ~3) + 4 * (bank % 8);
    replay_single(LDSP_ARR_DTCM, word, 72'h1 << ((5 * bank + 1) % 39));
    replay_case($sformatf("load_vector_bank%0d_word%0d", bank, bank % 8));
  end
endtask

// CHECK READS OF SUB-WORD STORES
task automatic test_replay_store();
  int vector_at = REPLAY_DATA + 'h212;
  asm_prologue();
  asm_li(13, REPLAY_DATA);
  asm_li(16, 32'h8642_1357);
  void'(asm_b1(asm_vld(5, 13, 'h40)));
  asm_replay_halt();
  void'(asm_b1(asm_sh(16, 13, 'h202)));
  void'(asm_b1(asm_sb(16, 13, 'h209)));
  void'(asm_b1(asm_vst(5, 13, 'h212)));
  void'(asm_b1(asm_lw(20, 13, 'h200)));
  void'(asm_b1(asm_lw(21, 13, 'h208)));
  void'(asm_b1(asm_vld(6, 13, 'h212)));
  asm_filler(2);
  asm_end();
  replay_baseline();
  replay_single(LDSP_ARR_DTCM, REPLAY_DATA + 'h200, 72'h1 << 4);
  replay_case("store_half_check_read");
  replay_single(LDSP_ARR_DTCM, REPLAY_DATA + 'h208, 72'h1 << 33);
  replay_case("store_byte_check_read");
  replay_single(LDSP_ARR_DTCM, vector_at & ~3, 72'h1 << 30);
  replay_case("store_vector_first_word");
  replay_single(LDSP_ARR_DTCM, (vector_at + 31) & ~3, 72'h1 << 8);
  replay_case("store_vector_last_word");
endtask

// DMA READS
// A correctable word answers OKAY with corrected data, is logged and is then rewritten clean.
task automatic replay_dma_read(logic [31:0] axi_addr, output longint span);
  longint start = cycle;
  void'(axi_read(axi_addr, 1, 3, AXI_INCR));
  axi_wait_idle();
  span = cycle - start;
endtask

task automatic test_replay_dma();
  logic [31:0] data_addr = DMA_DTCM_FREE + 'h304;
  logic [31:0] pair_addr = DMA_DTCM_FREE + 'h310;
  logic [31:0] program_addr = DMA_PTCM_FREE + 'h318;
  int pword = int'(program_addr - LDSP_AXI_PTCM_BASE) / 8;
  longint base;
  asm_prologue();
  asm_end();
  dma_setup();
  iss_check_on = 1;
  start_core();
  wait_until_halted(2000);

  // data TCM
  replay_dma_read(data_addr, base);
  upset_dtcm(data_addr / 4, 39'h1 << 17);
  replay_dma_read(data_addr, replay_span);
  iss_dma_read(data_addr);
  replay_base = base;
  replay_cost("dma_data_read");
  repeat (20) @(posedge clk);
  read_data();
  begin
    logic [31:0] value = {iss_dmem[data_addr+3], iss_dmem[data_addr+2], iss_dmem[data_addr+1],
                          iss_dmem[data_addr]};
    check(dtcm_seen[data_addr/4] === {secded_check(32, {32'h0, value})[6:0], value},
          $sformatf("data word %04h not rewritten clean: %010h", data_addr,
                    dtcm_seen[data_addr/4]));
  end
  check(iss_dword_flip[data_addr/4] == 0, "model kept the flip of the data word");
  expect_error_records();

  // program TCM
  replay_dma_read(program_addr, base);
  upset_ptcm(pword, 72'h1 << 66);
  replay_dma_read(program_addr, replay_span);
  iss_dma_read(program_addr);
  replay_base = base;
  replay_cost("dma_program_read");
  repeat (20) @(posedge clk);
  check(read_pword(pword) === {secded_check(64, {iss_pmem[2*pword+1], iss_pmem[2*pword]}),
                               iss_pmem[2*pword+1], iss_pmem[2*pword]},
        $sformatf("program word %0d not rewritten clean", pword));
  expect_error_records();

  // two correctable words in one beat, both logged and both rewritten
  upset_dtcm(pair_addr / 4, 39'h1 << 5);
  upset_dtcm(pair_addr / 4 + 1, 39'h1 << 5);
  replay_dma_read(pair_addr, replay_span);
  iss_dma_read(pair_addr);
  replay_cost("dma_data_read_two_words");
  repeat (20) @(posedge clk);
  read_data();
  /* verilator unroll_disable */
  for (int word = pair_addr / 4; word <= pair_addr / 4 + 1; word++) begin
    logic [31:0] value = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1],
                          iss_dmem[4*word]};
    check(dtcm_seen[word] === {secded_check(32, {32'h0, value})[6:0], value},
          $sformatf("data word %04h of a two-word beat not rewritten clean", 4 * word));
  end
  u_apb.expect_read(LDSP_APB_ELOG_INFO, iss_elog_info);
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, pair_addr, 32'hffff_fffb);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, iss_errcnt[LDSP_ARR_DTCM]);
  check(err_irq === 1'b0, "err_irq_o set by corrected DMA reads");
  dma_finish();
endtask

// STORE-BUFFER ENTRIES
// A run of odd-halfword vector stores keeps all eight entries full, so the injection finds
// the chosen entry holding a store whichever bundle put it there.
task automatic replay_stbuf_case(string name, int entry, int field, logic [38:0] mask,
                                 bit inject);
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  replay_resume();
  if (inject) begin
    repeat (30) @(posedge clk);
    u_apb.write_ok(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_STBUF});
    u_apb.write_ok(LDSP_APB_INJ_INDEX, 32'(entry * 16 + field));
    u_apb.write_ok(LDSP_APB_INJ_MASK0, mask[31:0]);
    u_apb.write_ok(LDSP_APB_INJ_MASK1, {25'h0, mask[38:32]});
    u_apb.write_ok(LDSP_APB_INJ_ARM, 32'h1);
    iss_stbuf_event(entry, mask);
  end
  replay_end();
  if (!inject) begin
    replay_base = replay_span;
    return;
  end
  replay_cost(name);
  u_apb.expect_read(LDSP_APB_INJ_ARM, 0);
  expect_error_records();
  check(err_irq === 1'b0, $sformatf("%s: err_irq_o set by a corrected entry", name));
endtask

task automatic test_replay_stbuf();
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
  replay_stbuf_case("stbuf_data_word", 3, 4, 39'h1 << 7, 1);
  replay_stbuf_case("stbuf_data_check_bit", 5, 8, 39'h1 << 35, 1);
  replay_stbuf_case("stbuf_meta_bit2", 2, 9, 39'h1 << 2, 1);
  replay_stbuf_case("stbuf_meta_bit24", 6, 9, 39'h1 << 24, 1);
endtask

// PARTIAL DMA WRITES DURING A REPLAY
// A burst of partial DMA writes holds the banks that the replay needs: the program TCM line
// banks of the replay fetch, or the data TCM bank of the replayed load. The burst is started
// at each offset around the detection, and each offset is measured against the same run with
// the burst and without the error.
task automatic replay_dma_run(int offset, longint detect, iss_upset_t upset, bit with_error,
                              logic [31:0] dma_addr, logic [1:0] kind, logic [7:0] strobe);
  axi_burst burst;
  replay_upsets.delete();
  if (with_error) replay_upsets.push_back(upset);
  axi_abort();
  axi_clear_waits();
  axi_gap_pct = 0;
  axi_stall_pct = 0;
  replay_start();
  if (offset > -1000) begin
    replay_wait_stamp(detect + offset);
    burst = axi_new(1'b1, dma_addr, 8, 3, kind);
    /* verilator unroll_disable */
    for (int beat = 0; beat < 8; beat++) begin
      burst.data.push_back({$urandom, $urandom});
      burst.strb.push_back(strobe);
    end
    axi_queue_write(burst);
  end
  replay_end();
  axi_wait_idle();
  check(axi_errors == 0, "AXI responses differ from the memory image");
endtask

task automatic replay_dma_sweep(string name, int bundle_at, iss_upset_t upset,
                                logic [31:0] dma_addr, logic [1:0] kind, logic [7:0] strobe);
  longint detect;
  replay_dma_run(-1000, 0, upset, 0, dma_addr, kind, strobe);
  detect = replay_stamp(bundle_at);
  check(detect > 0, "bundle under test did not commit");
  /* verilator unroll_disable */
  for (int offset = -10; offset <= 3; offset++) begin
    replay_dma_run(offset, detect, upset, 0, dma_addr, kind, strobe);
    replay_base = replay_span;
    replay_dma_run(offset, detect, upset, 1, dma_addr, kind, strobe);
    replay_cost($sformatf("%s_offset%0d", name, offset));
    check(iss_replays == 1 && iss_traps == 0, $sformatf("%s offset %0d: %0d replays, %0d traps",
                                                         name, offset, iss_replays, iss_traps));
    expect_error_records();
  end
endtask

// The program burst runs over four lines, so its beats alternate between the line banks.
task automatic test_replay_ptcm_dma();
  int bundle_at;
  asm_prologue();
  asm_replay_halt();
  asm_filler(3);
  asm_align_line(0);
  bundle_at = asm_b2(asm_addi(10, 10, 1), asm_lw(11, 8, 0));
  asm_filler(6);
  asm_end();
  replay_dma_sweep("ptcm_dma_writes", bundle_at, upset_of(LDSP_ARR_PTCM, bundle_at, 72'h1 << 9),
                   DMA_PTCM_FREE + 'h400, AXI_INCR, 8'h3c);
  compare_ptcm(DMA_PTCM_FREE + 'h400, DMA_PTCM_FREE + 'h440);
endtask

// The data burst is FIXED on one word in the load's bank, and each beat writes two of its
// bytes by read-modify-write.
task automatic test_replay_dtcm_dma();
  int bundle_at;
  int load_addr = REPLAY_DATA + 'h14;
  asm_prologue();
  asm_li(13, REPLAY_DATA);
  asm_replay_halt();
  asm_filler(3);
  bundle_at = asm_b2(asm_addi(10, 10, 1), asm_lw(11, 13, 'h14));
  void'(asm_b1(asm_add(12, 11, 10)));
  asm_filler(6);
  asm_end();
  replay_dma_sweep("dtcm_dma_writes", bundle_at, upset_of(LDSP_ARR_DTCM, load_addr, 72'h1 << 14),
                   DMA_DTCM_FREE + 'h400 + (load_addr & 'h3c), AXI_FIXED, 8'h06);
endtask

// LAST BUNDLE OF AN INNER LOOP
// The loop-end bundle loads through a post-modified pointer, so one word is read only in the
// chosen iteration. The first loop ends alone, the nested pair ends on one bundle.
task automatic test_replay_loop_end();
  int at;
  int outer;
  asm_prologue();
  asm_li(20, REPLAY_DATA + 'h800);
  asm_li(21, REPLAY_DATA + 'h900);
  asm_replay_halt();
  at = asm_b1(asm_loopi(0, 4, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_lw_pm(11, 20, 0, 4), asm_addi(12, 12, 1)));
  asm_patch(at, asm_here());
  outer = asm_b1(asm_loopi(1, 3, 0));
  at = asm_b1(asm_loopi(0, 3, 0));
  void'(asm_b1(asm_addi(13, 13, 1)));
  void'(asm_b2(asm_lw_pm(14, 21, 0, 4), asm_add(15, 15, 13)));
  asm_patch(at, asm_here());
  asm_patch(outer, asm_here());
  asm_filler(2);
  asm_end();
  replay_baseline();
  replay_single(LDSP_ARR_DTCM, REPLAY_DATA + 'h800 + 4 * 3, 72'h1 << 11);
  replay_case("loop_end_final_iteration");
  replay_single(LDSP_ARR_DTCM, REPLAY_DATA + 'h900 + 4 * 2, 72'h1 << 21);
  replay_case("loop_end_inner_final_outer_first");
  replay_single(LDSP_ARR_DTCM, REPLAY_DATA + 'h900 + 4 * 8, 72'h1 << 36);
  replay_case("loop_end_both_final");
  check(iss_creg[LDSP_CR_LC0] == 0 && iss_creg[LDSP_CR_LC1] == 0, "loop counts left non-zero");
endtask

// STRADDLING STORE WITH AN UNCORRECTABLE WORD
// The vector store at an odd halfword has partial words in two banks. Its check reads find
// them clean, then two check bits of one of them flip in the cycle the store commits, before
// the drain reads the word again. The drain writes poison there and the other word normally.
// The model steps the store at the end of that cycle, so it is told of the flip a cycle later.
task automatic replay_straddle_case(int word_addr, longint commit, string name);
  logic [38:0] mask = 39'h3 << 33;
  logic [31:0] value;
  replay_upsets.delete();
  replay_start();
  replay_wait_stamp(commit);
  replay_flip_core(upset_of(LDSP_ARR_DTCM, word_addr, {33'h0, mask}));
  replay_wait_stamp(commit + 1);
  iss_dword_flip[word_addr/4] ^= mask;
  iss_drain_poison(word_addr / 4, flip_syndrome(32, {33'h0, mask}));
  replay_end();
  read_data();
  value = {iss_dmem[word_addr+3], iss_dmem[word_addr+2], iss_dmem[word_addr+1],
           iss_dmem[word_addr]};
  check(dtcm_seen[word_addr/4] === {secded_check(32, {32'h0, value})[6:0] ^ 7'h64, value},
        $sformatf("%s: word %04h is %010h, expected %08h with the poison code", name, word_addr,
                  dtcm_seen[word_addr/4], value));
  check(err_irq === 1'b1, $sformatf("%s: err_irq_o not set by the poisoned drain", name));
  check(iss_traps == 0, $sformatf("%s: %0d traps", name, iss_traps));
  expect_error_records();
endtask

task automatic test_replay_straddle_ue();
  int store_addr = REPLAY_DATA + 'h312;
  int store_at;
  longint commit;
  asm_prologue();
  asm_li(13, REPLAY_DATA);
  void'(asm_b1(asm_vld(5, 13, 'h40)));
  asm_replay_halt();
  store_at = asm_b1(asm_vst(5, 13, 'h312));
  asm_filler(8);
  asm_end();
  replay_baseline();
  commit = replay_stamp(store_at);
  replay_straddle_case(store_addr & ~3, commit, "straddle_first_word");
  replay_straddle_case((store_addr + 31) & ~3, commit, "straddle_last_word");
endtask

// SECOND UPSET DURING A REPLAY
// r1 feeds an ALU syllable and v1 a MAC in the same bundle. The second flip lands in the
// detection cycle, after the bundle read its operands and before the repair.
function automatic int asm_replay_pair();
  int bundle_at;
  asm_prologue();
  asm_li(1, 'h321);
  asm_skip_next(12);
  void'(asm_b1(asm_vld(1, 8, 'h60)));
  void'(asm_b1(asm_vld(2, 8, 'h80)));
  void'(asm_b1(asm_movi(5, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 5)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 5)));
  asm_replay_halt();
  asm_filler(3);
  asm_align_line(0);
  bundle_at = asm_b3(asm_addi(10, 1, 1), asm_vmac(0, 1, 2), asm_lw(11, 8, 'h20));
  asm_filler(6);
  asm_end();
  return bundle_at;
endfunction

task automatic replay_second_run(longint detect, iss_upset_t later[$], bit with_irq);
  replay_upsets.delete();
  replay_add(LDSP_ARR_SRF, 1, 72'h1 << 6);
  replay_start();
  replay_wait_stamp(detect);
  /* verilator unroll_disable */
  foreach (later[i]) replay_upset_during(later[i]);
  if (with_irq) begin
    u_irq.set_line(0, 1'b1);
    fork
      begin
        wait (iss_irqs > 0 || halted);
        u_irq.set_line(0, 1'b0);
      end
    join_none
  end
  replay_end();
endtask

task automatic test_replay_second_upset();
  int bundle_at = asm_replay_pair();
  longint detect;
  iss_upset_t later[$];
  replay_baseline();
  detect = replay_stamp(bundle_at);

  // same word: the repair reads it uncorrectable and the replay traps, then the pending
  // interrupt is taken once the handler has returned
  later = '{upset_of(LDSP_ARR_SRF, 1, 72'h1 << 20)};
  replay_second_run(detect, later, 1);
  check(iss_replays == 1, $sformatf("same word: %0d replays", iss_replays));
  check(iss_traps - iss_irqs == 1, $sformatf("same word: %0d traps", iss_traps - iss_irqs));
  check(iss_irqs == 1, $sformatf("same word: %0d interrupts after the trapped replay", iss_irqs));
  check(iss_trec_info[2] == 1'b1, "same word: trap record is not uncorrectable");
  expect_error_records();

  // same data word under a load
  later = '{upset_of(LDSP_ARR_DTCM, DATA_AREA + 'h20, 72'h1 << 30)};
  replay_upsets.delete();
  replay_add(LDSP_ARR_DTCM, DATA_AREA + 'h20, 72'h1 << 3);
  replay_start();
  replay_wait_stamp(detect);
  replay_upset_during(later[0]);
  replay_end();
  check(iss_replays == 1 && iss_traps == 1, $sformatf("same data word: %0d replays, %0d traps",
                                                      iss_replays, iss_traps));
  expect_error_records();

  // same program word: the replay fetch sees the double flip and does not substitute
  later = '{upset_of(LDSP_ARR_PTCM, bundle_at, 72'h1 << 44)};
  replay_upsets.delete();
  replay_add(LDSP_ARR_PTCM, bundle_at, 72'h1 << 4);
  replay_start();
  replay_wait_stamp(detect);
  replay_upset_during(later[0]);
  replay_end();
  check(iss_replays == 1 && iss_traps == 1, $sformatf("same program word: %0d replays, %0d traps",
                                                      iss_replays, iss_traps));
  expect_error_records();

  // another array: the replayed bundle finds v1 and replays a second time, then commits
  later = '{upset_of(LDSP_ARR_VRF, 8 + 5, 72'h1 << 13)};
  replay_second_run(detect, later, 0);
  replay_cost("second_upset_other_array", 2);
  check(iss_replays == 2 && iss_traps == 0, $sformatf("other array: %0d replays, %0d traps",
                                                      iss_replays, iss_traps));
  expect_error_records();

  // two more arrays: the fetched word ranks first, and v1 is then the third correctable
  // error, which traps with UE clear
  later = '{upset_of(LDSP_ARR_VRF, 8 + 5, 72'h1 << 13),
            upset_of(LDSP_ARR_PTCM, bundle_at, 72'h1 << 40)};
  replay_second_run(detect, later, 0);
  check(iss_replays == 2 && iss_traps == 1, $sformatf("third error: %0d replays, %0d traps",
                                                      iss_replays, iss_traps));
  check(iss_trec_info[0] && !iss_trec_info[2] && iss_trec_info[7:4] == LDSP_ARR_VRF,
        $sformatf("third error: model trap record %08h", iss_trec_info));
  check(iss_sreg[28] == 32'(LDSP_CAUSE_ECC), $sformatf("third error: cause %0h", iss_sreg[28]));
  expect_error_records();
endtask

// INTERRUPT AND HALT DURING A REPLAY
// The commit after the replayed bundle's own must be the interrupt or the halt.
function automatic int replay_commit_index(int pc);
  /* verilator unroll_disable */
  for (int i = replay_first; i < iss_commit_pc.size(); i++)
  if (int'(iss_commit_pc[i]) == pc) return i;
  return -1;
endfunction

task automatic replay_expect_first_after(string what, int bundle_at, longint taken[$]);
  int index = replay_commit_index(bundle_at);
  longint at;
  if (index < 0 || taken.size() == 0) begin
    fail($sformatf("%s: replayed bundle committed %0d, taken %0d", what, index, taken.size()));
    return;
  end
  at = iss_commit_cycle[index];
  check(iss_commit_replays[index] == 1, $sformatf("%s: bundle committed without a replay", what));
  check(taken[0] > at, $sformatf("%s: taken at %0d, before the replayed commit at %0d", what,
                                 taken[0], at));
  if (index + 1 < iss_commit_cycle.size())
    check(iss_commit_cycle[index+1] > taken[0],
          $sformatf("%s: a bundle committed at %0d, after the replayed one and before %0d",
                    what, iss_commit_cycle[index+1], taken[0]));
endtask

task automatic test_replay_irq();
  int bundle_at = asm_replay_pair();
  longint detect;
  replay_baseline();
  detect = replay_stamp(bundle_at);
  /* verilator unroll_disable */
  for (int offset = 0; offset <= 4; offset++) begin
    replay_upsets.delete();
    replay_add(LDSP_ARR_SRF, 1, 72'h1 << 6);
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
    check(iss_irqs == 1, $sformatf("irq offset %0d: %0d interrupts", offset, iss_irqs));
    replay_expect_first_after($sformatf("irq offset %0d", offset), bundle_at, iss_irq_cycle);
    expect_error_records();
  end
endtask

task automatic test_replay_halt();
  int bundle_at = asm_replay_pair();
  longint detect;
  replay_baseline();
  detect = replay_stamp(bundle_at);
  /* verilator unroll_disable */
  for (int offset = 0; offset <= 4; offset++) begin
    replay_upsets.delete();
    replay_add(LDSP_ARR_SRF, 1, 72'h1 << 6);
    replay_start();
    replay_wait_stamp(detect + offset);
    halt_in = 1'b1;
    wait_until_halted(200);
    repeat (3) @(posedge clk);
    u_apb.expect_read(LDSP_APB_PC, {17'h0, iss_pc});
    replay_expect_first_after($sformatf("halt offset %0d", offset), bundle_at, iss_halt_cycle);
    #1 halt_in = 1'b0;
    repeat (4) @(posedge clk);
    start_core();
    replay_end();
    expect_error_records();
  end
endtask

// ADDRESS REGISTER
// The base or index register of a load is correctable and the word it would reach with the
// flip is uncorrectable. The load replays and reads the right word.
task automatic test_replay_addr_reg();
  asm_prologue();
  asm_li(4, 'h1000);
  asm_li(5, 'h40);
  asm_replay_halt();
  void'(asm_b1(asm_lw(13, 4, 0)));
  void'(asm_b1(asm_lw_x(14, 4, 5)));
  asm_filler(2);
  asm_end();
  replay_baseline();
  replay_single(LDSP_ARR_SRF, 4, 72'h1 << 13);
  replay_add(LDSP_ARR_DTCM, 'h3000, 72'h3);
  replay_case("addr_base_register");
  replay_single(LDSP_ARR_SRF, 5, 72'h1 << 9);
  replay_add(LDSP_ARR_DTCM, 'h1240, 72'h3 << 4);
  replay_case("addr_index_register");
endtask

// RESET DURING A REPLAY OR A REPAIR
// Reset falls at each cycle from the detection on, with the run line high so that the core
// starts in the first cycle after reset. A data or program word that was being repaired must
// be either still flipped or clean, and the model takes over what the design holds.
task automatic replay_sync_word(iss_upset_t upset);
  logic [71:0] clean;
  logic [71:0] seen;
  if (upset.array == LDSP_ARR_DTCM) begin
    logic [31:0] value = {iss_dmem[upset.index+3], iss_dmem[upset.index+2],
                          iss_dmem[upset.index+1], iss_dmem[upset.index]};
    read_data();
    clean = {33'h0, secded_check(32, {32'h0, value})[6:0], value};
    seen = {33'h0, dtcm_seen[upset.index/4]};
  end else if (upset.array == LDSP_ARR_PTCM) begin
    int word = upset.index / 8;
    clean = {secded_check(64, {iss_pmem[2*word+1], iss_pmem[2*word]}), iss_pmem[2*word+1],
             iss_pmem[2*word]};
    seen = read_pword(word);
  end else begin
    return;
  end
  if (seen === clean) iss_flip(upset.array, upset.index, flip_of(upset.array, upset.index));
  else
    check(seen === (clean ^ upset.mask), $sformatf("word at %04h after reset: %018h",
                                                   upset.index, seen));
endtask

task automatic test_replay_reset();
  int bundle_at = asm_replay_pair();
  longint detect;
  iss_upset_t cases[3];
  replay_baseline();
  detect = replay_stamp(bundle_at);
  cases[0] = upset_of(LDSP_ARR_SRF, 1, 72'h1 << 6);
  cases[1] = upset_of(LDSP_ARR_DTCM, DATA_AREA + 'h20, 72'h1 << 3);
  cases[2] = upset_of(LDSP_ARR_PTCM, bundle_at, 72'h1 << 4);
  /* verilator unroll_disable */
  foreach (cases[c])
  for (int offset = 0; offset <= 9; offset++) begin
    replay_upsets.delete();
    replay_upsets.push_back(cases[c]);
    replay_start();
    replay_wait_stamp(detect + offset);
    rst_n = 1'b0;
    iss_check_on = 0;
    run_in = 1'b1;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    iss_reset(boot_pc);
    clear_trace();
    iss_check_on = 1;
    begin
      int waited = 0;
      while (halted && waited < 20) begin
        @(posedge clk);
        waited++;
      end
    end
    check(!halted, $sformatf("case %0d offset %0d: core did not start after reset", c, offset));
    wait_until_halted(2000);
    #1 run_in = 1'b0;
    replay_sync_word(cases[c]);
    replay_upsets.delete();
    replay_resume();
    replay_end();
    check(iss_commits > 20, $sformatf("case %0d offset %0d: run after reset did not finish", c,
                                      offset));
    expect_error_records();
  end
endtask

// RANDOM PROGRAMS WITH ONE UPSET
// The program halts halfway, one correctable flip lands in the chosen array, and the run
// resumes to the end.
task automatic test_replay_random(int seed);
  logic [3:0] arrays[5] = '{LDSP_ARR_PTCM, LDSP_ARR_SRF, LDSP_ARR_VRF, LDSP_ARR_ACC,
                            LDSP_ARR_DTCM};
  int tail_at;
  int tail_end;
  void'($urandom(seed * 104729 + 11));
  random_mix = '{sb: 60, ls: 60, vm: 60, va: 60, control: 60, illegal: 10};
  max_cycles = 2_000_000;
  asm_random_setup();
  asm_random_body(150);
  asm_replay_halt();
  tail_at = asm_here();
  asm_random_body(300);
  asm_end();
  tail_end = asm_here();
  /* verilator unroll_disable */
  for (int run = 0; run < 10; run++) begin
    logic [3:0] array = arrays[run % 5];
    int index;
    int width = 39;
    case (array)
      LDSP_ARR_PTCM: begin
        index = 8 * $urandom_range(tail_at / 8, tail_end / 8 - 1);
        width = 72;
      end
      LDSP_ARR_SRF: index = $urandom_range(1, 23);
      LDSP_ARR_VRF: index = $urandom_range(127);
      LDSP_ARR_ACC: begin
        index = $urandom_range(63);
        width = 47;
      end
      default: index = RANDOM_WINDOW + 4 * $urandom_range(0, 'h1ff);
    endcase
    replay_single(array, index, 72'h1 << $urandom_range(width - 1));
    replay_start(20000);
    replay_end(40000);
    $display("replay random seed %0d run %0d: array %0d index %0d, %0d replays, %0d traps", seed,
             run, array, index, iss_replays, iss_traps);
    expect_error_records();
  end
endtask

// DISPATCH
task automatic replay_test(input string name, output bit known);
  known = 1;
  replay_worst = -1000;
  replay_worst_case = "";
  case (name)
    "replay_fetch": test_replay_fetch();
    "replay_srf": test_replay_srf();
    "replay_vrf": test_replay_vrf();
    "replay_acc": test_replay_acc();
    "replay_load": test_replay_load();
    "replay_store": test_replay_store();
    "replay_dma": test_replay_dma();
    "replay_stbuf": test_replay_stbuf();
    "replay_ptcm_dma": test_replay_ptcm_dma();
    "replay_dtcm_dma": test_replay_dtcm_dma();
    "replay_loop_end": test_replay_loop_end();
    "replay_straddle_ue": test_replay_straddle_ue();
    "replay_second_upset": test_replay_second_upset();
    "replay_irq": test_replay_irq();
    "replay_halt": test_replay_halt();
    "replay_addr_reg": test_replay_addr_reg();
    "replay_reset": test_replay_reset();
    "replay_random_s1": test_replay_random(1);
    "replay_random_s2": test_replay_random(2);
    "replay_random_s3": test_replay_random(3);
    default: known = 0;
  endcase
  if (known && replay_worst_case != "")
    $display("REPLAY_WORST %s %0d %s", name, replay_worst, replay_worst_case);
endtask
