// INTERRUPT LINES
// A long loop with every line enabled, so each line can be taken on its own and all eight can
// be raised together.
function automatic void asm_cover_irq_program();
  int at;
  asm_prologue();
  void'(asm_b1(asm_movi(1, 8'hff)));
  void'(asm_b1(asm_mtc(LDSP_CR_IRQEN, 1)));
  void'(asm_b1(asm_movi(1, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_STATUS, 1)));
  at = asm_b1(asm_loopi(0, 300, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_lw(11, 8, 0), asm_addi(12, 12, 1)));
  void'(asm_b1(asm_add(13, 11, 10)));
  asm_patch(at, asm_here());
  asm_end();
endfunction

// Lines are dropped in rising order, each once its interrupt has been taken, so the lowest
// pending line must win every time.
task automatic test_cover_irq_lines();
  asm_cover_irq_program();
  /* verilator unroll_disable */
  for (int line = 0; line < 8; line++) begin
    run_with_interrupt(line, 20 + 7 * line);
    check(iss_irqs == 1, $sformatf("line %0d: %0d interrupts taken", line, iss_irqs));
  end

  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  fork
    begin
      u_irq.wait_cycles(40);
      /* verilator unroll_disable */
      for (int line = 0; line < 8; line++) u_irq.set_line(line, 1'b1);
      /* verilator unroll_disable */
      for (int line = 0; line < 8; line++) begin
        wait (iss_irqs > line || halted);
        u_irq.set_line(line, 1'b0);
      end
    end
  join_none
  start_core();
  wait_until_halted(20000);
  settle();
  compare_state();
  check(iss_irqs == 8, $sformatf("all lines raised: %0d interrupts taken", iss_irqs));
  u_irq.clear_all();
endtask

// INDEX REGISTER FORWARDING
// Producer kinds 0 to 4 are those of the hazard test, 5 MFC and 6 VRSUM. The value is always a
// small multiple of 32, so it can serve as an index or a base.
function automatic void asm_cover_producer(int kind, int rd, logic [31:0] value, int slot_addr);
  case (kind)
    5: begin
      asm_li(9, value);
      void'(asm_b1(asm_mtc(LDSP_CR_SCRATCH, 9)));
      void'(asm_b1(asm_mfc(rd, LDSP_CR_SCRATCH)));
    end
    6: begin
      asm_li(9, value >> 4);
      void'(asm_b1(asm_vbcast(9, 9)));
      void'(asm_b1(asm_vrsum(rd, 9)));
    end
    default: asm_producer(kind, rd, value, slot_addr);
  endcase
endfunction

// Consumers: 0 LW index, 1 SW index, 2 VLD index, 3 VST index, 4 LB base in indexed mode,
// all read in R, and 5 SW data in indexed mode, read in E1.
task automatic test_cover_index_forward();
  int slot_addr = DATA_AREA + 'h800;
  asm_prologue();
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 0)));
  void'(asm_b1(asm_movi(19, 0)));
  void'(asm_b1(asm_movi(21, 'h1234)));
  /* verilator unroll_disable */
  for (int consumer = 0; consumer < 6; consumer++)
  for (int kind = 0; kind < 7; kind++)
  for (int distance = 1; distance <= 4; distance++) begin
    int rd = 10 + distance;
    logic [31:0] value = 'h100 + 'h20 * ((7 * consumer + kind + distance) % 16);
    asm_cover_producer(kind, rd, value, slot_addr);
    slot_addr += 4;
    asm_filler(distance - 1);
    case (consumer)
      0: void'(asm_b1(asm_lw_x(20, 8, rd)));
      1: void'(asm_b1(asm_sw_x(21, 8, rd)));
      2: void'(asm_b1(asm_vld_x(3, 8, rd)));
      3: void'(asm_b1(asm_vst_x(3, 8, rd)));
      4: void'(asm_b1(asm_lb_x(20, rd, 19)));
      default: void'(asm_b1(asm_sw_x(rd, 8, 19)));
    endcase
    if (consumer == 5) void'(asm_b1(asm_addi(19, 19, 4)));
  end
  asm_end();
  run_program(60000);
endtask

