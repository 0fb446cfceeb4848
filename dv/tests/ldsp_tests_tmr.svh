// VOTED FLOP UPSETS
// Every run flips one flop of a voted triple, or one stage valid bit, for one cycle while a
// program runs, and the run must then end as the model does. The planted register or TCM
// upsets give the real squash, replay and repair that the 1 to 0 flips need.
localparam int TMR_WAIT = 3000;  // cycles to wait for the state a flip needs
localparam int TMR_EARLIEST = 40;  // cycles after the start, past the prologue's squash

typedef enum int {
  TMR_PLANT_NONE,
  TMR_PLANT_SRF,
  TMR_PLANT_VRF,
  TMR_PLANT_ACC,
  TMR_PLANT_DTCM
} tmr_plant_t;

string tmr_plant_names[5] = '{"none", "r15", "v7", "a1", "dtcm"};

function automatic logic [31:0] tmr_bundle_load(int i);
  return asm_lw(11, 8, 4 * (i % 8));
endfunction

// Dense four-slot bundles around a load-use pair, which leaves bubbles in every stage, and
// one reader of each planted word, which the run meets in its middle.
function automatic void tmr_program();
  asm_prologue();
  /* verilator unroll_disable */
  for (int i = 0; i < 30; i++)
  void'(asm_b4(asm_addi(10, 10, 1), tmr_bundle_load(i), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)));

  // bubbles
  void'(asm_b1(asm_lw(12, 8, 'h40)));
  void'(asm_b1(asm_add(13, 12, 12)));
  void'(asm_b1(asm_lw(12, 8, 'h44)));
  void'(asm_b1(asm_add(13, 12, 13)));

  // readers of the planted words
  void'(asm_b1(asm_add(16, 15, 10)));
  void'(asm_b1(asm_vadd(6, 7, 7)));
  void'(asm_b1(asm_vrd(5, 1, 0)));
  void'(asm_b1(asm_lw(17, 8, 'h100)));

  /* verilator unroll_disable */
  for (int i = 0; i < 30; i++)
  void'(asm_b4(asm_addi(10, 10, 1), tmr_bundle_load(i), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)));
  asm_end();
endfunction

