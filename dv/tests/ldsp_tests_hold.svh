// HOLD SETUP
// Every core access below touches data TCM bank 5, and DMA takes bank 5 rows in its own area.
// A single DMA beat that meets a core access loses once and then wins the next cycle, so the
// bundle behind that access holds in E1 for exactly one cycle.
localparam int HOLD_BASE = 'h4400;  // r9
localparam int HOLD_POINTER = 'h4614;  // loaded or computed base
localparam int HOLD_STALE = 'h4694;  // base register before the producer
localparam int HOLD_DMA_WORD = DMA_DTCM_FREE + 'h214;

int hold_markers[$];  // one nop bundle ahead of every block
int hold_counts[$];  // holds seen in each block over the sweep

function automatic logic [31:0] hold_word(int index);
  return asm_lw(20 + index % 4, 9, 'h54 + 'h40 * (index % 5));
endfunction

// Marker, then a run of nops so the DMA start can fall before the block's first E1.
function automatic void hold_marker();
  hold_markers.push_back(asm_b1(asm_nop()));
  void'(asm_nops(6));
  void'(asm_b1(hold_word(0)));
endfunction

function automatic void hold_setup();
  hold_markers.delete();
  asm_prologue();
  asm_li(9, HOLD_BASE);
  asm_li(10, HOLD_POINTER);
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) iss_dmem[HOLD_BASE+'h14+k] = 8'(HOLD_POINTER >> (8 * k));
  void'(asm_b1(asm_vld(1, 9, 'h200)));
  void'(asm_b1(asm_vld(2, 9, 'h240)));
  /* verilator unroll_disable */
  for (int acc = 0; acc < 4; acc++) void'(asm_b1(asm_aclr(acc)));
endfunction

// Commit of the bundle at pc, at or after the entry seen of the commit list.
task automatic hold_wait_commit(int pc, inout int seen);
  int waited = 0;
  forever begin
    while (seen < iss_commit_pc.size()) if (int'(iss_commit_pc[seen++]) == pc) return;
    if (halted || waited > 2000) begin
      fail($sformatf("marker bundle %04h did not commit", pc));
      return;
    end
    @(posedge clk);
    #1;
    waited++;
  end
endtask

// One run with a single-beat DMA transfer started offset cycles after each marker commits.
task automatic hold_run(int offset, bit write);
  int seen = 0;
  int at_marker;
  int at_start = hold_cycles;
  dma_setup();
  iss_check_on = 1;
  start_core();

  /* verilator unroll_disable */
  foreach (hold_markers[i]) begin
    hold_wait_commit(hold_markers[i], seen);
    if (i > 0) hold_counts[i-1] += hold_cycles - at_marker;
    at_marker = hold_cycles;
    repeat (offset) @(posedge clk);
    #1;
    if (write) void'(axi_write(HOLD_DMA_WORD + 'h40 * i, 1, 2, AXI_INCR));
    else void'(axi_read(HOLD_DMA_WORD + 'h40 * i, 1, 2, AXI_INCR));
  end

  wait_until_halted(4000);
  hold_counts[hold_markers.size()-1] += hold_cycles - at_marker;
  dma_finish();
  $display("hold offset %0d %s: %0d hold cycles", offset, write ? "write" : "read",
           hold_cycles - at_start);
  settle();
  check(iss_commits > 0, "no bundle reached the commit checker");
  compare_state();
endtask