// ADDRESS OPERAND FORWARDING
// Producer kinds are those of the hazard test: 0 SB ALU, 1 MUL, 2 load, 3 post-modified
// pointer, 4 VEXT. Over distances 1 to 4 they reach the base or index in R from every source
// of the R bus, the pointer still in E1 at distance 1 included.
task automatic test_cover_address_forward();
  int slot_addr = DATA_AREA + 'hc00;
  asm_prologue();
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 0)));
  void'(asm_b1(asm_movi(21, 'h5a5a)));
  /* verilator unroll_disable */
  for (int consumer = 0; consumer < 4; consumer++)
  for (int kind = 0; kind < 5; kind++)
  for (int distance = 1; distance <= 4; distance++) begin
    int rd = 10 + distance;
    logic [31:0] value = 'h100 + 'h20 * ((5 * consumer + kind + 3 * distance) % 16);
    asm_producer(kind, rd, value, slot_addr);
    slot_addr += 4;
    asm_filler(distance - 1);
    case (consumer)
      0: void'(asm_b1(asm_lw(20, rd, 4)));
      1: void'(asm_b1(asm_sw(21, rd, 8)));
      2: void'(asm_b1(asm_lw_x(20, 8, rd)));
      default: void'(asm_b1(asm_vst_x(3, 8, rd)));
    endcase
    void'(asm_b1(asm_add(22, 22, 20)));
  end
  asm_end();
  run_program(60000);
endtask

// SATURATING ERROR COUNTER
// The SRF counter is set three events short of its limit in its flops, as an upset would set
// them, and the model is given the same count. Five replays of correctable registers then
// take it to 0xffffffff, where the last three must leave it.
localparam logic [31:0] COVER_COUNT_START = 32'hffff_fffd;

