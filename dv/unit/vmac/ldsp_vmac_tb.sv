// Self-checking testbench for the vector MAC and the accumulator file.
`timescale 1ns / 1ps

module ldsp_vmac_tb;

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT SIGNALS
  logic             dec_vm_v_r;
  logic [     31:0] dec_vm_syl_r;
  logic             iss_issue_r;
  logic             ls_hold_e1;
  logic             cm_squash;
  logic             cm_commit_c;
  logic [5*256-1:0] iss_vop_e1;
  logic             iss_v_e3;
  logic             iss_v_c;
  logic [      2:0] iss_tag_e3;
  logic [      2:0] iss_tag_c;
  logic [      1:0] vm_acc_raddr_e2;
  logic [16*40-1:0] acc_rdata;
  logic [     15:0] acc_rce;
  logic [     15:0] acc_rue;
  logic [ 16*7-1:0] acc_rsyn;
  logic             vm_vrd_we_c;
  logic [      3:0] vm_vrd_idx_c;
  logic [    255:0] vm_vrd_data_c;
  logic             vm_acc_we_c;
  logic [      1:0] vm_acc_idx_c;
  logic [16*40-1:0] vm_acc_data_c;
  logic             vm_aerr_ce_c;
  logic             vm_aerr_ue_c;
  logic [      3:0] vm_aerr_lane_c;
  logic [      6:0] vm_aerr_syn_c;
  logic             vm_busy_e1;
  logic             vm_par_err_c;

  ldsp_vmac u_vmac (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_vm_v_r     (dec_vm_v_r),
      .dec_vm_syl_r   (dec_vm_syl_r),
      .iss_issue_r    (iss_issue_r),
      .ls_hold_e1     (ls_hold_e1),
      .cm_squash      (cm_squash),
      .cm_commit_c    (cm_commit_c),
      .iss_vop_e1     (iss_vop_e1),
      .iss_v_e3       (iss_v_e3),
      .iss_v_c        (iss_v_c),
      .iss_tag_e3     (iss_tag_e3),
      .iss_tag_c      (iss_tag_c),
      .vm_acc_raddr_e2(vm_acc_raddr_e2),
      .acc_rdata      (acc_rdata),
      .acc_rce        (acc_rce),
      .acc_rue        (acc_rue),
      .acc_rsyn       (acc_rsyn),
      .vm_vrd_we_c    (vm_vrd_we_c),
      .vm_vrd_idx_c   (vm_vrd_idx_c),
      .vm_vrd_data_c  (vm_vrd_data_c),
      .vm_acc_we_c    (vm_acc_we_c),
      .vm_acc_idx_c   (vm_acc_idx_c),
      .vm_acc_data_c  (vm_acc_data_c),
      .vm_aerr_ce_c   (vm_aerr_ce_c),
      .vm_aerr_ue_c   (vm_aerr_ue_c),
      .vm_aerr_lane_c (vm_aerr_lane_c),
      .vm_aerr_syn_c  (vm_aerr_syn_c),
      .vm_busy_e1     (vm_busy_e1),
      .vm_par_err_c   (vm_par_err_c),
      .ij_par_fire    (1'b0),
      .ij_index       (6'd0)
  );

  ldsp_acc u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .acc_raddr (vm_acc_raddr_e2),
      .acc_rdata (acc_rdata),
      .acc_rce   (acc_rce),
      .acc_rue   (acc_rue),
      .acc_rsyn  (acc_rsyn),
      .acc_we    (vm_acc_we_c),
      .acc_waddr (vm_acc_idx_c),
      .acc_wdata (vm_acc_data_c),
      .rp_acc_req(1'b0),
      .rp_acc_idx(6'd0),
      .ij_fire   (1'b0),
      .ij_index  (16'd0),
      .ij_mask   (47'd0)
  );

  // REFERENCE MODEL
  // Written from the instruction set text: exact products in 64-bit integers,
  // saturation to the 40-bit range, and read-out by floor division with an
  // explicit remainder test.
  localparam longint ACC_MAX = (64'sd1 <<< 39) - 1;
  localparam longint ACC_MIN = -(64'sd1 <<< 39);

  longint model_acc[4][16];

  function automatic longint sat40(longint value);
    if (value > ACC_MAX) return ACC_MAX;
    if (value < ACC_MIN) return ACC_MIN;
    return value;
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic longint round_even(longint value, int shift);
    longint divisor;
    longint quotient;
    longint remainder;
    if (shift == 0) return value;
    divisor   = 64'sd1 <<< shift;
    quotient  = value >>> shift;
    remainder = value - quotient * divisor;
    if (2 * remainder > divisor) return quotient + 1;
    if (2 * remainder == divisor) return quotient + ((quotient % 2 != 0) ? 1 : 0);
    return quotient;
  endfunction

  function automatic longint lane16(logic [255:0] vector, int index);
    return longint'($signed(vector[index*16+:16]));
  endfunction

  typedef struct {
    bit     acc_we;
    int     acc_idx;
    longint acc[16];
    bit     vrd_we;
    int     vrd_idx;
    longint vrd[16];
  } expect_t;

  function automatic expect_t execute(logic [31:0] syl, logic [255:0] va, logic [255:0] vb);
    expect_t result;
    int opcode;
    int acc;
    int lane;
    int shift;
    bit broadcast;
    bit conj;
    longint b[16];
    longint ar, ai, br, bi, real_part, imag_part, product;
    opcode         = int'(syl[28:23]);
    acc            = int'(syl[22:21]);
    broadcast      = syl[12];
    lane           = int'(syl[11:8]);
    conj           = syl[7];
    shift          = int'(syl[5:0]);
    result.acc_we  = 0;
    result.vrd_we  = 0;
    result.acc_idx = acc;
    result.vrd_idx = int'(syl[16:13]);
    for (int i = 0; i < 16; i++) result.acc[i] = model_acc[acc][i];
    for (int i = 0; i < 16; i++) begin
      b[i] = broadcast ? lane16(vb, lane) : lane16(vb, i);
    end
    case (opcode)
      6'h01, 6'h02, 6'h03: begin
        for (int i = 0; i < 16; i++) begin
          product = lane16(va, i) * b[i];
          if (opcode == 6'h01) result.acc[i] = product;
          if (opcode == 6'h02) result.acc[i] = sat40(model_acc[acc][i] + product);
          if (opcode == 6'h03) result.acc[i] = sat40(model_acc[acc][i] - product);
        end
        result.acc_we = 1;
      end
      6'h04, 6'h05, 6'h06, 6'h07, 6'h08, 6'h09: begin
        for (int k = 0; k < 8; k++) begin
          ar = lane16(va, 2 * k);
          ai = lane16(va, 2 * k + 1);
          if (broadcast) begin
            br = lane16(vb, 2 * (lane % 8));
            bi = lane16(vb, 2 * (lane % 8) + 1);
          end else begin
            br = lane16(vb, 2 * k);
            bi = lane16(vb, 2 * k + 1);
          end
          if (conj) bi = -bi;
          real_part = ar * br - ai * bi;
          imag_part = ar * bi + ai * br;
          case (opcode)
            6'h04:   result.acc[2*k] = real_part;
            6'h05:   result.acc[2*k] = sat40(model_acc[acc][2*k] + real_part);
            6'h06:   result.acc[2*k] = sat40(model_acc[acc][2*k] - real_part);
            6'h07:   result.acc[2*k+1] = imag_part;
            6'h08:   result.acc[2*k+1] = sat40(model_acc[acc][2*k+1] + imag_part);
            default: result.acc[2*k+1] = sat40(model_acc[acc][2*k+1] - imag_part);
          endcase
        end
        result.acc_we = 1;
      end
      6'h0a: begin
        for (int i = 0; i < 16; i++) begin
          result.vrd[i] = sat16(round_even(model_acc[acc][i], shift));
        end
        result.vrd_we = 1;
      end
      6'h0b: begin
        for (int i = 0; i < 16; i++) result.acc[i] = 0;
        result.acc_we = 1;
      end
      default: ;
    endcase
    if (result.acc_we) begin
      for (int i = 0; i < 16; i++) model_acc[acc][i] = result.acc[i];
    end
    return result;
  endfunction

  // SECDED CHECK BITS
  // Hsiao columns for K=40: weight-3 values in increasing order, then weight-5.
  function automatic logic [6:0] column40(int bit_index);
    int count;
    count = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 128; value++) begin
        if ($countones(value) == weight) begin
          if (count == bit_index) return 7'(value);
          count++;
        end
      end
    end
    return 7'd0;
  endfunction

  function automatic logic [6:0] check40(logic [39:0] data);
    logic [6:0] check;
    check = '0;
    for (int j = 0; j < 40; j++) begin
      if (data[j]) check ^= column40(j);
    end
    return check;
  endfunction

  // Writes the file, the model and the bound checker copy together.
  task automatic load_acc(int acc, longint values[16]);
    logic [16*40-1:0] flat;
    for (int i = 0; i < 16; i++) begin
      u_acc.acc_mem_q[acc*16+i] = {check40(values[i][39:0]), values[i][39:0]};
      model_acc[acc][i] = values[i];
      flat[i*40+:40] = values[i][39:0];
    end
    u_vmac.u_vmac_sva.shadow_q[acc] = flat;
  endtask

  // PIPELINE MODEL
  typedef struct packed {
    logic         bundle;  // a bundle occupies the stage
    logic         vm;      // the bundle carries a MAC-slot syllable
    logic [2:0]   tag;
    logic [31:0]  id;
    logic [31:0]  syl;
    logic [255:0] va;
    logic [255:0] vb;
  } stage_t;

  stage_t       st_r;
  stage_t       st_e1;
  stage_t       st_e2;
  stage_t       st_e3;
  stage_t       st_c;
  stage_t       program_q      [$];
  bit           hold_script    [$];

  int           hold_percent;
  int           squash_percent;
  int           next_id;
  logic   [2:0] next_tag;
  int           errors;
  int           commits;
  int           readouts;
  int           squashes;
  int           error_reports;
  int           parity_reports;
  int           cycles;

  int           expect_err_id;
  bit           expect_ue;
  int           expect_lane;
  logic   [6:0] expect_syn;
  int           expect_par_id;

  function automatic stage_t empty_stage();
    stage_t stage;
    stage = '0;
    return stage;
  endfunction

  function automatic logic [31:0] syllable(int opcode, int acc, int va_idx, int vb_idx, bit bc,
                                           int lane, bit conj, int shift);
    logic [31:0] syl;
    syl = '0;
    syl[31] = 1'b1;
    syl[30:29] = LDSP_SLOT_VM;
    syl[28:23] = 6'(opcode);
    syl[22:21] = 2'(acc);
    syl[20:17] = 4'(va_idx);
    syl[16:13] = 4'(vb_idx);
    syl[12] = bc;
    syl[11:8] = 4'(lane);
    syl[7] = conj;
    syl[5:0] = 6'(shift);
    return syl;
  endfunction

  function automatic logic [15:0] random_lane();
    case ($urandom_range(
        0, 9
    ))
      0: return 16'h8000;
      1: return 16'h7fff;
      2: return 16'h0000;
      3: return 16'hffff;
      4: return 16'h0001;
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic logic [255:0] random_vector();
    logic [255:0] vector;
    for (int i = 0; i < 16; i++) vector[i*16+:16] = random_lane();
    return vector;
  endfunction

  task automatic push_op(logic [31:0] syl, logic [255:0] va, logic [255:0] vb);
    stage_t stage;
    stage.bundle = 1'b1;
    stage.vm = 1'b1;
    stage.tag = '0;
    stage.id = 32'(next_id);
    stage.syl = syl;
    stage.va = va;
    stage.vb = vb;
    next_id++;
    program_q.push_back(stage);
  endtask

  // A bundle without a MAC-slot syllable.
  task automatic push_other();
    stage_t stage;
    stage = empty_stage();
    stage.bundle = 1'b1;
    stage.id = 32'(next_id);
    next_id++;
    program_q.push_back(stage);
  endtask

  // A cycle in which R issues nothing.
  task automatic push_idle();
    program_q.push_back(empty_stage());
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, message);
  endtask

  // C STAGE CHECK
  task automatic check_commit(stage_t stage);
    expect_t expected;
    logic signed [39:0] seen_acc;
    logic signed [15:0] seen_lane;
    expected = execute(stage.syl, stage.va, stage.vb);
    commits++;
    if (vm_acc_we_c !== expected.acc_we) begin
      fail($sformatf("op %0d acc write %0b expected %0b", stage.id, vm_acc_we_c, expected.acc_we));
    end else if (expected.acc_we) begin
      if (vm_acc_idx_c !== 2'(expected.acc_idx)) begin
        fail($sformatf("op %0d acc index %0d expected %0d", stage.id, vm_acc_idx_c, expected.acc_idx
             ));
      end
      for (int i = 0; i < 16; i++) begin
        seen_acc = vm_acc_data_c[i*40+:40];
        if (seen_acc !== expected.acc[i][39:0]) begin
          fail($sformatf(
               "op %0d opcode %0h lane %0d acc %0d expected %0d",
               stage.id,
               stage.syl[28:23],
               i,
               seen_acc,
               expected.acc[i]
               ));
        end
      end
    end
    if (vm_vrd_we_c !== expected.vrd_we) begin
      fail($sformatf(
           "op %0d read-out write %0b expected %0b", stage.id, vm_vrd_we_c, expected.vrd_we));
    end else if (expected.vrd_we) begin
      readouts++;
      if (vm_vrd_idx_c !== 4'(expected.vrd_idx)) begin
        fail($sformatf(
             "op %0d read-out index %0d expected %0d", stage.id, vm_vrd_idx_c, expected.vrd_idx));
      end
      for (int i = 0; i < 16; i++) begin
        seen_lane = vm_vrd_data_c[i*16+:16];
        if (seen_lane !== expected.vrd[i][15:0]) begin
          fail($sformatf(
               "op %0d read-out lane %0d shift %0d acc %0d: %0d expected %0d",
               stage.id,
               i,
               stage.syl[5:0],
               model_acc[stage.syl[22:21]][i],
               seen_lane,
               expected.vrd[i]
               ));
        end
      end
    end
  endtask

  // ONE CYCLE
  task automatic step();
    bit hold;
    bit issue;
    bit squash;
    bit reported;

    @(negedge clk);
    cycles++;

    // Commit decision
    squash   = 1'b0;
    reported = vm_aerr_ce_c || vm_aerr_ue_c;
    if (st_c.bundle && st_c.vm && (int'(st_c.id) == expect_err_id)) begin
      if (!reported || (vm_aerr_ue_c !== expect_ue) || (vm_aerr_lane_c !== 4'(expect_lane)) ||
          (vm_aerr_syn_c !== expect_syn)) begin
        fail($sformatf(
             "op %0d read error ce %0b ue %0b lane %0d syn %h, expected ue %0b lane %0d syn %h",
             st_c.id,
             vm_aerr_ce_c,
             vm_aerr_ue_c,
             vm_aerr_lane_c,
             vm_aerr_syn_c,
             expect_ue,
             expect_lane,
             expect_syn
             ));
      end
      error_reports++;
      expect_err_id = -1;
      squash = 1'b1;
    end else if (reported) begin
      fail($sformatf("unexpected read error lane %0d syn %h", vm_aerr_lane_c, vm_aerr_syn_c));
      squash = 1'b1;
    end
    if (st_c.bundle && (int'(st_c.id) == expect_par_id)) begin
      if (vm_par_err_c !== 1'b1) fail($sformatf("op %0d parity error not reported", st_c.id));
      parity_reports++;
      expect_par_id = -1;
      squash = 1'b1;
    end else if (vm_par_err_c) begin
      fail("unexpected parity error");
      squash = 1'b1;
    end
    if (st_c.bundle && !squash && ($urandom_range(0, 99) < squash_percent)) squash = 1'b1;

    // Hold and issue
    if (hold_script.size() > 0) hold = hold_script.pop_front();
    else hold = ($urandom_range(0, 99) < hold_percent);
    issue               = st_r.bundle && !hold && !squash;

    // Drive
    cm_squash           = squash;
    cm_commit_c         = st_c.bundle && !squash;
    ls_hold_e1          = hold;
    dec_vm_v_r          = st_r.bundle && st_r.vm;
    dec_vm_syl_r        = st_r.syl;
    iss_issue_r         = issue;
    iss_vop_e1          = '0;
    iss_vop_e1[255:0]   = st_e1.va;
    iss_vop_e1[511:256] = st_e1.vb;
    iss_v_e3            = st_e3.bundle;
    iss_tag_e3          = st_e3.tag;
    iss_v_c             = st_c.bundle;
    iss_tag_c           = st_c.tag;
    #1;

    // Results at C
    if (st_c.bundle && st_c.vm && !squash) begin
      check_commit(st_c);
    end else begin
      if (vm_acc_we_c) fail("accumulator written without a committing MAC operation");
      if (st_c.bundle && !st_c.vm && vm_vrd_we_c) fail("read-out from a bundle without one");
      if (squash && st_c.bundle) squashes++;
    end
    if (vm_busy_e1 !== (st_e1.bundle && st_e1.vm && (st_e1.syl[28:23] != 6'h00) && !hold && !squash)) begin
      fail("busy flag wrong");
    end

    // Advance
    if (squash) begin
      st_e1 = empty_stage();
      st_e2 = empty_stage();
      st_e3 = empty_stage();
      st_c  = empty_stage();
      st_r  = empty_stage();
    end else begin
      st_c  = st_e3;
      st_e3 = st_e2;
      if (hold) begin
        st_e2 = empty_stage();
      end else begin
        st_e2 = st_e1;
        st_e1 = issue ? st_r : empty_stage();
        if (issue || !st_r.bundle) st_r = empty_stage();
      end
    end
    if (!st_r.bundle && program_q.size() > 0) begin
      st_r = program_q.pop_front();
      if (st_r.bundle) begin
        st_r.tag = next_tag;
        next_tag++;
      end
    end
  endtask

  function automatic bit pipe_empty();
    return !st_r.bundle && !st_e1.bundle && !st_e2.bundle && !st_e3.bundle && !st_c.bundle &&
        (program_q.size() == 0);
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while (!pipe_empty() || hold_script.size() > 0) begin
      step();
      guard++;
      if (guard > 100000) begin
        fail("pipeline does not drain");
        return;
      end
    end
    repeat (4) step();
  endtask

  // TESTS
  `include "ldsp_vmac_tests.svh"

  // WATCHDOG
  // A pipe that never drains would leave the run waiting forever, so it fails
  // after a million cycles, about ten times a passing run.
  initial begin
    repeat (1000000) @(posedge clk);
    $display("FAIL watchdog after 1000000 cycles");
    $fatal(1, "vmac unit test hung");
  end

  initial begin
    rst_n          = 1'b0;
    dec_vm_v_r     = 1'b0;
    dec_vm_syl_r   = '0;
    iss_issue_r    = 1'b0;
    ls_hold_e1     = 1'b0;
    cm_squash      = 1'b0;
    cm_commit_c    = 1'b0;
    iss_vop_e1     = '0;
    iss_v_e3       = 1'b0;
    iss_v_c        = 1'b0;
    iss_tag_e3     = '0;
    iss_tag_c      = '0;
    st_r           = empty_stage();
    st_e1          = empty_stage();
    st_e2          = empty_stage();
    st_e3          = empty_stage();
    st_c           = empty_stage();
    hold_percent   = 0;
    squash_percent = 0;
    next_id        = 0;
    next_tag       = '0;
    errors         = 0;
    commits        = 0;
    readouts       = 0;
    squashes       = 0;
    error_reports  = 0;
    parity_reports = 0;
    cycles         = 0;
    expect_err_id  = -1;
    expect_par_id  = -1;
    for (int a = 0; a < 4; a++) for (int i = 0; i < 16; i++) model_acc[a][i] = 0;
    void'($urandom(32'h4c445350));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_tests();

    $display("commits %0d read-outs %0d squashes %0d read errors %0d parity errors %0d cycles %0d",
             commits, readouts, squashes, error_reports, parity_reports, cycles);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1, "vmac unit test failed");
    end
  end

endmodule
