// PORT WATCH
// PREADY is 0 while rst_n is low and until the third edge after its release, and 1 from
// then on. halted_o, err_irq_o and fatal_o are kept per cycle, so a STATUS read can be
// checked against the ports as they stood in its setup phase.
bit apbseq_watch = 0;
int apbseq_released = 0;  // rising edges since the release of rst_n
int apbseq_port_errors = 0;
logic [2:0] apbseq_ports[longint];  // {err_irq_o, fatal_o, halted_o}, as STATUS bits 2:0

always @(posedge clk) apbseq_released <= !rst_n ? 0 : apbseq_released < 8 ? apbseq_released + 1 : 8;

always @(negedge clk)
  if (apbseq_watch) begin
    bit ready;
    bit in_reset;
    ready = rst_n && apbseq_released >= 3;
    in_reset = !rst_n || apbseq_released < 2;
    apbseq_ports[cycle] = {err_irq, fatal, halted};
    if (pready !== ready && apbseq_port_errors < 5) begin
      apbseq_port_errors++;
      fail($sformatf(
           "PREADY %b, expected %b (rst_n %b, %0d edges after its release)",
           pready,
           ready,
           rst_n,
           apbseq_released
           ));
    end
    if (in_reset && {err_irq, fatal, halted} !== 3'b001 && apbseq_port_errors < 5) begin
      apbseq_port_errors++;
      fail($sformatf("in reset err_irq_o %b fatal_o %b halted_o %b", err_irq, fatal, halted));
    end
  end

// TRANSFER SEQUENCES
// Each transfer starts in the cycle after the previous access phase unless it asks for idle
// cycles. A read is checked under its mask as soon as it ends.
typedef struct {
  bit write;
  logic [11:0] addr;
  logic [31:0] data;  // write data, or the value a read must return
  logic [31:0] mask;
  bit slverr;
  int idle;
} apbseq_op_t;

apbseq_op_t apbseq_ops[$];
logic [31:0] apbseq_rdata[$];
longint apbseq_end[$];  // edge that ended each access phase

function automatic void apbseq_add(bit write, logic [11:0] addr, logic [31:0] data,
                                   logic [31:0] mask, bit slverr, int idle);
  apbseq_op_t op;
  op.write  = write;
  op.addr   = addr;
  op.data   = data;
  op.mask   = mask;
  op.slverr = slverr;
  op.idle   = idle;
  apbseq_ops.push_back(op);
endfunction

function automatic void apbseq_w(logic [11:0] addr, logic [31:0] data, bit slverr = 0,
                                 int idle = 0);
  apbseq_add(1'b1, addr, data, 32'h0, slverr, idle);
endfunction

function automatic void apbseq_r(logic [11:0] addr, logic [31:0] expected,
                                 logic [31:0] mask = 32'hffff_ffff, bit slverr = 0, int idle = 0);
  apbseq_add(1'b0, addr, expected, mask, slverr, idle);
endfunction

task automatic apbseq_run(string what);
  apbseq_rdata.delete();
  apbseq_end.delete();
  /* verilator unroll_disable */
  foreach (apbseq_ops[i]) begin
    apbseq_op_t op = apbseq_ops[i];
    logic [31:0] rdata;
    bit slverr;
    u_apb.back_to_back = (op.idle == 0);
    repeat (op.idle > 1 ? op.idle - 1 : 0) @(posedge clk);
    u_apb.transfer(op.write, op.addr, op.data, rdata, slverr);
    apbseq_rdata.push_back(rdata);
    apbseq_end.push_back(cycle);
    if (slverr !== op.slverr)
      fail($sformatf(
           "%s, transfer %0d (%s %03h) at edge %0d: PSLVERR %b, expected %b",
           what,
           i,
           op.write ? "write" : "read",
           op.addr,
           cycle,
           slverr,
           op.slverr
           ));
    if (!op.write && (rdata & op.mask) !== (op.data & op.mask))
      fail($sformatf(
           "%s, transfer %0d (read %03h) at edge %0d: %08h, expected %08h (mask %08h)",
           what,
           i,
           op.addr,
           cycle,
           rdata,
           op.data,
           op.mask
           ));
  end
  u_apb.back_to_back = 1'b0;
  apbseq_ops.delete();
endtask

// STATUS as the ports stood in the setup phase of transfer i, which had no wait state.
function automatic logic [2:0] apbseq_ports_at_setup(int i);
  longint setup = apbseq_end[i] - 2;
  return apbseq_ports.exists(setup) ? apbseq_ports[setup] : 3'bxxx;
endfunction

// HELPERS
// Every program word is a one-syllable HALT bundle, so a core that starts by mistake commits
// one bundle and stops, which BUNDLES and PC then show.
function automatic void apbseq_halts_everywhere();
  asm_clear();
  /* verilator unroll_disable */
  for (int w = 0; w < 8192; w++) void'(asm_b1(asm_halt()));
endfunction

function automatic logic [31:0] apbseq_value(logic [31:0] shadow[$], logic [11:0] addr);
  int i = apb_find(addr);
  return i < 0 ? 32'h0 : shadow[i];
endfunction

function automatic void apbseq_reset_values(inout logic [31:0] shadow[$]);
  shadow.delete();
  /* verilator unroll_disable */
  foreach (apb_map[i]) shadow.push_back(apb_map[i].reset_value);
endfunction

// Write data for a writable register, with the scrubber enables kept clear.
function automatic logic [31:0] apbseq_data(logic [11:0] addr);
  logic [31:0] data = $urandom;
  if (addr == LDSP_APB_SCRUB_CTRL) data[1:0] = 2'b00;
  if (addr == LDSP_APB_INJ_ARM) data[0] = 1'b0;
  return data;
endfunction

// Expected effect of a write on the register map with the core halted and no events.
function automatic void apbseq_apply(inout logic [31:0] shadow[$], input logic [11:0] addr,
                                     input logic [31:0] data);
  int i = apb_find(addr);
  if (i >= 0 && apb_map[i].access == APB_RW) shadow[i] = data & apb_map[i].writable;
endfunction

function automatic logic [11:0] apbseq_unmapped();
  logic [11:0] offset;
  do offset = 12'(4 * $urandom_range(0, 1023)); while (apb_find(offset) >= 0);
  return offset;
endfunction

// Offsets of the registers that software writes, clearing ones included.
function automatic void apbseq_writable(output logic [11:0] offsets[$], input bit clearing);
  offsets.delete();
  /* verilator unroll_disable */
  foreach (apb_map[i])
  if (apb_map[i].access == APB_RW || (clearing && apb_map[i].access == APB_CLEAR))
    offsets.push_back(apb_map[i].offset);
endfunction

task automatic apbseq_start(int seed);
  max_cycles = 600000;
  apb_build_map();
  void'($urandom(seed));
  apbseq_ports.delete();
  apbseq_watch = 1;
endtask

// BACK-TO-BACK MIX
// Writes of every register, reads, error transfers and CTRL writes that must leave the
// core halted, mostly with no idle cycle between them. A read follows a write of the same
// register at random, often in the very next cycle.
task automatic test_apbseq_mix();
  logic [31:0] shadow[$];
  logic [11:0] writable[$];
  logic [11:0] clearing[$];
  logic [11:0] last_write = LDSP_APB_ID;
  apbseq_start(401);
  apbseq_halts_everywhere();
  reset_core();
  load_program();
  load_data();
  apbseq_reset_values(shadow);
  apbseq_writable(writable, 0);
  /* verilator unroll_disable */
  foreach (apb_map[i]) if (apb_map[i].access == APB_CLEAR) clearing.push_back(apb_map[i].offset);

  /* verilator unroll_disable */
  for (int round = 0; round < 10; round++) begin
    /* verilator unroll_disable */
    for (int n = 0; n < 300; n++) begin
      int kind = $urandom_range(0, 99);
      int idle = $urandom_range(0, 9) == 0 ? $urandom_range(1, 2) : 0;
      logic [11:0] addr;
      logic [31:0] data;
      if (last_write != LDSP_APB_ID && kind < 40) begin
        apbseq_r(last_write, apbseq_value(shadow, last_write), 32'hffff_ffff, 0, idle);
        last_write = LDSP_APB_ID;
        continue;
      end
      last_write = LDSP_APB_ID;
      if (kind < 50) begin
        addr = writable[$urandom_range(0, writable.size()-1)];
        if (addr == LDSP_APB_INJ_ARM) continue;
        data = apbseq_data(addr);
        apbseq_w(addr, data, 0, idle);
        apbseq_apply(shadow, addr, data);
        last_write = addr;
      end else if (kind < 60) begin
        addr = clearing[$urandom_range(0, clearing.size()-1)];
        apbseq_w(addr, $urandom, 0, idle);
        last_write = addr;
      end else if (kind < 66) begin
        // HALT alone or with RUN, both of which leave a halted core halted
        data = $urandom;
        if (data[0]) data[1] = 1'b1;
        apbseq_w(LDSP_APB_CTRL, data, 0, idle);
      end else if (kind < 70) begin
        apbseq_w(LDSP_APB_ELOG_CLR, $urandom, 0, idle);
      end else if (kind < 78) begin
        int i = $urandom_range(0, apb_map.size() - 1);
        addr = apb_map[i].access == APB_RO ? apb_map[i].offset : apbseq_unmapped();
        apbseq_w(addr, $urandom, 1, idle);
      end else if (kind < 83) begin
        apbseq_r(apbseq_unmapped(), 32'h0, 32'hffff_ffff, 1, idle);
      end else begin
        addr = apb_map[$urandom_range(0, apb_map.size()-1)].offset;
        apbseq_r(addr, apbseq_value(shadow, addr), 32'hffff_ffff, 0, idle);
      end
    end
    apbseq_run($sformatf("mix round %0d", round));
  end

  apb_expect_all(shadow, "after the mix");
  check(halted === 1'b1, "the mix started the core");
endtask

// WRITE THEN READ OF THE SAME REGISTER
// Registers are read, written and read again in consecutive transfers. The counters and
// scrubber flags are first made nonzero by a program with MACs, load-use waits, a replayed
// and a trapped scalar read, and by both scrubber walks over corrupted words.
localparam int APBSEQ_DWORD_FIX = 'h3f10;  // data words the scrubber finds late in its pass
localparam int APBSEQ_DWORD_UE = 'h3f20;
localparam int APBSEQ_PWORD_FIX = 3000;

// Leaves the core halted and both walks running. With clear_cycles set, CYCLES is cleared
// while the program runs and read back in the next two transfers.
task automatic apbseq_make_counts(bit clear_cycles);
  int at;
  asm_prologue();
  at = asm_b1(asm_loopi(0, 40, 0));
  void'(asm_b4(asm_addi(10, 10, 1), asm_lw(11, 8, 0), asm_vmac(0, 1, 2), asm_vadd(3, 3, 4)));
  void'(asm_b1(asm_add(12, 11, 5)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_add(13, 6, 0)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  upset_srf(5, 39'h01_0000_0000);
  upset_srf(6, 39'h00_0000_0003);
  upset_dtcm(APBSEQ_DWORD_FIX, 39'h1 << 11);
  upset_dtcm(APBSEQ_DWORD_UE, 39'h3 << 20);
  upset_ptcm(APBSEQ_PWORD_FIX, 72'h1 << 40);
  clear_trace();
  iss_check_on = 1;
  start_core();

  // CYCLES restarts from 0, or 1 when the cycle of the clear counts, and counts on
  if (clear_cycles) begin
    repeat (20) @(posedge clk);
    apbseq_w(LDSP_APB_CYCLES, 32'hffff_ffff);
    apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'hffff_fffe);
    apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'h0);
    apbseq_run("CYCLES cleared while running");
    check(apbseq_rdata[2] - apbseq_rdata[1] == 2, $sformatf(
          "CYCLES after its clear: %0d then %0d", apbseq_rdata[1], apbseq_rdata[2]));
  end

  wait_until_halted(5000);
  settle();
  compare_state();
  check(iss_traps == 1 && iss_replays == 1, $sformatf(
        "program took %0d traps and %0d replays, expected 1 and 1", iss_traps, iss_replays));
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0000_0003);
  repeat (16384 + 200) @(posedge clk);
endtask

task automatic test_apbseq_write_read();
  logic [31:0] shadow  [$];
  logic [11:0] writable[$];
  logic [31:0] value;
  apbseq_start(402);
  apbseq_make_counts(0);

  // SCRUB_CTRL clears the flags at the edge of its own write
  apbseq_r(LDSP_APB_SCRUB_STAT, 32'h7000_0000, 32'hf000_0000);
  apbseq_w(LDSP_APB_SCRUB_CTRL, 32'h0000_0003);
  apbseq_r(LDSP_APB_SCRUB_STAT, 32'h0, 32'hf000_0000);
  apbseq_r(LDSP_APB_SCRUB_CTRL, 32'h0000_0003);
  apbseq_w(LDSP_APB_SCRUB_CTRL, 32'h0);
  apbseq_r(LDSP_APB_SCRUB_CTRL, 32'h0);
  apbseq_run("scrubber flags");
  settle();

  read_apb(APB_SCRUB_PASS, value);
  check(value[31:16] != 0 && value[15:0] != 0, $sformatf("SCRUB_PASS %08h after the walks", value));
  apbseq_r(APB_SCRUB_PASS, value);
  apbseq_w(APB_SCRUB_PASS, 32'h0001_0001);
  apbseq_r(APB_SCRUB_PASS, 32'h0);
  apbseq_run("SCRUB_PASS clear");

  // RW registers: old value, two writes, each read back in the next cycle
  apbseq_reset_values(shadow);
  apbseq_writable(writable, 0);
  /* verilator unroll_disable */
  foreach (writable[k]) begin
    logic [11:0] addr = writable[k];
    logic [31:0] first = apbseq_data(addr);
    logic [31:0] second = ~first;
    if (addr == LDSP_APB_INJ_ARM) continue;
    if (addr == LDSP_APB_SCRUB_CTRL) second[1:0] = 2'b00;
    apbseq_r(addr, apbseq_value(shadow, addr));
    apbseq_w(addr, first);
    apbseq_apply(shadow, addr, first);
    apbseq_r(addr, apbseq_value(shadow, addr));
    apbseq_w(addr, second);
    apbseq_apply(shadow, addr, second);
    apbseq_r(addr, apbseq_value(shadow, addr));
  end

  // pairs of writes to two registers before either is read
  /* verilator unroll_disable */
  for (int n = 0; n < 40; n++) begin
    logic [11:0] a = writable[$urandom_range(0, writable.size()-1)];
    logic [11:0] b = writable[$urandom_range(0, writable.size()-1)];
    logic [31:0] va = apbseq_data(a);
    logic [31:0] vb = apbseq_data(b);
    apbseq_w(a, va);
    apbseq_apply(shadow, a, va);
    apbseq_w(b, vb);
    apbseq_apply(shadow, b, vb);
    apbseq_r(a, apbseq_value(shadow, a));
    apbseq_r(b, apbseq_value(shadow, b));
  end
  apbseq_run("RW registers");

  // INJ_ARM: NONE fires in the next cycle, PIPE waits while halted until disarmed
  apbseq_w(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_NONE});
  apbseq_w(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h0);
  apbseq_w(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_PIPE});
  apbseq_w(LDSP_APB_INJ_INDEX, 32'h2);
  apbseq_w(LDSP_APB_INJ_MASK0, 32'h1);
  apbseq_w(LDSP_APB_INJ_ARM, 32'hffff_ffff);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_w(LDSP_APB_INJ_ARM, 32'hffff_fffe);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h0);
  apbseq_r(LDSP_APB_INJ_INDEX, 32'h2);
  apbseq_run("INJ_ARM");
  read_apb(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PIPE, value);
  check(value == 0, $sformatf("ERRCNT PIPE %0d after a disarmed PIPE injection", value));
endtask

// CLEARS READ BACK IN THE NEXT CYCLE
// Each error counter, performance counter and ELOG_CLR bit is written between reads of its
// register, so the read right after the write must see the clear.
task automatic test_apbseq_clear_read();
  logic [31:0] earlier[$];
  logic [31:0] elog;
  longint clear_at;
  int fell = -1;
  apbseq_start(408);
  apbseq_make_counts(1);
  apb_write(LDSP_APB_SCRUB_CTRL, 32'h0);
  settle();

  // counters, each cleared by its own write only
  /* verilator unroll_disable */
  foreach (apb_map[i]) begin
    logic [31:0] count = 0;
    bit slverr;
    if (apb_map[i].access == APB_CLEAR) apb_read(apb_map[i].offset, count, slverr);
    earlier.push_back(count);
  end
  apb_expect(LDSP_APB_BUNDLES, iss_commits);
  apb_expect(LDSP_APB_REPLAYS, iss_replays);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_SRF, iss_errcnt[LDSP_ARR_SRF]);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM, 32'h2);
  apb_expect(LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PTCM, 32'h1);
  /* verilator unroll_disable */
  foreach (apb_map[i])
    if (apb_map[i].access == APB_CLEAR) begin
      bit nonzero = apb_map[i].offset >= LDSP_APB_CYCLES || apb_map[i].offset ==
        LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_SRF || apb_map[i].offset ==
        LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_DTCM || apb_map[i].offset ==
        LDSP_APB_ERRCNT0 + 4 * LDSP_ARR_PTCM;
      check(!nonzero || earlier[i] != 0, $sformatf("%s is 0 before its clear", apb_map[i].name));
      apbseq_r(apb_map[i].offset, earlier[i]);
      apbseq_w(apb_map[i].offset, $urandom);
      apbseq_r(apb_map[i].offset, 32'h0);
      apbseq_r(apb_map[i].offset, 32'h0);
    end
  apbseq_run("counter clears");

  // ELOG_CLR, one bit at a time, each acting on its own record
  read_apb(LDSP_APB_ELOG_INFO, elog);
  check(elog[0] && elog[2], $sformatf("ELOG_INFO %08h, expected a valid uncorrectable event", elog
        ));
  apbseq_r(LDSP_APB_TREC_INFO, 32'h1, 32'h1);
  apbseq_w(LDSP_APB_ELOG_CLR, 32'h2);
  apbseq_r(LDSP_APB_TREC_INFO, 32'h0, 32'h3);
  apbseq_r(LDSP_APB_ELOG_INFO, elog);
  apbseq_r(LDSP_APB_STATUS, 32'h5);
  apbseq_w(LDSP_APB_ELOG_CLR, 32'h1);
  apbseq_r(LDSP_APB_ELOG_INFO, elog & ~32'h3);
  apbseq_r(LDSP_APB_STATUS, 32'h5);
  apbseq_w(LDSP_APB_ELOG_CLR, 32'h4);
  apbseq_r(LDSP_APB_STATUS, 32'h1);
  apbseq_r(LDSP_APB_ELOG_CLR, 32'h0);
  apbseq_run("log clears");
  apb_expect(LDSP_APB_TREC_INFO, 32'h0, 32'h3);
  apb_expect(LDSP_APB_ELOG_INFO, elog & ~32'h3);
  apb_expect(LDSP_APB_STATUS, 32'h1);

  // err_irq_o must fall at the edge that ends the ELOG_CLR write
  clear_at = apbseq_end[8];
  /* verilator unroll_disable */
  for (int k = -1; k < 4; k++)
    if (fell < 0 && apbseq_ports.exists(clear_at + k) && apbseq_ports[clear_at+k][2] === 1'b0)
      fell = k;
  check(fell == 0, $sformatf(
        "err_irq_o fell %0d edges after the edge that ended the ELOG_CLR write (-1: not seen)", fell
        ));
endtask

// ERROR TRANSFERS
// A write to a read-only register or to an unmapped word offset answers PSLVERR. It must not
// land in the register written just before it or in the one written just after it, and the
// error must not stay with the next transfer.
task automatic apbseq_errors(bit unaligned);
  logic [31:0] shadow[$];
  logic [11:0] writable[$];
  logic [11:0] bad[$];
  apbseq_start(unaligned ? 404 : 403);
  apbseq_halts_everywhere();
  reset_core();
  load_program();
  load_data();
  apbseq_reset_values(shadow);
  apbseq_writable(writable, 0);
  /* verilator unroll_disable */
  foreach (writable[k]) begin
    logic [31:0] data = apbseq_data(writable[k]);
    if (writable[k] == LDSP_APB_INJ_ARM) continue;
    apbseq_w(writable[k], data);
    apbseq_apply(shadow, writable[k], data);
  end
  apbseq_run("preset");

  /* verilator unroll_disable */
  for (int offset = 0; offset < 4096; offset++) begin
    int i = apb_find(12'(offset & 'hffc));
    if (unaligned ? (offset % 4 != 0 && i >= 0) :
        (offset % 4 == 0 && (i < 0 || apb_map[i].access == APB_RO)))
      bad.push_back(12'(offset));
  end

  /* verilator unroll_disable */
  foreach (bad[n]) begin
    logic [11:0] earlier = writable[n%writable.size()];
    logic [11:0] after = writable[(n+3)%writable.size()];
    logic [31:0] data;
    int i = apb_find(bad[n]);
    if (earlier == LDSP_APB_INJ_ARM) earlier = LDSP_APB_BOOT;
    if (after == LDSP_APB_INJ_ARM) after = LDSP_APB_INJ_INDEX;
    data = apbseq_data(earlier);
    apbseq_w(earlier, data);
    apbseq_apply(shadow, earlier, data);
    apbseq_w(bad[n], n % 2 ? 32'hffff_ffff : $urandom | 32'h1, 1);
    apbseq_r(earlier, apbseq_value(shadow, earlier));
    if (i >= 0) apbseq_r(bad[n], shadow[i]);
    else apbseq_r(bad[n], 32'h0, 32'hffff_ffff, 1);
    data = apbseq_data(after);
    apbseq_w(bad[n], ~data, 1);
    apbseq_w(after, data);
    apbseq_apply(shadow, after, data);
    apbseq_r(after, apbseq_value(shadow, after));
    if (n % 64 == 63) apbseq_run($sformatf("error transfers up to %03h", bad[n]));
  end
  apbseq_run("last error transfers");
  $display("%0d offsets answered PSLVERR", bad.size());

  apb_expect_all(shadow, "after the error transfers");
  check(halted === 1'b1, "an error transfer started the core");
endtask

// TRANSFERS AROUND THE RELEASE OF RESET
// rst_n falls just after edge S and rises just after edge S + 4. The setup phase is driven
// in the cycle that starts at edge S + 4 + offset, so a negative offset puts it in reset.
// PREADY rises at the third edge after the release, so the access phase ends at edge
// S + 4 + max(offset + 2, 4). A read of the same register follows in the next cycle.
task automatic apbseq_around_reset(int offset, bit write, logic [11:0] addr, logic [31:0] wdata,
                                   bit slverr_expected, bit check_on);
  logic [31:0] rdata;
  bit slverr;
  longint start;
  longint expected_end;
  @(posedge clk);
  #1;
  start = cycle;
  rst_n = 1'b0;
  iss_check_on = 0;
  expected_end = start + 4 + (offset + 2 > 4 ? offset + 2 : 4);
  fork
    begin
      repeat (4) @(posedge clk);
      #1;
      rst_n = 1'b1;
      iss_reset(boot_pc);
      if (check_on) begin
        clear_trace();
        iss_check_on = 1;
      end
    end
    begin
      repeat (4 + offset) @(posedge clk);
      #1;
      u_apb.setup_phase(write, addr, wdata);
      u_apb.access_phase(rdata, slverr);
    end
  join
  check(cycle == expected_end, $sformatf(
        "%s %03h with its setup phase %0d cycles from the release ended at edge %0d, not %0d",
        write ? "write" : "read",
        addr,
        offset,
        cycle - start,
        expected_end - start
        ));
  check(slverr === slverr_expected, $sformatf(
        "%s %03h with its setup phase %0d cycles from the release: PSLVERR %b",
        write ? "write" : "read",
        addr,
        offset,
        slverr
        ));
endtask

task automatic test_apbseq_reset();
  logic [11:0] writable[$];
  logic [31:0] value;
  int at;
  apbseq_start(405);
  asm_prologue();
  at = asm_b1(asm_loopi(0, 60, 0));
  void'(asm_b2(asm_addi(10, 10, 1), asm_vmac(0, 1, 2)));
  asm_patch(at, asm_here());
  asm_end();
  reset_core();
  load_program();
  load_data();
  apbseq_writable(writable, 1);

  /* verilator unroll_disable */
  for (int offset = -3; offset <= 3; offset++) begin
    // every writable register, then read back in the next cycle
    /* verilator unroll_disable */
    foreach (writable[k]) begin
      logic [11:0] addr = writable[k];
      int i = apb_find(addr);
      logic [31:0] data = apbseq_data(addr);
      logic [31:0] expected = apb_map[i].access == APB_RW ? data & apb_map[i].writable : 32'h0;
      if (addr == LDSP_APB_INJ_ARM) continue;
      apbseq_around_reset(offset, 1'b1, addr, data, 0, 0);
      apbseq_r(addr, expected);
      apbseq_r(LDSP_APB_STATUS, 32'h1);
      apbseq_run($sformatf("%s written %0d cycles from the release", apb_map[i].name, offset));
    end

    // CTRL.HALT, ELOG_CLR and INJ_ARM, whose effects are seen elsewhere
    apbseq_around_reset(offset, 1'b1, LDSP_APB_CTRL, 32'h2, 0, 0);
    apbseq_r(LDSP_APB_CTRL, 32'h0);
    apbseq_r(LDSP_APB_STATUS, 32'h1);
    apbseq_run($sformatf("CTRL.HALT %0d cycles from the release", offset));
    apbseq_around_reset(offset, 1'b1, LDSP_APB_ELOG_CLR, 32'h7, 0, 0);
    apbseq_r(LDSP_APB_ELOG_CLR, 32'h0);
    apbseq_r(LDSP_APB_ELOG_INFO, 32'h0);
    apbseq_run($sformatf("ELOG_CLR %0d cycles from the release", offset));
    apbseq_around_reset(offset, 1'b1, LDSP_APB_INJ_ARM, 32'h1, 0, 0);
    apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
    apbseq_r(LDSP_APB_INJ_ARM, 32'h0);
    apbseq_run($sformatf("INJ_ARM %0d cycles from the release", offset));

    // reads, and writes that answer PSLVERR
    apbseq_around_reset(offset, 1'b0, LDSP_APB_ID, 32'h0, 0, 0);
    apbseq_r(LDSP_APB_ID, LDSP_ID_VALUE);
    apbseq_run($sformatf("ID read %0d cycles from the release", offset));
    apbseq_around_reset(offset, 1'b1, LDSP_APB_STATUS, 32'h0, 1, 0);
    apbseq_r(LDSP_APB_STATUS, 32'h1);
    apbseq_run($sformatf("STATUS written %0d cycles from the release", offset));
    apbseq_around_reset(offset, 1'b1, 12'h0f0, 32'h1, 1, 0);
    apbseq_r(12'h0f0, 32'h0, 32'hffff_ffff, 1);
    apbseq_r(LDSP_APB_STATUS, 32'h1);
    apbseq_run($sformatf("unmapped write %0d cycles from the release", offset));

    // CTRL.RUN, then a run of the program against the model
    apbseq_around_reset(offset, 1'b1, LDSP_APB_CTRL, 32'h1, 0, 1);
    repeat (20) if (halted) @(posedge clk);
    check(!halted, $sformatf("core did not start after CTRL.RUN %0d cycles from the release", offset
          ));
    wait_until_halted(5000);
    settle();
    compare_state();
    read_apb(LDSP_APB_BUNDLES, value);
    check(value == iss_commits && iss_commits > 60, $sformatf(
          "BUNDLES %0d, model %0d, after CTRL.RUN %0d cycles from the release",
          value,
          iss_commits,
          offset
          ));
  end
endtask

// INJECTION TIMING
// INJ_ARM reads 1 in the cycle after its write, the cycle in which a flop-array injection
// fires, and 0 from the cycle after that. The flips then reach software through the log of
// a program that reads them, checked against the model.
localparam int APBSEQ_INJ_DWORD = (DATA_AREA + 'h40) / 4;
localparam int APBSEQ_INJ_PWORD = 3500;

function automatic void apbseq_target(logic [3:0] array, logic [7:0] mask2, int index,
                                      logic [31:0] mask0, logic [31:0] mask1);
  apbseq_w(LDSP_APB_INJ_ARRAY, {16'h0, mask2, 4'h0, array});
  apbseq_w(LDSP_APB_INJ_INDEX, 32'(index));
  apbseq_w(LDSP_APB_INJ_MASK0, mask0);
  apbseq_w(LDSP_APB_INJ_MASK1, mask1);
endfunction

task automatic test_apbseq_inject();
  logic [38:0] dword;
  logic [71:0] pword;
  int fired_at;
  apbseq_start(406);
  asm_prologue();
  void'(asm_b1(asm_add(12, 7, 0)));
  void'(asm_b1(asm_add(13, 9, 0)));
  void'(asm_b1(asm_add(14, 11, 0)));
  void'(asm_b1(asm_lw(15, 8, 'h40)));
  void'(asm_b1(asm_add(16, 15, 0)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  clear_trace();

  // r7 one bit, ARM in the same run of transfers
  apbseq_target(LDSP_ARR_SRF, 8'h0, 7, 32'h10, 32'h0);
  apbseq_w(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h0);
  apbseq_r(LDSP_APB_INJ_INDEX, 32'h7);
  apbseq_run("r7 injection");
  iss_flip_sreg(7, 39'h10);

  // a PIPE injection waits while halted, and rewrites while armed retarget it to r9
  apbseq_target(LDSP_ARR_PIPE, 8'h0, 2, 32'h1, 32'h0);
  apbseq_w(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_w(LDSP_APB_INJ_MASK0, 32'h0030_0000);
  apbseq_w(LDSP_APB_INJ_INDEX, 32'h9);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_w(LDSP_APB_INJ_ARRAY, {28'h0, LDSP_ARR_SRF});
  apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h0);
  apbseq_run("retargeted injection");
  iss_flip_sreg(9, 39'h0030_0000);

  // r11, read after one idle cycle
  apbseq_target(LDSP_ARR_SRF, 8'h0, 11, 32'h0, 32'h4);
  apbseq_w(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h0, 32'hffff_ffff, 0, 1);
  apbseq_run("r11 injection");
  iss_flip_sreg(11, 39'h4 << 32);

  // a PIPE injection disarmed in the cycle after its arming
  apbseq_target(LDSP_ARR_PIPE, 8'h0, 0, 32'h1, 32'h0);
  apbseq_w(LDSP_APB_INJ_ARM, 32'h1);
  apbseq_w(LDSP_APB_INJ_ARM, 32'h0);
  apbseq_r(LDSP_APB_INJ_ARM, 32'h0);
  apbseq_run("disarmed PIPE injection");

  // data and program TCM words, fired by their read-modify-write
  /* verilator unroll_disable */
  for (int tcm = 0; tcm < 2; tcm++) begin
    if (tcm == 0) apbseq_target(LDSP_ARR_DTCM, 8'h0, 4 * APBSEQ_INJ_DWORD, 32'h200, 32'h0);
    else apbseq_target(LDSP_ARR_PTCM, 8'h01, 8 * APBSEQ_INJ_PWORD, 32'h0, 32'h0);
    apbseq_w(LDSP_APB_INJ_ARM, 32'h1);
    apbseq_r(LDSP_APB_INJ_ARM, 32'h1);
    /* verilator unroll_disable */
    for (int n = 0; n < 6; n++) apbseq_r(LDSP_APB_INJ_ARM, 32'h0, 32'h0);
    apbseq_run(tcm == 0 ? "data TCM injection" : "program TCM injection");
    fired_at = -1;
    /* verilator unroll_disable */
    for (int n = 1; n < 7; n++) if (fired_at < 0 && apbseq_rdata[n+5][0] == 1'b0) fired_at = n;
    check(fired_at > 0, "a TCM injection still armed 12 cycles after its write");
    repeat (10) @(posedge clk);
    if (tcm == 0) begin
      read_data_now();
      dword = dtcm_seen[APBSEQ_INJ_DWORD];
      check(dword === (dtcm_clean(APBSEQ_INJ_DWORD) ^ (39'h200)), $sformatf(
            "data TCM word %04h holds %010h after its injection", 4 * APBSEQ_INJ_DWORD, dword));
      iss_flip_dword(APBSEQ_INJ_DWORD, 39'h200);
    end else begin
      pword = read_pword(APBSEQ_INJ_PWORD);
      check(pword === (ptcm_clean(APBSEQ_INJ_PWORD) ^ (72'h1 << 64)), $sformatf(
            "program TCM word %0d holds %018h after its injection", APBSEQ_INJ_PWORD, pword));
    end
  end
  apbseq_r(LDSP_APB_INJ_ARRAY, {16'h0, 8'h01, 4'h0, LDSP_ARR_PTCM});
  apbseq_run("INJ_ARRAY with MASK2");

  iss_check_on = 1;
  start_core();
  wait_until_halted(5000);
  settle();
  compare_state();
  expect_model_log("after the injections");
  check(iss_errcnt[LDSP_ARR_SRF] == 3 && iss_errcnt[LDSP_ARR_DTCM] == 1, $sformatf(
        "model counted %0d SRF and %0d DTCM events, expected 3 and 1",
        iss_errcnt[LDSP_ARR_SRF],
        iss_errcnt[LDSP_ARR_DTCM]
        ));
  check(iss_traps == 1, $sformatf("%0d traps, expected 1 from r9", iss_traps));
  check(iss_refetches == 0, "a disarmed PIPE injection fired");
endtask

// RUN AND HALT AMONG OTHER TRANSFERS
// STATUS reads must show halted_o, fatal_o and err_irq_o as they stood in their setup
// phases, and CYCLES read twice in a row while running must differ by exactly 2.
localparam int APBSEQ_ENTRY = 'h2000;

task automatic apbseq_status_reads(string what, int first, int last);
  /* verilator unroll_disable */
  for (int i = first; i <= last; i++) begin
    logic [2:0] ports = apbseq_ports_at_setup(i);
    check(apbseq_rdata[i][2:0] === ports, $sformatf(
          "%s, transfer %0d: STATUS %0h while the ports stood at %0h",
          what,
          i,
          apbseq_rdata[i][2:0],
          ports
          ));
  end
endtask

task automatic test_apbseq_run_halt();
  int at;
  logic [2:0] ports;
  logic [31:0] value;
  apbseq_start(407);
  asm_prologue();
  asm_li(2, DATA_AREA);
  at = asm_b1(asm_loopi(0, 400, 0));
  void'(asm_b1(asm_addi(10, 10, 1)));
  void'(asm_b2(asm_lw(11, 2, 0), asm_addi(12, 12, 3)));
  void'(asm_b2(asm_add(13, 11, 12), asm_vmac(0, 1, 2)));
  asm_patch(at, asm_here());
  asm_end();
  asm_org(APBSEQ_ENTRY);
  void'(asm_b1(asm_addi(20, 20, 5)));
  void'(asm_b1(asm_addi(21, 20, 7)));
  asm_end();
  reset_core();
  load_program();
  load_data();

  // BOOT written in the cycle before CTRL.RUN
  iss_reset(15'(APBSEQ_ENTRY));
  clear_trace();
  iss_check_on = 1;
  apbseq_w(LDSP_APB_BOOT, APBSEQ_ENTRY);
  apbseq_w(LDSP_APB_CTRL, 32'h1);
  apbseq_r(LDSP_APB_BOOT, APBSEQ_ENTRY);
  /* verilator unroll_disable */
  for (int n = 0; n < 12; n++) apbseq_r(LDSP_APB_STATUS, 32'h0, 32'h0);
  apbseq_run("BOOT then CTRL.RUN");
  apbseq_status_reads("BOOT then CTRL.RUN", 3, 14);
  wait_until_halted(200);
  settle();
  compare_state();
  check(iss_commits == 3, $sformatf("%0d bundles from the BOOT entry, expected 3", iss_commits));
  apb_expect(LDSP_APB_PC, APBSEQ_ENTRY + 12);

  // RUN, then register traffic and counter reads while running
  reset_core();
  clear_trace();
  iss_check_on = 1;
  apbseq_w(LDSP_APB_INJ_INDEX, 32'h55);
  apbseq_w(LDSP_APB_CTRL, 32'h1);
  apbseq_w(LDSP_APB_SCRUB_CTRL, 32'h0007_0000);
  apbseq_r(LDSP_APB_INJ_INDEX, 32'h55);
  /* verilator unroll_disable */
  for (int n = 0; n < 10; n++) apbseq_r(LDSP_APB_STATUS, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_SCRUB_CTRL, 32'h0007_0000);
  apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_CTRL, 32'h0);
  apbseq_run("CTRL.RUN among other transfers");
  apbseq_status_reads("CTRL.RUN among other transfers", 4, 13);
  check(apbseq_rdata[13][0] == 1'b0, "core still halted 20 cycles after CTRL.RUN");
  ports = apbseq_ports_at_setup(15);
  check(ports[0] === 1'b0, "core halted before the CYCLES reads");
  ports = apbseq_ports_at_setup(17);
  check(ports[0] === 1'b0, "core halted during the CYCLES reads");
  check(apbseq_rdata[16] - apbseq_rdata[15] == 2 && apbseq_rdata[17] - apbseq_rdata[16] == 2,
        $sformatf(
        "CYCLES read back to back while running: %0d %0d %0d",
        apbseq_rdata[15],
        apbseq_rdata[16],
        apbseq_rdata[17]
        ));

  // RUN while running is ignored, HALT among other transfers
  apbseq_w(LDSP_APB_CTRL, 32'h1);
  apbseq_w(LDSP_APB_BOOT, 32'h0000_0100);
  apbseq_w(LDSP_APB_CTRL, 32'h2);
  apbseq_r(LDSP_APB_BOOT, 32'h0000_0100);
  /* verilator unroll_disable */
  for (int n = 0; n < 10; n++) apbseq_r(LDSP_APB_STATUS, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_PC, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_CYCLES, 32'h0, 32'h0);
  apbseq_r(LDSP_APB_BUNDLES, 32'h0, 32'h0);
  apbseq_run("CTRL.HALT among other transfers");
  apbseq_status_reads("CTRL.HALT among other transfers", 4, 13);
  check(apbseq_rdata[13][0] == 1'b1, "core still running 20 cycles after CTRL.HALT");
  check(apbseq_rdata[14] == {17'h0, iss_pc}, $sformatf(
        "PC %04h after CTRL.HALT, model %04h", apbseq_rdata[14], iss_pc));
  check(apbseq_rdata[15] == apbseq_rdata[16], $sformatf(
        "CYCLES counted while halted: %0d then %0d", apbseq_rdata[15], apbseq_rdata[16]));
  check(apbseq_rdata[17] == iss_commits, $sformatf(
        "BUNDLES %0d after CTRL.HALT, model %0d", apbseq_rdata[17], iss_commits));

  // RUN and HALT in consecutive transfers, in both orders, then both bits at once
  /* verilator unroll_disable */
  for (int n = 0; n < 8; n++) begin
    logic [31:0] first = n % 2 ? 32'h2 : 32'h1;
    apbseq_w(LDSP_APB_CTRL, first);
    apbseq_w(LDSP_APB_CTRL, first ^ 32'h3);
    apbseq_r(LDSP_APB_INJ_INDEX, 32'h55);
    /* verilator unroll_disable */
    for (int k = 0; k < 4 + n; k++) apbseq_r(LDSP_APB_STATUS, 32'h0, 32'h0);
    apbseq_run($sformatf("CTRL %0d then %0d", first, first ^ 32'h3));
    apbseq_status_reads("RUN and HALT in turn", 3, 6 + n);
  end
  if (halted) start_core();
  repeat (30) @(posedge clk);
  apbseq_w(LDSP_APB_CTRL, 32'h3);
  /* verilator unroll_disable */
  for (int n = 0; n < 10; n++) apbseq_r(LDSP_APB_STATUS, 32'h0, 32'h0);
  apbseq_w(LDSP_APB_CTRL, 32'h3);
  /* verilator unroll_disable */
  for (int n = 0; n < 10; n++) apbseq_r(LDSP_APB_STATUS, 32'h1, 32'h1);
  apbseq_run("RUN and HALT in one write");
  apbseq_status_reads("CTRL written with 3 while running", 1, 10);
  apbseq_status_reads("CTRL written with 3 while halted", 12, 21);
  check(apbseq_rdata[10][0] == 1'b1, "core still running 20 cycles after a write of 3 to CTRL");

  // resume and run to the end
  start_core();
  wait_until_halted(20000);
  settle();
  compare_state();
  read_apb(LDSP_APB_BUNDLES, value);
  check(value == iss_commits, $sformatf("BUNDLES %0d, model %0d", value, iss_commits));
  apb_expect(LDSP_APB_PC, {17'h0, iss_pc});
endtask

// DISPATCH
task automatic apbseq_test(input string name, output bit known);
  known = 1;
  case (name)
    "apbseq_mix": test_apbseq_mix();
    "apbseq_write_read": test_apbseq_write_read();
    "apbseq_clear_read": test_apbseq_clear_read();
    "apbseq_errors": apbseq_errors(0);
    "apbseq_unaligned": apbseq_errors(1);
    "apbseq_reset": test_apbseq_reset();
    "apbseq_inject": test_apbseq_inject();
    "apbseq_run_halt": test_apbseq_run_halt();
    default: known = 0;
  endcase
  apbseq_watch = 0;
endtask
