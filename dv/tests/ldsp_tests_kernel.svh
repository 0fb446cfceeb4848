// KERNEL DATA
// Inputs and expected outputs are written by dv/scripts/kernels.py into dv/tests/cases, one
// 16-bit value a line unless the name says otherwise.
logic [15:0] kernel_words[4096];
logic [31:0] kernel_long[1];

function automatic string kernel_file(string name);
  string directory;
  if (!$value$plusargs("CASES=%s", directory)) directory = "dv/tests/cases";
  return {directory, "/", name};
endfunction

// Reads count values and fails the test if the file is missing or short.
function automatic void kernel_read(string name, int count);
  int handle = $fopen(kernel_file(name), "r");
  int lines = 0;
  string text;
  if (handle == 0) begin
    fail($sformatf("kernel data %s missing", kernel_file(name)));
    return;
  end
  while ($fgets(text, handle) != 0) if (text.len() > 1 && text.substr(0, 1) != "//") lines++;
  $fclose(handle);
  if (lines < count)
    fail($sformatf("kernel data %s holds %0d values, not %0d", name, lines, count));
  $readmemh(kernel_file(name), kernel_words);
endfunction

function automatic void kernel_put(string name, int addr, int count);
  kernel_read(name, count);
  /* verilator unroll_disable */
  for (int i = 0; i < count; i++) begin
    iss_dmem[addr+2*i] = kernel_words[i][7:0];
    iss_dmem[addr+2*i+1] = kernel_words[i][15:8];
  end
endfunction

function automatic void kernel_zero(int addr, int bytes);
  /* verilator unroll_disable */
  for (int i = 0; i < bytes; i++) iss_dmem[addr+i] = 8'h00;
endfunction

function automatic logic [15:0] dtcm_half(int addr);
  logic [31:0] word = dtcm_seen[addr/4][31:0];
  return (addr % 4 == 0) ? word[15:0] : word[31:16];
endfunction

// Compares count halfwords of the data TCM from addr with the expected file, after
// read_data() has run.
function automatic void kernel_expect(string name, int addr, int count);
  int wrong = 0;
  kernel_read(name, count);
  /* verilator unroll_disable */
  for (int i = 0; i < count; i++)
  if (dtcm_half(addr + 2 * i) !== kernel_words[i]) begin
    if (wrong < 4)
      fail($sformatf("%s value %0d at %04h: expected %04h, seen %04h", name, i, addr + 2 * i,
                     kernel_words[i], dtcm_half(addr + 2 * i)));
    wrong++;
  end
  if (wrong != 0) $display("%s: %0d of %0d values differ", name, wrong, count);
endfunction

// Runs the assembled kernel with the commit checker on and leaves the end state in dtcm_seen.
task automatic kernel_start();
  reset_core();
  load_program();
  load_data();
  clear_trace();
  iss_check_on = 1;
  start_core();
endtask

task automatic kernel_end(int limit);
  wait_until_halted(limit);
  settle();
  check(iss_commits > 0, "no bundle reached the commit checker");
  compare_state();
endtask

function automatic logic [31:0] asm_vm_bc(logic [5:0] opc, int acc, int va, int vb, int lane);
  return asm_vm(opc, acc, va, vb, 1, lane, 0, 0);
endfunction

// COMPLEX FIR, 32 TAPS OVER 512 SAMPLES
// Each pass of the 65-bundle body makes eight outputs. Tap k is a CMxxR and a CMxxI of the
// delayed samples with tap k broadcast from v12 to v15, and the samples for tap k + 2 are
// loaded with the MACs of tap k. The pointer steps back one sample per tap and jumps 39 samples
// ahead after the last tap. The read-out of a pass is stored three bundles into the next
// one, so the first store lands in a scratch vector below the output.
localparam int FIR_X = 'h1000;
localparam int FIR_H = 'h0800;
localparam int FIR_Y = 'h2000;