task automatic tmr_plant(tmr_plant_t plant);
  case (plant)
    TMR_PLANT_SRF: upset_srf(15, 39'h1 << 6);
    TMR_PLANT_VRF: upset_vrf(7, 0, 39'h1 << 11);
    TMR_PLANT_ACC: upset_acc(1, 0, 47'h1 << 3);
    TMR_PLANT_DTCM: upset_dtcm((DATA_AREA + 'h100) / 4, 39'h1 << 20);
    default: ;
  endcase
endtask

task automatic tmr_start(tmr_plant_t plant);
  reset_core();
  load_program();
  load_data();
  tmr_plant(plant);
  clear_trace();
  iss_check_on = 1;
  start_core();
endtask

// Waits, just past an edge, for a cycle from TMR_EARLIEST on in which the bit of the triple
// has all three flops at the value given and, for a 1, the replay request acts as well.
task automatic tmr_wait_state(int triple, int index, bit value, bit with_replay, output bit found);
  int waited = 0;
  found = 0;
  while (!halted && waited < TMR_WAIT) begin
    @(posedge clk);
    #1;
    waited++;
    if (waited < TMR_EARLIEST) continue;
    if (tmr_flops(triple, index) != {3{value}}) continue;
    if (with_replay && tmr_flops(TMR_REQUEST_FIRST, 0) != 3'b111) continue;
    found = 1;
    return;
  end
endtask

// Nothing beyond the planted correction is logged, and the planted one replays once.
task automatic tmr_expect_clean(string what, tmr_plant_t plant);
  int previous = test_errors;
  wait_until_halted(4000);
  settle();
  compare_state();
  check(iss_replays == int'(plant != TMR_PLANT_NONE), $sformatf("%s: %0d replays", what, iss_replays
        ));
  check(iss_traps == 0 && iss_refetches == 0, $sformatf(
        "%s: %0d traps and %0d refetches", what, iss_traps, iss_refetches));
  expect_error_records();
  if (test_errors != previous || iss_check_errors != 0) $display("TMR %s failed", what);
endtask

// One flip of one flop. A flip to 1 lands where the bit is 0 everywhere, a flip to 0 where
// the plant has set it.
task automatic tmr_flip_run(int triple, int index, int flop, bit to_one, tmr_plant_t plant);
  string what = $sformatf(
      "%s[%0d].copy%0d_q %s (%s)",
      tmr_triples[triple].name,
      index,
      flop,
      to_one ? "0->1" : "1->0",
      tmr_plant_names[plant]
  );
  bit found;
  longint flipped;
  if (!tmr_present(triple)) begin
    fail($sformatf("%s: triple not in this build", what));
    return;
  end
  tmr_start(plant);
  tmr_wait_state(triple, index, !to_one, !to_one && triple < TMR_REQUEST_FIRST, found);
  if (!found) begin
    fail($sformatf("%s: the bit never reached %0d", what, !to_one));
    return;
  end
  flipped = cycle;
  tmr_flip(triple, index, flop);
  tmr_expect_clean(what, plant);
  $display("TMR %s flipped at cycle %0d", what, flipped);
endtask

// SQUASH COPIES
task automatic test_tmr_squash_copies();
  tmr_program();
  /* verilator unroll_disable */
  for (int triple = TMR_SQUASH_FIRST; triple < TMR_REQUEST_FIRST; triple++)
    for (int flop = 0; flop < 3; flop++) begin
      tmr_flip_run(triple, 0, flop, 1, TMR_PLANT_NONE);
      tmr_flip_run(triple, 0, flop, 0, TMR_PLANT_SRF);
    end
endtask

// REPLAY AND REPAIR REQUESTS
// Each request bit is set by the plant that it serves. The second queue entry fills only
// with two TCM repairs pending at once, so its bit is flipped only from 0 to 1.
task automatic test_tmr_replay_repair();
  tmr_plant_t request_plant[3] = '{TMR_PLANT_SRF, TMR_PLANT_VRF, TMR_PLANT_ACC};
  tmr_program();
  /* verilator unroll_disable */
  for (int flop = 0; flop < 3; flop++) begin
    tmr_flip_run(TMR_REQUEST_FIRST, 0, flop, 1, TMR_PLANT_NONE);
    tmr_flip_run(TMR_REQUEST_FIRST, 0, flop, 0, TMR_PLANT_SRF);
    for (int index = 0; index < 3; index++) begin
      tmr_flip_run(TMR_REQUEST_FIRST + 1, index, flop, 1, TMR_PLANT_NONE);
      tmr_flip_run(TMR_REQUEST_FIRST + 1, index, flop, 0, request_plant[index]);
    end
    tmr_flip_run(TMR_REQUEST_FIRST + 2, 0, flop, 1, TMR_PLANT_NONE);
    tmr_flip_run(TMR_REQUEST_FIRST + 2, 0, flop, 0, TMR_PLANT_DTCM);
    tmr_flip_run(TMR_REQUEST_FIRST + 2, 1, flop, 1, TMR_PLANT_NONE);
  end
endtask

// HOLD COPIES
// Every load of the program touches data TCM bank 5 and single DMA beats go to bank 5 rows
// in the DMA area, so E1 holds now and then.
task automatic tmr_hold_run(int triple, int flop, bit to_one);
  string what = $sformatf(
      "%s.copy%0d_q %s", tmr_triples[triple].name, flop, to_one ? "0->1" : "1->0"
  );
  int waited = 0;
  int beats = 0;
  bit found = 0;
  longint flipped;
  if (!tmr_present(triple)) begin
    fail($sformatf("%s: triple not in this build", what));
    return;
  end
  dma_setup();
  iss_check_on = 1;
  start_core();
  while (!halted && waited < TMR_WAIT && !found) begin
    @(posedge clk);
    #1;
    waited++;
    if (!to_one && waited % 3 == 0) begin
      void'(axi_write(HOLD_DMA_WORD + 'h40 * (beats % 16), 1, 2, AXI_INCR));
      beats++;
    end
    found = waited >= TMR_EARLIEST && tmr_flops(triple, 0) == {3{!to_one}};
  end
  if (!found) begin
    fail($sformatf("%s: the hold never reached %0d", what, !to_one));
    return;
  end
  flipped = cycle;
  tmr_flip(triple, 0, flop);
  wait_until_halted(4000);
  dma_finish();
  settle();
  compare_state();
  check(iss_replays == 0 && iss_traps == 0 && iss_refetches == 0, $sformatf(
        "%s: %0d replays, %0d traps, %0d refetches", what, iss_replays, iss_traps, iss_refetches));
  expect_error_records();
  $display("TMR %s flipped at cycle %0d after %0d beats", what, flipped, beats);
endtask

task automatic test_tmr_hold_copies();
  hold_setup();
  /* verilator unroll_disable */
  for (int i = 0; i < 80; i++) void'(asm_b1(hold_word(i)));
  asm_end();
  /* verilator unroll_disable */
  for (int triple = TMR_HOLD_FIRST; triple < TMR_HOLD_FIRST + 6; triple++)
    for (int flop = 0; flop < 3; flop++) begin
      tmr_hold_run(triple, flop, 1);
      tmr_hold_run(triple, flop, 0);
    end
endtask

// VALID BITS
// A flipped valid bit must be refetched as a parity error of its stage, or change nothing.
task automatic tmr_valid_run(int n, bit in_bubble);
  string what = $sformatf("%s in a %s", valid_names[n], in_bubble ? "bubble" : "bundle");
  int waited = 0;
  bit found = 0;
  longint flipped;
  logic [31:0] count;
  tmr_start(TMR_PLANT_NONE);
  while (!halted && waited < TMR_WAIT && !found) begin
    @(posedge clk);
    #1;
    waited++;
    found = waited >= TMR_EARLIEST && valid_now(n) == !in_bubble;
  end
  if (!found) begin
    fail($sformatf("%s: the stage never held one", what));
    return;
  end
  flipped = cycle;
  valid_upset(n);
  wait_until_halted(4000);
  settle();
  compare_state();
  read_errcnt(LDSP_ARR_PIPE, count);
  check(count <= 1, $sformatf("%s: %0d parity events", what, count));
  check(iss_refetches == count, $sformatf(
        "%s: %0d refetches for %0d parity events", what, iss_refetches, count));
  check(iss_replays == 0 && iss_traps == 0, $sformatf(
        "%s: %0d replays and %0d traps", what, iss_replays, iss_traps));
  /* verilator unroll_disable */
  for (int a = 0; a < LDSP_NARRAYS; a++)
    if (a != int'(LDSP_ARR_PIPE)) apb_expect(LDSP_APB_ERRCNT0 + 12'(4 * a), iss_errcnt[a]);
  if (count == 1) apb_expect(LDSP_APB_ELOG_INFO, {20'h0, 4'(LDSP_ARR_PIPE), 4'h1}, 32'hf1);
  $display("TMR %s flipped at cycle %0d: %s", what, flipped, count == 1 ? "refetched" : "masked");
endtask

task automatic test_tmr_valid_bits();
  tmr_program();
  /* verilator unroll_disable */
  for (int n = 0; n < VALID_BITS; n++) begin
    tmr_valid_run(n, 1);
    tmr_valid_run(n, 0);
  end
endtask

task automatic tmr_test(input string name, output bit known);
  known = 1;
  case (name)
    "tmr_squash_copies": test_tmr_squash_copies();
    "tmr_replay_repair": test_tmr_replay_repair();
    "tmr_hold_copies": test_tmr_hold_copies();
    "tmr_valid_bits": test_tmr_valid_bits();
    default: known = 0;
  endcase
endtask
