// Self-checking testbench for the repair sequencer, the scalar file repair and injection
// ports, the control words and the error counters.
`timescale 1ns / 1ps

module ldsp_ctrl_tb;

  import ldsp_iss_pkg::*;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int errors = 0;

  function automatic void fail(string text);
    $display("[%0t] %s", $time, text);
    errors++;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  function automatic logic [38:0] code32(logic [31:0] data);
    return {secded_check(32, {32'h0, data}) [6:0], data};
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // REPAIR SEQUENCER
  logic        cm_replay = 1'b0;
  logic [ 3:0] cm_rep_array = '0;
  logic [15:0] cm_rep_addr = '0;
  logic        rp_srf_req;
  logic [ 4:0] rp_srf_idx;
  logic        rp_vrf_req;
  logic [ 6:0] rp_vrf_idx;
  logic        rp_acc_req;
  logic [ 5:0] rp_acc_idx;
  logic        rp_dt_req;
  logic [ 3:0] rp_dt_bank;
  logic [ 9:0] rp_dt_row;
  logic        dt_rp_gnt;
  logic        rp_pt_req;
  logic [11:0] rp_pt_addr;
  logic        pt_rp_gnt;

  ldsp_repair u_repair (
      .clk         (clk),
      .rst_n       (rst_n),
      .cm_replay   (cm_replay),
      .cm_rep_array(cm_rep_array),
      .cm_rep_addr (cm_rep_addr),
      .rp_srf_req  (rp_srf_req),
      .rp_srf_idx  (rp_srf_idx),
      .rp_vrf_req  (rp_vrf_req),
      .rp_vrf_idx  (rp_vrf_idx),
      .rp_acc_req  (rp_acc_req),
      .rp_acc_idx  (rp_acc_idx),
      .rp_dt_req   (rp_dt_req),
      .rp_dt_bank  (rp_dt_bank),
      .rp_dt_row   (rp_dt_row),
      .dt_rp_gnt   (dt_rp_gnt),
      .rp_pt_req   (rp_pt_req),
      .rp_pt_addr  (rp_pt_addr),
      .pt_rp_gnt   (pt_rp_gnt)
  );

  // BANK GRANTS
  // A request is granted after a random wait of up to grant_max cycles, or never while
  // grant_block is set.
  int grant_max = 4;
  bit grant_block = 0;
  int wait_q = 0;
  int delay_q = 0;

  assign dt_rp_gnt = rp_dt_req && !grant_block && (wait_q >= delay_q);
  assign pt_rp_gnt = rp_pt_req && !grant_block && (wait_q >= delay_q);

  always @(posedge clk) begin
    if (!(rp_dt_req || rp_pt_req) || dt_rp_gnt || pt_rp_gnt) begin
      wait_q  <= 0;
      delay_q <= $urandom_range(grant_max, 0);
    end else begin
      wait_q <= wait_q + 1;
    end
  end

  // REPAIR SCOREBOARD
  // Expected TCM repairs in replay order, as {program TCM flag, word index}.
  logic [14:0] expected[$];
  int pushed = 0;
  int served = 0;
  logic last_replay = 1'b0;
  logic [3:0] last_array = '0;
  logic [15:0] last_addr = '0;
  logic last_dt_wait = 1'b0;
  logic last_pt_wait = 1'b0;
  logic [13:0] last_dt = '0;
  logic [11:0] last_pt = '0;

  function automatic logic [14:0] tcm_entry(logic [3:0] array, logic [15:0] addr);
    return (array == LDSP_ARR_PTCM) ? {1'b1, 2'b00, addr[14:3]} : {1'b0, addr[15:2]};
  endfunction

  always @(posedge clk) begin : scoreboard
    logic [14:0] entry;
    logic [14:0] seen;
    bit queued;
    if (rst_n) begin
      // one request at a time, held until granted
      check(!(rp_dt_req && rp_pt_req), "both TCM repair requests at once");
      if (last_dt_wait)
        check(rp_dt_req && {rp_dt_row, rp_dt_bank} == last_dt, "data TCM request not held");
      if (last_pt_wait) check(rp_pt_req && rp_pt_addr == last_pt, "program TCM request not held");

      // flop repairs exactly in the cycle after their replay
      check(rp_srf_req == (last_replay && last_array == LDSP_ARR_SRF), "scalar repair timing");
      check(rp_vrf_req == (last_replay && last_array == LDSP_ARR_VRF), "vector repair timing");
      check(rp_acc_req == (last_replay && last_array == LDSP_ARR_ACC), "accumulator repair timing");
      if (rp_srf_req) check(rp_srf_idx == last_addr[4:0], "scalar repair index");
      if (rp_vrf_req) check(rp_vrf_idx == last_addr[6:0], "vector repair index");
      if (rp_acc_req) check(rp_acc_idx == last_addr[5:0], "accumulator repair index");

      // a replay of a queued word adds nothing, the head included
      if (cm_replay && (cm_rep_array == LDSP_ARR_DTCM || cm_rep_array == LDSP_ARR_PTCM)) begin
        entry  = tcm_entry(cm_rep_array, cm_rep_addr);
        queued = 0;
        foreach (expected[i]) if (expected[i] == entry) queued = 1;
        if (!queued) begin
          expected.push_back(entry);
          pushed++;
        end
      end

      // grants in replay order
      if (rp_dt_req && dt_rp_gnt || rp_pt_req && pt_rp_gnt) begin
        seen = rp_pt_req ? {1'b1, 2'b00, rp_pt_addr} : {1'b0, rp_dt_row, rp_dt_bank};
        if (expected.size() == 0) begin
          fail($sformatf("repair %04h granted with none expected", seen));
        end else begin
          check(seen == expected[0], $sformatf(
                "repair %04h granted, expected %04h", seen, expected[0]));
          void'(expected.pop_front());
          served++;
        end
      end
      check(expected.size() <= 2, "more than two TCM repairs waiting");

      last_dt_wait <= rp_dt_req && !dt_rp_gnt;
      last_pt_wait <= rp_pt_req && !pt_rp_gnt;
      last_dt <= {rp_dt_row, rp_dt_bank};
      last_pt <= rp_pt_addr;
    end
    last_replay <= cm_replay;
    last_array  <= cm_rep_array;
    last_addr   <= cm_rep_addr;
  end

  task automatic replay(logic [3:0] array, logic [15:0] addr);
    cm_replay = 1'b1;
    cm_rep_array = array;
    cm_rep_addr = addr;
    step();
    cm_replay = 1'b0;
  endtask

  // Replays at least eight cycles apart, as the pipeline spaces them, over a mix of arrays
  // with repeated words.
  task automatic test_repair_queue();
    logic [3:0] arrays[5] = '{
        LDSP_ARR_DTCM,
        LDSP_ARR_PTCM,
        LDSP_ARR_SRF,
        LDSP_ARR_VRF,
        LDSP_ARR_ACC
    };
    logic [15:0] addr = '0;
    logic [3:0] array = LDSP_ARR_DTCM;
    /* verilator unroll_disable */
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(3, 0) != 0) begin
        array = arrays[$urandom_range(4, 0)];
        addr = (array == LDSP_ARR_PTCM) ? {1'b0, 12'($urandom), 3'b000} :
            (array == LDSP_ARR_DTCM) ? {14'($urandom), 2'b00} : 16'($urandom_range(127, 0));
        if (array == LDSP_ARR_SRF) addr = addr & 16'h1f;
        if (array == LDSP_ARR_ACC) addr = addr & 16'h3f;
      end
      replay(array, addr);
      step($urandom_range(14, 7));
    end
    step(20);
    check(expected.size() == 0, $sformatf("%0d TCM repairs never granted", expected.size()));
    check(served == pushed && pushed > 50, $sformatf("%0d of %0d TCM repairs served", served, pushed
          ));

    // a head held off for a long time, with one more replay behind it
    grant_block = 1;
    replay(LDSP_ARR_DTCM, 16'h1234);
    step(8);
    replay(LDSP_ARR_DTCM, 16'h1234);
    step(8);
    replay(LDSP_ARR_PTCM, 16'h0a38);
    step(20);
    check(expected.size() == 2, "waiting repairs lost");
    grant_block = 0;
    step(20);
    check(expected.size() == 0, "waiting repairs not served");
  endtask

  // VOTED REQUESTS
  // One copy of a request flop raised alone, or dropped under a replay, changes nothing.
  task automatic test_voted_requests();
    step(2);
    u_repair.u_flop_req.copy1_q = 3'b111;
    u_repair.u_entry_v.copy2_q  = 2'b11;
    #1;
    check(!rp_srf_req && !rp_vrf_req && !rp_acc_req, "one copy raised a flop repair");
    check(!rp_dt_req && !rp_pt_req, "one copy raised a TCM repair");
    step();
    check(!rp_srf_req && !rp_vrf_req && !rp_acc_req, "a flipped copy was not rewritten");
    replay(LDSP_ARR_SRF, 16'h0007);
    u_repair.u_flop_req.copy0_q = 3'b000;
    #1;
    check(rp_srf_req && rp_srf_idx == 5'd7, "one dropped copy lost the scalar repair");
    step(12);
  endtask

  // SCALAR FILE
  logic [ 29:0] srf_raddr = '0;
  logic [191:0] srf_rdata;
  logic [  5:0] srf_rce;
  logic [  5:0] srf_rue;
  logic [ 41:0] srf_rsyn;
  logic [  3:0] srf_we = '0;
  logic [ 19:0] srf_waddr = '0;
  logic [127:0] srf_wdata = '0;
  logic         ij_fire = 1'b0;
  logic [ 15:0] ij_index = '0;
  logic [ 71:0] ij_mask = '0;

  ldsp_srf u_srf (
      .clk       (clk),
      .rst_n     (rst_n),
      .srf_raddr (srf_raddr),
      .srf_rdata (srf_rdata),
      .srf_rce   (srf_rce),
      .srf_rue   (srf_rue),
      .srf_rsyn  (srf_rsyn),
      .srf_we    (srf_we),
      .srf_waddr (srf_waddr),
      .srf_wdata (srf_wdata),
      .rp_srf_req(rp_srf_req),
      .rp_srf_idx(rp_srf_idx),
      .ij_fire   (ij_fire),
      .ij_index  (ij_index),
      .ij_mask   (ij_mask[38:0])
  );

  task automatic srf_write(int index, logic [31:0] data, bit inject = 0, logic [38:0] mask = '0);
    srf_we = 4'b0001;
    srf_waddr = 20'(index);
    srf_wdata = {96'h0, data};
    ij_fire = inject;
    ij_index = 16'(index);
    ij_mask = {33'h0, mask};
    step();
    srf_we  = '0;
    ij_fire = 1'b0;
  endtask

  task automatic inject(int index, logic [71:0] mask);
    ij_fire  = 1'b1;
    ij_index = 16'(index);
    ij_mask  = mask;
    step();
    ij_fire = 1'b0;
  endtask

  task automatic test_srf_repair();
    logic [38:0] kept[32];

    // a correctable word is rewritten clean
    srf_write(7, 32'hdead_beef);
    inject(7, 72'h1 << 3);
    srf_raddr = 30'(7) << 5;
    #1 check(srf_rce[1] && !srf_rue[1], "injected flip in r7 not seen on port 1");
    replay(LDSP_ARR_SRF, 16'd7);
    step();
    check(u_srf.srf_mem_q[7] === code32(32'hdead_beef), "r7 not rewritten clean");
    check(!srf_rce[1] && srf_rdata[63:32] == 32'hdead_beef, "r7 still flagged after repair");

    // an uncorrectable word and a clean word are left alone
    srf_write(9, 32'h0123_4567);
    inject(9, 72'h3 << 30);
    srf_write(11, 32'h89ab_cdef);
    replay(LDSP_ARR_SRF, 16'd9);
    step();
    check(u_srf.srf_mem_q[9] === (code32(32'h0123_4567) ^ (39'h3 << 30)), "r9 written");
    replay(LDSP_ARR_SRF, 16'd11);
    step();
    check(u_srf.srf_mem_q[11] === code32(32'h89ab_cdef), "r11 changed");

    // an injection lands after a write of the same cycle
    srf_write(3, 32'h5555_aaaa, 1, 39'h40_0000_0001);
    check(u_srf.srf_mem_q[3] === (code32(32'h5555_aaaa) ^ 39'h40_0000_0001),
          "injection with a write");

    // an index outside the file changes nothing
    foreach (kept[i]) kept[i] = u_srf.srf_mem_q[i];
    inject(40, 72'hff);
    foreach (kept[i]) check(u_srf.srf_mem_q[i] === kept[i], $sformatf("r%0d changed", i));
  endtask

  // CONTROL WORDS
  logic [ 18:0] cr_we = '0;
  logic [607:0] cr_wdata = '0;
  logic         ij_ctrl_fire = 1'b0;
  logic [607:0] cr_rdata;
  logic         cr_ue;
  logic [  1:0] cr_err_valid;
  logic [  1:0] cr_err_ue;
  logic [ 13:0] cr_err_syn;
  logic [  4:0] cr_more_ce;
  logic [  4:0] cr_more_ue;

  ldsp_ctrl_regs #(
      .N(19)
  ) u_ctrl_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .cr_we       (cr_we),
      .cr_wdata    (cr_wdata),
      .cr_mtc_data (32'h0),
      .ij_ctrl_fire(ij_ctrl_fire),
      .ij_index    (ij_index),
      .ij_mask     (ij_mask[38:0]),
      .cr_rdata    (cr_rdata),
      .cr_ue       (cr_ue),
      .cr_err_valid(cr_err_valid),
      .cr_err_ue   (cr_err_ue),
      .cr_err_syn  (cr_err_syn),
      .cr_more_ce  (cr_more_ce),
      .cr_more_ue  (cr_more_ue)
  );

  function automatic logic [6:0] syn32(logic [38:0] mask);
    return flip_syndrome(32, {33'h0, mask}) [6:0];
  endfunction

  task automatic test_ctrl_words();
    logic [38:0] mask_a = 39'h1 << 5;
    logic [38:0] mask_b = 39'h1 << 36;
    logic [38:0] mask_c = 39'h1 << 17;

    // two words in one cycle are both reported and fixed
    u_ctrl_regs.cm_creg_mem_q[4]  = u_ctrl_regs.cm_creg_mem_q[4] ^ mask_a;
    u_ctrl_regs.cm_creg_mem_q[11] = u_ctrl_regs.cm_creg_mem_q[11] ^ mask_b;
    #1;
    check(cr_err_valid == 2'b11 && cr_err_ue == 2'b00, "two control words not both reported");
    check(cr_err_syn == {syn32(mask_b), syn32(mask_a)}, "control word syndromes");
    step();
    check(cr_err_valid == 2'b00, "control words not fixed");

    // a third is counted and fixed in the same cycle
    u_ctrl_regs.cm_creg_mem_q[2]  = u_ctrl_regs.cm_creg_mem_q[2] ^ mask_a;
    u_ctrl_regs.cm_creg_mem_q[9]  = u_ctrl_regs.cm_creg_mem_q[9] ^ mask_b;
    u_ctrl_regs.cm_creg_mem_q[18] = u_ctrl_regs.cm_creg_mem_q[18] ^ mask_c;
    #1;
    check(cr_err_valid == 2'b11, "three control words: first two not reported");
    check(cr_more_ce == 5'd1 && cr_more_ue == 5'd0, "three control words: third not counted");
    check(cr_rdata[18*32+:32] == 32'h0, "third word not read corrected");
    step();
    check(cr_err_valid == 2'b00 && cr_more_ce == 5'd0, "three control words not all fixed");

    // an uncorrectable word takes the first slot, and the correctable ones behind it count
    u_ctrl_regs.cm_creg_mem_q[12] = u_ctrl_regs.cm_creg_mem_q[12] ^ mask_a ^ mask_c;
    u_ctrl_regs.cm_creg_mem_q[3]  = u_ctrl_regs.cm_creg_mem_q[3] ^ mask_b;
    u_ctrl_regs.cm_creg_mem_q[7]  = u_ctrl_regs.cm_creg_mem_q[7] ^ mask_b;
    u_ctrl_regs.cm_creg_mem_q[16] = u_ctrl_regs.cm_creg_mem_q[16] ^ mask_c;
    #1;
    check(cr_err_valid == 2'b11 && cr_err_ue == 2'b01 && cr_ue, "uncorrectable word not first");
    check(cr_more_ce == 5'd2 && cr_more_ue == 5'd0, "words past the slots not counted");
    step();
    check(cr_err_valid == 2'b01 && cr_more_ce == 5'd0,
          "correctable words not fixed beside one uncorrectable");
    u_ctrl_regs.cm_creg_mem_q[12] = u_ctrl_regs.cm_creg_mem_q[12] ^ mask_a ^ mask_c;
    #1;
    check(cr_err_valid == 2'b00 && !cr_ue, "uncorrectable word not restored");

    // the injection port, also behind a write of the same cycle
    ij_ctrl_fire = 1'b1;
    ij_index = 16'd18;
    ij_mask = {33'h0, mask_c};
    step();
    ij_fire = 1'b0;
    ij_ctrl_fire = 1'b0;
    check(cr_err_valid == 2'b01 && cr_err_syn[6:0] == syn32(mask_c), "injected word 18");
    step();
    cr_we[5] = 1'b1;
    cr_wdata[5*32+:32] = 32'h0bad_f00d;
    ij_ctrl_fire = 1'b1;
    ij_index = 16'd5;
    ij_mask = {33'h0, mask_a};
    step();
    cr_we = '0;
    ij_ctrl_fire = 1'b0;
    check(u_ctrl_regs.cm_creg_mem_q[5] === (code32(32'h0bad_f00d) ^ mask_a),
          "injection with a control word write");
    step();
  endtask

  // ERROR CONTROL
  logic         ev_commit = 1'b0;
  logic [  1:0] rev_valid = '0;
  logic [  1:0] rev_ue = '0;
  logic [ 15:0] rev_syn = '0;
  logic [  4:0] rev_more = '0;
  logic [  3:0] rmw_ev = '0;
  logic [  3:0] rmw_ue = '0;
  logic [ 63:0] rmw_addr = '0;
  logic [ 27:0] rmw_syn = '0;
  logic         sb_ev = 1'b0;
  logic [  1:0] scr_valid = '0;
  logic [  1:0] scr_ue = '0;
  logic [ 31:0] scr_addr = '0;
  logic [ 15:0] scr_syn = '0;
  logic         replay_ev = 1'b0;
  logic [  2:0] elog_clr = '0;
  logic [ 15:0] cnt_clr = '0;
  logic [ 31:0] elog_info;
  logic [ 31:0] elog_addr;
  logic [319:0] errcnt;
  logic [ 31:0] replays;
  logic         err_irq;
  // Only the log, the counters and the interrupt are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 31:0] unused_word      [9];
  /* verilator lint_on UNUSEDSIGNAL */

  ldsp_errctl u_errctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cm_ev_valid   (ev_commit),
      .cm_ev_ue      (1'b0),
      .cm_ev_array   (LDSP_ARR_SRF),
      .cm_ev_source  (LDSP_SRC_OPERAND),
      .cm_ev_slot    (2'd0),
      .cm_ev_addr    (32'd5),
      .cm_ev_syn     (8'h13),
      .cm_ev_pc      (15'h0100),
      .cm_ev_trap    (1'b0),
      .cm_rev_valid  (rev_valid),
      .cm_rev_ue     (rev_ue),
      .cm_rev_syn    (rev_syn),
      .cm_rev_more   (rev_more),
      .cm_fatal_ev   (1'b0),
      .cm_replay     (replay_ev),
      .axi_err_valid (1'b0),
      .axi_err_ue    (1'b0),
      .axi_err_array (4'd0),
      .axi_err_addr  (32'd0),
      .axi_err_syn   (8'd0),
      .axi_err2_valid(1'b0),
      .axi_err2_ue   (1'b0),
      .axi_err2_addr (32'd0),
      .axi_err2_syn  (7'd0),
      .dt_rmw_ev     (rmw_ev),
      .dt_rmw_ue     (rmw_ue),
      .dt_rmw_addr   (rmw_addr),
      .dt_rmw_syn    (rmw_syn),
      .pt_poison_ev  (1'b0),
      .pt_poison_addr(15'd0),
      .pt_poison_syn (8'd0),
      .ls_sb_err_ev  (sb_ev),
      .ls_sb_err_ue  (1'b0),
      .ls_sb_err_syn (7'h0b),
      .ls_sb_err_idx (3'd6),
      .scr_ev_valid  (scr_valid),
      .scr_ev_ue     (scr_ue),
      .scr_ev_addr   (scr_addr),
      .scr_ev_syn    (scr_syn),
      .cm_halted     (1'b1),
      .cm_commit_c   (1'b0),
      .vm_busy_e1    (1'b0),
      .iss_stall_r   (1'b0),
      .ls_hold_e1    (1'b0),
      .apb_elog_clr  (elog_clr),
      .apb_cnt_clr   (cnt_clr),
      .ec_elog_info  (elog_info),
      .ec_elog_addr  (elog_addr),
      .ec_elog_pc    (unused_word[0]),
      .ec_trec_info  (unused_word[1]),
      .ec_trec_addr  (unused_word[2]),
      .ec_trec_pc    (unused_word[3]),
      .ec_errcnt     (errcnt),
      .ec_cycles     (unused_word[4]),
      .ec_bundles    (unused_word[5]),
      .ec_macbusy    (unused_word[6]),
      .ec_stalls     (unused_word[7]),
      .ec_replays    (replays),
      .ec_err_irq    (err_irq)
  );

  function automatic logic [31:0] count(logic [3:0] array);
    return errcnt[32*array+:32];
  endfunction

  task automatic clear_all();
    elog_clr = 3'b111;
    cnt_clr  = 16'hffff;
    step();
    elog_clr = '0;
    cnt_clr  = '0;
  endtask

  // Two control words in one cycle and three more counted in the next, with a
  // counter clear in either cycle and a DTCM event beside the late count.
  task automatic ctrl_late(bit clear_slots, bit clear_late, int slots_count, int expected);
    int seen;
    clear_all();
    rev_valid = 2'b11;
    cnt_clr[LDSP_ARR_CTRL] = clear_slots;
    step();
    rev_valid = '0;
    cnt_clr = '0;
    seen = count(LDSP_ARR_CTRL);
    check(seen == slots_count, $sformatf("control word slots: ERRCNT CTRL %0d", seen));
    rev_more = 5'd3;
    rmw_ev = 4'b0001;
    cnt_clr[LDSP_ARR_CTRL] = clear_late;
    step();
    rev_more = '0;
    rmw_ev = '0;
    cnt_clr = '0;
    seen = count(LDSP_ARR_CTRL);
    check(seen == expected, $sformatf(
          "late control words, clears %b%b: ERRCNT CTRL %0d, expected %0d",
          clear_slots,
          clear_late,
          seen,
          expected
          ));
  endtask

  // One cycle of control word slots, late count and ELOG clear, then VALID and OVERFLOW.
  task automatic ctrl_late_log(logic [1:0] valid, logic [4:0] more, bit clear,
                               logic [1:0] expected);
    rev_valid = valid;
    rev_more = more;
    elog_clr[0] = clear;
    step();
    rev_valid = '0;
    rev_more  = '0;
    elog_clr  = '0;
    check(elog_info[1:0] == expected, $sformatf(
          "slots %b, late count %0d, clear %b: ELOG OVERFLOW and VALID %b, expected %b",
          valid,
          more,
          clear,
          elog_info[1:0],
          expected
          ));
  endtask

  task automatic test_errctl();
    // two control words in one cycle
    clear_all();
    rev_valid = 2'b11;
    rev_syn   = {8'h34, 8'h23};
    step();
    rev_valid = '0;
    check(count(LDSP_ARR_CTRL) == 2, $sformatf("ERRCNT CTRL %0d, expected 2", count(LDSP_ARR_CTRL)
          ));
    check(elog_info[1:0] == 2'b11 && elog_info[23:16] == 8'h23, "two control words: ELOG");

    // a clear applies before an event of the same cycle
    cnt_clr[LDSP_ARR_CTRL] = 1'b1;
    rev_valid = 2'b10;
    step();
    cnt_clr   = '0;
    rev_valid = '0;
    check(count(LDSP_ARR_CTRL) == 1, "ERRCNT clear and event in one cycle");

    // scrubber findings in both slots, the uncorrectable one logged and ERRIRQ set
    clear_all();
    scr_valid = 2'b11;
    scr_ue = 2'b10;
    scr_addr = {16'h7ff8, 16'h1234};
    scr_syn = {8'h5b, 8'h07};
    step();
    scr_valid = '0;
    scr_ue = '0;
    check(count(LDSP_ARR_DTCM) == 1 && count(LDSP_ARR_PTCM) == 1, "scrubber ERRCNT");
    check(err_irq, "scrubber uncorrectable word did not set ERRIRQ");
    check(elog_info == {8'h0, 8'h5b, 4'h0, 1'b0, LDSP_SRC_SCRUB, LDSP_ARR_PTCM, 4'b0111}, $sformatf(
          "scrubber ELOG_INFO %08h", elog_info));
    check(elog_addr == 32'h7ff8, "scrubber ELOG_ADDR");

    // a correctable finding leaves ERRIRQ clear
    clear_all();
    scr_valid = 2'b01;
    step();
    scr_valid = '0;
    check(!err_irq && count(LDSP_ARR_DTCM) == 1, "correctable scrubber finding");

    // two drain poison slots
    clear_all();
    rmw_ev   = 4'b0011;
    rmw_ue   = 4'b0011;
    rmw_addr = {32'h0, 16'h0040, 16'h0044};
    rmw_syn  = {14'h0, 7'h15, 7'h2a};
    step();
    rmw_ev = '0;
    check(count(LDSP_ARR_DTCM) == 2 && err_irq, "two poison slots");
    check(elog_addr == 32'h0044, "poison slot 0 not logged first");

    // four correctable read-modify-write words in one cycle, the DMA ones ranked first
    clear_all();
    rmw_ev   = 4'b1111;
    rmw_ue   = 4'b0000;
    rmw_addr = {16'h0104, 16'h0100, 16'h0040, 16'h0044};
    rmw_syn  = {7'h0b, 7'h0d, 7'h15, 7'h2a};
    step();
    rmw_ev = '0;
    check(count(LDSP_ARR_DTCM) == 4 && !err_irq, "four correctable read-modify-write words");
    check(
        elog_addr == 32'h0100 && elog_info[10:4] == {LDSP_SRC_DMA, LDSP_ARR_DTCM} &&
          elog_info[23:16] == 8'h0d && elog_info[2:1] == 2'b01,
        $sformatf("correctable DMA merge word not logged first: %08h %08h", elog_info, elog_addr));

    // an uncorrectable drain word outranks a correctable DMA word
    clear_all();
    rmw_ev = 4'b0110;
    rmw_ue = 4'b0010;
    step();
    rmw_ev = '0;
    rmw_ue = '0;
    check(count(LDSP_ARR_DTCM) == 2 && err_irq, "drain poison beside a DMA correction");
    check(
        elog_addr == 32'h0040 && elog_info[10:4] == {LDSP_SRC_DRAIN, LDSP_ARR_DTCM} &&
          elog_info[2] == 1'b1,
        "uncorrectable drain word not logged");

    // control words past the two slots arrive a cycle after the slots and count
    // with every other event of that cycle
    ctrl_late(1'b0, 1'b0, 2, 5);
    check(count(LDSP_ARR_DTCM) == 1, "DTCM event beside the late control words");

    // a clear in the cycle of the slots comes before every word, one in the
    // cycle of the late count after every word
    ctrl_late(1'b1, 1'b0, 2, 5);
    ctrl_late(1'b0, 1'b1, 2, 0);

    // the late count sets OVERFLOW only when the cycle before wrote the log, and
    // an ELOG clear in its cycle comes after it
    clear_all();
    ctrl_late_log(2'b01, 5'd0, 1'b0, 2'b01);
    ctrl_late_log(2'b00, 5'd1, 1'b1, 2'b00);
    ctrl_late_log(2'b01, 5'd0, 1'b0, 2'b01);
    ctrl_late_log(2'b00, 5'd1, 1'b0, 2'b11);
    clear_all();
    ctrl_late_log(2'b01, 5'd0, 1'b0, 2'b01);
    ctrl_late_log(2'b00, 5'd0, 1'b0, 2'b01);
    ctrl_late_log(2'b00, 5'd2, 1'b0, 2'b01);
    check(count(LDSP_ARR_CTRL) == 3, "late control words without a log write before them");

    // the late count saturates ERRCNT
    u_errctl.g_errcnt[LDSP_ARR_CTRL].count_q = 32'hffff_fffe;
    rev_more = 5'd3;
    step();
    rev_more = '0;
    check(count(LDSP_ARR_CTRL) == 32'hffff_ffff, "late count did not saturate ERRCNT");

    // the store buffer ranks before the scrubber
    clear_all();
    sb_ev = 1'b1;
    scr_valid = 2'b01;
    step();
    sb_ev = 1'b0;
    scr_valid = '0;
    check(elog_info[7:4] == LDSP_ARR_STBUF && elog_info[1], "store buffer did not rank first");

    // replays, and a clear in the cycle of a replay
    clear_all();
    repeat (3) begin
      replay_ev = 1'b1;
      step();
      replay_ev = 1'b0;
      step();
    end
    check(replays == 3, $sformatf("REPLAYS %0d, expected 3", replays));
    cnt_clr[14] = 1'b1;
    replay_ev   = 1'b1;
    step();
    cnt_clr   = '0;
    replay_ev = 1'b0;
    check(replays == 1, "REPLAYS clear and replay in one cycle");

    // a replay event is logged without a trap record
    clear_all();
    ev_commit = 1'b1;
    step();
    ev_commit = 1'b0;
    check(count(LDSP_ARR_SRF) == 1 && unused_word[1][0] == 1'b0, "replay event logged as a trap");
  endtask

  // SEQUENCE
  initial begin
    build_columns();
    step(3);
    rst_n = 1'b1;
    step(2);
    test_srf_repair();
    test_ctrl_words();
    test_errctl();
    test_repair_queue();
    test_voted_requests();
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