task automatic test_cover_errcnt_saturate();
  logic [31:0] count;
  asm_prologue();
  /* verilator unroll_disable */
  for (int k = 0; k < 5; k++) begin
    void'(asm_b1(asm_add(15 + k, 10 + k, 0)));
    asm_filler(2);
  end
  asm_end();
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  for (int k = 0; k < 5; k++) upset_srf(10 + k, 39'h1 << (7 * k + 2));
  @(posedge clk);
  #1;
  u_core.u_errctl.g_errcnt[LDSP_ARR_SRF].count_q = COVER_COUNT_START;
  iss_errcnt[LDSP_ARR_SRF] = COVER_COUNT_START;
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_traps == 0, $sformatf("%0d traps, expected none", iss_traps));
  check(iss_replays == 5, $sformatf("%0d replays, expected 5", iss_replays));
  check(iss_errcnt[LDSP_ARR_SRF] == 32'hffff_ffff,
        $sformatf("model ERRCNT SRF %08h, expected ffffffff", iss_errcnt[LDSP_ARR_SRF]));
  expect_error_records();

  // a write of any value clears the saturated counter
  apb_write(LDSP_APB_ERRCNT0 + 12'(4 * LDSP_ARR_SRF), 32'h0000_0001);
  read_errcnt(LDSP_ARR_SRF, count);
  check(count == 32'h0, $sformatf("ERRCNT SRF %08h after its clear", count));
endtask

// WRITE EVENTS OF THE AXI PORT
// A partial DMA write onto a poisoned data word logs an uncorrectable event, which waits in
// the port's write event FIFO. Eight such beats in one burst, then eight more beside a read
// burst whose corrected words take the event slot first, move both FIFO pointers round
// several times. The log counts one event per beat.
localparam int COVER_POISON_WRITES = DMA_DTCM_FREE + 'h400;  // low word of each beat poisoned
localparam int COVER_POISON_READS = DMA_DTCM_FREE + 'h600;  // low word of each beat one flip

task automatic cover_poison_check(int first, string what);
  logic [31:0] merged;
  read_data();
  /* verilator unroll_disable */
  for (int beat = 0; beat < 8; beat++) begin
    int word = first + 2 * beat;
    merged = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1], iss_dmem[4*word]};
    check(dtcm_seen[word] === {secded_check(32, {32'h0, merged})[6:0] ^ 7'h64, merged},
          $sformatf("%s: word %04h is %010h after its partial write, expected data %08h",
                    what, 4 * word, dtcm_seen[word], merged));
  end
endtask

task automatic cover_poison_burst(logic [31:0] addr, bit with_reads);
  axi_burst burst = axi_new(1'b1, addr, 8, 3, AXI_INCR);
  /* verilator unroll_disable */
  for (int beat = 0; beat < 8; beat++) begin
    upset_dtcm(addr / 4 + 2 * beat, {7'h64, 32'h0});
    if (with_reads) upset_dtcm(COVER_POISON_READS / 4 + 2 * beat, 39'h1 << (3 * beat + 1));
  end
  /* verilator unroll_disable */
  foreach (burst.lanes[n]) begin
    burst.data.push_back({$urandom, $urandom});
    burst.strb.push_back(8'h05);
  end
  axi_queue_write(burst);
  if (with_reads) void'(axi_read(COVER_POISON_READS, 8, 3, AXI_INCR));
  axi_wait_idle();
  settle();
endtask

task automatic test_cover_dma_write_events();
  logic [31:0] count;
  dma_setup();
  cover_poison_burst(COVER_POISON_WRITES, 1'b0);
  expect_log(LDSP_ARR_DTCM, 1, 8'h64, COVER_POISON_WRITES + 8 * 7, "eighth poisoned write");
  read_errcnt(LDSP_ARR_DTCM, count);
  check(count == 8, $sformatf("ERRCNT DTCM %0d after eight poisoned writes", count));
  cover_poison_check(COVER_POISON_WRITES / 4, "alone");

  cover_poison_burst(COVER_POISON_WRITES + 'h80, 1'b1);
  read_errcnt(LDSP_ARR_DTCM, count);
  check(count == 24, $sformatf("ERRCNT DTCM %0d after 16 poisoned writes and 8 corrected reads",
                               count));
  check(err_irq === 1'b1, "err_irq_o clear after poisoned writes");
  cover_poison_check((COVER_POISON_WRITES + 'h80) / 4, "beside reads");
  /* verilator unroll_disable */
  for (int beat = 0; beat < 8; beat++) begin
    int word = COVER_POISON_READS / 4 + 2 * beat;
    check(dtcm_seen[word] === dtcm_clean(word),
          $sformatf("data word %04h not rewritten after its DMA read", 4 * word));
  end
  dma_finish();
endtask

// PROGRAM TCM MEETINGS
// Four-slot bundles consume a line per cycle and the branch at the end redirects fetch in
// every pass, so sequential and redirect fetches keep both line banks busy. The body holds
// VM NOPs in full bundles.
localparam int COVER_DMA_WRITES = 'h2_2000;  // program words written by DMA only
localparam int COVER_DMA_READS = 'h2_3000;  // program words read by DMA only
localparam int COVER_PTCM_SPARE = 'h5000;  // program words nothing fetches or DMA touches

function automatic void asm_cover_stream(int iterations);
  int top;
  int back;
  asm_prologue();
  asm_li(1, iterations);
  top = asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 0), asm_vmul(0, 1, 2), asm_vadd(3, 1, 2));
  void'(asm_b4(asm_addi(12, 12, 3), asm_lw(13, 8, 4), asm_vmnop(), asm_vsub(4, 2, 1)));
  void'(asm_b4(asm_xor(14, 10, 12), asm_sw(10, 8, 8), asm_vmac(1, 3, 4), asm_vanop()));
  void'(asm_b4(asm_addi(1, 1, -1), asm_lw(15, 8, 12), asm_vmul(2, 4, 4), asm_vor(5, 3, 4)));
  back = asm_b4(asm_bne(1, 0, 0), asm_lsnop(), asm_vmnop(), asm_vxor(6, 5, 3));
  asm_patch(back, top);
  asm_end();
endfunction

task automatic cover_stream_start(int iterations);
  asm_cover_stream(iterations);
  dma_setup();
  iss_check_on = 1;
endtask

task automatic cover_stream_end(string what);
  dma_finish();
  wait_until_halted(200000);
  settle();
  check(iss_commits > 0, $sformatf("%s: no bundle reached the commit checker", what));
  compare_state();
  check(iss_traps == 0, $sformatf("%s: %0d traps", what, iss_traps));
  check(err_irq === 1'b0, $sformatf("%s: err_irq_o set", what));
endtask

// Injections into spare program words, on both line banks, at a varying delay, while the
// program runs and DMA writes partial words into one area and reads another.
task automatic test_cover_ptcm_inject();
  max_cycles = 1_000_000;
  cover_stream_start(5000);
  inject_tell_model = 1;
  start_core();
  /* verilator unroll_disable */
  for (int k = 0; k < 64; k++) begin
    if (k % 8 == 0) begin
      void'(axi_write(COVER_DMA_WRITES + 'h100 * (k / 8), 32, 3, AXI_INCR, 0));
      void'(axi_read(COVER_DMA_READS + 'h100 * (k / 8), 32, 3, AXI_INCR));
    end
    repeat (k % 5) @(posedge clk);
    inject_now(LDSP_ARR_PTCM, COVER_PTCM_SPARE + 8 * k, 72'h1 << ((5 * k) % 72),
               $sformatf("spare program word %0d", k));
  end

  // long partial-write streams on both line banks, so that redirects wait and age
  /* verilator unroll_disable */
  for (int burst = 0; burst < 2; burst++)
  void'(axi_write(COVER_DMA_WRITES + 'h800 * burst, 256, 3, AXI_INCR, 0));
  /* verilator unroll_disable */
  for (int k = 64; k < 112; k++) begin
    repeat (k % 7) @(posedge clk);
    inject_now(LDSP_ARR_PTCM, COVER_PTCM_SPARE + 8 * k, 72'h1 << ((5 * k) % 72),
               $sformatf("spare program word %0d", k));
  end
  cover_stream_end("program TCM injections");
  inject_tell_model = 0;
endtask

// A branch in every pass while long partial-write streams hold both line banks and
// injections are armed back to back, so a redirect that has aged can still be refused. Only
// the index changes between injections, and the model learns of each one when it fires.
task automatic test_cover_ptcm_redirect_wait();
  int top;
  int back;
  max_cycles = 1_000_000;
  asm_prologue();
  asm_li(1, 100000);
  top = asm_b1(asm_addi(1, 1, -1));
  void'(asm_b2(asm_addi(2, 2, 1), asm_lw(3, 8, 0)));
  back = asm_b1(asm_bne(1, 0, 0));
  asm_patch(back, top);
  asm_end();
  dma_setup();
  iss_check_on = 1;
  inject_tell_model = 1;
  start_core();
  /* verilator unroll_disable */
  for (int burst = 0; burst < 4; burst++)
  void'(axi_write(COVER_DMA_WRITES + 'h800 * burst, 256, 3, AXI_INCR, 0));

  apb_write(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_PTCM});
  apb_write(LDSP_APB_INJ_MASK0, 32'h8);
  apb_write(LDSP_APB_INJ_MASK1, 32'h0);
  /* verilator unroll_disable */
  for (int k = 0; k < 300; k++) begin
    apb_write(LDSP_APB_INJ_INDEX, COVER_PTCM_SPARE + 8 * k);
    apb_write(LDSP_APB_INJ_ARM, 32'h1);
  end
  inject_wait_fired("last injection");
  apb_write(LDSP_APB_CTRL, 32'h2);
  wait_until_halted(2000);
  cover_stream_end("redirects under partial writes and injections");
  check(inject_fired > 0, "no injection fired");
  inject_tell_model = 0;
endtask

// DATA TCM BEAT PAST ITS AGE LIMIT
// Everything below meets on data TCM bank 5: byte stores that keep the store buffer full,
// so drains are promoted, a load, partial DMA writes, single-beat DMA reads of correctable
// words that ask for rewrites, and injections armed back to back. Each region has its own
// rows, so the memory image stays exact.
localparam int COVER_BANK_STORES = 'h4014;  // row 0x100, core stores and loads
localparam int COVER_BANK_WRITES = 'h8010;  // row 0x200, partial DMA writes
localparam int COVER_BANK_READS = 'h9010;  // rows 0x240 on, correctable words read by DMA
localparam int COVER_BANK_SPARE = 'hc014;  // rows 0x300 on, injections

task automatic test_cover_dtcm_aged_beat();
  int top;
  int back;
  int words[$];
  max_cycles = 1_000_000;
  asm_prologue();
  asm_li(1, 100000);
  asm_li(2, COVER_BANK_STORES);
  void'(asm_b1(asm_movi(5, 'h5a)));
  top = asm_b2(asm_addi(1, 1, -1), asm_sb(5, 2, 0));
  void'(asm_b2(asm_addi(5, 5, 1), asm_sb(5, 2, 64)));
  void'(asm_b1(asm_lw(6, 2, 128)));
  void'(asm_b1(asm_sb(5, 2, 193)));
  back = asm_b1(asm_bne(1, 0, 0));
  asm_patch(back, top);
  asm_end();
  dma_setup();
  /* verilator unroll_disable */
  for (int k = 0; k < 128; k++) begin
    words.push_back((COVER_BANK_READS + 4 + 64 * k) / 4);
    upset_dtcm(words[k], 39'h1 << (k % 39));
  end
  iss_check_on = 1;
  inject_tell_model = 1;
  start_core();
  repeat (100) @(posedge clk);

  /* verilator unroll_disable */
  for (int burst = 0; burst < 2; burst++)
  void'(axi_write(COVER_BANK_WRITES, 256, 3, AXI_FIXED, 0));
  /* verilator unroll_disable */
  for (int k = 0; k < 128; k++) void'(axi_read(COVER_BANK_READS + 64 * k, 1, 3, AXI_INCR));
  apb_write(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_DTCM});
  apb_write(LDSP_APB_INJ_MASK0, 32'h8);
  apb_write(LDSP_APB_INJ_MASK1, 32'h0);
  /* verilator unroll_disable */
  for (int k = 0; k < 200; k++) begin
    apb_write(LDSP_APB_INJ_INDEX, COVER_BANK_SPARE + 64 * k);
    apb_write(LDSP_APB_INJ_ARM, 32'h1);
  end
  inject_wait_fired("last injection");
  axi_wait_idle();
  apb_write(LDSP_APB_CTRL, 32'h2);
  wait_until_halted(2000);
  cover_stream_end("bank 5 under stores, DMA and injections");
  inject_tell_model = 0;
  read_data_now();
  foreach (words[k])
  check(dtcm_seen[words[k]] === dtcm_clean(words[k]),
        $sformatf("data word %04h not rewritten after its DMA read", 4 * words[k]));
endtask

// The program walk at INTERVAL 0 beside the running program and DMA. Correctable words in the
// DMA read area are found by DMA reads or by the walk, and those in the spare area by the
// walk, so repairs of both clients meet the walk, fetches and partial writes.
task automatic test_cover_ptcm_scrub();
  int words[$];
  max_cycles = 2_000_000;
  cover_stream_start(6000);
  /* verilator unroll_disable */
  for (int k = 0; k < 12; k++) begin
    words.push_back((COVER_DMA_READS - LDSP_AXI_PTCM_BASE) / 8 + 5 * k);
    words.push_back(COVER_PTCM_SPARE / 8 + 7 * k);
  end
  foreach (words[i]) upset_ptcm(words[i], 72'h1 << ((11 * i) % 72));
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_PEN);
  start_core();
  /* verilator unroll_disable */
  for (int round = 0; round < 24; round++) begin
    void'(axi_write(COVER_DMA_WRITES + 'h80 * round, 16, 3, AXI_INCR, 0));
    void'(axi_read(COVER_DMA_READS + 'h40 * round, 8, 3, AXI_INCR));
    axi_wait_idle();
    repeat (37 * (round % 4)) @(posedge clk);
  end
  scrub_wait_pass(1, 1, 100000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  cover_stream_end("program TCM walk");
  foreach (words[i])
  check(read_pword(words[i]) === ptcm_clean(words[i]),
        $sformatf("program word %0h not rewritten clean", words[i]));
endtask

// AXI SIZES ABOVE THE PORT WIDTH
// A size of 4 to 7 must act as size 3, so each burst is planned as size 3 and only the size
// driven on the port is changed.
task automatic cover_axi_wide(bit write, logic [31:0] addr, int size, logic [1:0] kind);
  axi_burst burst = axi_new(write, addr, 4, 3, kind);
  if (write) begin
    /* verilator unroll_disable */
    foreach (burst.lanes[n]) begin
      burst.data.push_back({$urandom, $urandom});
      burst.strb.push_back((n % 2) ? 8'hff : 8'($urandom));
    end
  end
  burst.size = size;
  if (write) axi_queue_write(burst);
  else axi_queue_read(burst);
  axi_wait_idle();
endtask

task automatic test_cover_axi_size();
  logic [1:0] kinds[3] = '{AXI_INCR, AXI_WRAP, AXI_FIXED};
  dma_setup();
  /* verilator unroll_disable */
  for (int size = 4; size < 8; size++) begin
    logic [31:0] data_addr = DMA_DTCM_FREE + 'h100 * size + 8 * (size % 3);
    logic [31:0] program_addr = COVER_DMA_WRITES + 'h100 * size;
    cover_axi_wide(1'b1, data_addr, size, kinds[size%3]);
    cover_axi_wide(1'b0, data_addr, size, kinds[size%3]);
    cover_axi_wide(1'b1, program_addr, size, kinds[(size+1)%3]);
    cover_axi_wide(1'b0, program_addr, size, kinds[(size+1)%3]);
  end
  dma_finish();
  compare_ptcm(COVER_DMA_WRITES, COVER_DMA_WRITES + 'h800);
  compare_state();
endtask

// SCRUBBER INTERVAL AT ITS LIMIT
// A walk paused for longer than INTERVAL 0xffff reads at once when enabled again, and then
// waits the full interval for its next word.
task automatic cover_read_dpos(output int position);
  logic [31:0] stat;
  read_apb(LDSP_APB_SCRUB_STAT, stat);
  position = int'(stat[13:0]);
endtask

task automatic test_cover_scrub_interval();
  int stopped_at;
  int seen_at;
  int polls = 0;
  max_cycles = 1_000_000;
  scrub_prepare(171);
  apb_write(LDSP_APB_SCRUB_CTRL, SCRUB_DEN);
  repeat (20) @(posedge clk);
  apb_write(LDSP_APB_SCRUB_CTRL, {16'hffff, 16'h0});
  repeat (8) @(posedge clk);
  cover_read_dpos(stopped_at);
  check(stopped_at > 0, "data walk did not start at INTERVAL 0");

  repeat (66000) @(posedge clk);
  cover_read_dpos(seen_at);
  check(seen_at == stopped_at, $sformatf("disabled walk moved from %0d to %0d", stopped_at,
                                        seen_at));
  apb_write(LDSP_APB_SCRUB_CTRL, {16'hffff, SCRUB_DEN[15:0]});
  do begin
    cover_read_dpos(seen_at);
    polls++;
  end while (seen_at == stopped_at && polls < 6);
  check(seen_at == stopped_at + 1, $sformatf("walk at %0d after its enable, expected %0d",
                                            seen_at, stopped_at + 1));
  repeat (1000) @(posedge clk);
  cover_read_dpos(seen_at);
  check(seen_at == stopped_at + 1, $sformatf("walk at %0d within INTERVAL 0xffff", seen_at));
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
endtask

task automatic cover_test(input string name, output bit known);
  known = 1;
  case (name)
    "cover_irq_lines": test_cover_irq_lines();
    "cover_index_forward": test_cover_index_forward();
    "cover_address_forward": test_cover_address_forward();
    "cover_errcnt_saturate": test_cover_errcnt_saturate();
    "cover_dma_write_events": test_cover_dma_write_events();
    "cover_ptcm_inject": test_cover_ptcm_inject();
    "cover_ptcm_scrub": test_cover_ptcm_scrub();
    "cover_ptcm_redirect_wait": test_cover_ptcm_redirect_wait();
    "cover_dtcm_aged_beat": test_cover_dtcm_aged_beat();
    "cover_axi_size": test_cover_axi_size();
    "cover_scrub_interval": test_cover_scrub_interval();
    default: known = 0;
  endcase
endtask
