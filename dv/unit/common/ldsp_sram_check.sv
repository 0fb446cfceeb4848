`timescale 1ns / 1ps

module ldsp_sram_check #(
    parameter int WIDTH = 32,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic en = 1'b0;
  logic we = 1'b0;
  logic [9:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] bmask = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] rdata_twin;

  ldsp_sram_1p #(
      .DEPTH(1024),
      .WIDTH(WIDTH)
  ) u_sram (
      .clk    (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .bmask_i(bmask),
      .rdata_o(rdata)
  );

  // A second instance that must start with other contents.
  ldsp_sram_1p #(
      .DEPTH(1024),
      .WIDTH(WIDTH)
  ) u_twin (
      .clk    (clk),
      .en_i   (1'b0),
      .we_i   (1'b0),
      .addr_i (10'd0),
      .wdata_i({WIDTH{1'b0}}),
      .bmask_i({WIDTH{1'b0}}),
      .rdata_o(rdata_twin)
  );

  logic [WIDTH-1:0] reference[1024];
  logic [WIDTH-1:0] expected;
  logic expect_valid = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [63:0] wide = {$urandom, $urandom};
    return wide[WIDTH-1:0];
  endfunction

  // START CONTENTS THROUGH THE BACKDOOR
  logic [WIDTH-1:0] start_main[1024];
  logic [WIDTH-1:0] start_twin[1024];

  if (WIDTH == 64) begin : g_peek64
    initial
      #0.5
        foreach (start_main[row]) begin
          start_main[row] = u_sram.g_1024x64.u_macro.mem[row];
          start_twin[row] = u_twin.g_1024x64.u_macro.mem[row];
        end
  end else if (WIDTH == 32) begin : g_peek32
    initial
      #0.5
        foreach (start_main[row]) begin
          start_main[row] = u_sram.g_1024x32.u_macro.mem[row];
          start_twin[row] = u_twin.g_1024x32.u_macro.mem[row];
        end
  end else if (WIDTH == 16) begin : g_peek16
    initial
      #0.5
        foreach (start_main[row]) begin
          start_main[row] = u_sram.g_1024x16.u_macro.mem[row];
          start_twin[row] = u_twin.g_1024x16.u_macro.mem[row];
        end
  end else begin : g_peek8
    initial
      #0.5
        foreach (start_main[row]) begin
          start_main[row] = u_sram.g_1024x8.u_macro.mem[row];
          start_twin[row] = u_twin.g_1024x8.u_macro.mem[row];
        end
  end

  initial begin
    int same;
    same   = 0;
    done   = 1'b0;
    errors = 0;
    #1;

    // START CONTENTS
    for (int row = 0; row < 1024; row++) begin
      reference[row] = start_main[row];
      if (start_main[row] == start_twin[row]) same++;
    end
    if (same > 1024 / 8) begin
      errors++;
      $display("width %0d: two instances share %0d of 1024 start words", WIDTH, same);
    end

    // RANDOM ACCESSES
    // Inputs change on the falling edge; the word read at one rising edge must be on
    // rdata_o after it and stay there until the next read.
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expected) begin
        errors++;
        if (errors < 10)
          $display("width %0d op %0d: read %h, expected %h", WIDTH, op, rdata, expected);
      end
      en    = ($urandom_range(3) != 0);
      we    = $urandom_range(1);
      addr  = ($urandom_range(3) == 0) ? 10'($urandom_range(7)) : 10'($urandom);
      wdata = random_word();
      bmask = ($urandom_range(1) == 0) ? {WIDTH{1'b1}} : random_word();
      if (en && we) reference[addr] = (reference[addr] & ~bmask) | (wdata & bmask);
      if (en && !we) begin
        expected     = reference[addr];
        expect_valid = 1'b1;
      end
    end
    @(negedge clk);
    en = 1'b0;
    $display("width %0d: %0d errors", WIDTH, errors);
    done = 1'b1;
  end

  // verilator lint_off UNUSEDSIGNAL
  wire unused_twin = &{1'b0, rdata_twin};
  // verilator lint_on UNUSEDSIGNAL

endmodule
