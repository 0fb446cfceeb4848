// ADDRESS IN R
// Stall figures come from the interlock rule of the instruction set, max(0, A - U - d), with
// A = 1, 2, 3, 4 for a result available in E1, E2, E3, C and U = 0, 1 for a consumer in R, E1.
localparam int E1T_AVAIL_E1 = 1;
localparam int E1T_AVAIL_E2 = 2;
localparam int E1T_AVAIL_E3 = 3;
localparam int E1T_AVAIL_C = 4;
localparam int E1T_AREA = DATA_AREA + 'h400;  // r9, loads and stores of these tests
localparam int E1T_STREAM = DATA_AREA + 'h1000;  // r12, vector load stream

function automatic int e1time_spec_stall(int avail, bit in_r, int distance);
  int stall = avail - (in_r ? 0 : 1) - distance;
  return stall > 0 ? stall : 0;
endfunction

function automatic void e1time_put_word(int addr, logic [31:0] value);
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) iss_dmem[addr+k] = value[8*k+:8];
endfunction

function automatic longint e1time_commit(int pc);
  /* verilator unroll_disable */
  foreach (iss_commit_pc[i]) if (int'(iss_commit_pc[i]) == pc) return iss_commit_cycle[i];
  return -1;
endfunction

// Stall cycles between two committed bundles distance bundles apart.
function automatic void e1time_expect_stall(int producer, int consumer, int distance, int stall,
                                            string what);
  longint from = e1time_commit(producer);
  longint to = e1time_commit(consumer);
  if (from < 0 || to < 0) begin
    fail($sformatf("%s: bundle %04h or %04h did not commit", what, producer, consumer));
    return;
  end
  check(to - from - distance == stall, $sformatf("%s: %0d stall cycles, expected %0d", what,
                                                 to - from - distance, stall));
endfunction

// Every bundle from first to last committed one cycle after the one before.
function automatic void e1time_expect_stream(int first, int last, int bundles, string what);
  longint from = e1time_commit(first);
  longint to = e1time_commit(last);
  check(from >= 0 && to - from == bundles - 1,
        $sformatf("%s: %0d bundles took %0d cycles", what, bundles, to - from + 1));
endfunction

// R SOURCE MONITOR
// Counts issues in R whose overlap came from the store that allocates in E1 in that cycle.
int e1time_pending_hits = 0;

always @(posedge clk)
  if (rst_n && u_core.iss_issue_r && u_core.dec_ls_v_r && u_core.u_lsu.u_stbuf.pending_hit &&
      u_core.u_lsu.read_go_r)
    e1time_pending_hits <= e1time_pending_hits + 1;

// POST-MODIFY CHAIN
// Loads and stores step one pointer each in back-to-back bundles, and a branch compares the
// pointer right behind its last update.
task automatic test_e1time_pm_chain();
  int first;
  int last;
  int step;
  int branch;
  asm_prologue();
  void'(asm_b1(asm_movi(1, 0)));
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 1)));
  asm_li(9, E1T_AREA);
  asm_li(3, E1T_AREA + 'h400);
  asm_filler(4);
  first = asm_here();
  /* verilator unroll_disable */
  for (int i = 0; i < 24; i++) begin
    case (i % 4)
      0: last = asm_b1(asm_lw_pm(10 + i % 8, 9, 0, 4));
      1: last = asm_b1(asm_vld_pm(i % 8, 9, 0, 34));
      2: last = asm_b1(asm_lh_pm(10 + i % 8, 9, 0, -2));
      default: last = asm_b1(asm_sw_pm(10 + i % 8, 3, 0, 8));
    endcase
  end
  step = asm_b1(asm_lw_pm(20, 9, 0, 4));
  branch = asm_b1(asm_beq(9, 1, 2));
  void'(asm_b1(asm_addi(21, 21, 1)));
  asm_end();
  run_program();
  e1time_expect_stream(first, last, 24, "post-modify chain");
  e1time_expect_stall(step, branch, 1, e1time_spec_stall(E1T_AVAIL_E1, 1, 1),
                      "branch on the post-modified pointer");
endtask

// BASE, INDEX AND STORE DATA STALLS
// One producer kind per row, d = 1 to 4, against a base and an index (consumed in R) and the
// data of a store (consumed in E1).
task automatic test_e1time_base_stall();
  int producers[$];
  int consumers[$];
  int distances[$];
  int expects[$];
  string names[$];
  int hold_start;
  int slot = 0;
  string kind_names[4] = '{"alu", "mul", "vext", "load"};
  int kind_avail[4] = '{E1T_AVAIL_E2, E1T_AVAIL_E3, E1T_AVAIL_E3, E1T_AVAIL_C};
  string role_names[3] = '{"base", "index", "store data"};
  asm_prologue();
  asm_li(9, E1T_AREA);
  asm_li(5, E1T_AREA >> 2);
  void'(asm_b1(asm_movi(6, 4)));
  void'(asm_b1(asm_movi(7, 0)));
  asm_li(13, E1T_AREA + 'h40);
  void'(asm_b1(asm_vbcast(9, 13)));
  void'(asm_b1(asm_movi(14, 'h20)));
  void'(asm_b1(asm_vbcast(10, 14)));

  /* verilator unroll_disable */
  for (int role = 0; role < 3; role++)
  for (int kind = 0; kind < 4; kind++)
  for (int distance = 1; distance <= 4; distance++) begin
    int rd = 15 + distance;
    int producer;
    int consumer;
    int value_at = E1T_AREA + 'h200 + 4 * slot;
    // The produced value is an address for a base, a small offset for an index and any word
    // for store data.
    logic [31:0] value = role == 0 ? E1T_AREA + 'h40 : role == 1 ? 32'h20 : 32'h1234_0000 + slot;
    asm_filler(4);
    case (kind)
      0: producer = asm_b1(asm_addi(rd, role == 1 ? 7 : 13, role == 1 ? 'h20 : 0));
      1: producer = role == 1 ? asm_b1(asm_mul(rd, 6, 6)) : asm_b1(asm_mul(rd, 5, 6));
      2: producer = asm_b1(asm_vext(rd, role == 1 ? 10 : 9, 3));
      default: begin
        e1time_put_word(value_at, value);
        producer = asm_b1(asm_lw(rd, 9, 'h200 + 4 * slot));
      end
    endcase
    asm_filler(distance - 1);
    case (role)
      0: consumer = asm_b1(asm_lw(20, rd, 8));
      1: consumer = asm_b1(asm_lw_x(20, 9, rd));
      default: consumer = asm_b1(asm_sw(rd, 9, 'h600 + 4 * slot));
    endcase
    producers.push_back(producer);
    consumers.push_back(consumer);
    distances.push_back(distance);
    expects.push_back(e1time_spec_stall(kind_avail[kind], role < 2, distance));
    names.push_back($sformatf("%s to %s, d = %0d", kind_names[kind], role_names[role], distance));
    slot++;
  end
  asm_filler(4);
  asm_end();
  hold_start = hold_cycles;
  run_program();
  check(hold_cycles == hold_start, "an E1 hold disturbed the stall measurement");
  foreach (producers[i])
    e1time_expect_stall(producers[i], consumers[i], distances[i], expects[i], names[i]);
endtask

// LOAD BEHIND A STORE IN E1
// Each load overlaps the store of the bundle just before it, so its overlap comes from the
// entry that the store takes in that cycle. A vector load stream on its own pointer runs
// between the pairs.
task automatic test_e1time_store_in_e1();
  int pairs = 0;
  int hold_start;
  asm_prologue();
  asm_li(9, E1T_AREA);
  asm_li(12, E1T_STREAM);
  /* verilator unroll_disable */
  for (int i = 1; i < 8; i++) asm_li(9 + 8 + i % 4, $urandom);
  /* verilator unroll_disable */
  for (int round = 0; round < 4; round++) begin
    int base = 'h40 * round;
    void'(asm_b1(asm_sw(17, 9, base + 0)));
    void'(asm_b1(asm_lw(20, 9, base + 0)));
    void'(asm_b1(asm_vld_pm(1, 12, 0, 32)));
    void'(asm_b1(asm_sh(18, 9, base + 6)));
    void'(asm_b1(asm_lw(21, 9, base + 4)));
    void'(asm_b1(asm_vld_pm(2, 12, 0, 32)));
    void'(asm_b1(asm_sb(19, 9, base + 11)));
    void'(asm_b1(asm_lbu(22, 9, base + 11)));
    void'(asm_b1(asm_vld_pm(3, 12, 0, 32)));
    void'(asm_b1(asm_vst(1, 9, base + 'h102)));
    void'(asm_b1(asm_vld(4, 9, base + 'h120)));
    void'(asm_b1(asm_vst(2, 9, base + 'h202)));
    void'(asm_b1(asm_lh(23, 9, base + 'h220)));
    void'(asm_b1(asm_vld_pm(5, 12, 0, 32)));
    void'(asm_b1(asm_sw(17, 9, base + 'h300)));
    void'(asm_b1(asm_vld(6, 9, base + 'h2f0)));
    pairs += 6;
  end
  asm_end();
  hold_start = hold_cycles;
  e1time_pending_hits = 0;
  run_program();
  $display("MEASURE e1time_pending_hits %0d", e1time_pending_hits);
  check(e1time_pending_hits == pairs, $sformatf("%0d loads saw the store in E1, expected %0d",
                                                e1time_pending_hits, pairs));
  check(hold_cycles > hold_start, "no load held behind its store");
