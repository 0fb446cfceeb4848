// Self-checking testbench for the vector ALU and the vector register file.
`timescale 1ns / 1ps

module ldsp_vector_tb;

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // VECTOR ALU
  logic             dec_va_v_r;
  logic [     31:0] dec_va_syl_r;
  logic             iss_issue_r;
  logic             ls_hold_e1;
  logic             cm_squash;
  logic [5*256-1:0] iss_vop_e1;
  logic [ 6*32-1:0] iss_sop_e1;
  logic             va_vres_we_e3;
  logic [      3:0] va_vres_idx_e3;
  logic [    255:0] va_vres_data_e3;
  logic             va_vres_we_c;
  logic [      3:0] va_vres_idx_c;
  logic [    255:0] va_vres_data_c;
  logic             va_sres_we_e3;
  logic [      4:0] va_sres_idx_e3;
  logic [     31:0] va_sres_data_e3;
  logic             va_sres_we_c;
  logic [      4:0] va_sres_idx_c;
  logic [     31:0] va_sres_data_c;
  logic             va_par_err_c;

  ldsp_valu u_valu (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_va_v_r     (dec_va_v_r),
      .dec_va_syl_r   (dec_va_syl_r),
      .iss_issue_r    (iss_issue_r),
      .ls_hold_e1     (ls_hold_e1),
      .cm_squash      (cm_squash),
      .iss_vop_e1     (iss_vop_e1),
      .iss_sop_e1     (iss_sop_e1),
      .va_vres_we_e3  (va_vres_we_e3),
      .va_vres_idx_e3 (va_vres_idx_e3),
      .va_vres_data_e3(va_vres_data_e3),
      .va_vres_we_c   (va_vres_we_c),
      .va_vres_idx_c  (va_vres_idx_c),
      .va_vres_data_c (va_vres_data_c),
      .va_sres_we_e3  (va_sres_we_e3),
      .va_sres_idx_e3 (va_sres_idx_e3),
      .va_sres_data_e3(va_sres_data_e3),
      .va_sres_we_c   (va_sres_we_c),
      .va_sres_idx_c  (va_sres_idx_c),
      .va_sres_data_c (va_sres_data_c),
      .va_par_err_c   (va_par_err_c),
      .ij_par_fire    (1'b0),
      .ij_index       (6'd0)
  );

  // VECTOR REGISTER FILE
  logic [  5*4-1:0] vrf_raddr;
  logic [5*256-1:0] vrf_rdata;
  logic [  5*8-1:0] vrf_rce;
  logic [  5*8-1:0] vrf_rue;
  logic [5*8*7-1:0] vrf_rsyn;
  logic [      1:0] vrf_we;
  logic [  2*4-1:0] vrf_waddr;
  logic [2*256-1:0] vrf_wdata;

  ldsp_vrf u_vrf (
      .clk       (clk),
      .rst_n     (rst_n),
      .vrf_raddr (vrf_raddr),
      .vrf_rdata (vrf_rdata),
      .vrf_rce   (vrf_rce),
      .vrf_rue   (vrf_rue),
      .vrf_rsyn  (vrf_rsyn),
      .vrf_we    (vrf_we),
      .vrf_waddr (vrf_waddr),
      .vrf_wdata (vrf_wdata),
      .rp_vrf_req(1'b0),
      .rp_vrf_idx(7'd0),
      .ij_fire   (1'b0),
      .ij_index  (16'd0),
      .ij_mask   (39'd0)
  );

  int errors;
  int cycles;
  int checks;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, message);
  endtask

  // REFERENCE MODEL
  // Written from the instruction set text with plain integer arithmetic.
  function automatic int lane_of(logic [255:0] vector, int index);
    return int'($signed(vector[index*16+:16]));
  endfunction

  function automatic logic [15:0] sat16(int value);
    if (value > 32767) return 16'h7fff;
    if (value < -32768) return 16'h8000;
    return 16'(value);
  endfunction

  typedef struct {
    bit           vector_we;
    bit           scalar_we;
    logic [255:0] vector;
    logic [31:0]  scalar;
  } result_t;

  function automatic result_t reference(logic [31:0] syl, logic [255:0] va, logic [255:0] vb,
                                        logic [31:0] rs);
    result_t result;
    int opcode;
    int imm;
    int a;
    int b;
    int sum;
    int best;
    logic [15:0] mask;
    opcode = int'(syl[28:23]);
    imm = int'(syl[3:0]);
    result.vector_we = 0;
    result.scalar_we = 0;
    result.vector = '0;
    result.scalar = '0;
    mask = '0;
    for (int i = 0; i < 16; i++) begin
      a = lane_of(va, i);
      b = lane_of(vb, i);
      case (opcode)
        6'h01:   result.vector[i*16+:16] = 16'(a + b);
        6'h02:   result.vector[i*16+:16] = 16'(a - b);
        6'h03:   result.vector[i*16+:16] = sat16(a + b);
        6'h04:   result.vector[i*16+:16] = sat16(a - b);
        6'h05:   result.vector[i*16+:16] = 16'(a * (1 << imm));
        6'h06:   result.vector[i*16+:16] = 16'((a & 32'hffff) / (1 << imm));
        6'h07:   result.vector[i*16+:16] = 16'(a >>> imm);
        6'h08:   result.vector[i*16+:16] = 16'(a & b);
        6'h09:   result.vector[i*16+:16] = 16'(a | b);
        6'h0a:   result.vector[i*16+:16] = 16'(a ^ b);
        6'h0b:   result.vector[i*16+:16] = 16'((a < b) ? a : b);
        6'h0c:   result.vector[i*16+:16] = 16'((a > b) ? a : b);
        6'h10:   mask[i] = (a == b);
        6'h11:   mask[i] = (a < b);
        6'h12:   mask[i] = (a <= b);
        6'h14:   result.vector[i*16+:16] = rs[i] ? 16'(a) : 16'(b);
        6'h1c:   result.vector[i*16+:16] = va[(vb[i*16+:16]%16)*16+:16];
        6'h1d:   result.vector[i*16+:16] = rs[15:0];
        6'h1f:   result.vector[i*16+:16] = (i == imm) ? rs[15:0] : 16'(a);
        6'h20:   result.vector[i*16+:16] = 16'(a);
        default: ;
      endcase
    end
    case (opcode)
      6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07, 6'h08, 6'h09, 6'h0a, 6'h0b, 6'h0c,
      6'h14, 6'h1c, 6'h1d, 6'h1f, 6'h20:
      result.vector_we = 1;
      6'h10, 6'h11, 6'h12: begin
        result.scalar_we = 1;
        result.scalar = {16'd0, mask};
      end
      6'h18: begin
        sum = 0;
        for (int i = 0; i < 16; i++) sum += lane_of(va, i);
        result.scalar_we = 1;
        result.scalar = 32'(sum);
      end
      6'h19, 6'h1a: begin
        best = lane_of(va, 0);
        for (int i = 1; i < 16; i++) begin
          if (opcode == 6'h19 && lane_of(va, i) > best) best = lane_of(va, i);
          if (opcode == 6'h1a && lane_of(va, i) < best) best = lane_of(va, i);
        end
        result.scalar_we = 1;
        result.scalar = 32'(best);
      end
      6'h1e: begin
        result.scalar_we = 1;
        result.scalar = 32'(lane_of(va, imm));
      end
      default: ;
    endcase
    return result;
  endfunction

  // ALU PIPELINE MODEL
  typedef struct packed {
    logic         valid;
    logic [31:0]  syl;
    logic [255:0] va;
    logic [255:0] vb;
    logic [31:0]  rs;
  } stage_t;

  stage_t st_r;
  stage_t st_e1;
  stage_t st_e2;
  stage_t st_e3;
  stage_t st_c;

  int opcodes[25] = '{
      6'h00,
      6'h01,
      6'h02,
      6'h03,
      6'h04,
      6'h05,
      6'h06,
      6'h07,
      6'h08,
      6'h09,
      6'h0a,
      6'h0b,
      6'h0c,
      6'h10,
      6'h11,
      6'h12,
      6'h14,
      6'h18,
      6'h19,
      6'h1a,
      6'h1c,
      6'h1d,
      6'h1e,
      6'h1f,
      6'h20
  };

  function automatic logic [15:0] random_lane();
    case ($urandom_range(
        0, 7
    ))
      0: return 16'h8000;
      1: return 16'h7fff;
      2: return 16'h0000;
      3: return 16'hffff;
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic stage_t random_op();
    stage_t stage;
    stage.valid = 1'b1;
    stage.syl = $urandom;
    stage.syl[31] = 1'b1;
    stage.syl[30:29] = LDSP_SLOT_VA;
    stage.syl[28:23] = 6'(opcodes[$urandom_range(0, 24)]);
    stage.syl[5:4] = 2'b00;
    for (int i = 0; i < 16; i++) begin
      stage.va[i*16+:16] = random_lane();
      stage.vb[i*16+:16] = random_lane();
    end
    if ($urandom_range(0, 3) == 0) stage.vb = stage.va;
    stage.rs = $urandom;
    return stage;
  endfunction

  task automatic check_stage(stage_t stage, logic vector_we, logic [3:0] vector_idx,
                             logic [255:0] vector, logic scalar_we, logic [4:0] scalar_idx,
                             logic [31:0] scalar, string where);
    result_t expected;
    expected = reference(stage.syl, stage.va, stage.vb, stage.rs);
    if (!stage.valid) begin
      expected.vector_we = 0;
      expected.scalar_we = 0;
    end
    if (vector_we !== expected.vector_we || scalar_we !== expected.scalar_we) begin
      fail($sformatf(
           "%s opcode %h write enables %b%b expected %b%b",
           where,
           stage.syl[28:23],
           vector_we,
           scalar_we,
           expected.vector_we,
           expected.scalar_we
           ));
      return;
    end
    if (expected.vector_we) begin
      checks++;
      if (vector_idx !== stage.syl[22:19]) fail($sformatf("%s vector index", where));
      if (vector !== expected.vector) begin
        fail($sformatf(
             "%s opcode %h vector %h expected %h", where, stage.syl[28:23], vector, expected.vector
             ));
      end
    end
    if (expected.scalar_we) begin
      checks++;
      if (scalar_idx !== stage.syl[10:6]) fail($sformatf("%s scalar index", where));
      if (scalar !== expected.scalar) begin
        fail($sformatf(
             "%s opcode %h scalar %h expected %h", where, stage.syl[28:23], scalar, expected.scalar
             ));
      end
    end
  endtask

  task automatic alu_step(int hold_percent, int squash_percent);
    bit hold;
    bit squash;
    bit issue;
    @(negedge clk);
    cycles++;
    hold   = ($urandom_range(0, 99) < hold_percent);
    squash = ($urandom_range(0, 99) < squash_percent);
    issue  = st_r.valid && !hold && !squash;
    dec_va_v_r   = st_r.valid;
    dec_va_syl_r = st_r.syl;
    iss_issue_r  = issue;
    ls_hold_e1   = hold;
    cm_squash    = squash;
    iss_vop_e1   = '0;
    iss_vop_e1[2*256+:256] = st_e1.va;
    iss_vop_e1[3*256+:256] = st_e1.vb;
    iss_sop_e1   = '0;
    iss_sop_e1[5*32+:32] = st_e1.rs;
    #1;
    check_stage(st_e3, va_vres_we_e3, va_vres_idx_e3, va_vres_data_e3, va_sres_we_e3,
                va_sres_idx_e3, va_sres_data_e3, "E3");
    check_stage(st_c, va_vres_we_c, va_vres_idx_c, va_vres_data_c, va_sres_we_c, va_sres_idx_c,
                va_sres_data_c, "C");
    if (va_par_err_c) fail("unexpected parity error");
    if (squash) begin
      st_c  = '0;
      st_e3 = '0;
      st_e2 = '0;
      st_e1 = '0;
      st_r  = random_op();
    end else begin
      st_c  = st_e3;
      st_e3 = st_e2;
      if (hold) begin
        st_e2 = '0;
      end else begin
        st_e2 = st_e1;
        st_e1 = issue ? st_r : '0;
        if (issue || !st_r.valid) st_r = ($urandom_range(0, 4) == 0) ? '0 : random_op();
      end
    end
  endtask

  // REGISTER FILE TEST
  logic [255:0] vrf_model[16];

  // K=32 columns: weight-3 values of seven bits in increasing order.
  function automatic logic [6:0] column32(int bit_index);
    int count;
    count = 0;
    for (int value = 0; value < 128; value++) begin
      if ($countones(value) == 3) begin
        if (count == bit_index) return 7'(value);
        count++;
      end
    end
    return 7'd0;
  endfunction

  function automatic logic [6:0] code_column(int bit_index);
    return (bit_index < 32) ? column32(bit_index) : 7'(1 << (bit_index - 32));
  endfunction

  function automatic logic [31:0] data_flip(int bit_index);
    return (bit_index < 32) ? 32'(1) << bit_index : 32'h0;
  endfunction

  // Reads return the stored data bits, flipped ones included, and only flag
  // the error.
  task automatic vrf_check_reads(int flip_reg, int flip_gran, bit expect_ue, logic [6:0] syndrome,
                                 logic [31:0] flip_data);
    logic expected_ce;
    logic expected_ue;
    logic [31:0] expected_data;
    for (int port = 0; port < 5; port++) begin
      for (int gran = 0; gran < 8; gran++) begin
        expected_ce = (vrf_raddr[port*4+:4] == 4'(flip_reg)) && (gran == flip_gran) && !expect_ue;
        expected_ue = (vrf_raddr[port*4+:4] == 4'(flip_reg)) && (gran == flip_gran) && expect_ue;
        expected_data = vrf_model[vrf_raddr[port*4+:4]][gran*32+:32] ^
            ((expected_ce || expected_ue) ? flip_data : 32'h0);
        checks++;
        if (vrf_rce[port*8+gran] !== expected_ce || vrf_rue[port*8+gran] !== expected_ue) begin
          fail($sformatf(
               "vrf port %0d reg %0d granule %0d ce %b ue %b",
               port,
               vrf_raddr[port*4+:4],
               gran,
               vrf_rce[port*8+gran],
               vrf_rue[port*8+gran]
               ));
        end else if ((expected_ce || expected_ue) &&
                     vrf_rsyn[(port*8+gran)*7+:7] !== syndrome) begin
          fail($sformatf(
               "vrf port %0d syndrome %h expected %h", port, vrf_rsyn[(port*8+gran)*7+:7], syndrome
               ));
        end
        if (vrf_rdata[port*256+gran*32+:32] !== expected_data) begin
          fail($sformatf(
               "vrf port %0d reg %0d granule %0d data %h expected %h",
               port,
               vrf_raddr[port*4+:4],
               gran,
               vrf_rdata[port*256+gran*32+:32],
               expected_data
               ));
        end
      end
    end
  endtask

  task automatic test_vrf();
    int reg_a;
    int reg_b;
    int bit_a;
    int bit_b;
    int gran;
    logic [31:0] flips;

    // Reset state and random writes on both ports
    for (int index = 0; index < 16; index++) vrf_model[index] = '0;
    for (int iteration = 0; iteration < 3000; iteration++) begin
      @(negedge clk);
      cycles++;
      for (int port = 0; port < 5; port++) vrf_raddr[port*4+:4] = 4'($urandom_range(0, 15));
      #1;
      vrf_check_reads(-1, -1, 0, '0, '0);
      vrf_we = 2'($urandom);
      vrf_waddr = 8'($urandom);
      if ($urandom_range(0, 9) == 0) vrf_waddr[7:4] = vrf_waddr[3:0];
      for (int index = 0; index < 16; index++) vrf_wdata[index*32+:32] = $urandom;
      @(posedge clk);
      #1;
      for (int port = 0; port < 2; port++) begin
        if (vrf_we[port]) vrf_model[vrf_waddr[port*4+:4]] = vrf_wdata[port*256+:256];
      end
      vrf_we = '0;
    end

    // Single flips in every bit of a granule, then double flips
    for (int bit_index = 0; bit_index < 39; bit_index++) begin
      reg_a = $urandom_range(0, 15);
      gran = $urandom_range(0, 7);
      u_vrf.vrf_mem_q[reg_a*8+gran][bit_index] = ~u_vrf.vrf_mem_q[reg_a*8+gran][bit_index];
      @(negedge clk);
      cycles++;
      for (int port = 0; port < 5; port++) vrf_raddr[port*4+:4] = 4'($urandom_range(0, 15));
      vrf_raddr[(bit_index%5)*4+:4] = 4'(reg_a);
      #1;
      vrf_check_reads(reg_a, gran, 0, code_column(bit_index), data_flip(bit_index));
      u_vrf.vrf_mem_q[reg_a*8+gran][bit_index] = ~u_vrf.vrf_mem_q[reg_a*8+gran][bit_index];
    end
    for (int iteration = 0; iteration < 200; iteration++) begin
      reg_b = $urandom_range(0, 15);
      gran = $urandom_range(0, 7);
      bit_a = $urandom_range(0, 37);
      bit_b = $urandom_range(bit_a + 1, 38);
      u_vrf.vrf_mem_q[reg_b*8+gran][bit_a] = ~u_vrf.vrf_mem_q[reg_b*8+gran][bit_a];
      u_vrf.vrf_mem_q[reg_b*8+gran][bit_b] = ~u_vrf.vrf_mem_q[reg_b*8+gran][bit_b];
      @(negedge clk);
      cycles++;
      for (int port = 0; port < 5; port++) vrf_raddr[port*4+:4] = 4'(reg_b);
      flips = data_flip(bit_a) ^ data_flip(bit_b);
      #1;
      vrf_check_reads(reg_b, gran, 1, code_column(bit_a) ^ code_column(bit_b), flips);
      u_vrf.vrf_mem_q[reg_b*8+gran][bit_a] = ~u_vrf.vrf_mem_q[reg_b*8+gran][bit_a];
      u_vrf.vrf_mem_q[reg_b*8+gran][bit_b] = ~u_vrf.vrf_mem_q[reg_b*8+gran][bit_b];
    end
  endtask

  initial begin
    rst_n        = 1'b0;
    dec_va_v_r   = 1'b0;
    dec_va_syl_r = '0;
    iss_issue_r  = 1'b0;
    ls_hold_e1   = 1'b0;
    cm_squash    = 1'b0;
    iss_vop_e1   = '0;
    iss_sop_e1   = '0;
    vrf_raddr    = '0;
    vrf_we       = '0;
    vrf_waddr    = '0;
    vrf_wdata    = '0;
    st_r         = '0;
    st_e1        = '0;
    st_e2        = '0;
    st_e3        = '0;
    st_c         = '0;
    errors       = 0;
    cycles       = 0;
    checks       = 0;
    void'($urandom(32'h56414c55));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < 4000; index++) alu_step(0, 0);
    for (int index = 0; index < 6000; index++) alu_step(25, 3);
    $display("vector ALU done, %0d errors", errors);
    test_vrf();
    $display("vector register file done, %0d errors", errors);

    $display("checks %0d cycles %0d", checks, cycles);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1, "vector unit test failed");
    end
  end

endmodule
