module ldsp_tb;

  import ldsp_iss_pkg::*;

  // CLOCK AND RESET
  localparam realtime HALF_PERIOD = 7.8125ns;  // 64 MHz

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // CORE PORTS
  localparam integer AXI_ID_W = 4;

  logic [AXI_ID_W-1:0] s_axi_awid = '0;
  logic [31:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = '0;
  logic [1:0] s_axi_awburst = '0;
  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [63:0] s_axi_wdata = '0;
  logic [7:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b1;
  logic [AXI_ID_W-1:0] s_axi_arid = '0;
  logic [31:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = '0;
  logic [1:0] s_axi_arburst = '0;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [AXI_ID_W-1:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b1;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [7:0] irq;
  logic halt_in = 1'b0;
  logic run_in = 1'b0;
  logic err_irq;
  logic halted;
  logic fatal;

  ldsp_core #(
      .AXI_ID_W(AXI_ID_W)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq_i        (irq),
      .halt_i       (halt_in),
      .run_i        (run_in),
      .err_irq_o    (err_irq),
      .halted_o     (halted),
      .fatal_o      (fatal)
  );

  // BUS MODELS
  ldsp_apb_bfm u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  ldsp_irq_bfm u_irq (
      .clk  (clk),
      .irq_o(irq)
  );

  // TEST STATUS
  string test_name;
  int test_errors = 0;
  string test_message = "";
  int max_cycles;
  logic [14:0] boot_pc = '0;

  function automatic void fail(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
    if (test_errors == 0) test_message = text;
    test_errors++;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  `include "ldsp_asm.svh"

  // DATA TCM BACKDOOR
  // Each bank is reached through its own generate scope, and a bank index in a hierarchical
  // name must be a constant, so the tasks below call every scope by name.
  logic [38:0] dtcm_seen[16384];

  for (genvar b = 0; b < LDSP_DBANKS; b++) begin : g_dtcm
    function automatic void load_bank();
      /* verilator unroll_disable */
      for (int row = 0; row < LDSP_DROWS; row++) begin
        int word = row * LDSP_DBANKS + b;
        logic [31:0] data = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1],
                             iss_dmem[4*word]};
        u_core.u_dtcm.g_bank[b].u_bank.u_data.g_1024x32.u_macro.mem[row] = data;
        u_core.u_dtcm.g_bank[b].u_bank.u_check.g_1024x8.u_macro.mem[row] =
            {1'b0, secded_check(32, {32'h0, data})[6:0]};
        iss_dword_flip[word] = '0;
      end
    endfunction

    function automatic void read_bank();
      /* verilator unroll_disable */
      for (int row = 0; row < LDSP_DROWS; row++)
      dtcm_seen[row*LDSP_DBANKS+b] = {
        u_core.u_dtcm.g_bank[b].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
        u_core.u_dtcm.g_bank[b].u_bank.u_data.g_1024x32.u_macro.mem[row]
      };
    endfunction

    function automatic void flip_row(int row, logic [38:0] mask);
      u_core.u_dtcm.g_bank[b].u_bank.u_data.g_1024x32.u_macro.mem[row] ^= mask[31:0];
      u_core.u_dtcm.g_bank[b].u_bank.u_check.g_1024x8.u_macro.mem[row] ^= {1'b0, mask[38:32]};
    endfunction
  end

  `define LDSP_TB_EVERY_BANK(call) \
    g_dtcm[0].call; g_dtcm[1].call; g_dtcm[2].call; g_dtcm[3].call; \
    g_dtcm[4].call; g_dtcm[5].call; g_dtcm[6].call; g_dtcm[7].call; \
    g_dtcm[8].call; g_dtcm[9].call; g_dtcm[10].call; g_dtcm[11].call; \
    g_dtcm[12].call; g_dtcm[13].call; g_dtcm[14].call; g_dtcm[15].call;

  function automatic void load_data_now();
    `LDSP_TB_EVERY_BANK(load_bank())
  endfunction

  function automatic void read_data();
    `LDSP_TB_EVERY_BANK(read_bank())
  endfunction

  function automatic void flip_dtcm_word(int word, logic [38:0] mask);
    int row = word / LDSP_DBANKS;
    case (word % LDSP_DBANKS)
      0: g_dtcm[0].flip_row(row, mask);
      1: g_dtcm[1].flip_row(row, mask);
      2: g_dtcm[2].flip_row(row, mask);
      3: g_dtcm[3].flip_row(row, mask);
      4: g_dtcm[4].flip_row(row, mask);
      5: g_dtcm[5].flip_row(row, mask);
      6: g_dtcm[6].flip_row(row, mask);
      7: g_dtcm[7].flip_row(row, mask);
      8: g_dtcm[8].flip_row(row, mask);
      9: g_dtcm[9].flip_row(row, mask);
      10: g_dtcm[10].flip_row(row, mask);
      11: g_dtcm[11].flip_row(row, mask);
      12: g_dtcm[12].flip_row(row, mask);
      13: g_dtcm[13].flip_row(row, mask);
      14: g_dtcm[14].flip_row(row, mask);
      default: g_dtcm[15].flip_row(row, mask);
    endcase
  endfunction

  // PROGRAM TCM BACKDOOR
  // Program word w sits in bank w[1], row w >> 2, word w[0]; its check byte shares a
  // 16-bit macro word with the other word of the line.
  function automatic void write_pword(int word, logic [71:0] code);
    int row = word >> 2;
    case (word & 3)
      0: begin
        u_core.u_ptcm.g_bank[0].u_word0.g_1024x64.u_macro.mem[row] = code[63:0];
        u_core.u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row][7:0] = code[71:64];
      end
      1: begin
        u_core.u_ptcm.g_bank[0].u_word1.g_1024x64.u_macro.mem[row] = code[63:0];
        u_core.u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row][15:8] = code[71:64];
      end
      2: begin
        u_core.u_ptcm.g_bank[1].u_word0.g_1024x64.u_macro.mem[row] = code[63:0];
        u_core.u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row][7:0] = code[71:64];
      end
      default: begin
        u_core.u_ptcm.g_bank[1].u_word1.g_1024x64.u_macro.mem[row] = code[63:0];
        u_core.u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row][15:8] = code[71:64];
      end
    endcase
  endfunction

  function automatic logic [71:0] read_pword(int word);
    int row = word >> 2;
    case (word & 3)
      0:
      return {
        u_core.u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row][7:0],
        u_core.u_ptcm.g_bank[0].u_word0.g_1024x64.u_macro.mem[row]
      };
      1:
      return {
        u_core.u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row][15:8],
        u_core.u_ptcm.g_bank[0].u_word1.g_1024x64.u_macro.mem[row]
      };
      2:
      return {
        u_core.u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row][7:0],
        u_core.u_ptcm.g_bank[1].u_word0.g_1024x64.u_macro.mem[row]
      };
      default:
      return {
        u_core.u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row][15:8],
        u_core.u_ptcm.g_bank[1].u_word1.g_1024x64.u_macro.mem[row]
      };
    endcase
  endfunction

  function automatic void load_program_now();
    /* verilator unroll_disable */
    for (int word = 0; word < 4096; word++) begin
      logic [63:0] data = {iss_pmem[2*word+1], iss_pmem[2*word]};
      write_pword(word, {secded_check(64, data), data});
      iss_pword_flip[word] = '0;
    end
  endfunction

  `include "ldsp_upset.svh"

  // RUN CONTROL
  task automatic reset_core(int cycles = 4);
    #1;
    rst_n = 1'b0;
    iss_check_on = 0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    iss_reset(boot_pc);
  endtask

  // A mismatch of an earlier run of the same test fails here, before its count is cleared.
  task automatic clear_trace();
    if (iss_check_errors != 0) fail($sformatf("commit checker: %s", iss_check_message));
    iss_check_errors = 0;
    iss_commits = 0;
    iss_traps = 0;
    iss_irqs = 0;
    iss_refetches = 0;
    iss_replay_marks = 0;
    iss_commit_cycle.delete();
    iss_commit_pc.delete();
    iss_commit_replays.delete();
    iss_irq_cycle.delete();
    iss_halt_cycle.delete();
    iss_trap_cycle.delete();
  endtask

  task automatic wait_until_halted(int limit);
    int waited = 0;
    while (!halted && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!halted) fail($sformatf("core did not halt within %0d cycles", limit));
  endtask

  task automatic start_core();
    int waited = 0;
    u_apb.write_ok(LDSP_APB_CTRL, 32'h1);
    while (halted && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    check(!halted, "core did not start after CTRL.RUN");
  endtask

  // Load both TCMs from the model, run from reset to a halt and compare the end state.
  task automatic run_program(int limit = 20000);
    reset_core();
    load_program();
    load_data();
    clear_trace();
    iss_check_on = 1;
    start_core();
    wait_until_halted(limit);
    settle();
    check(iss_commits > 0, "no bundle reached the commit checker");
    compare_state();
  endtask

  task automatic settle();
    repeat (40) @(posedge clk);
  endtask

  // END STATE
  // Register-file code word {check, data} against the model value and a fresh encoding.
  function automatic void check_code(string name, int k, logic [46:0] code, logic [39:0] expected);
    logic [39:0] data = (k == 32) ? {8'h0, code[31:0]} : code[39:0];
    logic [6:0] check_bits = (k == 32) ? code[38:32] : code[46:40];
    check(data === expected, $sformatf("end state %s: expected %0h, seen %0h", name, expected,
                                       data));
    check(check_bits === secded_check(k, {24'h0, data})[6:0],
          $sformatf("end state %s: check bits %02h", name, check_bits));
  endfunction

  function automatic void compare_state_now();
    read_data();
    /* verilator unroll_disable */
    for (int i = 0; i < LDSP_NSREG; i++)
    if (iss_srf_flip[i] == 0)
      check_code($sformatf("r%0d", i), 32, {8'h0, u_core.u_srf.srf_mem_q[i]}, {8'h0, iss_sreg[i]});
    /* verilator unroll_disable */
    for (int entry = 0; entry < LDSP_NVREG * LDSP_GRANULES; entry++)
    if (iss_vrf_flip[entry/8][entry%8] == 0)
      check_code($sformatf("v%0d granule %0d", entry / 8, entry % 8), 32,
                 {8'h0, u_core.u_vrf.vrf_mem_q[entry]}, {8'h0, iss_vreg[entry/8][32*(entry%8)+:32]});
    /* verilator unroll_disable */
    for (int entry = 0; entry < LDSP_NACC * LDSP_LANES; entry++)
    if (iss_acc_flip[entry/16][entry%16] == 0)
      check_code($sformatf("a%0d lane %0d", entry / 16, entry % 16), 40,
                 u_core.u_acc.acc_mem_q[entry], iss_acc[entry/16][40*(entry%16)+:40]);
    /* verilator unroll_disable */
    for (int word = 0; word < 16384; word++) begin
      logic [31:0] data = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1],
                           iss_dmem[4*word]};
      if (iss_dword_flip[word] != 0) continue;
      if (dtcm_seen[word][31:0] !== data) begin
        fail($sformatf("end state DTCM %04h: expected %08h, seen %08h", word * 4, data,
                       dtcm_seen[word][31:0]));
        break;
      end
    end
  endfunction

  // BACKDOOR SERVICE
  // Tests ask this one process to load or compare, so the large backdoor loops are compiled
  // once instead of once per test.
  localparam int SERVICE_LOAD_PROGRAM = 1;
  localparam int SERVICE_LOAD_DATA = 2;
  localparam int SERVICE_COMPARE = 3;

  int service_request = 0;

  always @(posedge clk) begin
    case (service_request)
      SERVICE_LOAD_PROGRAM: load_program_now();
      SERVICE_LOAD_DATA: load_data_now();
      SERVICE_COMPARE: compare_state_now();
      default: ;
    endcase
    service_request = 0;
  end

  task automatic request_service(int what);
    service_request = what;
    wait (service_request == 0);
  endtask

  task automatic load_program();
    request_service(SERVICE_LOAD_PROGRAM);
  endtask

  task automatic load_data();
    request_service(SERVICE_LOAD_DATA);
  endtask

  task automatic compare_state();
    request_service(SERVICE_COMPARE);
  endtask

  // PIPELINE ACTIVITY
  int hold_cycles = 0;

  always @(posedge clk) if (rst_n && u_core.ls_hold_e1) hold_cycles <= hold_cycles + 1;

  // TESTS
  `include "ldsp_tests_scalar.svh"
  `include "ldsp_tests_mem.svh"
  `include "ldsp_tests_vec.svh"
  `include "ldsp_axi_bfm.svh"
  `include "ldsp_tests_kernel.svh"
  `include "ldsp_tests_dma.svh"
  `include "ldsp_tests_random.svh"
  `include "ldsp_tests_review.svh"
  `include "ldsp_tests_hold.svh"
  `include "ldsp_tests_ctrl.svh"
  `include "ldsp_tests_inject.svh"
  `include "ldsp_tests_replay.svh"
  `include "ldsp_tests_apb.svh"
  `include "ldsp_tests_scrub.svh"
  `include "ldsp_tests_campaign.svh"
  `include "ldsp_tests_stress.svh"
  `include "ldsp_tests_e1time.svh"
  `include "ldsp_tests_ptdma.svh"
  `include "ldsp_tests_weak2.svh"
  `include "ldsp_tests_redirect.svh"
  `include "ldsp_tests_cover.svh"
  `include "ldsp_tests_weak3.svh"
  `include "ldsp_tests_audit.svh"
  `include "ldsp_tests_timing.svh"
  `include "ldsp_tests_review2.svh"
  `include "ldsp_tests_tmr.svh"
  `include "ldsp_tests_defects.svh"
  `include "ldsp_tests_bounds.svh"
  `include "ldsp_tests_reset.svh"
  `include "ldsp_tests_apbseq.svh"
  `include "ldsp_tests_rawread.svh"

  function automatic void prepare_memories(int seed);
    void'($urandom(seed));
    iss_clear_memories();
    /* verilator unroll_disable */
    for (int a = 0; a < 65536; a++) iss_dmem[a] = 8'($urandom);
    asm_clear();
  endfunction

  task automatic run_test(string name);
    bit known;
    scalar_test(name, known);
    if (!known) mem_test(name, known);
    if (!known) vec_test(name, known);
    if (!known) kernel_test(name, known);
    if (!known) dma_test(name, known);
    if (!known) random_test(name, known);
    if (!known) review_test(name, known);
    if (!known) hold_test(name, known);
    if (!known) ctrl_test(name, known);
    if (!known) inject_test(name, known);
    if (!known) replay_test(name, known);
    if (!known) apb_test(name, known);
    if (!known) scrub_test(name, known);
    if (!known) campaign_test(name, known);
    if (!known) stress_test(name, known);
    if (!known) e1time_test(name, known);
    if (!known) ptdma_test(name, known);
    if (!known) weak2_test(name, known);
    if (!known) redirect_test(name, known);
    if (!known) cover_test(name, known);
    if (!known) weak3_test(name, known);
    if (!known) audit_test(name, known);
    if (!known) timing_test(name, known);
    if (!known) review2_test(name, known);
    if (!known) tmr_test(name, known);
    if (!known) defects_test(name, known);
    if (!known) bounds_test(name, known);
    if (!known) reset_test(name, known);
    if (!known) apbseq_test(name, known);
    if (!known) rawread_test(name, known);
    if (!known) fail($sformatf("unknown test %s", name));
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog after %0d cycles", max_cycles));
      finish_test();
    end
  end

  task automatic finish_test();
    string reason = "";
    if (iss_check_errors != 0) reason = iss_check_message;
    else if (test_errors != 0) reason = test_message;
    else if (u_apb.errors != 0) reason = u_apb.first_error;
    if (reason == "") begin
      $display("TEST %s PASS (%0d bundles, %0d cycles)", test_name, iss_commits, cycle);
      $finish;
    end else begin
      $display("TEST %s FAIL %s", test_name, reason);
      $display("(%0d bundles, %0d traps, %0d cycles)", iss_commits, iss_traps, cycle);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "scalar_alu";
    if (!$value$plusargs("MAXCYC=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    prepare_memories(seed);
    reset_core();
    run_test(test_name);
    finish_test();
  end

endmodule