endtask

// HELD ACCESS WHILE ITS ENTRY DRAINS
// The load waits in E1 until the entry drains, and the drain needs the bank the load reads.
// A drain blocked by the held load never ends, so completion is the check.
task automatic test_e1time_held_drain();
  int hold_start;
  asm_prologue();
  asm_li(9, E1T_AREA);
  asm_li(12, E1T_STREAM);
  /* verilator unroll_disable */
  for (int round = 0; round < 3; round++) begin
    int base = 'h80 * round;
    // full word, sub-word merged by read-modify-write, and a nine-bank straddle
    void'(asm_b1(asm_sw(10, 9, base + 8)));
    void'(asm_b1(asm_addi(24, 24, 1)));
    void'(asm_b1(asm_lw(20, 9, base + 8)));
    void'(asm_b1(asm_sh(11, 9, base + 'h12)));
    void'(asm_b1(asm_vld(1, 9, base + 'h10)));
    void'(asm_b1(asm_vst(3, 9, base + 'h22)));
    void'(asm_b1(asm_vld_pm(4, 12, 0, 32)));
    void'(asm_b1(asm_vld(5, 9, base + 'h30)));
    void'(asm_b1(asm_vld_pm(6, 12, 0, 32)));
    void'(asm_b1(asm_vld_pm(7, 12, 0, 32)));
  end
  asm_end();
  hold_start = hold_cycles;
  run_program(4000);
  $display("MEASURE e1time_held_drain_holds %0d", hold_cycles - hold_start);
  check(hold_cycles > hold_start, "no load held on its entry");
