module ldsp_gate_tb;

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

  // The netlist has no parameters left, and its ID ports are AXI_ID_W wide.
  ldsp_core u_core (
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
  int hold_cycles = 0;  // not visible in the netlist

  function automatic void fail(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
    if (test_errors == 0) test_message = text;
    test_errors++;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  `include "ldsp_asm.svh"
  `include "ldsp_axi_bfm.svh"

  // FRONT-DOOR LOADS
  // The netlist has no memory arrays or register files to reach by name, so both TCMs are
  // written over AXI from the model image, and the data TCM is read back the same way.
  localparam int BURST_BEATS = 256;

  logic [38:0] dtcm_seen[16384];
  int readback_beat = -1;

  always @(posedge clk) begin
    if (rst_n && readback_beat >= 0 && s_axi_rvalid === 1'b1 && s_axi_rready) begin
      dtcm_seen[2*readback_beat] = {7'h0, s_axi_rdata[31:0]};
      dtcm_seen[2*readback_beat+1] = {7'h0, s_axi_rdata[63:32]};
      readback_beat++;
    end
  end

  task automatic write_image(logic [31:0] base, int bytes);
    /* verilator unroll_disable */
    for (int offset = 0; offset < bytes; offset += 8 * BURST_BEATS) begin
      axi_burst burst = axi_new(1'b1, base + offset, BURST_BEATS, 3, AXI_INCR);
      /* verilator unroll_disable */
      foreach (burst.lanes[n]) begin
        logic [63:0] value;
        /* verilator unroll_disable */
        for (int lane = 0; lane < 8; lane++)
        value[8*lane+:8] = image_byte(base + offset + 8 * n + lane);
        burst.data.push_back(value);
        burst.strb.push_back(8'hff);
      end
      axi_queue_write(burst);
    end
    axi_wait_idle(4 * bytes);
  endtask

  task automatic load_program();
    write_image(LDSP_AXI_PTCM_BASE, LDSP_AXI_PTCM_SIZE);
  endtask

  task automatic load_data();
    write_image(LDSP_AXI_DTCM_BASE, LDSP_AXI_DTCM_SIZE);
  endtask

  // The AXI model compares every beat with the model image as it arrives.
  task automatic read_data();
    readback_beat = 0;
    /* verilator unroll_disable */
    for (int offset = 0; offset < LDSP_AXI_DTCM_SIZE; offset += 8 * BURST_BEATS)
    void'(axi_read(LDSP_AXI_DTCM_BASE + offset, BURST_BEATS, 3, AXI_INCR));
    axi_wait_idle(4 * LDSP_AXI_DTCM_SIZE);
    check(readback_beat == LDSP_AXI_DTCM_SIZE / 8,
          $sformatf("data TCM read back %0d beats", readback_beat));
    readback_beat = -1;
  endtask

  // MODEL
  // No commit trace leaves the netlist, so the model runs on its own once the core has halted
  // and only the end state is compared.
  localparam int MODEL_STEP_LIMIT = 1000000;

  function automatic void run_model();
    int steps = 0;
    iss_run();
    /* verilator unroll_disable */
    while (!iss_halted && steps < MODEL_STEP_LIMIT) begin
      iss_result_t r = iss_step();
      if (r.commit) iss_commits++;
      else if (r.trap) iss_traps++;
      steps++;
    end
    check(iss_halted, $sformatf("model did not halt within %0d steps", MODEL_STEP_LIMIT));
  endfunction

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

  task automatic clear_trace();
    iss_check_errors = 0;
    iss_commits = 0;
    iss_traps = 0;
    iss_irqs = 0;
  endtask

  task automatic wait_until_halted(int limit);
    int waited = 0;
    while (!halted && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!halted) fail($sformatf("core did not halt within %0d cycles", limit));
    run_model();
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

  task automatic run_program(int limit = 20000);
    reset_core();
    load_program();
    load_data();
    clear_trace();
    start_core();
    wait_until_halted(limit);
    settle();
    compare_state();
  endtask

  task automatic settle();
    repeat (40) @(posedge clk);
  endtask

  task automatic compare_state();
    read_data();
  endtask

  // UPSETS
  // Upsets are planted by name in RTL arrays and flops, so a test that plants one fails here.
  task automatic upset_srf(int index, logic [38:0] mask);
    fail($sformatf("upset of r%0d (mask %0h) cannot be planted in the netlist", index, mask));
  endtask

  task automatic upset_ptcm(int word, logic [71:0] mask);
    fail($sformatf("upset of program word %0d (mask %0h) cannot be planted in the netlist", word,
                   mask));
  endtask

  task automatic upset_parity(string name);
    fail($sformatf("parity upset %s cannot be planted in the netlist", name));
  endtask

  // TESTS
  `include "ldsp_tests_scalar.svh"
  `include "ldsp_tests_kernel.svh"

  function automatic void prepare_memories(int seed);
    void'($urandom(seed));
    iss_clear_memories();
    /* verilator unroll_disable */
    for (int a = 0; a < 65536; a++) iss_dmem[a] = 8'($urandom);
    asm_clear();
  endfunction

  task automatic run_test(string name);
    bit known;
    kernel_test(name, known);
    if (!known) fail($sformatf("test %s does not run on the netlist", name));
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
    if (test_errors != 0) reason = test_message;
    else if (u_apb.errors != 0) reason = u_apb.first_error;
    if (reason == "") begin
      $display("TEST %s PASS (%0d bundles in the model, %0d cycles)", test_name, iss_commits, cycle);
      $finish;
    end else begin
      $display("TEST %s FAIL %s", test_name, reason);
      $display("(%0d bundles in the model, %0d traps, %0d cycles)", iss_commits, iss_traps, cycle);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "kernel_dot";
    if (!$value$plusargs("MAXCYC=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    prepare_memories(seed);
    reset_core();
    run_test(test_name);
    finish_test();
  end

endmodule
