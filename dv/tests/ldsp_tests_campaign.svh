// UPSET CAMPAIGN
// One run is one kernel with one single-bit upset at a random cycle. The seed draws the
// kernel, the array (in proportion to its bits), the word, the bit and the point of the run
// at which the upset lands. Register files, accumulators and TCM words are flipped through
// the backdoor at that clock edge while the core runs, and so are the pipeline registers
// that parity covers and the control words. The fetch buffer and the store buffer have no
// backdoor here, so they take the APB injection. The voted triples and the stage valid bits
// are classes of their own, flipped for one cycle like the pipeline registers.
localparam logic [3:0] CAMPAIGN_SQUASH = 4'd10;
localparam logic [3:0] CAMPAIGN_REQUEST = 4'd11;
localparam logic [3:0] CAMPAIGN_VALID = 4'd12;
localparam logic [3:0] CAMPAIGN_HOLD = 4'd13;
localparam int CAMPAIGN_OLD_ARRAYS = 9;
localparam int CAMPAIGN_ARRAYS = 13;

typedef struct {
  logic [3:0] array;
  string name;
  int words;
  int width;
} campaign_array_t;

campaign_array_t campaign_table[CAMPAIGN_ARRAYS];

string campaign_kernel_name[4] = '{"fir", "fft", "dot", "random"};

logic [7:0] campaign_image[65536];  // data TCM image of the seed, for the second run

function automatic void campaign_build_table();
  campaign_table[0] = '{LDSP_ARR_PTCM, "PTCM", 4096, 72};
  campaign_table[1] = '{LDSP_ARR_FBUF, "FBUF", 8, 72};
  campaign_table[2] = '{LDSP_ARR_PIPE, "PIPE", 1, pipe_bits()};
  campaign_table[3] = '{LDSP_ARR_SRF, "SRF", 32, 39};
  campaign_table[4] = '{LDSP_ARR_VRF, "VRF", 128, 39};
  campaign_table[5] = '{LDSP_ARR_ACC, "ACC", 64, 47};
  campaign_table[6] = '{LDSP_ARR_DTCM, "DTCM", 16384, 39};
  campaign_table[7] = '{LDSP_ARR_STBUF, "STBUF", 80, 39};
  campaign_table[8] = '{LDSP_ARR_CTRL, "CTRL", 19, 39};
  campaign_table[9] = '{CAMPAIGN_SQUASH, "SQUASH", 8, 3};
  campaign_table[10] = '{CAMPAIGN_REQUEST, "REQ", 6, 3};
  campaign_table[11] = '{CAMPAIGN_VALID, "VALID", VALID_BITS, 1};
  campaign_table[12] = '{CAMPAIGN_HOLD, "HOLD", 6, 3};
endfunction

function automatic longint campaign_bits(int first, int last);
  longint total = 0;
  /* verilator unroll_disable */
  for (int i = first; i <= last; i++) total += campaign_table[i].words * campaign_table[i].width;
  return total;
endfunction

// Triple and bit of a word of the SQUASH, REQ and HOLD classes. REQ words are the replay
// request, the three flop-file requests and the two queue valid bits.
function automatic void campaign_triple(logic [3:0] array, int word, output int triple,
                                        output int index);
  index = 0;
  case (array)
    CAMPAIGN_SQUASH: triple = TMR_SQUASH_FIRST + word;
    CAMPAIGN_HOLD: triple = TMR_HOLD_FIRST + word;
    default: begin
      triple = TMR_REQUEST_FIRST + ((word == 0) ? 0 : (word < 4) ? 1 : 2);
      index = (word == 0) ? 0 : (word < 4) ? word - 1 : word - 4;
    end
  endcase
endfunction

function automatic int campaign_draw_array(bit even);
  longint total = campaign_bits(0, CAMPAIGN_OLD_ARRAYS - 1);
  longint pick;
  if (even) return $urandom_range(CAMPAIGN_ARRAYS - 1);
  pick = {$urandom, $urandom} % total;
  /* verilator unroll_disable */
  for (int i = 0; i < CAMPAIGN_OLD_ARRAYS; i++) begin
    longint bits = campaign_table[i].words * campaign_table[i].width;
    if (pick < bits) return i;
    pick -= bits;
  end
  return 0;
endfunction

