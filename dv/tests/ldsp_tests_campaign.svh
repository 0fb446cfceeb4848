// UPSET CAMPAIGN
// One run is one kernel with one single-bit upset at a random cycle. The seed draws the
// kernel, the array (in proportion to its bits), the word, the bit and the cycle. Register
// files and TCM words are flipped through the backdoor while the core is halted for a moment
// by APB, so that no read in flight races the flip and the model learns of it exactly. The
// pipeline parity registers and control words are flipped through the backdoor while the
// core runs. The fetch buffer and the store buffer have no backdoor here, so they take the
// APB injection.
localparam int CAMPAIGN_ARRAYS = 9;

typedef struct {
  logic [3:0] array;
  string name;
  int words;
  int width;
} campaign_array_t;

campaign_array_t campaign_table[CAMPAIGN_ARRAYS];

string campaign_parity[21] = '{
    "dec_r", "iss_e1", "iss_e2", "iss_e3", "iss_c", "sc_e1", "sc_e2", "sc_e3", "sc_c", "ls_e1",
    "ls_e2", "ls_e3", "ls_c", "vm_e1", "vm_e2", "vm_e3", "vm_c", "va_e1", "va_e2", "va_e3", "va_c"
};

// Cycles from the run request to the start of the sweep, measured on these programs.
int campaign_length[4] = '{4100, 480, 700, 700};
string campaign_kernel_name[4] = '{"fir", "fft", "dot", "random"};

function automatic void campaign_build_table();
  campaign_table[0] = '{LDSP_ARR_PTCM, "PTCM", 4096, 72};
  campaign_table[1] = '{LDSP_ARR_FBUF, "FBUF", 8, 72};
  campaign_table[2] = '{LDSP_ARR_PIPE, "PIPE", 21, 1};
  campaign_table[3] = '{LDSP_ARR_SRF, "SRF", 32, 39};
  campaign_table[4] = '{LDSP_ARR_VRF, "VRF", 128, 39};
  campaign_table[5] = '{LDSP_ARR_ACC, "ACC", 64, 47};
  campaign_table[6] = '{LDSP_ARR_DTCM, "DTCM", 16384, 39};
  campaign_table[7] = '{LDSP_ARR_STBUF, "STBUF", 80, 39};
  campaign_table[8] = '{LDSP_ARR_CTRL, "CTRL", 19, 39};
endfunction

function automatic int campaign_draw_array(bit even);
  longint total = 0;
  longint pick;
  if (even) return $urandom_range(CAMPAIGN_ARRAYS - 1);
  /* verilator unroll_disable */
  foreach (campaign_table[i]) total += campaign_table[i].words * campaign_table[i].width;
  pick = {$urandom, $urandom} % total;
  /* verilator unroll_disable */
  foreach (campaign_table[i]) begin
    longint bits = campaign_table[i].words * campaign_table[i].width;
    if (pick < bits) return i;
    pick -= bits;
  end
  return 0;
endfunction

function automatic int campaign_kernel(int kind);
  case (kind)
    0: return KERNEL_FIR;
    1: return KERNEL_FFT;
    2: return KERNEL_DOT;
    default: return KERNEL_RANDOM;
  endcase
endfunction

