// SHARED STIMULUS
localparam int OP_VMUL = 6'h01;
localparam int OP_VMAC = 6'h02;
localparam int OP_VMSU = 6'h03;
localparam int OP_CMULR = 6'h04;
localparam int OP_CMACR = 6'h05;
localparam int OP_CMSUR = 6'h06;
localparam int OP_CMULI = 6'h07;
localparam int OP_CMACI = 6'h08;
localparam int OP_CMSUI = 6'h09;
localparam int OP_VRD = 6'h0a;
localparam int OP_ACLR = 6'h0b;

function automatic longint random_acc_value();
  longint value;
  value = {$urandom, $urandom};
  case ($urandom_range(0, 5))
    0: return ACC_MAX - longint'($urandom_range(0, 1 << 20));
    1: return ACC_MIN + longint'($urandom_range(0, 1 << 20));
    2: return longint'($signed(value[15:0]));
    default: return value <<< 24 >>> 24;
  endcase
endfunction

task automatic load_random_acc(int acc);
  longint values[16];
  for (int i = 0; i < 16; i++) values[i] = random_acc_value();
  load_acc(acc, values);
endtask

function automatic logic [31:0] random_syllable(int opcode, int acc);
  return syllable(opcode, acc, $urandom_range(0, 15), $urandom_range(0, 15), $urandom_range(0, 1),
                  $urandom_range(0, 15), $urandom_range(0, 1), $urandom_range(0, 39));
endfunction

task automatic push_random(int opcode, int acc);
  logic [31:0] syl;
  syl = random_syllable(opcode, acc);
  if (opcode == OP_VRD || opcode == OP_ACLR) begin
    syl[20:17] = '0;
    syl[12:7]  = '0;
  end
  push_op(syl, random_vector(), random_vector());
endtask

// READ-OUT ROUNDING
// Every shift gets ties with even and odd quotients, values one either side
// of the tie, random remainders and quotients at both saturation limits.
task automatic test_readout_rounding();
  longint values[16];
  longint unit;
  longint half;
  longint floor_limit;
  longint floor_value;
  longint remainder;
  for (int shift = 0; shift <= 39; shift++) begin
    unit        = 64'sd1 <<< shift;
    half        = unit >>> 1;
    floor_limit = (64'sd1 <<< (39 - shift)) - 1;
    for (int round = 0; round < 5; round++) begin
      for (int lane = 0; lane < 16; lane++) begin
        case (round)
          0: floor_value = longint'($urandom_range(0, 200)) - 100;
          1: floor_value = (lane < 8) ? 32766 + longint'(lane % 4) : -32770 + longint'(lane % 4);
          2: floor_value = {$urandom, $urandom};
          3: floor_value = (lane < 8) ? floor_limit : -floor_limit - 1;
          default: floor_value = longint'($urandom_range(0, 65535)) - 32768;
        endcase
        if (round == 2) floor_value = floor_value % (floor_limit + 1);
        if (floor_value > floor_limit) floor_value = floor_limit;
        if (floor_value < -floor_limit - 1) floor_value = -floor_limit - 1;
        if ((lane % 2 == 0) && (floor_value % 2 != 0)) begin
          floor_value = (floor_value > 0) ? floor_value - 1 : floor_value + 1;
        end
        if ((lane % 2 == 1) && (floor_value % 2 == 0) && (floor_limit > 0)) begin
          floor_value = (floor_value > 0) ? floor_value - 1 : floor_value + 1;
        end
        case ((lane / 2) % 4)
          0: remainder = half;
          1: remainder = half - 1;
          2: remainder = half + 1;
          default: remainder = {$urandom, $urandom};
        endcase
        if (shift == 0) remainder = 0;
        else if ((lane / 2) % 4 == 3) remainder = remainder & (unit - 1);
        if (remainder < 0) remainder = 0;
        if (remainder > unit - 1) remainder = unit - 1;
        values[lane] = floor_value * unit + remainder;
      end
      drain();
      load_acc(round % 4, values);
      push_op(syllable(OP_VRD, round % 4, 0, $urandom_range(0, 15), 0, 0, 0, shift), '0, '0);
    end
  end
  drain();
endtask

// ACCUMULATE SATURATION
// Old values sit just inside both limits and the operands are mostly the
// extreme lanes, so sums land exactly on, one past and far past each limit.
task automatic test_accumulate_saturation();
  longint values[16];
  int opcodes[6] = '{OP_VMAC, OP_VMSU, OP_CMACR, OP_CMSUR, OP_CMACI, OP_CMSUI};
  longint offsets[6] = '{0, 1, (64'sd1 <<< 30) - 1, 64'sd1 <<< 30, (64'sd1 <<< 30) + 1, 64'sd1 <<< 31};
  logic [255:0] va;
  logic [255:0] vb;
  for (int iteration = 0; iteration < 400; iteration++) begin
    for (int lane = 0; lane < 16; lane++) begin
      if ($urandom_range(0, 1) == 1) values[lane] = ACC_MAX - offsets[$urandom_range(0, 5)];
      else values[lane] = ACC_MIN + offsets[$urandom_range(0, 5)];
    end
    for (int lane = 0; lane < 16; lane++) begin
      va[lane*16+:16] = ($urandom_range(0, 3) == 0) ? random_lane()
                       : (($urandom_range(0, 1) == 1) ? 16'h8000 : 16'h7fff);
      vb[lane*16+:16] = ($urandom_range(0, 3) == 0) ? random_lane()
                       : (($urandom_range(0, 1) == 1) ? 16'h8000 : 16'h7fff);
    end
    drain();
    load_acc(1, values);
    push_op(syllable(opcodes[iteration%6], 1, 0, 1, $urandom_range(0, 1), $urandom_range(0, 15),
                     $urandom_range(0, 1), 0), va, vb);
    push_op(syllable(opcodes[(iteration/6)%6], 1, 0, 1, 0, 0, $urandom_range(0, 1), 0), vb, va);
    push_op(syllable(OP_VRD, 1, 0, 2, 0, 0, 0, $urandom_range(0, 39)), '0, '0);
  end
  drain();