function automatic void asm_fir();
  int loop_at;
  asm_prologue();
  asm_li(9, FIR_X);
  asm_li(2, FIR_Y - 32);
  asm_li(3, FIR_H);
  /* verilator unroll_disable */
  for (int q = 0; q < 4; q++) void'(asm_b1(asm_vld(12 + q, 3, 32 * q)));
  void'(asm_b1(asm_vld_pm(0, 9, 0, -4)));
  void'(asm_b1(asm_vld_pm(1, 9, 0, -4)));
  loop_at = asm_b1(asm_loopi(0, 64, 0));
  /* verilator unroll_disable */
  for (int b = 0; b < 65; b++) begin
    logic [31:0] syls[$];
    if (b < 64) begin
      int k = b / 2;
      logic [5:0] opc;
      if (b % 2 == 0) opc = (k == 0) ? LDSP_VM_CMULR : LDSP_VM_CMACR;
      else opc = (k == 0) ? LDSP_VM_CMULI : LDSP_VM_CMACI;
      syls.push_back(asm_vm_bc(opc, 0, k % 4, 12 + k / 8, k % 8));
    end else begin
      syls.push_back(asm_vrd(8, 0, 15));
    end
    if (b % 2 == 0 && b < 64) begin
      int tap = (b / 2 + 2) % 32;
      syls.push_back(asm_vld_pm(tap % 4, 9, 0, (tap == 31) ? 156 : -4));
    end
    if (b == 3) syls.push_back(asm_vst_pm(8, 2, 0, 32));
    void'(asm_bundle(syls));
  end
  asm_patch(loop_at, asm_here());
  void'(asm_b1(asm_vst_pm(8, 2, 0, 32)));
  asm_end();
endfunction

task automatic test_kernel_fir();
  logic [31:0] cycles[2];
  logic [31:0] busy[2];
  bit slverr;
  real percent;
  max_cycles = 400000;
  asm_fir();
  kernel_zero(FIR_X - 'h100, 'h100);
  kernel_put("fir_x.hex", FIR_X, 1024);
  kernel_put("fir_h.hex", FIR_H, 64);
  kernel_start();

  // steady state, well inside the 64 passes of about 65 cycles
  repeat (1000) @(posedge clk);
  u_apb.read(LDSP_APB_CYCLES, cycles[0], slverr);
  u_apb.read(LDSP_APB_MACBUSY, busy[0], slverr);
  repeat (2500) @(posedge clk);
  u_apb.read(LDSP_APB_CYCLES, cycles[1], slverr);
  u_apb.read(LDSP_APB_MACBUSY, busy[1], slverr);
  check(!halted, "FIR ended before the busy window closed");
  percent = 100.0 * real'(busy[1] - busy[0]) / real'(cycles[1] - cycles[0]);
  $display("FIR window: %0d cycles, %0d MAC-busy cycles", cycles[1] - cycles[0],
           busy[1] - busy[0]);
  $display("MEASURE fir_mac_busy_pct %.1f", percent);
  check(percent >= 85.0, $sformatf("FIR MAC-slot busy %.1f %%, below 85 %%", percent));

  kernel_end(200000);
  kernel_expect("fir_y.hex", FIR_Y, 1024);
endtask

// DOT PRODUCTS
localparam int DOT_X = 'h1000;
localparam int DOT_Y = 'h1400;
localparam int DOT_MATRIX = 'h1800;
localparam int DOT_VECTOR = 'h2000;
localparam int DOT_LEVEL = 'h2080;
localparam int DOT_OUT = 'h2100;

