// One data TCM bank with its read-modify-write pipeline.
module ldsp_dbank (
    input clk,
    input rst_n,

    // ACCESS, ONE PER CYCLE WHILE NOT HELD
    input        op_read_i,
    input        op_keep_i,
    input        op_write_i,
    input        op_rmw_i,
    input        op_repair_i,
    input        op_inject_i,
    input        op_dma_i,
    input [ 9:0] op_row_i,
    input [38:0] op_code_i,
    input [ 3:0] op_bmask_i,

    // RESULTS
    output [38:0] rdata_o,
    output        hold_o,
    output        hold_next_o,
    output        done_v_o,
    output        done_dma_o,
    output [ 9:0] done_row_o,
    output [31:0] done_data_o,
    output        done_ce_o,
    output        done_ue_o,
    output        done_log_o,
    output        done_log_ue_o,
    output [ 6:0] done_syn_o
);

  `include "ldsp_params.vh"

  localparam integer ROW_W = LDSP_DROW_W;
  localparam integer WORD_W = LDSP_DWORD_W;
  localparam integer CHK_W = LDSP_CHK32_W;
  localparam integer CODE_W = LDSP_DCODE_W;
  localparam integer CHK_MACRO_W = 8;

  // READ STAGE
  reg issued_v;
  reg issued_rmw;
  reg issued_repair;
  reg issued_inject;
  reg issued_dma;
  reg [ROW_W-1:0] issued_row;
  reg [CODE_W-1:0] issued_code;
  reg [3:0] issued_bmask;

  // CAPTURE STAGE
  reg captured_v;
  reg captured_rmw;
  reg captured_repair;
  reg captured_inject;
  reg captured_dma;
  reg [ROW_W-1:0] captured_row;
  reg [CODE_W-1:0] captured_code;
  reg [3:0] captured_bmask;
  reg [CODE_W-1:0] captured_raw;

  wire [CODE_W-1:0] sram_rdata;
  wire issue = op_keep_i || op_rmw_i || op_repair_i || op_inject_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_v <= 1'b0;
      issued_rmw <= 1'b0;
      issued_repair <= 1'b0;
      issued_inject <= 1'b0;
      issued_dma <= 1'b0;
      captured_v <= 1'b0;
      captured_rmw <= 1'b0;
      captured_repair <= 1'b0;
      captured_inject <= 1'b0;
      captured_dma <= 1'b0;
    end else begin
      issued_v <= issue;
      issued_rmw <= op_rmw_i;
      issued_repair <= op_repair_i;
      issued_inject <= op_inject_i;
      if (issue) issued_dma <= op_dma_i;
      captured_v <= issued_v;
      captured_rmw <= issued_rmw;
      captured_repair <= issued_repair;
      captured_inject <= issued_inject;
      if (issued_v) captured_dma <= issued_dma;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issued_row   <= op_row_i;
      issued_code  <= op_code_i;
      issued_bmask <= op_bmask_i;
    end
    if (issued_v) begin
      captured_row   <= issued_row;
      captured_code  <= issued_code;
      captured_bmask <= issued_bmask;
      captured_raw   <= sram_rdata;
    end
  end

  // CORRECT AND MERGE
  // The merged word gets fresh check bits, so the corrected ones of the new
  // word are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHK_W-1:0] new_check;
  wire new_ce;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHK_W-1:0] old_check;
  wire [WORD_W-1:0] old_data;
  wire [CHK_W-1:0] old_syn;
  wire old_ce;
  wire old_ue;
  wire [WORD_W-1:0] new_data;
  wire [CHK_W-1:0] new_syn;
  wire new_ue;
  wire [CHK_W-1:0] poison_syn;

  ldsp_secded_dec #(
      .K(WORD_W)
  ) u_old_dec (
      .data_i (captured_raw[WORD_W-1:0]),
      .check_i(captured_raw[CODE_W-1:WORD_W]),
      .syn_o  (old_syn),
      .ce_o   (old_ce),
      .ue_o   (old_ue),
      .data_o (old_data),
      .check_o(old_check)
  );

  // The buffered partial word is decoded too, so an upset while it waited is
  // corrected or poisoned rather than written back with fresh check bits.
  ldsp_secded_dec #(
      .K(WORD_W)
  ) u_new_dec (
      .data_i (captured_code[WORD_W-1:0]),
      .check_i(captured_code[CODE_W-1:WORD_W]),
      .syn_o  (new_syn),
      .ce_o   (new_ce),
      .ue_o   (new_ue),
      .data_o (new_data),
      .check_o(new_check)
  );

  // Constant poison pattern
  ldsp_secded_enc #(
      .K(WORD_W)
  ) u_poison (
      .data_i  ({WORD_W{1'b0}}),
      .poison_i(1'b1),
      .check_o (poison_syn)
  );

  wire [WORD_W-1:0] byte_mask = {
    {8{captured_bmask[3]}}, {8{captured_bmask[2]}}, {8{captured_bmask[1]}}, {8{captured_bmask[0]}}
  };
  wire [WORD_W-1:0] merged = (new_data & byte_mask) | (old_data & ~byte_mask);
  wire poison = old_ue || (captured_rmw && new_ue);
  wire [CHK_W-1:0] merged_check;

  ldsp_secded_enc #(
      .K(WORD_W)
  ) u_merge_enc (
      .data_i  (merged),
      .poison_i(poison),
      .check_o (merged_check)
  );

  // A buffered word that arrives already poisoned was logged by the store
  // buffer. Its syndrome is exactly the poison pattern, which no one- or
  // two-bit upset produces, so only other poisonings raise an event here.
  wire fresh_poison = old_ue || (captured_rmw && new_ue && new_syn != poison_syn);

  // SRAM PORT
  // The repair writes only when its own read was correctable, and the
  // injection writes the raw word with the mask applied.
  wire repair_write = captured_repair && old_ce;
  wire rmw_write = captured_v && (captured_rmw || captured_inject || repair_write);
  wire sram_en = rmw_write || op_read_i || op_write_i || op_rmw_i || op_repair_i || op_inject_i;
  wire sram_we = rmw_write || op_write_i;
  wire [ROW_W-1:0] sram_row = rmw_write ? captured_row : op_row_i;
  reg [CODE_W-1:0] held_wdata;

  always @* begin
    if (captured_inject) held_wdata = captured_raw ^ captured_code;
    else if (captured_repair) held_wdata = {old_check, old_data};
    else held_wdata = {merged_check, merged};
  end

  wire [CODE_W-1:0] sram_wdata = rmw_write ? held_wdata : op_code_i;
  // Bit 7 of the check macro is written zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHK_MACRO_W-1:0] check_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  ldsp_sram_1p #(
      .DEPTH(LDSP_DROWS),
      .WIDTH(WORD_W)
  ) u_data (
      .clk    (clk),
      .en_i   (sram_en),
      .we_i   (sram_we),
      .addr_i (sram_row),
      .wdata_i(sram_wdata[WORD_W-1:0]),
      .bmask_i({WORD_W{1'b1}}),
      .rdata_o(sram_rdata[WORD_W-1:0])
  );

  ldsp_sram_1p #(
      .DEPTH(LDSP_DROWS),
      .WIDTH(CHK_MACRO_W)
  ) u_check (
      .clk    (clk),
      .en_i   (sram_en),
      .we_i   (sram_we),
      .addr_i (sram_row),
      .wdata_i({1'b0, sram_wdata[CODE_W-1:WORD_W]}),
      .bmask_i({CHK_MACRO_W{1'b1}}),
      .rdata_o(check_rdata)
  );

  assign sram_rdata[CODE_W-1:WORD_W] = check_rdata[CHK_W-1:0];

  // OUTPUTS
  assign rdata_o = sram_rdata;
  assign hold_o = issued_rmw || issued_repair || issued_inject ||
                  captured_rmw || captured_repair || captured_inject;
  assign hold_next_o = op_rmw_i || op_repair_i || op_inject_i ||
                       issued_rmw || issued_repair || issued_inject;
  assign done_v_o = captured_v;
  assign done_dma_o = captured_dma;
  assign done_row_o = captured_row;
  assign done_data_o = old_data;
  assign done_ce_o = old_ce;
  assign done_ue_o = poison;
  assign done_log_o = captured_rmw && (fresh_poison || old_ce);
  assign done_log_ue_o = fresh_poison;
  assign done_syn_o = fresh_poison && !old_ue ? new_syn : old_syn;

endmodule
