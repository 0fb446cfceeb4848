// PORT WAIT MONITOR
// Cycles a DMA beat is refused at a TCM port before its grant, the longest per port.
localparam int PTDMA_WAIT_LIMIT = 16;

int ptdma_wait_pt = 0;
int ptdma_wait_dt = 0;
int ptdma_worst_pt = 0;
int ptdma_worst_dt = 0;
longint ptdma_beats_pt = 0;
longint ptdma_beats_dt = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    ptdma_wait_pt = 0;
    ptdma_wait_dt = 0;
  end else begin
    if (u_core.axi_pt_req === 1'b1 && u_core.pt_dma_gnt === 1'b1) begin
      if (ptdma_wait_pt > ptdma_worst_pt) ptdma_worst_pt = ptdma_wait_pt;
      ptdma_wait_pt = 0;
      ptdma_beats_pt++;
    end else if (u_core.axi_pt_req === 1'b1) ptdma_wait_pt++;
    else ptdma_wait_pt = 0;
    if (u_core.axi_dt_req === 1'b1 && u_core.dt_dma_gnt === 1'b1) begin
      if (ptdma_wait_dt > ptdma_worst_dt) ptdma_worst_dt = ptdma_wait_dt;
      ptdma_wait_dt = 0;
      ptdma_beats_dt++;
    end else if (u_core.axi_dt_req === 1'b1) ptdma_wait_dt++;
    else ptdma_wait_dt = 0;
  end
end

function automatic void ptdma_clear_waits();
  ptdma_worst_pt = 0;
  ptdma_worst_dt = 0;
  ptdma_beats_pt = 0;
  ptdma_beats_dt = 0;
endfunction

function automatic void ptdma_check_waits(string what);
  $display("%s: %0d program TCM beats, longest wait %0d, %0d data TCM beats, longest wait %0d",
           what, ptdma_beats_pt, ptdma_worst_pt, ptdma_beats_dt, ptdma_worst_dt);
  check(ptdma_worst_pt <= PTDMA_WAIT_LIMIT && ptdma_worst_dt <= PTDMA_WAIT_LIMIT, $sformatf(
        "%s: a DMA beat waited %0d cycles at a port, more than %0d", what,
        (ptdma_worst_pt > ptdma_worst_dt) ? ptdma_worst_pt : ptdma_worst_dt, PTDMA_WAIT_LIMIT));
endfunction

// PROGRAM TCM TRAFFIC
// One round of writes with mixed strobes to one set of program pages and reads of the other.
task automatic ptdma_round(int round, int full_pct);
  logic [31:0] write_page = DMA_PTCM_FREE + 'h1000 * (2 * (round % 2) + $urandom_range(1));
  logic [31:0] read_page = DMA_PTCM_FREE + 'h1000 * (2 * ((round + 1) % 2) + $urandom_range(1));
  /* verilator unroll_disable */
  for (int n = 0; n < 4; n++) begin
    void'(axi_write(write_page + 'h100 * n + 8 * $urandom_range(8), $urandom_range(4, 16), 3,
                    AXI_INCR, full_pct));
    void'(axi_read(read_page + 'h100 * n + $urandom_range(7), $urandom_range(4, 16), 3,
                   AXI_INCR));
  end
  axi_wait_idle();
endtask

// A loop body of 24 one-syllable bundles over six lines, so every pass fetches every line.
function automatic int asm_ptdma_loop(int passes, output int body);
  int at;
  asm_prologue();
  asm_li(4, passes);
  at = asm_b1(asm_loop(0, 4, 0));
  body = asm_here();
  /* verilator unroll_disable */
  for (int k = 0; k < 24; k++) void'(asm_b1(asm_addi(10 + k % 3, 10 + k % 3, k + 1)));
  asm_patch(at, asm_here());
  asm_end();
  return at;
endfunction