function automatic void asm_dot();
  int loop_at;
  asm_prologue();

  // 512-point dot product, lane partials then their sum
  asm_li(11, DOT_X);
  asm_li(12, DOT_Y);
  asm_li(9, DOT_OUT);
  void'(asm_b1(asm_aclr(0)));
  loop_at = asm_b1(asm_loopi(0, 32, 0));
  void'(asm_b1(asm_vld_pm(1, 11, 0, 32)));
  void'(asm_b1(asm_vld_pm(2, 12, 0, 32)));
  void'(asm_b1(asm_vmac(0, 1, 2)));
  asm_patch(loop_at, asm_here());
  void'(asm_b1(asm_vrd(3, 0, 6)));
  void'(asm_b1(asm_vst(3, 9, 0)));
  void'(asm_b1(asm_vrsum(10, 3)));
  void'(asm_b1(asm_sw(10, 9, 32)));

  // matrix times vector, one broadcast lane per row
  asm_li(3, DOT_MATRIX);
  asm_li(4, DOT_VECTOR);
  /* verilator unroll_disable */
  for (int q = 0; q < 4; q++) void'(asm_b1(asm_vld(8 + q, 4, 32 * q)));
  void'(asm_b1(asm_vld_pm(1, 3, 0, 32)));
  void'(asm_b1(asm_vld_pm(2, 3, 0, 32)));
  void'(asm_b1(asm_vld_pm(4, 3, 0, 32)));
  /* verilator unroll_disable */
  for (int k = 0; k < 64; k++) begin
    int row = 1 + k % 3;
    logic [31:0] mac = asm_vm_bc((k == 0) ? LDSP_VM_VMUL : LDSP_VM_VMAC, 1, (row == 3) ? 4 : row,
                                 8 + k / 16, k % 16);
    if (k < 61) void'(asm_b2(mac, asm_vld_pm((row == 3) ? 4 : row, 3, 0, 32)));
    else void'(asm_b1(mac));
  end
  void'(asm_b1(asm_vrd(5, 1, 12)));
  void'(asm_b1(asm_vst(5, 9, 64)));

  // 40-bit saturation and the way back from it
  asm_li(5, 520);
  asm_li(6, DOT_LEVEL);
  void'(asm_b1(asm_vld(6, 6, 0)));
  void'(asm_b1(asm_aclr(2)));
  loop_at = asm_b1(asm_loop(0, 5, 0));
  void'(asm_b1(asm_vmac(2, 6, 6)));
  asm_patch(loop_at, asm_here());
  loop_at = asm_b1(asm_loopi(0, 8, 0));
  void'(asm_b1(asm_vmsu(2, 6, 6)));
  asm_patch(loop_at, asm_here());
  void'(asm_b1(asm_vrd(7, 2, 24)));
  void'(asm_b1(asm_vst(7, 9, 96)));
  asm_end();
endfunction

task automatic test_kernel_dot();
  max_cycles = 200000;
  asm_dot();
  kernel_put("dot_x.hex", DOT_X, 512);
  kernel_put("dot_y.hex", DOT_Y, 512);
  kernel_put("dot_matrix.hex", DOT_MATRIX, 1024);
  kernel_put("dot_vector.hex", DOT_VECTOR, 64);
  kernel_put("dot_level.hex", DOT_LEVEL, 16);
  kernel_start();
  kernel_end(100000);
  kernel_expect("dot_lanes.hex", DOT_OUT, 16);
  kernel_expect("dot_matvec.hex", DOT_OUT + 64, 16);
  kernel_expect("dot_saturated.hex", DOT_OUT + 96, 16);
  kernel_read("dot_sum.hex", 1);
  $readmemh(kernel_file("dot_sum.hex"), kernel_long);
  check(dtcm_seen[(DOT_OUT+32)/4][31:0] === kernel_long[0],
        $sformatf("dot product sum: expected %08h, seen %08h", kernel_long[0],
                  dtcm_seen[(DOT_OUT+32)/4][31:0]));
endtask

// RADIX-4 FFT, 64 POINTS
// Each output vector of a stage is four complex products of a coefficient vector and an
// input vector, the inputs loaded once per group and shuffled by the index vectors in v8 to
// v11 (swap of halves, rotations of four-point groups by 1, 2, 3). The last stage uses the
// same four coefficient vectors for every group, read through a circular buffer on AGU 1.
localparam int FFT_X = 'h1000;
localparam int FFT_COEF1 = 'h1400;
localparam int FFT_COEF2 = 'h1800;
localparam int FFT_COEF3 = 'h1c00;
localparam int FFT_SHUFFLE = 'h2000;