// The voted flops and valid bits came after the stored arrays. They take a seed over with
// the share of their bits in a draw of their own, made after the others, so the seeds of
// the stored arrays keep their draws.
function automatic int campaign_draw_late(int pick);
  longint late = campaign_bits(CAMPAIGN_OLD_ARRAYS, CAMPAIGN_ARRAYS - 1);
  longint roll = {$urandom, $urandom} % (campaign_bits(0, CAMPAIGN_OLD_ARRAYS - 1) + late);
  if (roll >= late) return pick;
  /* verilator unroll_disable */
  for (int i = CAMPAIGN_OLD_ARRAYS; i < CAMPAIGN_ARRAYS; i++) begin
    longint bits = campaign_table[i].words * campaign_table[i].width;
    if (roll < bits) return i;
    roll -= bits;
  end
  return pick;
endfunction

function automatic int campaign_kernel(int kind);
  case (kind)
    0: return KERNEL_FIR;
    1: return KERNEL_FFT;
    2: return KERNEL_DOT;
    default: return KERNEL_RANDOM;
  endcase
endfunction

// RUNNING UPSETS
// The flip of a stored word lands at a clock edge while the core runs. A bundle that read
// the word before that edge and commits after it used the old value, so the model learns of
// the flip only once the bundles past the read point of that array have committed. A
// squash on the way ends the wait early, because the squashed bundles read again.
function automatic void campaign_flip_now(logic [3:0] array, int word, logic [71:0] mask);
  case (array)
    LDSP_ARR_PTCM: write_pword(word, read_pword(word) ^ mask);
    LDSP_ARR_SRF: flip_srf(word, mask[38:0]);
    LDSP_ARR_VRF: flip_vrf(word, mask[38:0]);
    LDSP_ARR_ACC: flip_acc(word, mask[46:0]);
    default: flip_dtcm_word(word, mask[38:0]);
  endcase
endfunction

function automatic void campaign_tell_model(logic [3:0] array, int word, logic [71:0] mask);
  case (array)
    LDSP_ARR_PTCM: iss_flip_pword(word, mask);
    LDSP_ARR_SRF: iss_flip_sreg(word, mask[38:0]);
    LDSP_ARR_VRF: iss_flip_vreg(word / 8, word % 8, mask[38:0]);
    LDSP_ARR_ACC: iss_flip_acc(word / 16, word % 16, mask[46:0]);
    default: iss_flip_dword(word, mask[38:0]);
  endcase
endfunction

// Stored code word against the encoding of the model's value.
function automatic logic [71:0] campaign_stored_diff(logic [3:0] array, int word);
  logic [31:0] data;
  logic [39:0] lane;
  logic [63:0] pair;
  case (array)
    LDSP_ARR_PTCM: begin
      pair = {iss_pmem[2*word+1], iss_pmem[2*word]};
      return read_pword(word) ^ {secded_check(64, pair), pair};
    end
    LDSP_ARR_SRF: begin
      data = iss_sreg[word];
      return {33'h0, u_core.u_srf.srf_mem_q[word] ^ {secded_check(32, {32'h0, data})[6:0], data}};
    end
    LDSP_ARR_VRF: begin
      data = iss_vreg[word/8][32*(word%8)+:32];
      return {33'h0, u_core.u_vrf.vrf_mem_q[word] ^ {secded_check(32, {32'h0, data})[6:0], data}};
    end
    LDSP_ARR_ACC: begin
      lane = iss_acc[word/16][40*(word%16)+:40];
      return {25'h0, u_core.u_acc.acc_mem_q[word] ^ {secded_check(40, {24'h0, lane})[6:0], lane}};
    end
    default: begin
      data = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1], iss_dmem[4*word]};
      return {33'h0, dtcm_word_now(word) ^ {secded_check(32, {32'h0, data})[6:0], data}};
    end
  endcase
endfunction

// Bundles that have passed the read point of the array. Register files are read in R, the
// accumulators in E2 and the data TCM at the edge that ends E1. Program words are checked
// in D, and the flip waits until no fetched copy of its line is left ahead of D.
function automatic int campaign_past_read(logic [3:0] array);
  int past = int'(u_core.iss_v_c) + int'(u_core.iss_v_e3);
  if (array == LDSP_ARR_ACC) return past;
  past += int'(u_core.iss_v_e2);
  if (array == LDSP_ARR_DTCM) return past;
  past += int'(u_core.iss_v_e1);
  if (array == LDSP_ARR_PTCM) past += int'(u_core.dec_v_r);
  return past;
endfunction

