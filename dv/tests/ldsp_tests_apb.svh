// TESTBENCH SERVICE
// Bus transfers, kernel builds and backdoor sweeps are run by this one process, so their
// bodies are compiled once instead of at every call site. A request returns in the same
// time step unless it is a bus transfer.
localparam int DO_APB_WRITE = 1;
localparam int DO_APB_READ = 2;
localparam int DO_KERNEL_BUILD = 3;
localparam int DO_KERNEL_OUTPUTS = 4;
localparam int DO_READ_DATA = 5;
localparam int DO_FLIP_DTCM = 6;

int do_request = 0;
int do_args[3];
logic [38:0] do_mask;
logic [31:0] do_data;
bit do_slverr;

initial
  forever begin
    wait (do_request != 0);
    case (do_request)
      DO_APB_WRITE: u_apb.write(12'(do_args[0]), do_data, do_slverr);
      DO_APB_READ: u_apb.read(12'(do_args[0]), do_data, do_slverr);
      DO_KERNEL_BUILD: kernel_build(do_args[0], do_args[1], do_args[2]);
      DO_KERNEL_OUTPUTS: kernel_outputs(do_args[0]);
      DO_READ_DATA: read_data();
      DO_FLIP_DTCM: flip_dtcm_word(do_args[0], do_mask);
      default: ;
    endcase
    do_request = 0;
  end

task automatic do_service(int what);
  do_request = what;
  wait (do_request == 0);
endtask

task automatic apb_write_raw(logic [11:0] addr, logic [31:0] data, output bit slverr);
  do_args[0] = int'(addr);
  do_data = data;
  do_service(DO_APB_WRITE);
  slverr = do_slverr;
endtask

task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
  do_args[0] = int'(addr);
  do_service(DO_APB_READ);
  data   = do_data;
  slverr = do_slverr;
endtask

task automatic apb_write(logic [11:0] addr, logic [31:0] data);
  bit slverr;
  apb_write_raw(addr, data, slverr);
  if (slverr) fail($sformatf("APB write %03h = %08h answered PSLVERR", addr, data));
endtask

task automatic apb_expect(logic [11:0] addr, logic [31:0] expected,
                          logic [31:0] mask = 32'hffff_ffff, bit slverr_expected = 0);
  logic [31:0] data;
  bit slverr;
  apb_read(addr, data, slverr);
  if (slverr !== slverr_expected)
    fail($sformatf("APB read %03h: PSLVERR %0b, expected %0b", addr, slverr, slverr_expected));
  if ((data & mask) !== (expected & mask))
    fail($sformatf("APB read %03h: %08h, expected %08h (mask %08h)", addr, data, expected, mask));
endtask

task automatic read_data_now();
  do_service(DO_READ_DATA);
endtask

task automatic flip_dtcm(int word, logic [38:0] mask);
  do_args[0] = word;
  do_mask = mask;
  do_service(DO_FLIP_DTCM);
endtask

// APB REGISTER MAP
localparam logic [11:0] APB_SCRUB_PASS = 12'h0a8;

localparam int APB_RO = 0;
localparam int APB_WO = 1;
localparam int APB_RW = 2;
localparam int APB_CLEAR = 3;  // a write of any value clears it

typedef struct {
  logic [11:0] offset;
  int access;
  logic [31:0] reset_value;
  logic [31:0] writable;  // bits an RW write keeps
  string name;
} apb_register_t;

apb_register_t apb_map[$];

function automatic void apb_add(logic [11:0] offset, int access, logic [31:0] reset_value,
                                logic [31:0] writable, string name);
  apb_register_t entry;
  entry.offset = offset;
  entry.access = access;
  entry.reset_value = reset_value;
  entry.writable = writable;
  entry.name = name;
  apb_map.push_back(entry);
endfunction

function automatic void apb_build_map();
  if (apb_map.size() != 0) return;
  apb_add(LDSP_APB_ID, APB_RO, LDSP_ID_VALUE, 0, "ID");
  apb_add(LDSP_APB_CTRL, APB_WO, 0, 0, "CTRL");
  apb_add(LDSP_APB_STATUS, APB_RO, 32'h1, 0, "STATUS");
  apb_add(LDSP_APB_BOOT, APB_RW, 0, 32'h7ffc, "BOOT");
  apb_add(LDSP_APB_PC, APB_RO, 0, 0, "PC");
  apb_add(LDSP_APB_IRQ, APB_RO, 0, 0, "IRQ");
  apb_add(LDSP_APB_ELOG_INFO, APB_RO, 0, 0, "ELOG_INFO");
  apb_add(LDSP_APB_ELOG_ADDR, APB_RO, 0, 0, "ELOG_ADDR");
  apb_add(LDSP_APB_ELOG_PC, APB_RO, 0, 0, "ELOG_PC");
  apb_add(LDSP_APB_ELOG_CLR, APB_WO, 0, 0, "ELOG_CLR");
  apb_add(LDSP_APB_TREC_INFO, APB_RO, 0, 0, "TREC_INFO");
  apb_add(LDSP_APB_TREC_ADDR, APB_RO, 0, 0, "TREC_ADDR");
  apb_add(LDSP_APB_TREC_PC, APB_RO, 0, 0, "TREC_PC");
  /* verilator unroll_disable */
  for (int a = 0; a < LDSP_NARRAYS; a++)
  apb_add(LDSP_APB_ERRCNT0 + 12'(4 * a), APB_CLEAR, 0, 0, $sformatf("ERRCNT%0d", a));
  apb_add(LDSP_APB_CYCLES, APB_CLEAR, 0, 0, "CYCLES");
  apb_add(LDSP_APB_BUNDLES, APB_CLEAR, 0, 0, "BUNDLES");
  apb_add(LDSP_APB_MACBUSY, APB_CLEAR, 0, 0, "MACBUSY");
  apb_add(LDSP_APB_STALLS, APB_CLEAR, 0, 0, "STALLS");
  apb_add(LDSP_APB_REPLAYS, APB_CLEAR, 0, 0, "REPLAYS");
  apb_add(LDSP_APB_SCRUB_CTRL, APB_RW, 0, 32'hffff_0003, "SCRUB_CTRL");
  apb_add(LDSP_APB_SCRUB_STAT, APB_RO, 0, 0, "SCRUB_STAT");
  apb_add(APB_SCRUB_PASS, APB_CLEAR, 0, 0, "SCRUB_PASS");
  apb_add(LDSP_APB_INJ_ARRAY, APB_RW, 0, 32'h0000_ff0f, "INJ_ARRAY");
  apb_add(LDSP_APB_INJ_INDEX, APB_RW, 0, 32'h0000_ffff, "INJ_INDEX");
  apb_add(LDSP_APB_INJ_MASK0, APB_RW, 0, 32'hffff_ffff, "INJ_MASK0");
  apb_add(LDSP_APB_INJ_MASK1, APB_RW, 0, 32'hffff_ffff, "INJ_MASK1");
  apb_add(LDSP_APB_INJ_ARM, APB_RW, 0, 32'h0000_0001, "INJ_ARM");
endfunction

function automatic int apb_find(logic [11:0] offset);
  /* verilator unroll_disable */
  foreach (apb_map[i]) if (apb_map[i].offset == offset) return i;
  return -1;
endfunction

// Every register read back against the value expected now.
task automatic apb_expect_all(logic [31:0] expected[$], string when);
  /* verilator unroll_disable */
  foreach (apb_map[i]) begin
    logic [31:0] data;
    bit slverr;
    apb_read(apb_map[i].offset, data, slverr);
    check(!slverr, $sformatf("%s: read of %s answered PSLVERR", when, apb_map[i].name));
    check(data === expected[i], $sformatf(
          "%s: %s reads %08h, expected %08h", when, apb_map[i].name, data, expected[i]));
  end
endtask

// RESET VALUES, ACCESS RULES AND RESERVED BITS
// Both TCMs are loaded clean first, because the scrubber enable is among the bits written.
task automatic test_apb_map();
  logic [31:0] expected[$];
  logic [31:0] patterns[3] = '{32'hffff_ffff, 32'h5555_aaaa, 32'h0};
  int unmapped = 0;
  max_cycles = 400000;
  apb_build_map();
  asm_prologue();
  asm_end();
  reset_core();
  load_program();
  load_data();

  // reset values
  /* verilator unroll_disable */
  foreach (apb_map[i]) expected.push_back(apb_map[i].reset_value);
  apb_expect_all(expected, "after reset");

  // RW fields keep their writable bits, counters clear on any write
  /* verilator unroll_disable */
  foreach (apb_map[i]) begin
    if (apb_map[i].access != APB_RW || apb_map[i].offset == LDSP_APB_INJ_ARM) continue;
    /* verilator unroll_disable */
    foreach (patterns[p]) begin
      logic [31:0] value = patterns[p];
      if (apb_map[i].offset == LDSP_APB_SCRUB_CTRL) value[1:0] = 2'b00;
      apb_write(apb_map[i].offset, value);
      apb_expect(apb_map[i].offset, value & apb_map[i].writable);
    end
  end
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0001_0003);
  apb_expect(LDSP_APB_SCRUB_CTRL, 32'h0001_0003);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  apb_write(APB_SCRUB_PASS, 32'hffff_ffff);
  apb_expect(APB_SCRUB_PASS, 32'h0);
  /* verilator unroll_disable */
  for (int a = 0; a < LDSP_NARRAYS; a++) begin
    apb_write(LDSP_APB_ERRCNT0 + 12'(4 * a), 32'h1234_5678);
    apb_expect(LDSP_APB_ERRCNT0 + 12'(4 * a), 32'h0);
  end

  // injection arming: NONE fires at once, a PIPE injection waits while the core is halted
  apb_write(LDSP_APB_INJ_ARRAY, {16'h0, 8'h00, 4'h0, LDSP_ARR_NONE});
  apb_write(LDSP_APB_INJ_ARM, 32'hffff_ffff);
  repeat (3) @(posedge clk);
  apb_expect(LDSP_APB_INJ_ARM, 32'h0);
  apb_write(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_PIPE});
  apb_write(LDSP_APB_INJ_INDEX, 32'h1);
  apb_write(LDSP_APB_INJ_MASK0, 32'h1);
  apb_write(LDSP_APB_INJ_ARM, 32'h1);
  repeat (10) @(posedge clk);
  apb_expect(LDSP_APB_INJ_ARM, 32'h1);
  apb_write(LDSP_APB_INJ_ARM, 32'hffff_fffe);
  apb_expect(LDSP_APB_INJ_ARM, 32'h0);
  /* verilator unroll_disable */
  foreach (apb_map[i])
    if (apb_map[i].offset >= LDSP_APB_INJ_ARRAY && apb_map[i].offset <= LDSP_APB_INJ_MASK1)
      apb_write(apb_map[i].offset, 32'h0);
  apb_write(LDSP_APB_BOOT, 32'h0);

  // the walks ran for a few words while enabled, so SCRUB_STAT keeps their positions
  begin
    logic [31:0] stat;
    bit slverr;
    apb_read(LDSP_APB_SCRUB_STAT, stat, slverr);
    check(stat[31:28] == 0, $sformatf("SCRUB_STAT flags %0h on clean TCMs", stat[31:28]));
    expected[apb_find(LDSP_APB_SCRUB_STAT)] = stat;
  end

  // write-only registers read 0, read-only ones refuse writes
  /* verilator unroll_disable */
  foreach (apb_map[i]) begin
    bit slverr;
    if (apb_map[i].access != APB_RO) continue;
    apb_write_raw(apb_map[i].offset, ~apb_map[i].reset_value, slverr);
    check(slverr, $sformatf("write to read-only %s gave no PSLVERR", apb_map[i].name));
  end
  apb_expect(LDSP_APB_CTRL, 32'h0);
  apb_expect(LDSP_APB_ELOG_CLR, 32'h0);
  apb_expect_all(expected, "after writes to read-only registers");

  // every unmapped word offset
  /* verilator unroll_disable */
  for (int offset = 0; offset < 4096; offset += 4) begin
    logic [31:0] data;
    bit slverr;
    if (apb_find(12'(offset)) >= 0) continue;
    unmapped++;
    apb_read(12'(offset), data, slverr);
    check(slverr && data === 32'h0, $sformatf(
          "read of unmapped %03h: PSLVERR %0b, PRDATA %08h", offset, slverr, data));
    apb_write_raw(12'(offset), $urandom | 32'h3, slverr);
    check(slverr, $sformatf("write to unmapped %03h gave no PSLVERR", offset));
  end
  $display("%0d unmapped offsets answered PSLVERR", unmapped);
  apb_expect_all(expected, "after writes to unmapped offsets");
  check(halted === 1'b1, "a write to an unmapped offset started the core");
endtask

// END OF A TRANSFER AFTER RESET
// Waits for PREADY, counting edges from the release of reset, and ends the transfer.
task automatic apb_finish_access(int waited, int expected, output logic [31:0] rdata,
                                 output bit slverr);
  do begin
    @(posedge clk);
    waited++;
  end while (pready !== 1'b1 && waited < 8);
  check(waited == expected, $sformatf(
        "transfer around reset ended at edge %0d after the release, expected %0d", waited, expected
        ));
  rdata  = prdata;
  slverr = pslverr;
  #1;
  u_apb.psel = 1'b0;
  u_apb.penable = 1'b0;
  u_apb.pwrite = 1'b0;
endtask

task automatic apb_setup(bit write, logic [11:0] addr, logic [31:0] wdata);
  u_apb.psel = 1'b1;
  u_apb.penable = 1'b0;
  u_apb.pwrite = write;
  u_apb.paddr = addr;
  u_apb.pwdata = wdata;
endtask

// ACCESS AFTER THE RELEASE
// With reset held, releases it and drives the setup phase delay cycles later. PREADY rises at
// the third edge after the release, so a transfer whose setup phase comes in any of the first
// three cycles ends at the fourth.
task automatic apb_first_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                                output logic [31:0] rdata, output bit slverr, input int delay = 0);
  @(posedge clk);
  #1;
  rst_n = 1'b1;
  iss_reset(boot_pc);
  repeat (delay) @(posedge clk);
  if (delay > 0) #1;
  apb_setup(write, addr, wdata);
  @(posedge clk);
  #1;
  u_apb.penable = 1'b1;
  apb_finish_access(delay + 1, (delay > 2) ? delay + 2 : 4, rdata, slverr);
endtask

task automatic apb_hold_reset(int cycles);
  #1;
  rst_n = 1'b0;
  iss_check_on = 0;
  repeat (cycles) @(posedge clk);
endtask

// ACCESS STARTED IN RESET
// The setup phase comes in the cycle after rst_n falls, or in the cycle of the fall with
// in_setup. The transfer waits with PREADY low while reset is held and until the third edge
// after the release, and is served at the edge after that.
task automatic apb_reset_access(bit write, logic [11:0] addr, logic [31:0] wdata, int cycles,
                                output logic [31:0] rdata, output bit slverr,
                                input bit in_setup = 0);
  if (in_setup) @(posedge clk);
  else apb_hold_reset(1);
  #1;
  apb_setup(write, addr, wdata);
  if (in_setup) apb_hold_reset(1);
  else @(posedge clk);
  #1;
  u_apb.penable = 1'b1;
  repeat (cycles) begin
    @(posedge clk);
    check(pready === 1'b0, "PREADY high while reset is held");
  end
  #1;
  rst_n = 1'b1;
  iss_reset(boot_pc);
  apb_finish_access(0, 4, rdata, slverr);
endtask

task automatic test_apb_first_cycle();
  logic [31:0] data;
  bit slverr;
  int at;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 200, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  asm_patch(at, asm_here());
  asm_end();
  reset_core();
  load_program();
  load_data();

  // a write of BOOT and a read of ID started in reset wait for its end
  apb_reset_access(1'b1, LDSP_APB_BOOT, 32'h0000_0100, 3, data, slverr);
  check(!slverr, "write started in reset answered PSLVERR");
  apb_expect(LDSP_APB_BOOT, 32'h0000_0100);
  apb_reset_access(1'b0, LDSP_APB_ID, 32'h0, 2, data, slverr);
  check(!slverr && data === LDSP_ID_VALUE, $sformatf("read of ID started in reset gave %08h", data
        ));

  // a read of ID, then a write of BOOT, each in the first cycle after reset
  apb_hold_reset(3);
  apb_first_access(1'b0, LDSP_APB_ID, 32'h0, data, slverr);
  check(!slverr && data === LDSP_ID_VALUE, $sformatf("first-cycle read of ID gave %08h", data));
  apb_hold_reset(2);
  apb_first_access(1'b1, LDSP_APB_BOOT, 32'h0000_0200, data, slverr);
  check(!slverr, "first-cycle write of BOOT answered PSLVERR");
  apb_expect(LDSP_APB_BOOT, 32'h0000_0200);

  // reset while the program runs, then CTRL.RUN in the first cycle
  apb_hold_reset(2);
  apb_first_access(1'b1, LDSP_APB_BOOT, 32'h0, data, slverr);
  clear_trace();
  iss_check_on = 1;
  start_core();
  repeat (150) @(posedge clk);
  apb_hold_reset(3);
  clear_trace();
  iss_check_on = 1;
  apb_first_access(1'b1, LDSP_APB_CTRL, 32'h1, data, slverr);
  check(!slverr, "first-cycle write of CTRL.RUN answered PSLVERR");
  repeat (20) if (halted) @(posedge clk);
  check(!halted, "core did not start after the first-cycle CTRL.RUN");
  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_commits > 200, $sformatf("only %0d bundles after the first-cycle run", iss_commits));
  apb_expect(LDSP_APB_BUNDLES, iss_commits);

  // first-cycle write of an injection register and of the scrubber control
  apb_hold_reset(2);
  apb_first_access(1'b1, LDSP_APB_INJ_INDEX, 32'h0000_1234, data, slverr);
  check(!slverr, "first-cycle write of INJ_INDEX answered PSLVERR");
  apb_expect(LDSP_APB_INJ_INDEX, 32'h0000_1234);
  apb_hold_reset(2);
  apb_first_access(1'b1, LDSP_APB_SCRUB_CTRL, 32'h0005_0000, data, slverr);
  check(!slverr, "first-cycle write of SCRUB_CTRL answered PSLVERR");
  apb_expect(LDSP_APB_SCRUB_CTRL, 32'h0005_0000);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
endtask

// READS CUT BY RESET
// A read whose setup phase falls in the cycle in which rst_n falls, or in the next one, sees
// the core state from before reset in its setup phase. It must still return the registers as
// reset leaves them.
task automatic test_apb_reset_reads();
  logic [31:0] data;
  bit slverr;
  asm_prologue();
  asm_end();
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  for (int in_setup = 0; in_setup < 2; in_setup++) begin
    string when = in_setup ? "in the cycle of the fall" : "after the fall";
    apb_reset_access(1'b0, LDSP_APB_ID, 32'h0, 2, data, slverr, in_setup);
    check(!slverr && data === LDSP_ID_VALUE, $sformatf(
          "ID read with its setup phase %s: PSLVERR %0b, PRDATA %08h", when, slverr, data));
    apb_reset_access(1'b0, LDSP_APB_STATUS, 32'h0, 2, data, slverr, in_setup);
    check(!slverr && data === 32'h1, $sformatf(
          "STATUS read with its setup phase %s: PSLVERR %0b, PRDATA %08h", when, slverr, data));
    apb_write(LDSP_APB_BOOT, 32'h0000_0100);
    apb_reset_access(1'b0, LDSP_APB_BOOT, 32'h0, 2, data, slverr, in_setup);
    check(!slverr && data === 32'h0, $sformatf(
          "BOOT read with its setup phase %s: PSLVERR %0b, PRDATA %08h", when, slverr, data));
    apb_reset_access(1'b0, 12'h018, 32'h0, 2, data, slverr, in_setup);
    check(
        slverr && data === 32'h0, $sformatf(
        "read of unmapped 018 with its setup phase %s: PSLVERR %0b, PRDATA %08h", when, slverr, data
        ));
  end
endtask

// WRITES AROUND THE RELEASE
// A write of INJ_ARM and of CTRL.RUN with the setup phase in reset and in each of the three
// cycles after the release. Each must act exactly once, at the edge that ends its access
// phase. The injection registers are at their reset values, so the injection changes nothing
// and fires at once.
task automatic apb_release_write(int delay, logic [11:0] addr, logic [31:0] wdata);
  logic [31:0] data;
  bit slverr;
  if (delay < 0) begin
    apb_reset_access(1'b1, addr, wdata, 2, data, slverr);
  end else begin
    apb_hold_reset(2);
    apb_first_access(1'b1, addr, wdata, data, slverr, delay);
  end
  check(!slverr, $sformatf("write %03h with its setup phase at %0d answered PSLVERR", addr, delay));
endtask

task automatic test_apb_release_writes();
  int at;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 200, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  asm_patch(at, asm_here());
  asm_end();
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  for (int delay = -1; delay < 3; delay++) begin
    int fired = inject_fired;
    apb_release_write(delay, LDSP_APB_INJ_ARM, 32'h1);
    repeat (8) @(posedge clk);
    check(inject_fired == fired + 1, $sformatf(
          "INJ_ARM write with its setup phase at %0d fired %0d injections",
          delay,
          inject_fired - fired
          ));
    apb_expect(LDSP_APB_INJ_ARM, 32'h0);

    apb_release_write(delay, LDSP_APB_CTRL, 32'h1);
    clear_trace();
    iss_check_on = 1;
    repeat (20) if (halted) @(posedge clk);
    check(!halted, $sformatf("core did not start after CTRL.RUN with its setup phase at %0d", delay
          ));
    wait_until_halted(5000);
    settle();
    compare_state();
    check(iss_commits > 200, $sformatf("only %0d bundles after CTRL.RUN at %0d", iss_commits, delay
          ));
    apb_expect(LDSP_APB_BUNDLES, iss_commits);
  end
endtask

// RESET IN MID-SCRUB
// INTERVAL 7 makes the walk slow enough to cut it at every cycle of one word's read and
// repair. The cut word must hold its old or its corrected code, never anything else.
task automatic test_apb_reset_scrub();
  int word = 'h41;
  logic [38:0] flip = 39'h1 << 11;
  logic [31:0] stat;
  bit slverr;
  max_cycles = 400000;
  asm_prologue();
  asm_end();
  reset_core();
  load_program();
  load_data();
  /* verilator unroll_disable */
  for (int offset = 0; offset < 16; offset++) begin
    logic [31:0] data = {
      iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1], iss_dmem[4*word]
    };
    logic [38:0] clean = {secded_check(32, {32'h0, data}) [6:0], data};
    logic [38:0] seen;
    int waited = 0;
    flip_dtcm(word, flip);
    apb_write(LDSP_APB_SCRUB_CTRL, 32'h0007_0003);
    do begin
      apb_read(LDSP_APB_SCRUB_STAT, stat, slverr);
      waited++;
    end while (int'(stat[13:0]) < word - 1 && waited < 10000);
    repeat (offset) @(posedge clk);
    apb_hold_reset(2);
    #1 rst_n = 1'b1;
    iss_reset(boot_pc);
    read_data_now();
    seen = dtcm_seen[word];
    check(seen === clean || seen === (clean ^ flip), $sformatf(
          "reset %0d cycles into the walk of word %0d left %010h (clean %010h)",
          offset,
          word,
          seen,
          clean
          ));
    apb_expect(LDSP_APB_SCRUB_CTRL, 32'h0);
    apb_expect(LDSP_APB_SCRUB_STAT, 32'h0);
    apb_expect(APB_SCRUB_PASS, 32'h0);
    apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'h0);
    apb_expect(LDSP_APB_ELOG_INFO, 32'h0);
    if (seen !== clean) flip_dtcm(word, flip);
  end

  // the walk starts again at word 0 and finds a flip placed now
  flip_dtcm(40, flip);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0000_0001);
  repeat (30) @(posedge clk);
  apb_read(LDSP_APB_SCRUB_STAT, stat, slverr);
  check(stat[13:0] >= 14'd20 && stat[13:0] <= 14'd40, $sformatf(
        "DPOS %0d 30 cycles after the enable that followed reset", stat[13:0]));
  repeat (40) @(posedge clk);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'h1);
  apb_expect(LDSP_APB_ELOG_ADDR, 32'(4 * 40));
  settle();
  compare_state();
endtask

// RESET IN MID-INJECTION
task automatic test_apb_reset_inject();
  int word = 'h180;
  logic [38:0] mask = 39'h1 << 5;
  asm_prologue();
  /* verilator unroll_disable */
  for (int i = 0; i < 40; i++)
    void'(asm_b4(
        asm_addi(10, 10, 1), asm_lw(11, 8, 4 * (i % 8)), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)
    ));
  asm_end();

  // a PIPE injection armed while halted does not survive reset
  reset_core();
  load_program();
  load_data();
  apb_write(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_PIPE});
  apb_write(LDSP_APB_INJ_INDEX, 32'h2);
  apb_write(LDSP_APB_INJ_MASK0, 32'h1);
  apb_write(LDSP_APB_INJ_ARM, 32'h1);
  repeat (5) @(posedge clk);
  apb_expect(LDSP_APB_INJ_ARM, 32'h1);
  reset_core(2);
  /* verilator unroll_disable */
  foreach (apb_map[i])
    if (apb_map[i].offset >= LDSP_APB_INJ_ARRAY && apb_map[i].offset <= LDSP_APB_INJ_ARM)
      apb_expect(apb_map[i].offset, 32'h0);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_refetches == 0, "a PIPE injection armed before reset fired after it");
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PIPE, 32'h0);

  // a data TCM injection cut by reset leaves the word old or flipped by exactly the mask
  /* verilator unroll_disable */
  for (int offset = 0; offset < 6; offset++) begin
    logic [31:0] data;
    logic [38:0] clean;
    logic [38:0] seen;
    reset_core();
    load_data();
    data  = {iss_dmem[4*word+3], iss_dmem[4*word+2], iss_dmem[4*word+1], iss_dmem[4*word]};
    clean = {secded_check(32, {32'h0, data}) [6:0], data};
    apb_write(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_DTCM});
    apb_write(LDSP_APB_INJ_INDEX, 32'(4 * word));
    apb_write(LDSP_APB_INJ_MASK0, mask[31:0]);
    apb_write(LDSP_APB_INJ_MASK1, {25'h0, mask[38:32]});
    fork
      apb_write(LDSP_APB_INJ_ARM, 32'h1);
      begin
        repeat (offset + 1) @(posedge clk);
        apb_hold_reset(2);
        #1 rst_n = 1'b1;
        iss_reset(boot_pc);
      end
    join
    repeat (3) @(posedge clk);
    read_data_now();
    seen = dtcm_seen[word];
    check(seen === clean || seen === (clean ^ mask), $sformatf(
          "reset %0d cycles after arming left %010h (clean %010h)", offset, seen, clean));
    apb_expect(LDSP_APB_INJ_ARM, 32'h0);
    apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'h0);
  end
endtask

// DISPATCH
task automatic apb_test(input string name, output bit known);
  known = 1;
  apb_build_map();
  case (name)
    "apb_map": test_apb_map();
    "apb_first_cycle": test_apb_first_cycle();
    "apb_reset_scrub": test_apb_reset_scrub();
    "apb_reset_inject": test_apb_reset_inject();
    "apb_reset_reads": test_apb_reset_reads();
    "apb_release_writes": test_apb_release_writes();
    default: known = 0;
  endcase
endtask