// REPLAY STORM
// Program TCM traffic from both channels while injections flip one bit in a word of the loop
// body, the next one a few cycles after the replay of the last. Each flip is a
// read-modify-write on a line bank, and the fetch that finds it replays its bundle and
// repairs the word, so replays, repairs and injections meet the DMA beats on both banks. One
// flip at a time keeps clear of the fetch unit's single kept word.
task automatic test_ptdma_replay_storm();
  int body;
  int flips = 0;
  bit stop = 0;
  logic [31:0] replays;
  max_cycles = 2_000_000;
  void'(asm_ptdma_loop(400, body));
  dma_setup();
  inject_tell_model = 1;
  iss_check_on = 1;
  start_core();
  repeat (100) @(posedge clk);
  ptdma_clear_waits();
  fork
    begin
      /* verilator unroll_disable */
      for (int round = 0; round < 24 && !halted; round++) ptdma_round(round, 50);
      stop = 1;
    end
    begin
      while (!stop && !halted) begin
        int word = (body + 8 * (flips % 12)) & ~7;
        int replays_seen = iss_replays;
        int waited = 0;
        inject_now(LDSP_ARR_PTCM, word, 72'h1 << $urandom_range(71), "loop word");
        flips++;
        while (iss_replays == replays_seen && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(2, 6)) @(posedge clk);
      end
    end
  join
  wait_until_halted(400000);
  settle();
  compare_state();
  inject_tell_model = 0;
  expect_model_log("replay storm");
  read_apb(LDSP_APB_REPLAYS, replays);
  $display("replay storm: %0d injections, %0d replays", flips, replays);
  $display("MEASURE ptdma_storm_max_wait %0d", ptdma_worst_pt);
  check(replays >= 20, $sformatf("only %0d replays in the storm", replays));
  check(ptdma_beats_pt >= 500, $sformatf("only %0d program TCM beats", ptdma_beats_pt));
  ptdma_check_waits("replay storm");
  dma_finish();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
endtask

// REDIRECTS
// Back-to-back bursts to the program TCM while the core takes a branch every third bundle.
// Beats of consecutive bursts meet the redirects on both banks.
task automatic test_ptdma_redirects();
  int at;
  int branch_at[$];
  int branches = 0;
  max_cycles = 1_000_000;
  asm_prologue();
  asm_li(4, 500);
  at = asm_b1(asm_loop(0, 4, 0));
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) begin
    int taken = asm_b1(asm_beq(0, 0, 0));
    void'(asm_b1(asm_addi(11, 11, 1)));
    asm_patch(taken, asm_here());
    void'(asm_b1(asm_addi(10, 10, k + 1)));
    branch_at.push_back(taken);
  end
  asm_patch(at, asm_here());
  asm_end();
  dma_setup();
  iss_check_on = 1;
  start_core();
  ptdma_clear_waits();
  /* verilator unroll_disable */
  for (int round = 0; !halted && round < 40; round++) begin
    void'(axi_write(DMA_PTCM_FREE + 'h1000 * (round % 2), 32, 3, AXI_INCR, 70));
    void'(axi_write(DMA_PTCM_FREE + 'h1000 * (round % 2) + 'h100, 16, 3, AXI_FIXED, 0));
    void'(axi_read(DMA_PTCM_FREE + 'h1000 * ((round + 1) % 2) + 4, 32, 3, AXI_INCR));
    axi_wait_idle();
  end
  wait_until_halted(200000);
  settle();
  compare_state();
  /* verilator unroll_disable */
  foreach (iss_commit_pc[i]) begin
    /* verilator unroll_disable */
    foreach (branch_at[k]) if (int'(iss_commit_pc[i]) == branch_at[k]) branches++;
  end
  $display("redirects: %0d taken branches", branches);
  $display("MEASURE ptdma_redirect_max_wait %0d", ptdma_worst_pt);
  check(branches >= 1000, $sformatf("only %0d taken branches", branches));
  ptdma_check_waits("redirects");
  dma_finish();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
endtask

// THROUGHPUT PER TCM
// Reads alone, then writes alone, to one TCM under the vector traffic of dma_wait, with the
// port waits of each stream.
task automatic ptdma_stream(bit write, logic [31:0] base, output real mbps);
  longint start = cycle;
  axi_clear_waits();
  /* verilator unroll_disable */
  for (int n = 0; n < 48; n++) begin
    if (write) void'(axi_write(base + 128 * (n % 32) + 4, 16, 3, AXI_INCR));
    else void'(axi_read(base + 128 * (n % 32) + 2, 16, 3, AXI_INCR));
  end
  axi_wait_idle();
  mbps = real'(axi_bytes_read + axi_bytes_written) * 64.0 / real'(cycle - start);
endtask

task automatic test_ptdma_throughput();
  string names[4] = '{"dtcm_read", "dtcm_write", "ptcm_read", "ptcm_write"};
  logic [31:0] bases[4] = '{DMA_DTCM_FREE, DMA_DTCM_FREE + 'h4000, DMA_PTCM_FREE,
                            DMA_PTCM_FREE + 'h1000};
  real rate;
  max_cycles = 2_000_000;
  asm_vector_traffic(30000);
  dma_setup();
  iss_check_on = 1;
  start_core();
  repeat (200) @(posedge clk);
  /* verilator unroll_disable */
  foreach (names[i]) begin
    ptdma_clear_waits();
    ptdma_stream(i % 2 == 1, bases[i], rate);
    $display("MEASURE dma_throughput_%s_mbps %.1f", names[i], rate);
    $display("MEASURE dma_port_wait_%s %0d", names[i],
             (ptdma_worst_pt > ptdma_worst_dt) ? ptdma_worst_pt : ptdma_worst_dt);
    check(rate >= 128.0, $sformatf("%s: DMA throughput %.1f MB/s, below 128", names[i], rate));
    ptdma_check_waits(names[i]);
  end
  check(!halted, "core stopped before the measurement ended");
  dma_finish();
  compare_ptcm(DMA_PTCM_FREE, DMA_PTCM_END);
  u_apb.write_ok(LDSP_APB_CTRL, 32'h2);
  end_traffic();
endtask

// DISPATCH
task automatic ptdma_test(input string name, output bit known);
  known = 1;
  case (name)
    "ptdma_replay_storm": test_ptdma_replay_storm();
    "ptdma_redirects": test_ptdma_redirects();
    "ptdma_throughput": test_ptdma_throughput();
    default: known = 0;
  endcase
endtask
