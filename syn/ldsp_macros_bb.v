// Black-box port lists of the PDK SRAM macros, for lint and elaboration only.

// The macros have no body here, so their outputs are undriven and inputs unused.
// One file holds all four port lists, so the file name matches none of them.
// verilator lint_off UNDRIVEN
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL

(* blackbox *)
module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [ 9:0] A_ADDR,
    input  [63:0] A_DIN,
    input         A_DLY,
    output [63:0] A_DOUT,
    input  [63:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [ 9:0] A_BIST_ADDR,
    input  [63:0] A_BIST_DIN,
    input  [63:0] A_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_1P_1024x16_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [ 9:0] A_ADDR,
    input  [15:0] A_DIN,
    input         A_DLY,
    output [15:0] A_DOUT,
    input  [15:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [ 9:0] A_BIST_ADDR,
    input  [15:0] A_BIST_DIN,
    input  [15:0] A_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_1P_1024x32_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [ 9:0] A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input  [31:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [ 9:0] A_BIST_ADDR,
    input  [31:0] A_BIST_DIN,
    input  [31:0] A_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_1P_1024x8_c2_bm_bist (
    input        A_CLK,
    input        A_MEN,
    input        A_WEN,
    input        A_REN,
    input  [9:0] A_ADDR,
    input  [7:0] A_DIN,
    input        A_DLY,
    output [7:0] A_DOUT,
    input  [7:0] A_BM,
    input        A_BIST_CLK,
    input        A_BIST_EN,
    input        A_BIST_MEN,
    input        A_BIST_WEN,
    input        A_BIST_REN,
    input  [9:0] A_BIST_ADDR,
    input  [7:0] A_BIST_DIN,
    input  [7:0] A_BIST_BM
);
endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
// verilator lint_on UNDRIVEN
