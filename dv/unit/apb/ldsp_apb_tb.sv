`timescale 1ns / 1ps

module ldsp_apb_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [7:0] sync_irq = '0;
  logic [14:0] cm_pc = '0;
  logic cm_halted = 1'b0;
  logic cm_fatal = 1'b0;
  logic cm_in_entry = 1'b0;
  logic ec_err_irq = 1'b0;
  logic [31:0] ec_word[6];
  logic [10*32-1:0] ec_errcnt = '0;
  logic [31:0] ec_count[5];
  logic apb_run_req;
  logic apb_halt_req;
  logic [14:0] apb_boot;
  logic [2:0] apb_elog_clr;
  logic [15:0] apb_cnt_clr;
  logic [31:0] scr_word[3];
  logic ij_armed = 1'b0;
  logic [3:0] ij_array = '0;
  logic [15:0] ij_index = '0;
  logic [71:0] ij_mask = '0;
  logic [6:0] reg_we;  // SCRUB_CTRL, SCRUB_PASS, INJ_ARRAY, INDEX, MASK0, MASK1, ARM

  ldsp_apb u_apb (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .sync_irq        (sync_irq),
      .cm_pc           (cm_pc),
      .cm_halted       (cm_halted),
      .cm_fatal        (cm_fatal),
      .cm_in_entry     (cm_in_entry),
      .ec_err_irq      (ec_err_irq),
      .ec_elog_info    (ec_word[0]),
      .ec_elog_addr    (ec_word[1]),
      .ec_elog_pc      (ec_word[2]),
      .ec_trec_info    (ec_word[3]),
      .ec_trec_addr    (ec_word[4]),
      .ec_trec_pc      (ec_word[5]),
      .ec_errcnt       (ec_errcnt),
      .ec_cycles       (ec_count[0]),
      .ec_bundles      (ec_count[1]),
      .ec_macbusy      (ec_count[2]),
      .ec_stalls       (ec_count[3]),
      .ec_replays      (ec_count[4]),
      .scr_ctrl        (scr_word[0]),
      .scr_stat        (scr_word[1]),
      .scr_pass        (scr_word[2]),
      .ij_armed        (ij_armed),
      .ij_array        (ij_array),
      .ij_index        (ij_index),
      .ij_mask         (ij_mask),
      .apb_run_req     (apb_run_req),
      .apb_halt_req    (apb_halt_req),
      .apb_boot        (apb_boot),
      .apb_elog_clr    (apb_elog_clr),
      .apb_cnt_clr     (apb_cnt_clr),
      .apb_scr_ctrl_we (reg_we[0]),
      .apb_scr_pass_we (reg_we[1]),
      .apb_inj_array_we(reg_we[2]),
      .apb_inj_index_we(reg_we[3]),
      .apb_inj_mask0_we(reg_we[4]),
      .apb_inj_mask1_we(reg_we[5]),
      .apb_inj_arm_we  (reg_we[6])
  );

  int errors = 0;
  logic [14:0] boot_ref = '0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0t: %s", $time, text);
  endfunction

  // REFERENCE REGISTER MAP
  // Returns 1 when a read of the offset is legal, with its value in data.
  function automatic bit read_ref(logic [11:0] addr, output logic [31:0] data);
    data = 32'd0;
    case (addr)
      12'h000: data = 32'h4c44_5350;
      12'h004, 12'h02c: data = 32'd0;
      12'h008: data = {28'd0, cm_in_entry, ec_err_irq, cm_fatal, cm_halted};
      12'h00c: data = {17'd0, boot_ref};
      12'h010: data = {17'd0, cm_pc};
      12'h014: data = {24'd0, sync_irq};
      12'h020: data = ec_word[0];
      12'h024: data = ec_word[1];
      12'h028: data = ec_word[2];
      12'h030: data = ec_word[3];
      12'h034: data = ec_word[4];
      12'h038: data = ec_word[5];
      12'h080: data = ec_count[0];
      12'h084: data = ec_count[1];
      12'h088: data = ec_count[2];
      12'h08c: data = ec_count[3];
      12'h090: data = ec_count[4];
      12'h0a0: data = scr_word[0];
      12'h0a4: data = scr_word[1];
      12'h0a8: data = scr_word[2];
      12'h0c0: data = {16'd0, ij_mask[71:64], 4'd0, ij_array};
      12'h0c4: data = {16'd0, ij_index};
      12'h0c8: data = ij_mask[31:0];
      12'h0cc: data = ij_mask[63:32];
      12'h0d0: data = {31'd0, ij_armed};
      default: begin
        if (addr >= 12'h040 && addr <= 12'h064 && addr[1:0] == 2'b00) begin
          data = ec_errcnt[32*((addr-12'h040)>>2)+:32];
        end else begin
          return 1'b0;
        end
      end
    endcase
    return 1'b1;
  endfunction

  // Counter clear bit for a written offset, or -1.
  function automatic int clear_bit(logic [11:0] addr);
    if (addr >= 12'h040 && addr <= 12'h064 && addr[1:0] == 2'b00) return (addr - 12'h040) >> 2;
    case (addr)
      12'h080: return 10;
      12'h084: return 11;
      12'h088: return 12;
      12'h08c: return 13;
      12'h090: return 14;
      default: return -1;
    endcase
  endfunction

  // Write strobe of a register held in the scrubber or injection unit.
  function automatic logic [6:0] strobe_ref(logic [11:0] addr);
    case (addr)
      12'h0a0: return 7'b000_0001;
      12'h0a8: return 7'b000_0010;
      12'h0c0: return 7'b000_0100;
      12'h0c4: return 7'b000_1000;
      12'h0c8: return 7'b001_0000;
      12'h0cc: return 7'b010_0000;
      12'h0d0: return 7'b100_0000;
      default: return 7'd0;
    endcase
  endfunction

  function automatic bit write_ref(logic [11:0] addr);
    return addr == 12'h004 || addr == 12'h00c || addr == 12'h02c || clear_bit(addr) >= 0 ||
        strobe_ref(addr) != 7'd0;
  endfunction

  task automatic randomize_inputs();
    sync_irq    = 8'($urandom);
    cm_pc       = 15'($urandom);
    cm_halted   = 1'($urandom);
    cm_fatal    = 1'($urandom);
    cm_in_entry = 1'($urandom);
    ec_err_irq  = 1'($urandom);
    foreach (ec_word[i]) ec_word[i] = $urandom;
    foreach (ec_count[i]) ec_count[i] = $urandom;
    for (int i = 0; i < 10; i++) ec_errcnt[32*i+:32] = $urandom;
    foreach (scr_word[i]) scr_word[i] = $urandom;
    ij_armed = 1'($urandom);
    ij_array = 4'($urandom);
    ij_index = 16'($urandom);
    ij_mask  = {$urandom, $urandom, $urandom};
  endtask

  // ONE TRANSFER
  // Drives setup and access on falling edges and checks the response in the
  // access phase and the pulses in the cycle after it.
  task automatic setup_phase(bit write, logic [11:0] addr, logic [31:0] data, output bit ok,
                             output logic [31:0] expected);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    ok      = write ? write_ref(addr) : read_ref(addr, expected);
    if (write || !ok) expected = 32'd0;
    #1;
    if (reg_we !== 7'd0) fail($sformatf("register strobes %b in the setup phase", reg_we));
    @(negedge clk);
    penable = 1'b1;
  endtask

  task automatic access_phase(bit write, logic [11:0] addr, logic [31:0] data, bit ok,
                              logic [31:0] expected, bit idle_after);
    #1;
    if (reg_we !== (write ? strobe_ref(addr) : 7'd0))
      fail($sformatf("%s %h: register strobes %b", write ? "write" : "read", addr, reg_we));
    if (!pready) fail("PREADY low");
    if (pslverr !== !ok)
      fail($sformatf("%s %h: PSLVERR %b, expected %b", write ? "write" : "read", addr, pslverr, !ok
           ));
    if (!write && prdata !== expected)
      fail($sformatf("read %h: PRDATA %h, expected %h", addr, prdata, expected));
    if (apb_elog_clr !== ((write && addr == 12'h02c) ? data[2:0] : 3'd0))
      fail($sformatf("ELOG_CLR pulses %b", apb_elog_clr));
    if (apb_cnt_clr !== ((write && clear_bit(addr) >= 0) ? 16'd1 << clear_bit(addr) : 16'd0))
      fail($sformatf("counter clear pulses %h in the write of %h", apb_cnt_clr, addr));
    if (write && ok && addr == 12'h00c) boot_ref = {data[14:2], 2'b00};
    @(negedge clk);
    if (idle_after) begin
      psel    = 1'b0;
      penable = 1'b0;
    end
    #1;
    if (apb_run_req !== (write && addr == 12'h004 && data[0]))
      fail($sformatf("run pulse %b", apb_run_req));
    if (apb_halt_req !== (write && addr == 12'h004 && data[1]))
      fail($sformatf("halt pulse %b", apb_halt_req));
    if (apb_elog_clr !== 3'd0 || apb_cnt_clr !== 16'd0)
      fail($sformatf("clear pulses %b %h after write %h", apb_elog_clr, apb_cnt_clr, addr));
    if (apb_boot !== boot_ref) fail($sformatf("boot output %h, expected %h", apb_boot, boot_ref));
  endtask

  task automatic transfer(bit write, logic [11:0] addr, logic [31:0] data, bit idle_after);
    logic [31:0] expected;
    bit ok;
    setup_phase(write, addr, data, ok, expected);
    access_phase(write, addr, data, ok, expected, idle_after);
  endtask

  // A transfer started with reset held waits with PREADY low, moving nothing,
  // and is served once reset has ended.
  task automatic reset_transfer(bit write, logic [11:0] addr, logic [31:0] data, int cycles);
    logic [31:0] expected;
    bit ok;
    rst_n = 1'b0;
    boot_ref = '0;
    setup_phase(write, addr, data, ok, expected);
    repeat (cycles) begin
      #1;
      if (pready) fail($sformatf("in reset, %s %h saw PREADY", write ? "write" : "read", addr));
      if (reg_we !== 7'd0) fail($sformatf("register strobes %b in reset", reg_we));
      if (apb_run_req || apb_halt_req || apb_elog_clr != 0 || apb_cnt_clr != 0 || apb_boot != 0)
        fail("control output moved in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    #1;
    if (pready) fail("PREADY high before the first edge after reset");
    @(negedge clk);
    access_phase(write, addr, data, ok, expected, 1'b1);
  endtask

  // A write cut by reset in its access phase drops its strobe with the reset
  // and is written once after it.
  task automatic cut_transfer(logic [11:0] addr, logic [31:0] data);
    logic [31:0] expected;
    bit ok;
    setup_phase(1'b1, addr, data, ok, expected);
    #2;
    rst_n = 1'b0;
    boot_ref = '0;
    #1;
    if (pready || reg_we !== 7'd0)
      fail($sformatf("write %h cut by reset: PREADY %b, strobes %b", addr, pready, reg_we));
    repeat (2) @(negedge clk);
    if (apb_run_req || apb_halt_req || apb_elog_clr != 0 || apb_cnt_clr != 0 || apb_boot != 0)
      fail($sformatf("write %h cut by reset moved a control output", addr));
    rst_n = 1'b1;
    @(negedge clk);
    access_phase(1'b1, addr, data, ok, expected, 1'b1);
  endtask

  initial begin
    repeat (2) @(negedge clk);
    if (pslverr !== 1'b0 || apb_boot !== 15'd0 || apb_run_req !== 1'b0)
      fail("outputs not at reset values");
    rst_n = 1'b1;
    @(negedge clk);

    // EVERY OFFSET, READ AND WRITE
    for (int addr = 0; addr < 12'h100; addr += 4) begin
      randomize_inputs();
      transfer(1'b0, 12'(addr), 32'd0, 1'b1);
      transfer(1'b1, 12'(addr), $urandom, 1'b1);
      transfer(1'b0, 12'(addr), 32'd0, 1'b1);
    end
    transfer(1'b0, 12'h001, 32'd0, 1'b1);
    transfer(1'b1, 12'h00e, 32'hffff_ffff, 1'b1);
    transfer(1'b0, 12'hffc, 32'd0, 1'b1);
    transfer(1'b1, 12'h0d1, 32'd1, 1'b1);
    transfer(1'b1, 12'h0a2, 32'hffff_ffff, 1'b1);
    transfer(1'b1, 12'h042, 32'd0, 1'b1);

    // RANDOM BACK-TO-BACK TRANSFERS
    for (int i = 0; i < 2000; i++) begin
      automatic
      logic [11:0]
      addr = ($urandom_range(
          9
      ) == 0) ? 12'($urandom) : 12'($urandom_range(
          12'h0d4
      ) & ~3);
      randomize_inputs();
      transfer(1'($urandom), addr, $urandom, ($urandom_range(3) == 0));
    end

    // RESET
    transfer(1'b1, 12'h00c, 32'h0000_1234, 1'b1);
    @(negedge clk);
    reset_transfer(1'b1, 12'h00c, 32'h0000_4444, 3);
    reset_transfer(1'b0, 12'h000, 32'd0, 1);
    reset_transfer(1'b0, 12'h0ff, 32'd0, 2);
    reset_transfer(1'b1, 12'h000, 32'd1, 1);
    reset_transfer(1'b1, 12'h0d0, 32'd1, 4);
    reset_transfer(1'b1, 12'h004, 32'd3, 2);
    transfer(1'b0, 12'h00c, 32'd0, 1'b0);
    transfer(1'b1, 12'h0d0, 32'd1, 1'b0);
    transfer(1'b1, 12'h008, 32'd1, 1'b1);
    cut_transfer(12'h0d0, 32'd1);
    cut_transfer(12'h00c, 32'h0000_5554);
    cut_transfer(12'h004, 32'd1);
    cut_transfer(12'h04c, 32'd0);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
