// DRAIN CORRECTIONS
// The flip lands when the bundle ahead of the store commits, after the store's check read,
// so the drain's merge is the first read to find it. The model executes the store at commit
// and would take the flip for its check read, so it is told of the flips after the run, in
// the order in which the log keeps them.
function automatic void asm_weak_vector_store(int addr);
  asm_prologue();
  asm_li(1, addr);
  void'(asm_b1(asm_vld(3, 1, 64)));
  void'(asm_b1(asm_loopi(0, 40, 1)));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b1(asm_vst(3, 1, 0)));
  asm_filler(30);
  asm_end();
endfunction

task automatic weak_drain_run(int words[$], logic [38:0] masks[$], int store_at, string what);
  review_start();
  wait_commit_of(store_at - 4, 40, what, 5000);
  foreach (words[i]) flip_dtcm(words[i], masks[i]);
  review_finish();
  for (int i = words.size() - 1; i >= 0; i--) begin
    iss_flip_dword(words[i], masks[i]);
    iss_drain_fix(words[i]);
  end
  read_data_now();
  foreach (words[i])
    check(dtcm_seen[words[i]] === dtcm_clean(words[i]), $sformatf(
          "%s: word %04h holds %010h, expected %010h",
          what,
          4 * words[i],
          dtcm_seen[words[i]],
          dtcm_clean(
              words[i]
          )
          ));
  expect_model_log(what);
  check(err_irq === 1'b0, $sformatf("%s: err_irq_o set by a corrected word", what));
  check(iss_traps == 0 && iss_replays == 0, $sformatf("%s: trap or replay", what));
endtask

task automatic test_weak_drain_fix();
  int words[$];
  logic [38:0] masks[$];
  int word = 'h4000 / 4 + 3;
  prepare_memories(211);

  // a byte store
  asm_meet_store(4 * word);
  words = '{word};
  masks = '{39'h1 << 20};
  weak_drain_run(words, masks, find_syllable(asm_sb(5, 1, 0)), "byte store");

  // both partial words of a vector store at an odd halfword, found in one cycle
  asm_org(0);
  asm_weak_vector_store('h4802);
  words = '{'h4800 / 4, 'h4820 / 4};
  masks = '{39'h1 << 4, 39'h1 << 30};
  weak_drain_run(words, masks, find_syllable(asm_vst(3, 1, 0)), "vector store");
endtask

// PARTIAL DMA WRITES
// Each beat writes bytes 0, 1, 4 and 5, so both words of the beat are merged. The flips sit
// in byte 2, which the beat keeps.
localparam logic [38:0] WEAK_ONE_FLIP = 39'h1 << 20;
localparam logic [38:0] WEAK_TWO_FLIPS = 39'h1 << 18 | 39'h1 << 22;

task automatic weak_merge_beat(int addr, logic [38:0] low_mask, logic [38:0] high_mask,
                               string what);
  axi_burst burst;
  int low = addr / 4;
  if (low_mask != 0) upset_dtcm(low, low_mask);
  if (high_mask != 0) upset_dtcm(low + 1, high_mask);
  burst = axi_new(1'b1, addr, 1, 3, AXI_INCR);
  burst.data.push_back({$urandom, $urandom});
  burst.strb.push_back(8'h33);
  iss_dma_merge(addr, 8'h33);
  axi_queue_write(burst);
  axi_wait_idle();
  expect_model_log(what);
  check(err_irq === iss_errirq, $sformatf("%s: err_irq_o %b, expected %b", what, err_irq, iss_errirq
        ));
  read_data();
  for (int k = 0; k < 2; k++) begin
    logic [38:0] expected = dtcm_clean(low + k);
    if ((k ? high_mask : low_mask) == WEAK_TWO_FLIPS) expected ^= {7'h64, 32'h0};
    check(
        dtcm_seen[low+k] === expected, $sformatf(
        "%s: word %04h holds %010h, expected %010h", what, 4 * (low + k), dtcm_seen[low+k], expected
        ));
  end
  u_apb.write_ok(LDSP_APB_ELOG_CLR, 32'h7);
  iss_log_clear(3'b111);
endtask

task automatic test_weak_dma_merge();
  int addr = DMA_DTCM_FREE + 'h300;
  dma_setup();
  weak_merge_beat(addr, WEAK_ONE_FLIP, 0, "one correctable word");
  weak_merge_beat(addr + 8, WEAK_ONE_FLIP, WEAK_ONE_FLIP, "two correctable words");
  weak_merge_beat(addr + 16, WEAK_TWO_FLIPS, WEAK_TWO_FLIPS, "two poisoned words");
  weak_merge_beat(addr + 24, WEAK_ONE_FLIP, WEAK_TWO_FLIPS, "correctable low, poisoned high");
  weak_merge_beat(addr + 32, WEAK_TWO_FLIPS, WEAK_ONE_FLIP, "poisoned low, correctable high");
  dma_finish();
  compare_state();
endtask

// A partial write of a correctable program word.
task automatic test_weak_ptcm_merge_fix();
  int pword = (DMA_PTCM_FREE + 'h300 - LDSP_AXI_PTCM_BASE) / 8;
  logic [31:0] addr = LDSP_AXI_PTCM_BASE + 8 * pword;
  axi_burst burst;
  dma_setup();
  upset_ptcm(pword, 72'h1 << 40);
  burst = axi_new(1'b1, addr, 1, 3, AXI_INCR);
  burst.data.push_back({$urandom, $urandom});
  burst.strb.push_back(8'h0f);
  iss_dma_merge(addr, 8'h0f);
  axi_queue_write(burst);
  dma_finish();
  expect_model_log("correctable program word under a partial write");
  check(err_irq === 1'b0, "err_irq_o set by a corrected program word");
  compare_ptcm(addr, addr + 8);
  compare_state();
endtask

// CONTROL WORDS
// Three words fail in one cycle while bundles commit. The committed PC is the third, and the
// next commit rewrites it.
task automatic test_weak_ctrl_three();
  logic [38:0] mask_low = 39'h1 << 6;
  asm_review_ctrl_program();
  review_start();
  review_resume();
  repeat (30) @(posedge clk);
  #1;
  review_flip_creg(LDSP_CR_CAUSE, mask_low);
  review_flip_creg(LDSP_CR_LS1, 39'h1 << 25);
  review_flip_creg(18, 39'h1 << 12);
  @(posedge clk);
  #1;
  check(u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[18] === {secded_check(
        32, {32'h0, u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[18][31:0]}
        ) [6:0], u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[18][31:0]},
        "committed PC not clean one cycle after the flips");
  review_finish();
  u_apb.expect_read(LDSP_APB_ELOG_INFO, log_info(
                    0, LDSP_ARR_CTRL, LDSP_SRC_CHECK, 0, flip_syndrome(32, {33'h0, mask_low})
                    ) | 32'h2);
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_CTRL, 3);
  u_apb.expect_read(LDSP_APB_TREC_INFO, 0);
  check(err_irq === 1'b0, "err_irq_o set by corrected control words");
endtask

// Four control words fail in one cycle while bundles commit, two of them past the report
// slots, and an ERRCNT clear ends its access phase from two cycles before to two cycles
// after. A clear in the cycle of the flips or later comes first and leaves all four counted,
// an earlier one clears them all.
task automatic test_weak_ctrl_clear();
  int words[4] = '{LDSP_CR_CAUSE, LDSP_CR_LS1, LDSP_CR_AB1, 18};
  logic [38:0] mask_low = 39'h1 << 6;
  logic [11:0] ctrl_count = LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_CTRL;
  asm_review_ctrl_program();
  review_start();
  review_resume();
  repeat (20) @(posedge clk);
  /* verilator unroll_disable */
  for (int offset = -2; offset <= 2; offset++) begin
    logic [31:0] count;
    u_apb.write_ok(LDSP_APB_ELOG_CLR, 32'h1);
    @(posedge clk);
    #1;
    fork
      u_apb.write_ok(ctrl_count, 32'h0);
      begin
        repeat (2) @(posedge clk);
        #1;
        check(u_core.apb_cnt_clr[LDSP_ARR_CTRL] === 1'b1,
              "ERRCNT CTRL clear not in the third cycle of its write");
      end
      begin
        if (offset > -2) begin
          repeat (2 + offset) @(posedge clk);
          #1;
        end
        review_flip_creg(words[0], mask_low);
        for (int i = 1; i < 4; i++) review_flip_creg(words[i], 39'h1 << (10 + 5 * i));
      end
    join
    repeat (4) @(posedge clk);
    read_apb(ctrl_count, count);
    check(count == (offset < 0 ? 0 : 4), $sformatf(
          "flips %0d cycles after the clear: ERRCNT CTRL %0d, expected %0d",
          offset,
          count,
          offset < 0 ? 0 : 4
          ));
    u_apb.expect_read(LDSP_APB_ELOG_INFO, log_info(
                      0, LDSP_ARR_CTRL, LDSP_SRC_CHECK, 0, flip_syndrome(32, {33'h0, mask_low})
                      ) | 32'h2);
  end
  check(halted === 1'b0, "the loop ended before the last clear");
  review_finish();
  u_apb.expect_read(LDSP_APB_TREC_INFO, 0);
  check(err_irq === 1'b0, "err_irq_o set by corrected control words");
endtask

// DISPATCH
task automatic weak2_test(input string name, output bit known);
  known = 1;
  case (name)
    "weak_drain_fix": test_weak_drain_fix();
    "weak_dma_merge": test_weak_dma_merge();
    "weak_ptcm_merge_fix": test_weak_ptcm_merge_fix();
    "weak_ctrl_three": test_weak_ctrl_three();
    "weak_ctrl_clear": test_weak_ctrl_clear();
    default: known = 0;
  endcase
endtask
