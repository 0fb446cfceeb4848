// VECTOR DATA
localparam int VECTOR_AREA = 'h3000;

// Writes a vector into the model data memory, which the testbench loads into the DTCM.
function automatic void put_vector(int addr, logic [255:0] value);
  /* verilator unroll_disable */
  for (int k = 0; k < 32; k++) iss_dmem[addr+k] = value[8*k+:8];
endfunction

function automatic logic [255:0] random_vector(int style);
  logic [255:0] v;
  logic [15:0] edges[6] = '{16'h7fff, 16'h8000, 16'h0000, 16'hffff, 16'h0001, 16'h7ffe};
  /* verilator unroll_disable */
  for (int i = 0; i < 16; i++) begin
    v[16*i+:16] = $urandom;
    if (style == 1) v[16*i+:16] = edges[(i+$urandom)%6];
    if (style == 2) v[16*i+:16] = 16'($urandom % 64) - 16'd32;
  end
  return v;
endfunction

// v1 to v12 from memory, a mix of random, edge and small lanes.
function automatic void asm_vector_setup();
  asm_li(7, VECTOR_AREA);
  /* verilator unroll_disable */
  for (int r = 1; r <= 12; r++) begin
    put_vector(VECTOR_AREA + 32 * r, random_vector(r % 3));
    void'(asm_b1(asm_vld(r, 7, 32 * r)));
  end
endfunction

// VECTOR ALU
task automatic test_vec_valu();
  asm_prologue();
  asm_vector_setup();
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) begin
    int a = 1 + i;
    int b = 4 + i;
    void'(asm_b1(asm_vadd(13, a, b)));
    void'(asm_b1(asm_vsub(14, a, b)));
    void'(asm_b1(asm_vadds(15, a, b)));
    void'(asm_b1(asm_vsubs(13, a, b)));
    void'(asm_b1(asm_vsll(14, a, 5 * i + 1)));
    void'(asm_b1(asm_vsrl(15, a, 4 * i + 3)));
    void'(asm_b1(asm_vsra(13, a, 15 - i)));
    void'(asm_b1(asm_vand(14, a, b)));
    void'(asm_b1(asm_vor(15, a, b)));
    void'(asm_b1(asm_vxor(13, a, b)));
    void'(asm_b1(asm_vmin(14, a, b)));
    void'(asm_b1(asm_vmax(15, a, b)));
    void'(asm_b1(asm_vcmpeq(10, a, a)));
    void'(asm_b1(asm_vcmplt(11, a, b)));
    void'(asm_b1(asm_vcmple(12, b, a)));
    void'(asm_b1(asm_vsel(13, a, b, 11)));
    void'(asm_b1(asm_vrsum(13, b)));
    void'(asm_b1(asm_vrmax(14, b)));
    void'(asm_b1(asm_vrmin(15, b)));
    void'(asm_b1(asm_vshuf(14, a, b)));
    void'(asm_b1(asm_vbcast(15, 14)));
    void'(asm_b1(asm_vext(16, a, 3 * i + 2)));
    void'(asm_b1(asm_vins(13, a, 16, 15 - 2 * i)));
    void'(asm_b1(asm_vmov(14, 13)));
    void'(asm_b2(asm_vadd(15, 14, 13), asm_vst(15, 7, 512 + 32 * i)));
  end
  asm_end();
  run_program();
endtask

