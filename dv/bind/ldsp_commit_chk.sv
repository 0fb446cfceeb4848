module ldsp_commit_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cm_trc_v,
    input logic         cm_trc_commit,
    input logic         cm_trc_trap,
    input logic         cm_trc_irq,
    input logic         cm_trc_refetch,
    input logic [ 31:0] cm_trc_cause,
    input logic [ 14:0] cm_trc_pc,
    input logic [ 14:0] cm_trc_next_pc,
    input logic [  3:0] cm_trc_swe,
    input logic [ 19:0] cm_trc_sidx,
    input logic [127:0] cm_trc_sdata,
    input logic [  1:0] cm_trc_vwe,
    input logic [  7:0] cm_trc_vidx,
    input logic [511:0] cm_trc_vdata,
    input logic         cm_trc_awe,
    input logic [  1:0] cm_trc_aidx,
    input logic [639:0] cm_trc_adata,
    input logic         cm_trc_st_v,
    input logic [ 15:0] cm_trc_st_addr,
    input logic [255:0] cm_trc_st_data,
    input logic [ 31:0] cm_trc_st_be,
    input logic         cm_trc_halt,
    input logic         cm_trc_fatal,
    input logic [  7:0] sync_irq
);

  import ldsp_iss_pkg::*;

  longint cycle = 0;
  int irq_wait = 0;  // cycles an enabled interrupt has been pending
  bit replay_open = 0;  // a replay was seen and its bundle has not committed or trapped
  logic [7:0] irq_seen;  // lines seen over the last few cycles

  localparam integer IRQ_LATENCY = 6;

  bit trace_on = $test$plusargs("TRACE");

  // MISMATCH REPORT
  function automatic void mismatch(string what, string expected, string seen);
    string text;
    text = $sformatf("commit check: %s at pc %04h cycle %0d: expected %s, seen %s", what,
                     cm_trc_pc, cycle, expected, seen);
    $display("%s", text);
    if (iss_check_errors == 0) iss_check_message = text;
    iss_check_errors++;
  endfunction

  function automatic void expect_bits(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) mismatch(what, $sformatf("%0h", expected), $sformatf("%0h", seen));
  endfunction

  // SCALAR WRITES, compared as sets because the port a write uses is the design's choice
  function automatic void compare_scalar(iss_result_t r);
    bit [3:0] used = '0;
    /* verilator unroll_disable */
    for (int p = 0; p < 4; p++) begin
      logic [4:0] idx = cm_trc_sidx[5*p+:5];
      logic [31:0] data = cm_trc_sdata[32*p+:32];
      bit found = 0;
      if (!cm_trc_swe[p]) continue;
      /* verilator unroll_disable */
      for (int q = 0; q < 4; q++) begin
        if (found || used[q] || !r.swe[q] || r.sidx[q] != idx) continue;
        found = 1;
        used[q] = 1;
        if (r.sdc[q]) iss_sreg[idx] = data;
        else if (r.sdata[q] !== data)
          mismatch($sformatf("r%0d", idx), $sformatf("%08h", r.sdata[q]), $sformatf("%08h", data));
      end
      if (!found) mismatch("scalar write", "none", $sformatf("r%0d=%08h", idx, data));
    end
    /* verilator unroll_disable */
    for (int q = 0; q < 4; q++)
    if (r.swe[q] && !used[q])
      mismatch("scalar write", $sformatf("r%0d=%08h", r.sidx[q], r.sdata[q]), "none");
  endfunction

  function automatic void compare_vector(iss_result_t r);
    bit [2:0] used = '0;
    /* verilator unroll_disable */
    for (int p = 0; p < 2; p++) begin
      logic [3:0] idx = cm_trc_vidx[4*p+:4];
      logic [255:0] data = cm_trc_vdata[256*p+:256];
      bit found = 0;
      if (!cm_trc_vwe[p]) continue;
      /* verilator unroll_disable */
      for (int q = 0; q < 3; q++) begin
        if (found || used[q] || !r.vwe[q] || r.vidx[q] != idx) continue;
        found = 1;
        used[q] = 1;
        if (r.vdata[q] !== data)
          mismatch($sformatf("v%0d", idx), $sformatf("%064h", r.vdata[q]), $sformatf("%064h", data));
      end
      if (!found) mismatch("vector write", "none", $sformatf("v%0d=%064h", idx, data));
    end
    /* verilator unroll_disable */
    for (int q = 0; q < 3; q++)
    if (r.vwe[q] && !used[q])
      mismatch("vector write", $sformatf("v%0d=%064h", r.vidx[q], r.vdata[q]), "none");
  endfunction

  function automatic void compare_rest(iss_result_t r);
    expect_bits("accumulator write", cm_trc_awe, r.awe);
    if (r.awe && cm_trc_awe) begin
      expect_bits("accumulator index", cm_trc_aidx, r.aidx);
      if (cm_trc_adata !== r.adata)
        mismatch($sformatf("a%0d", r.aidx), $sformatf("%0160h", r.adata),
                 $sformatf("%0160h", cm_trc_adata));
    end
    expect_bits("store", cm_trc_st_v, r.st_v);
    if (r.st_v && cm_trc_st_v) begin
      expect_bits("store address", cm_trc_st_addr, r.st_addr);
      expect_bits("store byte enables", cm_trc_st_be, r.st_be);
      /* verilator unroll_disable */
      for (int k = 0; k < 32; k++)
      if (r.st_be[k] && cm_trc_st_data[8*k+:8] !== r.st_data[8*k+:8])
        mismatch($sformatf("store byte %0d", k), $sformatf("%02h", r.st_data[8*k+:8]),
                 $sformatf("%02h", cm_trc_st_data[8*k+:8]));
    end
  endfunction

  // ONE TRACE EVENT
  // Every model step happens at this one call site, so the model body is inlined once.
  function automatic void check_event();
    iss_result_t r;
    int line;
    logic [7:0] allowed;
    logic [7:0] lower;
    bit stepped = 0;

    if (iss_fatal) begin
      mismatch("trace after fatal halt", "nothing", "a bundle");
      return;
    end
    if (iss_halted) iss_run();

    // REFETCH
    if (cm_trc_refetch) begin
      iss_refetches++;
      expect_bits("refetch restart", cm_trc_next_pc, iss_pc);
      return;
    end

    // HALT REQUEST, the bundle does not commit
    if (cm_trc_halt && !cm_trc_commit && !cm_trc_trap && !cm_trc_irq) begin
      if (replay_open) mismatch("halt", "after the replayed bundle", "during its replay");
      expect_bits("halted pc", cm_trc_pc, iss_pc);
      iss_halt_request();
      iss_halt_cycle.push_back(cycle);
      return;
    end

    // REPLAY
    // A trace event with no outcome marks a squash for replay. The model runs the replays
    // itself when the bundle finally commits or traps, so only the PC is checked here.
    if (!cm_trc_commit && !cm_trc_trap && !cm_trc_irq) begin
      iss_replay_marks++;
      replay_open = 1;
      expect_bits("replayed pc", cm_trc_pc, iss_pc);
      return;
    end

    // INTERRUPT OR BUNDLE
    if (cm_trc_irq && replay_open)
      mismatch("interrupt", "after the replayed bundle", "during its replay");
    replay_open = 0;
    if (cm_trc_irq) begin
      line = int'(cm_trc_cause[4:0]) - 16;
      iss_irq_lines = sync_irq | irq_seen;
      allowed = (iss_irq_line() >= 0) ? iss_creg[LDSP_CR_IRQEN][7:0] & iss_irq_lines : 8'h00;
      lower = iss_creg[LDSP_CR_IRQEN][7:0] & sync_irq & irq_seen & ((8'd1 << line[2:0]) - 8'd1);
      if (line < 0 || line > 7 || !allowed[line[2:0]] || lower != 0)
        mismatch("interrupt", $sformatf("one of lines %02h", allowed),
                 $sformatf("cause %08h", cm_trc_cause));
      if (line < 0 || line > 7) line = 0;
      r = iss_take_irq(line);
      iss_irqs++;
    end else begin
      r = iss_step();
      stepped = 1;
    end

    // COMPARE
    expect_bits("pc", cm_trc_pc, r.pc);
    expect_bits("commit", cm_trc_commit, r.commit);
    expect_bits("trap", cm_trc_trap | cm_trc_irq, r.trap);
    expect_bits("fatal", cm_trc_fatal, r.fatal);
    if (r.trap && !r.fatal) expect_bits("cause", cm_trc_cause, r.cause);
    if (!r.fatal) expect_bits("next pc", cm_trc_next_pc, r.next_pc);
    if (stepped && r.commit) begin
      expect_bits("halt", cm_trc_halt, r.halt);
      compare_scalar(r);
      compare_vector(r);
      compare_rest(r);
    end else begin
      expect_bits("writes of a bundle that did not commit",
                  {cm_trc_swe, cm_trc_vwe, cm_trc_awe, cm_trc_st_v}, 0);
    end
    // A replayed bundle commits before a pending interrupt, however long that waited.
    if (r.commit && irq_wait > IRQ_LATENCY && r.replays == 0)
      mismatch("interrupt latency", "interrupt taken", "bundle committed");
    if (r.commit) begin
      iss_commits++;
      iss_commit_cycle.push_back(cycle);
      iss_commit_pc.push_back(r.pc);
      iss_commit_replays.push_back(r.replays);
    end else if (r.trap) begin
      iss_traps++;
      if (r.irq) iss_irq_cycle.push_back(cycle);
      else iss_trap_cycle.push_back(cycle);
    end
    if (iss_check_errors != 0 || trace_on) $display("[%0d] %s", cycle, iss_describe(r));
  endfunction

  // INTERRUPT LATENCY
  // An enabled pending interrupt must be taken within a few cycles; the synchronizer and
  // the commit register account for the slack.
  function automatic void watch_interrupts();
    iss_irq_lines = sync_irq;
    if (iss_halted || iss_irq_line() < 0) irq_wait = 0;
    else irq_wait++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      irq_wait <= 0;
      irq_seen <= '0;
      replay_open <= 0;
      iss_cycle = 0;
    end else begin
      cycle <= cycle + 1;
      iss_cycle = cycle + 1;
      irq_seen <= sync_irq;
      if (iss_check_on) begin
        watch_interrupts();
        if (cm_trc_v) check_event();
      end
    end
  end

endmodule

bind ldsp_commit ldsp_commit_chk u_commit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cm_trc_v      (cm_trc_v),
    .cm_trc_commit (cm_trc_commit),
    .cm_trc_trap   (cm_trc_trap),
    .cm_trc_irq    (cm_trc_irq),
    .cm_trc_refetch(cm_trc_refetch),
    .cm_trc_cause  (cm_trc_cause),
    .cm_trc_pc     (cm_trc_pc),
    .cm_trc_next_pc(cm_trc_next_pc),
    .cm_trc_swe    (cm_trc_swe),
    .cm_trc_sidx   (cm_trc_sidx),
    .cm_trc_sdata  (cm_trc_sdata),
    .cm_trc_vwe    (cm_trc_vwe),
    .cm_trc_vidx   (cm_trc_vidx),
    .cm_trc_vdata  (cm_trc_vdata),
    .cm_trc_awe    (cm_trc_awe),
    .cm_trc_aidx   (cm_trc_aidx),
    .cm_trc_adata  (cm_trc_adata),
    .cm_trc_st_v   (cm_trc_st_v),
    .cm_trc_st_addr(cm_trc_st_addr),
    .cm_trc_st_data(cm_trc_st_data),
    .cm_trc_st_be  (cm_trc_st_be),
    .cm_trc_halt   (cm_trc_halt),
    .cm_trc_fatal  (cm_trc_fatal),
    .sync_irq      (sync_irq)
);
