// RESET IN THE CYCLE OF A TCM WRITE
// Every watched word sits in bank 5, so one probe on that bank's macro port finds the edge of
// its write.
localparam int RESET_BANK = 5;
localparam int RESET_DMA_WORD = 16 * 700 + RESET_BANK;  // DMA area
localparam int RESET_DRAIN_WORD = 16 * 100 + RESET_BANK;
localparam int RESET_SCRUB_WORD = 16 * 4 + RESET_BANK;
localparam logic [31:0] RESET_STORE_VALUE = 32'h5a3c_96e1;
localparam logic [38:0] RESET_FLIP = 39'h1 << 11;
localparam int RESET_HOLD = 2;  // shortest hold of rst_n that the specification allows
localparam int RESET_READY_EDGE = 3;  // edge after the release at which the ready outputs rise

localparam int RESET_DMA_FULL = 0;
localparam int RESET_DMA_PARTIAL = 1;
localparam int RESET_DRAIN = 2;
localparam int RESET_SCRUB_FIX = 3;

int reset_seen_old;
int reset_seen_new;

function automatic logic [38:0] reset_code(logic [31:0] data);
  return {secded_check(32, {32'h0, data}) [6:0], data};
endfunction

function automatic logic [31:0] reset_image_word(int word);
  return {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1], iss_dmem[4*word]};
endfunction

function automatic void reset_set_word(int word, logic [31:0] data);
  /* verilator unroll_disable */
  for (int k = 0; k < 4; k++) iss_dmem[4*word+k] = data[8*k+:8];
endfunction

function automatic int reset_word(int kind);
  case (kind)
    RESET_DRAIN: return RESET_DRAIN_WORD;
    RESET_SCRUB_FIX: return RESET_SCRUB_WORD;
    default: return RESET_DMA_WORD;
  endcase
endfunction

function automatic string reset_name(int kind);
  case (kind)
    RESET_DMA_FULL: return "full DMA write";
    RESET_DMA_PARTIAL: return "partial DMA write";
    RESET_DRAIN: return "store drain";
    default: return "scrubber fix";
  endcase
endfunction

// The macro of the watched bank writes the given row at this edge.
function automatic bit reset_bank_writes(int row);
  return u_core.u_dtcm.g_bank[RESET_BANK].u_bank.sram_we === 1'b1 &&
      int'(u_core.u_dtcm.g_bank[RESET_BANK].u_bank.sram_row) == row;
endfunction

// OPERATION
// Starts the write of the case a fixed number of edges after the release, so a run with reset
// repeats the timing of the run without it.
task automatic reset_start(int kind, logic [31:0] data);
  axi_burst burst;
  int word = reset_word(kind);
  case (kind)
    RESET_DMA_FULL, RESET_DMA_PARTIAL: begin
      burst = axi_new(1'b1, 32'(4 * (word & ~1)), 1, 3, AXI_INCR);
      burst.data.push_back({data, 32'h0});
      burst.strb.push_back((kind == RESET_DMA_FULL) ? 8'hf0 : 8'h60);
      axi_queue_write(burst);
    end
    RESET_DRAIN: start_core();
    default: begin
      flip_dtcm(word, RESET_FLIP);
      apb_write(LDSP_APB_SCRUB_CTRL, 32'h0000_0001);
    end
  endcase
endtask

task automatic reset_prepare();
  #1;
  rst_n = 1'b0;
  iss_check_on = 0;
  axi_abort();
  repeat (4) @(posedge clk);
  load_program();
  load_data();
  #1;
  rst_n = 1'b1;
  iss_reset(boot_pc);
  repeat (RESET_READY_EDGE + 2) @(posedge clk);
endtask

// FIRST ACCESS AFTER RESET
// A read of the watched beat over AXI and a read of ID over APB both start in the first cycle
// after the release and must complete at the first edge that samples the raised ready outputs.
task automatic reset_first_access(int word);
  axi_burst first = axi_new(1'b0, 32'(4 * (word & ~1)), 1, 3, AXI_INCR);
  int axi_edge = 0;
  int apb_edge = 0;
  logic [31:0] id;
  bit slverr;
  axi_queue_read(first);
  void'(axi_ar_q.pop_back());
  #1;
  rst_n = 1'b1;
  iss_reset(boot_pc);
  s_axi_arid = first.id;
  s_axi_araddr = first.addr;
  s_axi_arlen = 8'd0;
  s_axi_arsize = 3'd3;
  s_axi_arburst = AXI_INCR;
  s_axi_arvalid = 1'b1;
  u_apb.psel = 1'b1;
  u_apb.penable = 1'b0;
  u_apb.pwrite = 1'b0;
  u_apb.paddr = LDSP_APB_ID;
  fork
    begin
      do begin
        @(posedge clk);
        axi_edge++;
      end while (s_axi_arready !== 1'b1 && axi_edge < 10);
      first.addr_cycle = cycle;
      axi_r_q.push_back(first);
      #1 s_axi_arvalid = 1'b0;
    end
    begin
      @(posedge clk);
      apb_edge++;
      #1 u_apb.penable = 1'b1;
      do begin
        @(posedge clk);
        apb_edge++;
      end while (pready !== 1'b1 && apb_edge < 10);
      id = prdata;
      slverr = pslverr;
      #1;
      u_apb.psel = 1'b0;
      u_apb.penable = 1'b0;
    end
  join
  check(axi_edge == RESET_READY_EDGE + 1, $sformatf(
        "AXI read presented at the release was taken at edge %0d", axi_edge));
  check(apb_edge == RESET_READY_EDGE + 1, $sformatf(
        "APB read started at the release ended at edge %0d", apb_edge));
  check(!slverr && id === LDSP_ID_VALUE, $sformatf(
        "APB read of ID after reset: PSLVERR %0b, PRDATA %08h", slverr, id));
  axi_wait_idle(100);
  check(first.done, "AXI read after reset did not complete");
endtask

// ONE CUT
// The reset falls 1 ns after the edge before edge write_edge + offset, so offset 0 puts the
// fall in the cycle of the write.
task automatic reset_cut(int kind, int write_edge, int offset);
  int word = reset_word(kind);
  logic [31:0] old_data = reset_image_word(word);
  logic [31:0] data = $urandom;
  logic [31:0] new_data;
  logic [38:0] old_code;
  logic [38:0] new_code;
  logic [38:0] seen;
  bit is_new;
  string what = reset_name(kind);
  reset_prepare();
  reset_start(kind, data);
  repeat (write_edge + offset - 1) @(posedge clk);
  #1;
  rst_n = 1'b0;
  axi_abort();
  #1;
  check(halted === 1'b1 && err_irq === 1'b0 && fatal === 1'b0,
        "status outputs do not show reset at once");
  repeat (RESET_HOLD) @(posedge clk);
  #1;

  case (kind)
    RESET_DMA_FULL: new_data = data;
    RESET_DMA_PARTIAL: new_data = {old_data[31:24], data[23:8], old_data[7:0]};
    RESET_DRAIN: new_data = RESET_STORE_VALUE;
    default: new_data = old_data;
  endcase
  old_code = reset_code(old_data);
  new_code = (kind == RESET_SCRUB_FIX) ? old_code : reset_code(new_data);
  reset_set_word(word, old_data);
  read_data_now();
  seen   = dtcm_seen[word];
  is_new = seen === new_code;
  if (kind == RESET_SCRUB_FIX)
    check(is_new || seen === (old_code ^ RESET_FLIP), $sformatf(
          "%s cut at offset %0d left %010h", what, offset, seen));
  else
    check(is_new || seen === old_code, $sformatf(
          "%s cut at offset %0d left %010h, old %010h", what, offset, seen, old_code));
  if (offset >= -1)
    check(is_new, $sformatf("%s with rst_n falling at offset %0d was not done", what, offset));
  if (is_new) reset_seen_new++;
  else reset_seen_old++;
  reset_set_word(word, is_new ? new_data : old_data);

  // every other word as loaded, and the watched one as left
  /* verilator unroll_disable */
  for (int other = 0; other < 16384; other++) begin
    if (other == word) continue;
    if (dtcm_seen[other] !== reset_code(reset_image_word(other))) begin
      fail($sformatf("%s cut at offset %0d changed word %0d", what, offset, other));
      break;
    end
  end
  reset_first_access(word);
  check(axi_errors == 0, $sformatf(
        "%s cut at offset %0d: AXI read back differs from the image", what, offset));
endtask

task automatic test_reset_tcm_write();
  asm_prologue();
  void'(asm_nops(30));
  asm_li(10, RESET_STORE_VALUE);
  asm_li(9, 4 * RESET_DRAIN_WORD);
  void'(asm_b1(asm_sw(10, 9, 0)));
  asm_end();
  axi_gap_pct = 0;
  axi_stall_pct = 0;
  reset_seen_old = 0;
  reset_seen_new = 0;

  /* verilator unroll_disable */
  for (int kind = RESET_DMA_FULL; kind <= RESET_SCRUB_FIX; kind++) begin
    int word = reset_word(kind);
    int row = word / LDSP_DBANKS;
    int write_edge = -1;

    // edge of the write in a run without reset
    reset_prepare();
    reset_start(kind, $urandom);
    /* verilator unroll_disable */
    for (int edge_count = 1; edge_count <= 400 && write_edge < 0; edge_count++) begin
      @(posedge clk);
      if (reset_bank_writes(row)) write_edge = edge_count;
    end
    check(write_edge > 0, $sformatf(
          "no %s reached row %0d of bank %0d", reset_name(kind), row, RESET_BANK));
    if (write_edge <= 0) continue;
    $display("%s written at edge %0d", reset_name(kind), write_edge);
    if (kind == RESET_DMA_FULL || kind == RESET_DMA_PARTIAL) axi_wait_idle(100);

    /* verilator unroll_disable */
    for (int offset = -3; offset <= 1; offset++) reset_cut(kind, write_edge, offset);
  end
  $display("cut writes: %0d left old, %0d done", reset_seen_old, reset_seen_new);
  check(reset_seen_old > 0, "no cut left the old word, so no write was cut before it started");
endtask

// DISPATCH
task automatic reset_test(input string name, output bit known);
  known = 1;
  case (name)
    "reset_tcm_write": test_reset_tcm_write();
    default: known = 0;
  endcase
endtask