function automatic int campaign_squashes();
  return iss_traps + iss_irqs + iss_refetches + iss_replay_marks + iss_halt_cycle.size();
endfunction

// A program line sits in a fetch-buffer entry or is captured into one at the next edge.
function automatic bit campaign_line_held(int line);
  logic [2:0] head = u_core.u_fetch.u_buf.head_q;
  logic [2:0] tail = u_core.u_fetch.u_buf.tail_q;
  logic [10:0] want = 11'(line);
  logic [10:0] held;
  logic [10:0] captured = u_core.u_fetch.u_buf.fe_cap_line;
  if (u_core.u_fetch.u_buf.fe_cap0 && captured == want) return 1;
  if (u_core.u_fetch.u_buf.fe_cap1 && captured + 11'd1 == want) return 1;
  /* verilator unroll_disable */
  for (logic [2:0] entry = head; entry != tail; entry++) begin
    case (entry[1:0])
      2'd0: held = u_core.u_fetch.u_buf.g_entry[0].line_q;
      2'd1: held = u_core.u_fetch.u_buf.g_entry[1].line_q;
      2'd2: held = u_core.u_fetch.u_buf.g_entry[2].line_q;
      default: held = u_core.u_fetch.u_buf.g_entry[3].line_q;
    endcase
    if (held == want) return 1;
  end
  return 0;
endfunction

// One flip of a stored word at this edge. The stored word is then compared with the model
// at the boundary: still flipped, the model takes the flip; already rewritten, the upset was
// overwritten in flight. A data TCM word can differ by more while a committed store to it
// waits in the store buffer, so that case waits for the drain.
task automatic campaign_upset_running(logic [3:0] array, int word, int bit_index,
                                      output int deferred);
  logic [71:0] mask = 72'h1 << bit_index;
  logic [71:0] diff;
  int boundary;
  int squashes;
  int waited = 0;
  deferred = 0;
  #1;
  while (array == LDSP_ARR_PTCM && !halted && campaign_line_held(word / 2) && deferred < 5000)
  begin
    @(posedge clk);
    #1;
    deferred++;
  end
  campaign_flip_now(array, word, mask);
  if (halted) begin
    campaign_tell_model(array, word, mask);
    return;
  end

  boundary = iss_commits + campaign_past_read(array);
  squashes = campaign_squashes();
  while (iss_commits < boundary && campaign_squashes() == squashes && !halted) begin
    @(posedge clk);
    #1;
  end
  diff = campaign_stored_diff(array, word);
  while (diff != mask && diff != 0 && waited < 1000) begin
    @(posedge clk);
    #1;
    waited++;
    diff = campaign_stored_diff(array, word);
  end
  if (diff == mask) campaign_tell_model(array, word, mask);
  else if (diff != 0) fail($sformatf("stored word differs from the model by %0h after the upset", diff));
endtask

// Ends a TCM upset that no read found with one scrubber pass over that TCM on every tenth
// seed, and with a DMA read of the word on the others, which is much shorter.
task automatic campaign_scrub(logic [3:0] array, int word, bit by_scrubber, output bit found);
  bit program_walk = array == LDSP_ARR_PTCM;
  logic [71:0] mask = program_walk ? iss_pword_flip[word] : {33'h0, iss_dword_flip[word]};
  int k = program_walk ? 64 : 32;
  logic [7:0] syndrome = flip_syndrome(k, mask);
  bit ue = !syndrome_correctable(k, syndrome);
  logic [31:0] previous;
  logic [31:0] current;
  found = 0;
  if (syndrome == 0) return;
  read_errcnt(array, previous);
  if (by_scrubber) begin
    apb_write(LDSP_APB_SCRUB_CTRL, program_walk ? SCRUB_PEN : SCRUB_DEN);
    scrub_wait_pass(program_walk, 1, program_walk ? 12000 : 40000);
    apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  end else begin
    axi_abort();
    axi_gap_pct = 0;
    axi_stall_pct = 0;
    void'(axi_read(program_walk ? LDSP_AXI_PTCM_BASE + 8 * word : 4 * word, 1, 2, AXI_INCR));
    axi_wait_idle();
    check(axi_errors == 0, "DMA read of the upset word differs from the image");
    repeat (10) @(posedge clk);
  end
  read_errcnt(array, current);
  found = current == previous + 1;
  check(found, $sformatf("%s counted %0d events for the upset word", by_scrubber ?
                         "scrubber pass" : "DMA read", current - previous));
  log_event(log_info(ue, array, by_scrubber ? LDSP_SRC_SCRUB : LDSP_SRC_DMA, 0, syndrome),
            program_walk ? 8 * word : 4 * word, 15'h0, 0);
  if (ue) iss_errirq = 1;
  else if (program_walk) iss_pword_flip[word] = '0;
  else iss_dword_flip[word] = '0;
  if (!ue && program_walk)
    check(read_pword(word) === ptcm_clean(word), "program word left uncorrected");
  if (!ue && !program_walk) begin
    read_data_now();
    check(dtcm_seen[word] === dtcm_clean(word), "data word left uncorrected");
  end
endtask

// Loads the seed's program and data and starts the core. The data TCM image is kept, so
// that the same program can run a second time from the same state.
task automatic campaign_launch(bit first);
  if (first) begin
    /* verilator unroll_disable */
    for (int a = 0; a < 65536; a++) campaign_image[a] = iss_dmem[a];
  end else begin
    /* verilator unroll_disable */
    for (int a = 0; a < 65536; a++) iss_dmem[a] = campaign_image[a];
  end
  reset_core();
  load_program();
  load_data();
  clear_trace();
  inject_tell_model = 1;
  iss_check_on = 1;
  start_core();
endtask

// One upset at a given place and point of the run, on the program and data of the seed.
// The program first runs once without an upset, which gives the length of the run. The
// upset cycle is then the drawn share of that length, or a given cycle for a named case.
task automatic campaign_run(int seed, int kind, int pick, int word, int bit_index,
                            int at_cycle, int share);
  int kernel = campaign_kernel(kind);
  logic [3:0] array = campaign_table[pick].array;
  int limit;
  int deferred = 0;
  bit ended = 0;
  bit hang = 0;
  bit found = 0;
  bit read_in_run = 0;
  bit late = 0;
  int data_errors = 0;
  int field;
  int field_bit;
  int triple;
  int triple_bit;
  logic [31:0] count;
  logic [31:0] trec;
  string location;
  string outcome;
  longint started;
  longint run_start;
  longint run_cycles;
  longint length;

  case (array)
    LDSP_ARR_VRF: location = $sformatf("v%0d.granule%0d", word / 8, word % 8);
    LDSP_ARR_ACC: location = $sformatf("a%0d.lane%0d", word / 16, word % 16);
    LDSP_ARR_SRF: location = $sformatf("r%0d", word);
    LDSP_ARR_PTCM: location = $sformatf("%04h", 8 * word);
    LDSP_ARR_DTCM: location = $sformatf("%04h", 4 * word);
    LDSP_ARR_STBUF: location = $sformatf("entry%0d.field%0d", word / 10, word % 10);
    LDSP_ARR_FBUF: location = $sformatf("entry%0d.word%0d", word / 2, word % 2);
    LDSP_ARR_PIPE: begin
      pipe_locate(bit_index, field, field_bit);
      location = $sformatf("%s.%s[%0d]", pipe_fields[field].register, pipe_fields[field].field,
                           field_bit);
    end
    CAMPAIGN_SQUASH, CAMPAIGN_REQUEST, CAMPAIGN_HOLD: begin
      campaign_triple(array, word, triple, triple_bit);
      location = $sformatf("%s[%0d].copy%0d_q", tmr_triples[triple].name, triple_bit, bit_index);
    end
    CAMPAIGN_VALID: location = valid_names[word];
    default: location = $sformatf("word%0d", word);
  endcase
  max_cycles = 400000;

  // run without an upset for the length
  prepare_memories(seed);
  build_kernel(kernel, 500, 5);
  campaign_launch(1);
  started = cycle;
  while (!halted && cycle - started < 200000) @(posedge clk);
  length = cycle - started;
  check(halted, "core did not halt in the run without an upset");
  check(iss_check_errors == 0, "run without an upset differs from the model");
  if (at_cycle < 0) at_cycle = 20 + int'(longint'(share) * (length - 20) / 1_000_000);

  // run up to the upset
  campaign_launch(0);
  started = cycle;
  run_start = cycle;
  while (cycle - started < at_cycle && !halted) @(posedge clk);
  late = halted;
  case (array)
    LDSP_ARR_PIPE: upset_pipe(bit_index);
    CAMPAIGN_SQUASH, CAMPAIGN_REQUEST, CAMPAIGN_HOLD: begin
      #1;
      tmr_flip(triple, triple_bit, bit_index);
    end
    CAMPAIGN_VALID: begin
      #1;
      valid_upset(word);
    end
    LDSP_ARR_CTRL: begin
      #1;
      upset_ctrl(word, 39'h1 << bit_index);
    end
    LDSP_ARR_FBUF: inject_arm(array, word, 72'h1 << bit_index);
    LDSP_ARR_STBUF: inject_arm(array, (word / 10) * 16 + word % 10, 72'h1 << bit_index);
    default: begin
      campaign_upset_running(array, word, bit_index, deferred);
      late = late || (deferred != 0 && halted);
    end
  endcase

  // end of the run, with a watchdog on the core
  limit = 20 * int'(length) + 20000;
  started = cycle;
  while (!halted && cycle - started < limit) @(posedge clk);
  hang = !halted;
  run_cycles = cycle - run_start;
  settle();

  // a last read of a TCM word that nothing read, then the end state and kernel outputs
  read_in_run = iss_errcnt[array] != 0;
  if (!hang && (array == LDSP_ARR_PTCM || array == LDSP_ARR_DTCM))
    campaign_scrub(array, word, seed % 10 == 0, found);
  data_errors = iss_check_errors;
  if (!hang) begin
    int previous = test_errors;
    compare_state();
    if (kernel != KERNEL_RANDOM && iss_trec_info == 0 && !fatal) check_outputs(kernel);
    data_errors += test_errors - previous;
  end

  if (!hang) begin
    case (array)
      CAMPAIGN_SQUASH, CAMPAIGN_REQUEST, CAMPAIGN_HOLD: begin
        expect_model_log("campaign");
        check(iss_replay_marks == 0 && iss_refetches == 0,
              $sformatf("%0d replays and %0d refetches for one voted flop", iss_replay_marks,
                        iss_refetches));
      end
      LDSP_ARR_PIPE, LDSP_ARR_CTRL, LDSP_ARR_FBUF, LDSP_ARR_STBUF, CAMPAIGN_VALID: begin
        logic [3:0] logged = (array == LDSP_ARR_FBUF) ? LDSP_ARR_PTCM :
            (array == CAMPAIGN_VALID) ? LDSP_ARR_PIPE : array;
        read_errcnt(logged, count);
        check(count <= 1, $sformatf("%0d events for one upset", count));
        if (count == 1) begin
          logic [31:0] info;
          read_apb(LDSP_APB_ELOG_INFO, info);
          check(info[7:4] == logged && !info[2], $sformatf("upset logged as %08h", info));
          if (array == LDSP_ARR_CTRL)
            check(info[23:16] == flip_syndrome(32, 72'h1 << bit_index),
                  $sformatf("control word syndrome %02h", info[23:16]));
        end
        /* verilator unroll_disable */
        for (int a = 0; a < LDSP_NARRAYS; a++)
        if (a != int'(logged)) apb_expect(LDSP_APB_ERRCNT0 + 12'(4 * a), iss_errcnt[a]);
        apb_expect(LDSP_APB_TREC_INFO, iss_trec_info);

        // Every committed control word is checked in every cycle, so its upset is always
        // found. Only a fetched word replays, and only a parity or PC check refetches.
        if (array == LDSP_ARR_CTRL) check(count == 1, "control word upset never logged");
        check(iss_replay_marks <= ((array == LDSP_ARR_FBUF) ? count : 0),
              $sformatf("%0d replays for one upset", iss_replay_marks));
        if (array == LDSP_ARR_PIPE || array == CAMPAIGN_VALID)
          check(iss_refetches == count, $sformatf("%0d refetches for one parity upset",
                                                  iss_refetches));
        else
          check(iss_refetches <= ((array == LDSP_ARR_CTRL) ? 1 : 0),
                $sformatf("%0d refetches for one upset", iss_refetches));
        found = count == 1;
        read_in_run = found;
      end
      default: begin
        expect_model_log("campaign");
        check(iss_replay_marks <= 1 && iss_refetches == 0,
              $sformatf("%0d replays and %0d refetches for one upset", iss_replay_marks,
                        iss_refetches));
        found = found || iss_errcnt[array] != 0;
      end
    endcase
  end
  read_apb(LDSP_APB_TREC_INFO, trec);

  // CLASSIFICATION
  // A run counts as corrected only when the program itself read the upset word. A TCM word
  // found only by the closing scrubber pass or DMA read is swept. Any failed check that is
  // not a data difference, from the start of the run on, is a log or check failure.
  if (hang) outcome = "hang";
  else if (data_errors != 0) outcome = "silent";
  else if (test_errors + u_apb.errors != 0) outcome = "log";
  else if (trec[0] || fatal) outcome = "trapped";
  else if (found && read_in_run) outcome = "corrected";
  else if (found) outcome = "swept";
  else if (array == CAMPAIGN_SQUASH || array == CAMPAIGN_REQUEST || array == CAMPAIGN_HOLD)
    outcome = "voted";
  else if (late && array != LDSP_ARR_PTCM && array != LDSP_ARR_DTCM) outcome = "late";
  else outcome = "overwritten";
  location = $sformatf("CAMPAIGN seed=%0d kernel=%s array=%s location=%s bit=%0d", seed,
                       campaign_kernel_name[kind], campaign_table[pick].name, location,
                       (array == LDSP_ARR_PIPE) ? field_bit : bit_index);
  $display("%s cycle=%0d flip=%0d length=%0d run=%0d class=%s", location, at_cycle,
           at_cycle + deferred, length, run_cycles, outcome);
  if (outcome == "hang") fail("core did not halt after the upset");
  inject_tell_model = 0;
endtask

// The seed draws the kernel, the array, the word, the bit and the point of the run in
// millionths of its length, in this order.
task automatic campaign_draw(int seed, output int kind, output int pick, output int word,
                             output int bit_index, output int share);
  void'($urandom(seed * 104729 + 17));
  kind = $urandom_range(3);
  pick = campaign_draw_array($test$plusargs("CAMPAIGN_EVEN"));
  word = $urandom_range(campaign_table[pick].words - 1);
  bit_index = $urandom_range(campaign_table[pick].width - 1);
  share = $urandom_range(999_999);
  if (!$test$plusargs("CAMPAIGN_EVEN")) begin
    int late = campaign_draw_late(pick);
    if (late != pick) begin
      pick = late;
      word = $urandom_range(campaign_table[pick].words - 1);
      bit_index = $urandom_range(campaign_table[pick].width - 1);
    end
  end
endtask

// NAMED CASES
// A failing seed of a full campaign is kept as a named test with its draw spelled out, and
// so are upsets placed on a read or a write in flight during the FIR loop.
typedef struct {
  string name;
  int seed;
  int kind;
  int pick;
  int word;
  int bit_index;
  int at_cycle;
} campaign_case_t;

campaign_case_t campaign_cases[$] = '{
    // flip in the slot field of a sweep store's only syllable
    '{"campaign_fetch_slot", 5308, 2, 0, 89, 30, 653},
    // flip in an even accumulator lane ahead of a CMULR, which overwrites it
    '{"campaign_acc_lane", 7552, 3, 5, 58, 17, 636},
    // loop-body program word while its line is in the fetch buffer, so the flip waits
    '{"campaign_race_fetch", 1, 0, 0, 12, 5, 1784},
    // r9, a load pointer that a bundle in flight reads and post-modifies
    '{"campaign_race_pointer", 1, 0, 3, 9, 3, 1788},
    // v14 granule 3, FIR taps read by the loop body in flight
    '{"campaign_race_taps", 1, 0, 4, 115, 7, 1790},
    // output word with its committed store still in the store buffer
    '{"campaign_race_drain", 1, 0, 6, 2257, 9, 1791}
};

task automatic campaign_test(input string name, output bit known);
  int seed = 0;
  int kind;
  int pick;
  int word;
  int bit_index;
  int at_cycle = -1;
  int share = 0;
  campaign_build_table();
  known = 0;
  foreach (campaign_cases[i])
  if (campaign_cases[i].name == name) begin
    known = 1;
    seed = campaign_cases[i].seed;
    kind = campaign_cases[i].kind;
    pick = campaign_cases[i].pick;
    word = campaign_cases[i].word;
    bit_index = campaign_cases[i].bit_index;
    at_cycle = campaign_cases[i].at_cycle;
  end
  if (!known && name.len() >= 11 && name.substr(0, 9) == "campaign_s") begin
    seed = name.substr(10, name.len() - 1).atoi();
    known = seed > 0;
    if (known) campaign_draw(seed, kind, pick, word, bit_index, share);
  end
  if (known) campaign_run(seed, kind, pick, word, bit_index, at_cycle, share);
endtask
