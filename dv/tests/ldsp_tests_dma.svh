// DMA SETUP
localparam int DMA_DTCM_FREE = 'h8000;  // DMA-only data area, the core stays below it
localparam int DMA_PTCM_FREE = 'h2_2000;  // program words the core never fetches
localparam int DMA_PTCM_END = 'h2_7000;  // the trap handler starts here

task automatic dma_setup();
  axi_abort();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  axi_clear_waits();
  axi_gap_pct = 0;
  axi_stall_pct = 0;
endtask

task automatic dma_finish();
  axi_wait_idle();
  axi_stall_pct = 0;
  check(axi_errors == 0, "AXI responses differ from the memory image");
endtask

// Every program word in [low, high) as the image says, with clean check bits.
function automatic void compare_ptcm(int low, int high);
  /* verilator unroll_disable */
  for (int word = (low - LDSP_AXI_PTCM_BASE) / 8; word < (high - LDSP_AXI_PTCM_BASE) / 8; word++)
  begin
    logic [63:0] data = {iss_pmem[2*word+1], iss_pmem[2*word]};
    logic [71:0] seen = read_pword(word);
    if (iss_pword_flip[word] != 0) continue;
    if (seen !== {secded_check(64, data), data}) begin
      fail($sformatf("program word %0d: expected %016h, seen %018h", word, data, seen));
      break;
    end
  end
endfunction

// RANDOM BURSTS
// One burst inside the 4 KiB page at page, so no burst crosses a page boundary.
function automatic axi_burst dma_random(bit write, logic [31:0] page, int full_pct = 80);
  logic [1:0] kind = 2'($urandom_range(2));
  int size = $urandom_range(3);
  int bytes = 1 << size;
  int len;
  int span;
  logic [31:0] addr;
  case (kind)
    AXI_FIXED: len = $urandom_range(1, 16);
    AXI_WRAP: len = 2 << $urandom_range(3);
    default:
    len = ($urandom_range(9) == 0) ? 4096 / bytes / ($urandom_range(1) + 1) : $urandom_range(1, 24);
  endcase
  if (len > 256) len = 256;
  span = bytes * len;
  addr = page + $urandom_range(4096 - span);
  if (kind == AXI_WRAP || $urandom_range(3) == 0) addr = (addr / bytes) * bytes;
  if (write) return axi_write(addr, len, size, kind, full_pct);
  return axi_read(addr, len, size, kind);
endfunction

// Writes go to one set of pages while reads cover the pages written in the round before,
// so a read never meets a queued write to its bytes.
task automatic dma_random_rounds(int rounds, logic [31:0] pages[$]);
  /* verilator unroll_disable */
  for (int round = 0; round < rounds; round++) begin
    int half = pages.size() / 2;
    /* verilator unroll_disable */
    for (int n = 0; n < 6; n++) begin
      logic [31:0] write_page = pages[(round % 2) * half + $urandom_range(half - 1)];
      logic [31:0] read_page = pages[((round + 1) % 2) * half + $urandom_range(half - 1)];
      void'(dma_random(1'b1, write_page));
      void'(dma_random(1'b0, read_page));
    end
    axi_wait_idle();
  end
endtask