endtask

// SUB-WORD STORES
// Partial stores read their end words in E1, so a partial store behind an overlapping store
// holds exactly as a load does.
task automatic test_e1time_subword();
  asm_prologue();
  asm_li(9, E1T_AREA);
  asm_li(10, 32'ha5c3_9617);
  asm_li(11, 32'h0f1e_2d3c);
  /* verilator unroll_disable */
  for (int offset = 0; offset < 8; offset++) begin
    int base = 'h40 * offset;
    void'(asm_b1(asm_sb(10, 9, base + offset)));
    void'(asm_b1(asm_sh(11, 9, base + (offset & 6))));
    void'(asm_b1(asm_lw(20, 9, base + 0)));
    void'(asm_b1(asm_vst(2, 9, base + 2 * offset + 2)));
    void'(asm_b1(asm_sb(10, 9, base + 2 * offset + 3)));
    void'(asm_b1(asm_sh(11, 9, base + 2 * offset + 32)));
    void'(asm_b1(asm_lhu(21, 9, base + 2 * offset + 32)));
    void'(asm_b1(asm_lbu(22, 9, base + 2 * offset + 3)));
  end
  asm_end();
  run_program(4000);
endtask

// INDEXED MODE
// The index is consumed in R like the base, and the post-modified pointer of the bundle just
// before reaches it without a stall.
task automatic test_e1time_indexed();
  int at[$];
  asm_prologue();
  asm_li(9, E1T_AREA);
  asm_li(4, E1T_AREA + 'h100);
  e1time_put_word(E1T_AREA + 'h80, 32'h24);
  asm_filler(4);
  at.push_back(asm_b1(asm_movi(3, 8)));
  at.push_back(asm_b1(asm_lw_x(20, 9, 3)));
  asm_filler(4);
  at.push_back(asm_b1(asm_lw(3, 9, 'h80)));
  at.push_back(asm_b1(asm_vld_x(1, 9, 3)));
  asm_filler(4);
  at.push_back(asm_b1(asm_lw_pm(21, 4, 0, 12)));
  at.push_back(asm_b1(asm_lw_x(22, 0, 4)));
  asm_filler(4);
  at.push_back(asm_b1(asm_addi(3, 3, 4)));
  void'(asm_b1(asm_addi(24, 24, 1)));
  at.push_back(asm_b1(asm_sw_x(20, 9, 3)));
  asm_filler(4);
  asm_end();
  run_program();
  e1time_expect_stall(at[0], at[1], 1, e1time_spec_stall(E1T_AVAIL_E2, 1, 1), "ALU index");
  e1time_expect_stall(at[2], at[3], 1, e1time_spec_stall(E1T_AVAIL_C, 1, 1), "loaded index");
  e1time_expect_stall(at[4], at[5], 1, e1time_spec_stall(E1T_AVAIL_E1, 1, 1),
                      "post-modified pointer as index");
  e1time_expect_stall(at[6], at[7], 2, e1time_spec_stall(E1T_AVAIL_E2, 1, 2),
                      "ALU index of a store, d = 2");
endtask

// CIRCULAR AND BIT-REVERSED CHAINS
// Loads step round a 40-byte buffer on generator 0, with the length written by MTC right
// before the first circular access. Stores would overlap the loads behind them and hold, so
// the chain holds loads only.
task automatic test_e1time_circ_chain();
  int first;
  int last;
  asm_prologue();
  asm_li(1, 32'h1);
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 1)));
  asm_li(1, E1T_AREA);
  void'(asm_b1(asm_mtc(LDSP_CR_AB0, 1)));
  asm_li(2, E1T_AREA + 'h10);
  void'(asm_b1(asm_movi(1, 40)));
  void'(asm_b1(asm_mtc(LDSP_CR_AL0, 1)));
  void'(asm_b1(asm_lw_pm(10, 2, 0, 12)));
  asm_filler(4);
  first = asm_here();
  /* verilator unroll_disable */
  for (int i = 0; i < 30; i++) begin
    case (i % 3)
      0: last = asm_b1(asm_lw_pm(11 + i % 8, 2, 0, 12));
      1: last = asm_b1(asm_vld_pm(i % 8, 2, 0, 8));
      default: last = asm_b1(asm_lh_pm(11 + i % 8, 2, 0, -4));
    endcase
  end
  asm_end();
  run_program();
  e1time_expect_stream(first, last, 30, "circular chain");
endtask

// Byte loads walk a 64-byte block in bit-reversed order on generator 1. Full-word stores on
// a linear pointer run between them, because a byte store would drain by read-modify-write
// and hold the loads on its bank.
task automatic test_e1time_bitrev_chain();
  int first;
  int last;
  asm_prologue();
  asm_li(1, {24'd0, 4'd6, 2'd0, 2'd2});
  void'(asm_b1(asm_mtc(LDSP_CR_AM1, 1)));
  asm_li(3, E1T_AREA + 'h800);
  asm_li(5, E1T_AREA + 'h900);
  asm_filler(4);
  first = asm_here();
  /* verilator unroll_disable */
  for (int i = 0; i < 64; i++) begin
    case (i % 4)
      0: last = asm_b1(asm_lbu_pm(12 + i % 4, 3, 1, 32));
      1: last = asm_b1(asm_lb_pm(12 + i % 4, 3, 1, 32));
      2: last = asm_b1(asm_sw_pm(20, 5, 0, 4));
      default: last = asm_b1(asm_lbu_pm(16, 3, 1, 32));
    endcase
  end
  asm_end();
  run_program();
  e1time_expect_stream(first, last, 64, "bit-reversed chain");
endtask

// UPSETS IN THE NEW E1 STATE
// One bit of a held access's registered address, pointer, bank set, read flag or overlap is
// flipped, the last one on a byte store that would take a store-buffer entry at the wrong
// word. The E1 parity check must turn each flip into a refetch, never a wrong result.
task automatic e1time_flip(int what);
  int waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!(u_core.u_lsu.ls_hold_e1 &&
                (u_core.u_lsu.ls_overlap_e1 & u_core.u_lsu.u_stbuf.valid) != 8'd0) && waited < 400);
  if (waited >= 400) begin
    fail($sformatf("no held access for flip %0d", what));
    return;
  end
  case (what)
    0: u_core.u_lsu.ls_overlap_e1 = u_core.u_lsu.ls_overlap_e1 & (u_core.u_lsu.ls_overlap_e1 - 8'd1);
    1: u_core.u_lsu.ls_addr_e1[3] = ~u_core.u_lsu.ls_addr_e1[3];
    2: u_core.u_lsu.ls_ptr_e1[4] = ~u_core.u_lsu.ls_ptr_e1[4];
    3: u_core.u_lsu.ls_read_e1_q = 1'b0;
    4: u_core.u_lsu.ls_bank_set_e1 = u_core.u_lsu.ls_bank_set_e1 ^ 16'h0100;
    default: u_core.u_lsu.ls_addr_e1[4] = ~u_core.u_lsu.ls_addr_e1[4];
  endcase
endtask

task automatic test_e1time_upset();
  int flips = 6;
  asm_prologue();
  asm_li(9, E1T_AREA);
  asm_li(10, 32'hdead_beef);
  /* verilator unroll_disable */
  for (int round = 0; round < flips; round++) begin
    int base = 'h80 * round;
    asm_li(4, E1T_AREA + base + 'h40);
    asm_filler(8);
    void'(asm_b1(asm_sw(10, 9, base + 'h40)));
    if (round == 2) void'(asm_b1(asm_lw_pm(20, 4, 0, 4)));
    else if (round == 5) void'(asm_b1(asm_sb(4, 9, base + 'h41)));
    else void'(asm_b1(asm_lw(20, 9, base + 'h40)));
    void'(asm_b1(asm_addi(21, 4, 0)));
    void'(asm_b1(asm_sw(20, 9, base + 'h44)));
    asm_filler(24);
  end
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
  /* verilator unroll_disable */
  for (int what = 0; what < flips; what++) begin
    e1time_flip(what);
    repeat (12) @(posedge clk);
    $display("flip %0d: %0d refetches", what, iss_refetches);
  end
  wait_until_halted(8000);
  settle();
  compare_state();
  check(iss_refetches == flips, $sformatf("%0d refetches for %0d flips", iss_refetches, flips));
endtask

// DISPATCH
task automatic e1time_test(input string name, output bit known);
  known = 1;
  case (name)
    "e1time_pm_chain": test_e1time_pm_chain();
    "e1time_base_stall": test_e1time_base_stall();
    "e1time_store_in_e1": test_e1time_store_in_e1();
    "e1time_held_drain": test_e1time_held_drain();
    "e1time_subword": test_e1time_subword();
    "e1time_indexed": test_e1time_indexed();
    "e1time_circ_chain": test_e1time_circ_chain();
    "e1time_bitrev_chain": test_e1time_bitrev_chain();
    "e1time_upset": test_e1time_upset();
    default: known = 0;
  endcase
endtask
