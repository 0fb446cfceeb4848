// The including module declares the macro ports and the localparams
// MODEL_DEPTH and MODEL_WIDTH.

reg [MODEL_WIDTH-1:0] mem[0:MODEL_DEPTH-1];
reg [MODEL_WIDTH-1:0] dout_q;

// RANDOM START CONTENTS
// Every instance mixes its own path into the seed so that no two arrays start equal.
initial begin : fill
  integer seed;
  integer row;
  integer chunk;
  string path;
  // verilator lint_off UNUSEDSIGNAL
  reg [63:0] word;  // no macro is wider than 64 bits
  // verilator lint_on UNUSEDSIGNAL
  if (!$value$plusargs("sram_seed=%d", seed)) seed = 1;
  path = $sformatf("%m");
  for (chunk = 0; chunk < path.len(); chunk = chunk + 1) begin
    seed = seed * 31 + integer'(path[chunk]);
  end
  void'($urandom(seed));
  for (row = 0; row < MODEL_DEPTH; row = row + 1) begin
    word = {$urandom, $urandom};
    mem[row] = word[MODEL_WIDTH-1:0];
  end
  dout_q = '0;
end

// ACCESS PORT
// The BIST port is tied off in the core, so the model leaves it unconnected.
always @(posedge A_CLK) begin
  if (A_MEN && A_WEN) begin
    mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  end
  if (A_MEN && A_REN) begin
    dout_q <= mem[A_ADDR];
  end
end

assign A_DOUT = dout_q;

// verilator lint_off UNUSEDSIGNAL
wire unused_pins = &{
  1'b0,
  A_DLY,
  A_BIST_CLK,
  A_BIST_EN,
  A_BIST_MEN,
  A_BIST_WEN,
  A_BIST_REN,
  A_BIST_ADDR,
  A_BIST_DIN,
  A_BIST_BM
};
// verilator lint_on UNUSEDSIGNAL
