// Single-port SRAM wrapper over the IHP SG13G2 macros.
module ldsp_sram_1p #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input                      clk,
    input                      en_i,
    input                      we_i,
    input  [$clog2(DEPTH)-1:0] addr_i,
    input  [        WIDTH-1:0] wdata_i,
    input  [        WIDTH-1:0] bmask_i,
    output [        WIDTH-1:0] rdata_o
);

  localparam integer ADDR_W = $clog2(DEPTH);

  wire read_en = en_i & ~we_i;
  wire write_en = en_i & we_i;

  // MACRO SELECT
  // The four shapes differ only in the macro name, so one text macro builds every instance.
  `define LDSP_SRAM_MACRO(NAME) \
      NAME u_macro ( \
          .A_CLK      (clk), \
          .A_MEN      (en_i), \
          .A_WEN      (write_en), \
          .A_REN      (read_en), \
          .A_ADDR     (addr_i), \
          .A_DIN      (wdata_i), \
          .A_DLY      (1'b1), \
          .A_DOUT     (rdata_o), \
          .A_BM       (bmask_i), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR({ADDR_W{1'b0}}), \
          .A_BIST_DIN ({WIDTH{1'b0}}), \
          .A_BIST_BM  ({WIDTH{1'b0}}) \
      );

  generate
    if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
      `LDSP_SRAM_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      `LDSP_SRAM_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      `LDSP_SRAM_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      `LDSP_SRAM_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end else begin : g_unsupported
      // Elaboration stops here on purpose because no macro of this shape exists.
      ldsp_sram_1p_no_such_macro u_macro ();
    end
  endgenerate

  `undef LDSP_SRAM_MACRO

endmodule