function automatic void asm_fft_output(int inputs[4], int pointer, int agu, int store_offset);
  /* verilator unroll_disable */
  for (int s = 0; s < 4; s++) void'(asm_b1(asm_vld_pm(4 + s, pointer, agu, 32)));
  for (int s = 0; s < 4; s++) begin
    void'(asm_b1(asm_vm((s == 0) ? LDSP_VM_CMULR : LDSP_VM_CMACR, 0, inputs[s], 4 + s, 0, 0, 0,
                        0)));
    void'(asm_b1(asm_vm((s == 0) ? LDSP_VM_CMULI : LDSP_VM_CMACI, 0, inputs[s], 4 + s, 0, 0, 0,
                        0)));
  end
  void'(asm_b1(asm_vrd(12, 0, 16)));
  void'(asm_b1(asm_vst(12, 1, store_offset)));
endfunction

function automatic void asm_fft();
  asm_prologue();
  asm_li(1, FFT_X);
  asm_li(4, FFT_SHUFFLE);
  /* verilator unroll_disable */
  for (int q = 0; q < 4; q++) void'(asm_b1(asm_vld(8 + q, 4, 32 * q)));

  // stage 1, span 16
  asm_li(2, FFT_COEF1);
  /* verilator unroll_disable */
  for (int half = 0; half < 2; half++) begin
    /* verilator unroll_disable */
    for (int s = 0; s < 4; s++) void'(asm_b1(asm_vld(s, 1, 4 * (8 * half + 16 * s))));
    for (int p = 0; p < 4; p++) asm_fft_output('{0, 1, 2, 3}, 2, 0, 4 * (8 * half + 16 * p));
  end

  // stage 2, span 4
  asm_li(2, FFT_COEF2);
  /* verilator unroll_disable */
  for (int group = 0; group < 4; group++) begin
    void'(asm_b1(asm_vld(0, 1, 64 * group)));
    void'(asm_b1(asm_vld(1, 1, 64 * group + 32)));
    void'(asm_b1(asm_vshuf(2, 0, 8)));
    void'(asm_b1(asm_vshuf(3, 1, 8)));
    /* verilator unroll_disable */
    for (int r = 0; r < 2; r++) asm_fft_output('{0, 2, 1, 3}, 2, 0, 64 * group + 32 * r);
  end

  // stage 3, span 1, coefficients through a circular buffer
  void'(asm_b1(asm_movi(5, LDSP_AGU_CIRC)));
  void'(asm_b1(asm_mtc(LDSP_CR_AM1, 5)));
  asm_li(3, FFT_COEF3);
  void'(asm_b1(asm_mtc(LDSP_CR_AB1, 3)));
  void'(asm_b1(asm_movi(5, 128)));
  void'(asm_b1(asm_mtc(LDSP_CR_AL1, 5)));
  /* verilator unroll_disable */
  for (int v = 0; v < 8; v++) begin
    void'(asm_b1(asm_vld(0, 1, 32 * v)));
    /* verilator unroll_disable */
    for (int s = 1; s < 4; s++) void'(asm_b1(asm_vshuf(s, 0, 8 + s)));
    asm_fft_output('{0, 1, 2, 3}, 3, 1, 32 * v);
  end
  asm_end();
endfunction

task automatic test_kernel_fft();
  max_cycles = 200000;
  asm_fft();
  kernel_put("fft_x.hex", FFT_X, 128);
  kernel_put("fft_coef1.hex", FFT_COEF1, 512);
  kernel_put("fft_coef2.hex", FFT_COEF2, 512);
  kernel_put("fft_coef3.hex", FFT_COEF3, 512);
  kernel_put("fft_shuffle.hex", FFT_SHUFFLE, 64);
  kernel_start();
  kernel_end(100000);
  kernel_expect("fft_y.hex", FFT_X, 128);
endtask

task automatic kernel_test(input string name, output bit known);
  known = 1;
  case (name)
    "kernel_fir": test_kernel_fir();
    "kernel_dot": test_kernel_dot();
    "kernel_fft": test_kernel_fft();
    default: known = 0;
  endcase
endtask