// READ-OUT ROUNDING
// Each lane of a0 is built as D2 * 2^28 + D1 * 2^14 + D0, the first term by a loop of 16384
// multiply-accumulates of D2 * 2^14, because one product cannot reach it.
function automatic void asm_readout_case(int shift, int base);
  longint unit = longint'(1) << shift;
  longint tie = (shift == 0) ? 0 : (longint'(1) << (shift - 1));
  longint values[16];
  logic [255:0] high = '0;
  logic [255:0] middle = '0;
  logic [255:0] low = '0;
  bit need_loop = 0;
  int at;

  values = '{tie, unit + tie, 2 * unit + tie, 3 * unit + tie, -unit + tie, -2 * unit + tie,
             unit + tie - 1, unit + tie + 1, -2 * unit + tie - 1, -2 * unit + tie + 1,
             32767 * unit + tie - 1, 32767 * unit + tie, 32766 * unit + tie,
             -32768 * unit - tie, -32768 * unit - tie - 1, -3 * unit + tie};
  /* verilator unroll_disable */
  foreach (values[i]) begin
    longint v = values[i];
    longint rest;
    if (v > 64'sh7f_ffff_ffff) v = 64'sh7f_ffff_ffff;
    if (v < -64'sh80_0000_0000) v = -64'sh80_0000_0000;
    high[16*i+:16] = 16'(v >>> 28);
    rest = v - ((v >>> 28) << 28);
    middle[16*i+:16] = 16'(rest >> 14);
    low[16*i+:16] = 16'(rest & 16'h3fff);
    if ((v >>> 28) != 0) need_loop = 1;
  end
  put_vector(base, high);
  put_vector(base + 32, middle);
  put_vector(base + 64, low);
  asm_li(6, base);
  void'(asm_b1(asm_vld(1, 6, 0)));
  void'(asm_b1(asm_vld(2, 6, 32)));
  void'(asm_b1(asm_vld(3, 6, 64)));
  void'(asm_b1(asm_vmul(0, 3, 5)));
  void'(asm_b1(asm_vmac(0, 2, 4)));
  if (need_loop) begin
    at = asm_b1(asm_loop(0, 9, 0));
    void'(asm_b1(asm_vmac(0, 1, 4)));
    asm_patch(at, asm_here());
  end
  /* verilator unroll_disable */
  for (int s = shift - 1; s <= shift + 1; s++) if (s >= 0 && s <= 39) void'(asm_b1(asm_vrd(6, 0, s)));
endfunction

task automatic test_vec_readout();
  int shifts[$] = '{0, 1, 2, 3, 5, 8, 12, 13, 14, 15, 16, 17, 21, 26, 29, 31, 33, 36, 38, 39};
  max_cycles = 1_000_000;
  asm_prologue();
  asm_li(9, 16384);
  void'(asm_b1(asm_vbcast(4, 9)));
  void'(asm_b1(asm_movi(10, 1)));
  void'(asm_b1(asm_vbcast(5, 10)));
  /* verilator unroll_disable */
  foreach (shifts[i]) asm_readout_case(shifts[i], VECTOR_AREA + 96 * i);
  asm_end();
  run_program(600000);
endtask

// COMPLEX MAC
task automatic test_vec_complex();
  asm_prologue();
  asm_vector_setup();
  /* verilator unroll_disable */
  for (int conj = 0; conj < 2; conj++) begin
    /* verilator unroll_disable */
    for (int i = 0; i < 3; i++) begin
      void'(asm_b1(asm_cmulr(1, 1 + i, 4 + i, conj)));
      void'(asm_b1(asm_cmuli(1, 1 + i, 4 + i, conj)));
      void'(asm_b1(asm_cmacr(1, 2 + i, 7 + i, conj)));
      void'(asm_b1(asm_cmaci(1, 2 + i, 7 + i, conj)));
      void'(asm_b1(asm_cmsur(1, 3 + i, 1 + i, conj)));
      void'(asm_b1(asm_cmsui(1, 3 + i, 1 + i, conj)));
      void'(asm_b1(asm_cmacr_bc(2, 1 + i, 5 + i, 3 * i + conj, conj)));
      void'(asm_b1(asm_cmaci_bc(2, 1 + i, 5 + i, 7 - i, conj)));
      void'(asm_b1(asm_vrd(13, 1, 15 - i)));
      void'(asm_b1(asm_vrd(14, 2, 2 * i)));
    end
  end
  asm_end();
  run_program();
endtask

// MAC CHAINS AND READ-OUTS BEHIND MACS
task automatic test_vec_mac_chain();
  int at;
  asm_prologue();
  asm_vector_setup();

  // back-to-back accumulation and read-outs at distance 1 to 4
  /* verilator unroll_disable */
  for (int distance = 1; distance <= 4; distance++) begin
    void'(asm_b1(asm_aclr(distance % 4)));
    void'(asm_b1(asm_vmac(distance % 4, 1, 2)));
    void'(asm_b1(asm_vmac(distance % 4, 3, 4)));
    void'(asm_b1(asm_vmsu(distance % 4, 5, 6)));
    void'(asm_b1(asm_vmac_bc(distance % 4, 7, 8, distance * 3)));
    /* verilator unroll_disable */
    for (int f = 1; f < distance; f++) void'(asm_b1(asm_vadd(13, 13, 1)));
    void'(asm_b1(asm_vrd(14 + distance % 2, distance % 4, 4 * distance)));
    void'(asm_b1(asm_vadd(13, 14 + distance % 2, 1)));
  end

  // MAC and read-out of one accumulator in one bundle, and a MAC on every accumulator
  void'(asm_b2(asm_vmac(0, 1, 1), asm_vadd(13, 1, 2)));
  void'(asm_b1(asm_vrd(14, 0, 0)));
  /* verilator unroll_disable */
  for (int acc = 0; acc < 4; acc++) void'(asm_b1(asm_vmul_bc(acc, 1 + acc, 9, acc)));
  /* verilator unroll_disable */
  for (int acc = 0; acc < 4; acc++) void'(asm_b1(asm_vmsu_bc(acc, 2 + acc, 10, 15 - acc)));

  // saturation of the 40-bit sum, positive then negative
  asm_li(9, 32'hffff_8000);
  void'(asm_b1(asm_vbcast(12, 9)));
  void'(asm_b1(asm_aclr(3)));
  void'(asm_b1(asm_movi(9, 600)));
  at = asm_b1(asm_loop(0, 9, 0));
  void'(asm_b1(asm_vmac(3, 12, 12)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_vrd(15, 3, 39)));
  void'(asm_b1(asm_movi(9, 300)));
  void'(asm_b1(asm_movi(10, 1)));
  at = asm_b1(asm_loop(0, 9, 0));
  void'(asm_b1(asm_vmsu(3, 12, 12)));
  void'(asm_b1(asm_vmsu(3, 12, 12)));
  void'(asm_b1(asm_vmsu(3, 12, 12)));
  void'(asm_b1(asm_vmsu(3, 12, 12)));
  asm_patch(at, asm_here());
  void'(asm_b1(asm_vrd(15, 3, 24)));
  asm_end();
  run_program(40000);
endtask

// VECTOR DEPENDENCES
task automatic test_vec_hazard();
  asm_prologue();
  asm_vector_setup();
  /* verilator unroll_disable */
  for (int distance = 1; distance <= 4; distance++) begin
    void'(asm_b1(asm_vld(13, 7, 32 * distance)));
    asm_filler(distance - 1);
    void'(asm_b1(asm_vmac(0, 13, 2)));
    void'(asm_b1(asm_vadd(14, 3, 4)));
    asm_filler(distance - 1);
    void'(asm_b1(asm_vmul(1, 14, 14)));
    void'(asm_b1(asm_vrd(15, 1, 10)));
    asm_filler(distance - 1);
    void'(asm_b1(asm_vsub(13, 15, 1)));
    asm_filler(distance - 1);
    void'(asm_b1(asm_vst(13, 7, 1024 + 32 * distance)));
    void'(asm_b1(asm_vrsum(20, 13)));
    asm_filler(distance - 1);
    void'(asm_b1(asm_vbcast(14, 20)));
  end
  asm_end();
  run_program();
endtask

// VECTOR AND ACCUMULATOR ECC
task automatic test_vec_ecc();
  asm_prologue();
  asm_vector_setup();
  void'(asm_b1(asm_vmac(1, 3, 4)));
  void'(asm_b1(asm_vmov(5, 5)));
  void'(asm_b1(asm_vadd(12, 13, 2)));
  void'(asm_b1(asm_vmac(2, 6, 7)));
  void'(asm_b1(asm_vrd(14, 3, 0)));
  void'(asm_b1(asm_vst(9, 7, 1024)));
  void'(asm_b1(asm_vrd(15, 1, 4)));
  asm_end();
  reset_core();
  load_program();
  load_data();
  upset_acc(1, 7, 47'h0000_0000_0003);
  upset_acc(3, 15, 47'h4000_0000_0000);
  upset_vrf(13, 2, 39'h00_0000_0100);
  clear_trace();
  iss_check_on = 1;
  start_core();
  wait_until_halted(4000);
  settle();
  compare_state();
  expect_error_records();
endtask

task automatic vec_test(input string name, output bit known);
  known = 1;
  case (name)
    "vec_valu": test_vec_valu();
    "vec_readout": test_vec_readout();
    "vec_complex": test_vec_complex();
    "vec_mac_chain": test_vec_mac_chain();
    "vec_hazard": test_vec_hazard();
    "vec_ecc": test_vec_ecc();
    default: known = 0;
  endcase
endtask