// Halts between bundles and waits for the store buffer to drain.
task automatic campaign_pause(output bit ended);
  apb_write(LDSP_APB_CTRL, 32'h2);
  wait_until_halted(2000);
  repeat (20) @(posedge clk);
  ended = int'(iss_pc) == kernel_halt_pc + 4 || fatal;
endtask

task automatic campaign_flip(logic [3:0] array, int word, int bit_index);
  logic [71:0] mask = 72'h1 << bit_index;
  case (array)
    LDSP_ARR_PTCM: upset_ptcm(word, mask);
    LDSP_ARR_SRF: upset_srf(word, mask[38:0]);
    LDSP_ARR_VRF: upset_vrf(word / 8, word % 8, mask[38:0]);
    LDSP_ARR_ACC: upset_acc(word / 16, word % 16, mask[46:0]);
    default: begin
      flip_dtcm(word, mask[38:0]);
      iss_flip_dword(word, mask[38:0]);
    end
  endcase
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

// One upset at a given place and cycle, on the program and data of the seed.
task automatic campaign_run(int seed, int kind, int pick, int word, int bit_index, int at_cycle);
  int kernel = campaign_kernel(kind);
  logic [3:0] array = campaign_table[pick].array;
  int limit;
  bit ended = 0;
  bit hang = 0;
  bit found = 0;
  bit read_in_run = 0;
  bit late = 0;
  int data_errors = 0;
  logic [31:0] count;
  logic [31:0] trec;
  string location;
  string outcome;
  longint started;
  longint run_start;
  longint run_cycles;

  case (array)
    LDSP_ARR_VRF: location = $sformatf("v%0d.granule%0d", word / 8, word % 8);
    LDSP_ARR_ACC: location = $sformatf("a%0d.lane%0d", word / 16, word % 16);
    LDSP_ARR_SRF: location = $sformatf("r%0d", word);
    LDSP_ARR_PTCM: location = $sformatf("%04h", 8 * word);
    LDSP_ARR_DTCM: location = $sformatf("%04h", 4 * word);
    LDSP_ARR_STBUF: location = $sformatf("entry%0d.field%0d", word / 10, word % 10);
    LDSP_ARR_FBUF: location = $sformatf("entry%0d.word%0d", word / 2, word % 2);
    LDSP_ARR_PIPE: location = campaign_parity[word];
    default: location = $sformatf("word%0d", word);
  endcase
  max_cycles = 400000;

  // run up to the upset
  kernel_run_start(kernel, seed, 500, 5);
  started = cycle;
  run_start = cycle;
  while (cycle - started < at_cycle && !halted) @(posedge clk);
  late = halted;
  case (array)
    LDSP_ARR_PIPE: upset_parity(campaign_parity[word]);
    LDSP_ARR_CTRL: begin
      #1;
      upset_ctrl(word, 39'h1 << bit_index);
    end
    LDSP_ARR_FBUF: inject_arm(array, word, 72'h1 << bit_index);
    LDSP_ARR_STBUF: inject_arm(array, (word / 10) * 16 + word % 10, 72'h1 << bit_index);
    default: begin
      campaign_pause(ended);
      campaign_flip(array, word, bit_index);
      if (!ended) start_core();
      late = late || ended;
    end
  endcase

  // end of the run, with a watchdog on the core
  limit = 20 * campaign_length[kind] + 20000;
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
      LDSP_ARR_PIPE, LDSP_ARR_CTRL, LDSP_ARR_FBUF, LDSP_ARR_STBUF: begin
        logic [3:0] logged = (array == LDSP_ARR_FBUF) ? LDSP_ARR_PTCM : array;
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
        if (array == LDSP_ARR_PIPE)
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
  else if (late && array != LDSP_ARR_PTCM && array != LDSP_ARR_DTCM) outcome = "late";
  else outcome = "overwritten";
  $display("CAMPAIGN seed=%0d kernel=%s array=%s location=%s bit=%0d cycle=%0d run=%0d class=%s",
           seed, campaign_kernel_name[kind], campaign_table[pick].name, location, bit_index,
           at_cycle, run_cycles, outcome);
  if (outcome == "hang") fail("core did not halt after the upset");
  inject_tell_model = 0;
endtask

// The seed draws the kernel, the array, the word, the bit and the cycle, in this order.
task automatic campaign_draw(int seed, output int kind, output int pick, output int word,
                             output int bit_index, output int at_cycle);
  void'($urandom(seed * 104729 + 17));
  kind = $urandom_range(3);
  pick = campaign_draw_array($test$plusargs("CAMPAIGN_EVEN"));
  word = $urandom_range(campaign_table[pick].words - 1);
  bit_index = $urandom_range(campaign_table[pick].width - 1);
  at_cycle = $urandom_range(20, campaign_length[kind]);
endtask

// CAMPAIGN FINDINGS
// A failing seed of the full campaign is kept as a named test with its draw spelled out.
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
    '{"campaign_acc_lane", 7552, 3, 5, 58, 17, 636}
};

task automatic campaign_test(input string name, output bit known);
  int seed = 0;
  int kind;
  int pick;
  int word;
  int bit_index;
  int at_cycle;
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
    if (known) campaign_draw(seed, kind, pick, word, bit_index, at_cycle);
  end
  if (known) campaign_run(seed, kind, pick, word, bit_index, at_cycle);
endtask