endtask

// RANDOM OPERATIONS
task automatic test_random_ops(int count, int holds, int squashes, int others);
  hold_percent   = holds;
  squash_percent = squashes;
  drain();
  for (int acc = 0; acc < 4; acc++) load_random_acc(acc);
  for (int index = 0; index < count; index++) begin
    if ($urandom_range(0, 99) < others) begin
      if ($urandom_range(0, 1) == 1) push_other();
      else push_idle();
    end
    push_random($urandom_range(0, 13), $urandom_range(0, 3));
    if (program_q.size() > 8) begin
      while (program_q.size() > 2) step();
    end
  end
  drain();
  hold_percent   = 0;
  squash_percent = 0;
endtask

// BACK TO BACK
// A producer and up to two dependent operations, separated by idle issue
// slots and by E1 holds that start at every offset.
task automatic test_back_to_back();
  int producers[8] = '{OP_VMUL, OP_VMAC, OP_VMSU, OP_CMULR, OP_CMACI, OP_CMSUR, OP_CMULI, OP_ACLR};
  int consumers[8] = '{OP_VMAC, OP_VMSU, OP_CMACR, OP_CMSUI, OP_VRD, OP_CMULI, OP_VMUL, OP_CMACI};
  int acc;
  for (int producer = 0; producer < 8; producer++) begin
    for (int consumer = 0; consumer < 8; consumer++) begin
      for (int gap = 0; gap < 3; gap++) begin
        for (int offset = 0; offset < 6; offset++) begin
          for (int length = 0; length < 3; length++) begin
            drain();
            acc = $urandom_range(0, 3);
            load_random_acc(acc);
            for (int index = 0; index < offset; index++) hold_script.push_back(1'b0);
            for (int index = 0; index < length; index++) hold_script.push_back(1'b1);
            push_random(producers[producer], acc);
            for (int index = 0; index < gap; index++) push_idle();
            push_random(consumers[consumer], acc);
            if ((offset + length) % 2 == 0) push_other();
            push_random((length == 1) ? OP_VRD : consumers[(consumer+gap)%8], acc);
            push_random(OP_VRD, acc);
          end
        end
      end
    end
  end
  drain();
endtask

// ACCUMULATOR READ ERRORS
task automatic flip_acc_bit(int acc, int lane, int bit_index);
  u_acc.acc_mem_q[acc*16+lane][bit_index] = ~u_acc.acc_mem_q[acc*16+lane][bit_index];
endtask

function automatic logic [6:0] code_column(int bit_index);
  return (bit_index < 40) ? column40(bit_index) : 7'(1 << (bit_index - 40));
endfunction

task automatic test_read_errors();
  int lane;
  int other_lane;
  int second_bit;

  // Single flips in every bit of the code word
  for (int bit_index = 0; bit_index < 47; bit_index++) begin
    drain();
    load_random_acc(2);
    lane = $urandom_range(0, 15);
    flip_acc_bit(2, lane, bit_index);
    expect_err_id = next_id;
    expect_ue     = 1'b0;
    expect_lane   = lane;
    expect_syn    = code_column(bit_index);
    push_random((bit_index % 2 == 0) ? OP_VMAC : OP_VRD, 2);
    drain();
    if (expect_err_id != -1) fail("correctable error never reached C");
    flip_acc_bit(2, lane, bit_index);
  end

  // Double flips, and an uncorrectable lane reported ahead of a lower correctable one
  for (int bit_index = 0; bit_index < 46; bit_index++) begin
    drain();
    load_random_acc(0);
    lane = $urandom_range(4, 15);
    other_lane = $urandom_range(0, lane - 1);
    second_bit = bit_index + 1 + $urandom_range(0, 45 - bit_index);
    flip_acc_bit(0, lane, bit_index);
    flip_acc_bit(0, lane, second_bit);
    flip_acc_bit(0, other_lane, 7);
    expect_err_id = next_id;
    expect_ue     = 1'b1;
    expect_lane   = lane;
    expect_syn    = code_column(bit_index) ^ code_column(second_bit);
    push_random(OP_CMACR, 0);
    drain();
    if (expect_err_id != -1) fail("uncorrectable error never reached C");
    load_random_acc(0);
  end

  // Lanes that the operation replaces are not checked
  drain();
  load_random_acc(1);
  flip_acc_bit(1, 6, 3);
  flip_acc_bit(1, 8, 44);
  push_random(OP_CMULR, 1);
  drain();
  load_random_acc(1);
  flip_acc_bit(1, 6, 3);
  flip_acc_bit(1, 8, 44);
  push_random(OP_VMUL, 1);
  drain();
  load_random_acc(1);
  flip_acc_bit(1, 6, 3);
  push_random(OP_ACLR, 1);
  drain();

  // A forwarded value hides an error in the file
  for (int gap = 0; gap < 3; gap++) begin
    drain();
    load_random_acc(3);
    flip_acc_bit(3, 11, 20);
    flip_acc_bit(3, 11, 21);
    push_random(OP_VMUL, 3);
    for (int index = 0; index < gap; index++) push_idle();
    push_random(OP_VMAC, 3);
    push_random(OP_VRD, 3);
  end
  drain();
endtask

// PARITY
task automatic test_parity();
  int target;
  for (int stage = 0; stage < 4; stage++) begin
    drain();
    target = next_id;
    expect_par_id = target;
    hold_script.push_back(1'b0);
    hold_script.push_back(1'b0);
    hold_script.push_back(1'b1);
    push_random(OP_VMAC, stage);
    push_random(OP_VMAC, stage);
    while (!((stage == 0 && int'(st_e1.id) == target && st_e1.bundle) ||
             (stage == 1 && int'(st_e2.id) == target && st_e2.bundle) ||
             (stage == 2 && int'(st_e3.id) == target && st_e3.bundle) ||
             (stage == 3 && int'(st_c.id) == target && st_c.bundle))) begin
      step();
    end
    @(posedge clk);
    #1;
    case (stage)
      0: u_vmac.u_e1.slot_e1_par_q = ~u_vmac.u_e1.slot_e1_par_q;
      1: u_vmac.vm_e2_par_q = ~u_vmac.vm_e2_par_q;
      2: u_vmac.vm_e3_par_q = ~u_vmac.vm_e3_par_q;
      default: u_vmac.vm_c_par_q = ~u_vmac.vm_c_par_q;
    endcase
    drain();
    if (expect_par_id != -1) fail("parity error never reached C");
  end
endtask

task automatic run_tests();
  test_read_errors();
  test_readout_rounding();
  $display("read-out rounding done, %0d errors", errors);
  test_accumulate_saturation();
  $display("accumulate saturation done, %0d errors", errors);
  test_random_ops(3000, 0, 0, 0);
  test_random_ops(3000, 25, 0, 30);
  $display("random operations done, %0d errors", errors);
  test_back_to_back();
  $display("back to back done, %0d errors", errors);
  test_read_errors();
  $display("read errors done, %0d errors", errors);
  test_parity();
  $display("parity done, %0d errors", errors);
  test_random_ops(4000, 25, 3, 30);
  $display("stress with squash done, %0d errors", errors);
endtask