task automatic hold_sweep(int offsets, string names[$]);
  hold_counts.delete();
  foreach (hold_markers[i]) hold_counts.push_back(0);
  /* verilator unroll_disable */
  for (int offset = 0; offset < offsets && test_errors == 0 && iss_check_errors == 0; offset++)
  begin
    hold_run(offset, 1'b1);
    hold_run(offset, 1'b0);
  end
  foreach (hold_counts[i]) begin
    $display("hold block %s: %0d hold cycles", names[i], hold_counts[i]);
    check(hold_counts[i] > 0, $sformatf("no E1 hold in block %s", names[i]));
  end
endtask

// FORWARDED BASE UNDER A HOLD
// The base register holds a stale address until the producer, so a lost forward loads
// different data and the commit check sees it.
task automatic test_hold_forward_sweep();
  string names[$];
  hold_setup();

  /* verilator unroll_disable */
  for (int loaded = 0; loaded < 2; loaded++)
  for (int vector = 0; vector < 2; vector++)
  for (int distance = 1; distance <= 4; distance++) begin
    asm_li(1, HOLD_STALE);
    hold_marker();
    names.push_back($sformatf("%s-%s-d%0d", loaded ? "load" : "alu", vector ? "vld" : "lw",
                              distance));

    if (loaded) void'(asm_b1(asm_lw(1, 9, 'h14)));
    else void'(asm_b2(asm_addi(1, 10, 0), hold_word(1)));
    for (int k = 1; k < distance; k++) void'(asm_b1(hold_word(k + 1)));

    if (vector) begin
      void'(asm_b1(asm_vld(3, 1, 0)));
      void'(asm_b2(hold_word(2), asm_vmac(0, 3, 2)));
      void'(asm_b2(hold_word(3), asm_vrd(4, 0, 3)));
    end else begin
      void'(asm_b1(asm_lw(2, 1, 0)));
      void'(asm_b1(asm_lw(3, 1, 4)));
      void'(asm_b1(hold_word(2)));
    end
    void'(asm_nops(4));
  end
  asm_end();

  hold_sweep(16, names);
endtask

// ACCUMULATOR CHAINS UNDER A HOLD
task automatic test_hold_mac_chain_sweep();
  string names[$];
  hold_setup();

  // MAC chain on a0 with loads beside it
  hold_marker();
  names.push_back("mac-chain");
  void'(asm_b2(asm_vld(3, 9, 'h000), asm_vmac(0, 1, 2)));
  void'(asm_b2(asm_vld(4, 9, 'h040), asm_vmac(0, 2, 1)));
  void'(asm_b2(asm_vld(5, 9, 'h080), asm_vmac(0, 1, 1)));
  void'(asm_b2(asm_vld(6, 9, 'h0c0), asm_vmac(0, 3, 2)));
  void'(asm_b2(asm_vld(3, 9, 'h100), asm_vmac(0, 4, 5)));
  void'(asm_b2(asm_vld(4, 9, 'h140), asm_vmac(0, 6, 6)));
  void'(asm_b2(asm_vld(5, 9, 'h180), asm_vmac(0, 3, 1)));
  void'(asm_b2(hold_word(1), asm_vmac(0, 4, 5)));
  void'(asm_b2(hold_word(2), asm_vrd(7, 0, 6)));
  void'(asm_nops(8));

  // MAC and read-out chain on a1
  hold_marker();
  names.push_back("mac-readout");
  void'(asm_b2(asm_vld(3, 9, 'h1c0), asm_vmac(1, 1, 2)));
  void'(asm_b2(hold_word(1), asm_vrd(8, 1, 2)));
  void'(asm_b2(asm_vld(4, 9, 'h000), asm_vmac(1, 8, 3)));
  void'(asm_b2(hold_word(2), asm_vrd(9, 1, 1)));
  void'(asm_b2(asm_vld(5, 9, 'h040), asm_vmac(1, 9, 4)));
  void'(asm_b2(hold_word(3), asm_vrd(10, 1, 5)));
  void'(asm_b2(hold_word(4), asm_vmac(2, 10, 5)));
  void'(asm_b2(hold_word(0), asm_vrd(11, 2, 0)));
  void'(asm_nops(8));
  asm_end();

  hold_sweep(24, names);
endtask

task automatic hold_test(input string name, output bit known);
  known = 1;
  case (name)
    "hold_forward_sweep": test_hold_forward_sweep();
    "hold_mac_chain_sweep": test_hold_mac_chain_sweep();
    default: known = 0;
  endcase
endtask