// BURSTS OF EVERY TYPE AND SIZE, CORE HALTED
task automatic test_dma_bursts();
  logic [31:0] pages[$];
  logic [1:0] kinds[3] = '{AXI_FIXED, AXI_INCR, AXI_WRAP};
  dma_setup();

  // every type, size and wrap length at aligned and unaligned starts
  /* verilator unroll_disable */
  foreach (kinds[k])
  for (int size = 0; size < 4; size++)
  for (int len_code = 0; len_code < 4; len_code++) begin
    int len = 2 << len_code;
    logic [31:0] addr = DMA_DTCM_FREE + 'h1000 * k + 'h100 * (4 * size + len_code) + 8;
    if (kinds[k] != AXI_WRAP) addr += size + len_code;
    void'(axi_write(addr, len, size, kinds[k], 50));
    void'(axi_write(addr + DMA_PTCM_FREE - DMA_DTCM_FREE, len, size, kinds[k], 50));
  end
  axi_wait_idle();
  /* verilator unroll_disable */
  foreach (kinds[k])
  for (int size = 0; size < 4; size++)
  for (int len_code = 0; len_code < 4; len_code++) begin
    logic [31:0] addr = DMA_DTCM_FREE + 'h1000 * k + 'h100 * (4 * size + len_code);
    void'(axi_read(addr, 32, 3, AXI_INCR));
    void'(axi_read(addr + DMA_PTCM_FREE - DMA_DTCM_FREE, 32, 3, AXI_INCR));
    void'(axi_read(addr + 8, 2 << len_code, size, kinds[k]));
  end
  axi_wait_idle();

  // longest bursts, both targets
  void'(axi_write(DMA_DTCM_FREE + 'h4000, 256, 3, AXI_INCR));
  void'(axi_write(DMA_PTCM_FREE + 'h3000, 256, 3, AXI_INCR));
  axi_wait_idle();
  void'(axi_read(DMA_DTCM_FREE + 'h4000, 256, 3, AXI_INCR));
  void'(axi_read(DMA_PTCM_FREE + 'h3000, 256, 3, AXI_INCR));
  void'(axi_read(DMA_DTCM_FREE + 'h4003, 200, 2, AXI_INCR));

  // random bursts with gaps and back-pressure, reads and writes together
  axi_wait_idle();
  axi_gap_pct = 30;
  axi_stall_pct = 30;
  /* verilator unroll_disable */
  for (int page = 0; page < 4; page++) begin
    pages.push_back(DMA_DTCM_FREE + 'h4000 + 'h1000 * page);
    pages.push_back(DMA_PTCM_FREE + 'h1000 * page);
  end
  dma_random_rounds(16, pages);
  dma_finish();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
  compare_state();
endtask

// CORE TRAFFIC
// A loop of unaligned vector loads and stores through two circular buffers below the DMA
// area, one access in every cycle, with VALU work beside it.
function automatic void asm_vector_traffic(int iterations);
  asm_prologue();
  void'(asm_b1(asm_movi(1, LDSP_AGU_CIRC)));
  void'(asm_b1(asm_mtc(LDSP_CR_AM0, 1)));
  void'(asm_b1(asm_mtc(LDSP_CR_AM1, 1)));
  asm_li(1, 'h4000);
  void'(asm_b1(asm_mtc(LDSP_CR_AB0, 1)));
  asm_li(2, 'h5000);
  void'(asm_b1(asm_mtc(LDSP_CR_AB1, 2)));
  asm_li(3, 'h800);
  void'(asm_b1(asm_mtc(LDSP_CR_AL0, 3)));
  void'(asm_b1(asm_mtc(LDSP_CR_AL1, 3)));
  asm_li(11, 'h4002);
  asm_li(2, 'h5006);
  asm_li(4, iterations);
  void'(asm_b1(asm_vld(2, 8, 0)));
  void'(asm_b1(asm_vld(3, 8, 34)));
  void'(asm_b1(asm_loop(0, 4, 4)));
  void'(asm_b2(asm_vld_pm(1, 11, 0, 34), asm_vadd(4, 2, 3)));
  void'(asm_b2(asm_vst_pm(2, 2, 1, 38), asm_vxor(5, 2, 3)));
  asm_end();
endfunction

task automatic start_traffic(int iterations);
  asm_vector_traffic(iterations);
  dma_setup();
  iss_check_on = 1;
  start_core();
endtask

task automatic end_traffic();
  wait_until_halted(400000);
  settle();
  check(iss_commits > 0, "no bundle reached the commit checker");
  compare_state();
endtask

// DMA UNDER CORE TRAFFIC
task automatic test_dma_traffic();
  logic [31:0] pages[$];
  /* verilator unroll_disable */
  for (int page = 0; page < 8; page++) pages.push_back(DMA_DTCM_FREE + 'h1000 * page);
  for (int page = 0; page < 4; page++) pages.push_back(DMA_PTCM_FREE + 'h1000 * page);
  pages.shuffle();
  max_cycles = 2_000_000;
  start_traffic(100000);
  axi_gap_pct = 20;
  axi_stall_pct = 20;
  dma_random_rounds(12, pages);
  check(!halted, "core stopped before the DMA traffic ended");
  dma_finish();
  u_apb.write_ok(LDSP_APB_CTRL, 32'h2);
  end_traffic();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
endtask

// DECODE ERRORS
task automatic test_dma_decerr();
  logic [31:0] holes[6] = '{
      32'h0001_0000, 32'h0001_f000, 32'h0002_8000, 32'h0003_0000, 32'h8000_0000, 32'hffff_f000
  };
  dma_setup();
  axi_stall_pct = 25;
  /* verilator unroll_disable */
  foreach (holes[i]) begin
    void'(axi_write(holes[i] + 8 * i, 4 + i, 3, AXI_INCR));
    void'(axi_read(holes[i] + 8 * i, 4 + i, 3, AXI_INCR));
    void'(axi_read(holes[i] + 2, 4, 1, AXI_WRAP));
    void'(axi_write(holes[i] + 1, 3, 0, AXI_FIXED));
  end
  void'(axi_write(DMA_DTCM_FREE, 8, 3, AXI_INCR));
  axi_wait_idle();
  void'(axi_read(DMA_DTCM_FREE, 8, 3, AXI_INCR));
  dma_finish();
  compare_state();
endtask

// RESET IN MID-BURST
// The burst cut by reset leaves its words undefined, so they are written again whole before
// anything reads them.
task automatic test_dma_reset();
  logic [31:0] area = DMA_DTCM_FREE + 'h2000;
  longint started;
  axi_burst first;
  axi_burst written;
  dma_setup();
  void'(axi_write(area, 256, 3, AXI_INCR));
  void'(axi_read(DMA_DTCM_FREE, 256, 3, AXI_INCR));
  void'(axi_write(DMA_PTCM_FREE, 128, 3, AXI_INCR));
  repeat (60) @(posedge clk);
  check(!axi_idle(), "bursts ended before the reset");

  #1;
  rst_n = 1'b0;
  axi_abort();
  repeat (3) begin
    @(posedge clk);
    check(s_axi_awready !== 1'b1 && s_axi_wready !== 1'b1 && s_axi_arready !== 1'b1 &&
              s_axi_rvalid !== 1'b1 && s_axi_bvalid !== 1'b1,
          "AXI ready or valid high during reset");
  end

  // first cycle after reset, a read and a write driven by hand
  #1;
  rst_n = 1'b1;
  iss_reset(boot_pc);
  first = axi_new(1'b0, DMA_DTCM_FREE + 'h10, 2, 3, AXI_INCR);
  axi_queue_read(first);
  void'(axi_ar_q.pop_back());
  written = axi_new(1'b1, DMA_DTCM_FREE + 'h40, 1, 3, AXI_INCR);
  written.data.push_back({$urandom, $urandom});
  written.strb.push_back(8'hff);
  axi_queue_write(written);
  void'(axi_aw_q.pop_back());
  void'(axi_w_q.pop_back());
  s_axi_arid = first.id;
  s_axi_araddr = first.addr;
  s_axi_arlen = 8'd1;
  s_axi_arsize = 3'd3;
  s_axi_arburst = AXI_INCR;
  s_axi_arvalid = 1'b1;
  s_axi_awid = written.id;
  s_axi_awaddr = written.addr;
  s_axi_awlen = 8'd0;
  s_axi_awsize = 3'd3;
  s_axi_awburst = AXI_INCR;
  s_axi_awvalid = 1'b1;
  s_axi_wdata = written.data[0];
  s_axi_wstrb = 8'hff;
  s_axi_wlast = 1'b1;
  s_axi_wvalid = 1'b1;
  started = cycle;
  while ((s_axi_arvalid || s_axi_awvalid || s_axi_wvalid) && cycle - started < 20) begin
    bit read_taken;
    bit address_taken;
    bit data_taken;
    @(posedge clk);
    read_taken = s_axi_arvalid && s_axi_arready === 1'b1;
    address_taken = s_axi_awvalid && s_axi_awready === 1'b1;
    data_taken = s_axi_wvalid && s_axi_wready === 1'b1;
    if (read_taken) begin
      first.addr_cycle = cycle;
      axi_r_q.push_back(first);
    end
    if (address_taken) axi_b_q.push_back(written);
    #1;
    if (read_taken) s_axi_arvalid = 1'b0;
    if (address_taken) s_axi_awvalid = 1'b0;
    if (data_taken) s_axi_wvalid = 1'b0;
  end
  check(!s_axi_arvalid && !s_axi_awvalid && !s_axi_wvalid, "transfer not taken after reset");
  axi_wait_idle(100);
  check(first.done && written.done, "first read or write after reset did not complete");

  // the cut areas are rewritten whole, then everything is read back
  axi_clear_waits();
  void'(axi_write(area, 256, 3, AXI_INCR));
  void'(axi_write(DMA_PTCM_FREE, 128, 3, AXI_INCR));
  axi_wait_idle();
  void'(axi_read(area, 256, 3, AXI_INCR));
  void'(axi_read(DMA_PTCM_FREE, 128, 3, AXI_INCR));
  void'(axi_read(DMA_DTCM_FREE, 256, 3, AXI_INCR));
  dma_finish();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_FREE + 'h400);
  compare_state();
endtask

// POISONED WORDS
task automatic expect_log(logic [3:0] array, bit ue, logic [7:0] syndrome, logic [31:0] addr,
                          string what);
  logic [31:0] info = {8'h0, syndrome, 2'b00, 2'b00, 1'b0, LDSP_SRC_DMA, array, 1'b0, ue, 2'b01};
  u_apb.expect_read(LDSP_APB_ELOG_INFO, info, 32'h00ff_07f5);
  u_apb.expect_read(LDSP_APB_ELOG_ADDR, addr);
  u_apb.expect_read(LDSP_APB_ELOG_PC, 0);
  u_apb.expect_read(LDSP_APB_STATUS, {29'h0, ue, 2'b01}, 32'h7);
  check(err_irq === ue, $sformatf("%s: err_irq_o %burst, expected %burst", what, err_irq, ue));
  u_apb.write_ok(LDSP_APB_ELOG_CLR, 32'h7);
endtask

task automatic test_dma_poison();
  int word = (DMA_DTCM_FREE + 'h100) / 4;
  int pword = (DMA_PTCM_FREE + 'h200 - LDSP_AXI_PTCM_BASE) / 8;
  logic [31:0] waddr = 4 * word;
  logic [31:0] paddr_axi = LDSP_AXI_PTCM_BASE + 8 * pword;
  logic [38:0] code;
  logic [31:0] merged;
  axi_burst burst;
  dma_setup();

  // data TCM: poison, read, partial write, read, full write
  upset_dtcm(word, {7'h64, 32'h0});
  void'(axi_read(waddr, 1, 3, AXI_INCR));
  axi_wait_idle();
  expect_log(LDSP_ARR_DTCM, 1, 8'h64, waddr, "DMA read of a poisoned word");
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 1);

  burst = axi_new(1'b1, waddr, 1, 3, AXI_INCR);
  burst.data.push_back(64'h1122_3344_a5b6_c7d8);
  burst.strb.push_back(8'h05);
  axi_queue_write(burst);
  axi_wait_idle();
  expect_log(LDSP_ARR_DTCM, 1, 8'h64, waddr, "partial DMA write of a poisoned word");
  u_apb.expect_read(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 2);
  read_data();
  code = dtcm_seen[word];
  merged = {iss_dmem[waddr+3], iss_dmem[waddr+2], iss_dmem[waddr+1], iss_dmem[waddr]};
  check(merged[7:0] == 8'hd8 && merged[23:16] == 8'hb6, "model merge of the partial write");
  check(code === {secded_check(32, {32'h0, merged})[6:0] ^ 7'h64, merged},
        $sformatf("poisoned word after partial write: seen %010h, expected data %08h", code,
                  merged));
  void'(axi_read(waddr, 2, 2, AXI_INCR));
  axi_wait_idle();
  expect_log(LDSP_ARR_DTCM, 1, 8'h64, waddr, "DMA read after the partial write");

  void'(axi_write(waddr, 1, 2, AXI_INCR));
  axi_wait_idle();
  void'(axi_read(waddr, 1, 3, AXI_INCR));
  axi_wait_idle();
  u_apb.expect_read(LDSP_APB_ELOG_INFO, 0, 32'h1);

  // data TCM: a single flip is corrected on read and by a partial write
  upset_dtcm(word + 3, 39'h1 << 9);
  void'(axi_read(waddr + 8, 1, 3, AXI_INCR));
  axi_wait_idle();
  expect_log(LDSP_ARR_DTCM, 0, flip_syndrome(32, 72'h1 << 9), waddr + 12, "corrected DMA read");
  burst = axi_new(1'b1, waddr + 12, 1, 0, AXI_INCR);
  burst.data.push_back({$urandom, $urandom});
  burst.strb.push_back(8'hff);
  axi_queue_write(burst);
  axi_wait_idle();
  u_apb.write_ok(LDSP_APB_ELOG_CLR, 32'h7);
  read_data();
  merged = {iss_dmem[waddr+15], iss_dmem[waddr+14], iss_dmem[waddr+13], iss_dmem[waddr+12]};
  check(dtcm_seen[word+3] === {secded_check(32, {32'h0, merged})[6:0], merged},
        "corrected word not rewritten clean by the partial write");

  // program TCM: poison, read, partial write, read, full write
  upset_ptcm(pword, {8'h5b, 64'h0});
  void'(axi_read(paddr_axi, 1, 3, AXI_INCR));
  axi_wait_idle();
  expect_log(LDSP_ARR_PTCM, 1, 8'h5b, 8 * pword, "DMA read of a poisoned program word");
  burst = axi_new(1'b1, paddr_axi + 2, 1, 1, AXI_INCR);
  burst.data.push_back({$urandom, $urandom});
  burst.strb.push_back(8'hff);
  axi_queue_write(burst);
  axi_wait_idle();
  expect_log(LDSP_ARR_PTCM, 1, 8'h5b, 8 * pword, "partial DMA write of a poisoned program word");
  check(read_pword(pword) === ({secded_check(64, {iss_pmem[2*pword+1], iss_pmem[2*pword]}),
                                 iss_pmem[2*pword+1], iss_pmem[2*pword]} ^ {8'h5b, 64'h0}),
        "program word after a partial write is not the merged data with the poison code");
  void'(axi_read(paddr_axi, 2, 3, AXI_INCR));
  axi_wait_idle();
  u_apb.write_ok(LDSP_APB_ELOG_CLR, 32'h7);
  void'(axi_write(paddr_axi, 1, 3, AXI_INCR));
  axi_wait_idle();
  void'(axi_read(paddr_axi, 1, 3, AXI_INCR));
  dma_finish();
  u_apb.expect_read(LDSP_APB_ELOG_INFO, 0, 32'h1);
  check(err_irq === 1'b0, "err_irq_o set by clean accesses");
  compare_ptcm(paddr_axi, paddr_axi + 8);
  compare_state();
endtask

// WAIT AND THROUGHPUT UNDER CORE TRAFFIC
// The idle latency of each handshake is measured first with the core halted, and a beat's
// wait is what it needs beyond that.
int dma_idle[5];

function automatic void dma_latency(output int lists[5]);
  lists[0] = axi_max(axi_wait_aw);
  lists[1] = axi_max(axi_wait_w);
  lists[2] = axi_max(axi_wait_ar);
  lists[3] = axi_max(axi_wait_r);
  lists[4] = axi_max(axi_wait_b);
endfunction

task automatic dma_stream(bit reads, bit writes, int bursts, output real mbps);
  longint start;
  longint bytes;
  axi_clear_waits();
  start = cycle;
  /* verilator unroll_disable */
  for (int n = 0; n < bursts; n++) begin
    if (reads) void'(axi_read(DMA_DTCM_FREE + 128 * (n % 64) + 2, 16, 3, AXI_INCR));
    if (writes) void'(axi_write(DMA_DTCM_FREE + 'h4000 + 128 * (n % 64) + 4, 16, 3, AXI_INCR));
  end
  axi_wait_idle();
  bytes = axi_bytes_read + axi_bytes_written;
  mbps = real'(bytes) * 64.0 / real'(cycle - start);
endtask

task automatic test_dma_wait();
  int loaded[5];
  int worst = 0;
  real read_rate;
  real write_rate;
  real both_rate;
  real rate;
  string names[5] = '{"AW", "W", "AR", "R", "B"};
  max_cycles = 2_000_000;

  asm_vector_traffic(30000);
  dma_setup();
  dma_stream(1, 1, 8, rate);
  dma_latency(dma_idle);

  iss_check_on = 1;
  start_core();
  repeat (200) @(posedge clk);
  dma_stream(1, 0, 64, read_rate);
  dma_latency(loaded);
  begin
    int more[5];
    dma_stream(0, 1, 64, write_rate);
    dma_latency(more);
    /* verilator unroll_disable */
    foreach (more[i]) if (more[i] > loaded[i]) loaded[i] = more[i];
    dma_stream(1, 1, 64, both_rate);
    dma_latency(more);
    /* verilator unroll_disable */
    foreach (more[i]) if (more[i] > loaded[i]) loaded[i] = more[i];
  end
  check(!halted, "core stopped before the measurement ended");

  /* verilator unroll_disable */
  foreach (loaded[i]) begin
    int wait_cycles = loaded[i] - dma_idle[i];
    $display("dma %s: idle %0d, loaded %0d", names[i], dma_idle[i], loaded[i]);
    if (wait_cycles > worst) worst = wait_cycles;
  end
  rate = (read_rate < write_rate) ? read_rate : write_rate;
  $display("dma read %.1f MB/s, write %.1f MB/s, both %.1f MB/s", read_rate, write_rate,
           both_rate);
  $display("MEASURE dma_max_wait %0d", worst);
  $display("MEASURE dma_throughput_mbps %.1f", rate);
  check(worst <= 16, $sformatf("a DMA beat waited %0d cycles, more than 16", worst));
  check(rate >= 128.0, $sformatf("DMA throughput %.1f MB/s, below 128", rate));
  dma_finish();
  u_apb.write_ok(LDSP_APB_CTRL, 32'h2);
  end_traffic();
endtask

task automatic dma_test(input string name, output bit known);
  known = 1;
  case (name)
    "dma_bursts": test_dma_bursts();
    "dma_traffic": test_dma_traffic();
    "dma_decerr": test_dma_decerr();
    "dma_reset": test_dma_reset();
    "dma_poison": test_dma_poison();
    "dma_wait": test_dma_wait();
    default: known = 0;
  endcase
endtask
