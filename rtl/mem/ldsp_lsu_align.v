// E3 load correction, alignment and error summary.
module ldsp_lsu_align (
    input  [623:0] raw_i,
    input  [ 15:0] used_i,
    input  [ 15:0] ce_i,
    input  [ 15:0] ue_i,
    input  [111:0] syn_i,
    input  [ 15:0] addr_i,
    input  [  3:0] op_i,
    output [ 31:0] scalar_o,
    output [255:0] vector_o,
    output         ce_o,
    output         ue_o,
    output [ 15:0] err_addr_o,
    output [  6:0] err_syn_o
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer BANKS = LDSP_DBANKS;
  localparam integer CODE_W = LDSP_DCODE_W;
  localparam integer WORD_W = LDSP_DWORD_W;
  localparam integer CHK_W = LDSP_CHK32_W;
  localparam integer ROW_BITS = BANKS * WORD_W;

  localparam integer USED_WORDS = LDSP_VLEN / WORD_W + 1;  // a vector at an odd halfword spans nine words
  localparam integer USED_BITS = USED_WORDS * WORD_W;

  integer i;
  genvar g;

  // WORD ROTATE
  // The row is circular because wrapped banks were read one row higher, so
  // the code word at the access address comes first after the rotation.
  wire [ROW_BITS-1:0] data_row;
  wire [ BANKS*8-1:0] check_row;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_split
      assign data_row[g*WORD_W+:WORD_W] = raw_i[g*CODE_W+:WORD_W];
      assign check_row[g*8+:8] = {1'b0, raw_i[g*CODE_W+WORD_W+:CHK_W]};
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*ROW_BITS-1:0] data_rotated = {data_row, data_row} >> {addr_i[5:2], 5'd0};
  wire [ 2*BANKS*8-1:0] check_rotated = {check_row, check_row} >> {addr_i[5:2], 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // CORRECTION
  // Each word that an access can use is decoded again from its E3 code word,
  // so a flip in the E3 register is corrected as well. Detection was done in E2.
  wire [ USED_BITS-1:0] words;

  generate
    for (g = 0; g < USED_WORDS; g = g + 1) begin : g_word
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHK_W-1:0] unused_syn;
      wire unused_ce;
      wire unused_ue;
      wire [CHK_W-1:0] unused_check;
      /* verilator lint_on UNUSEDSIGNAL */

      ldsp_secded_dec #(
          .K(WORD_W)
      ) u_dec (
          .data_i (data_rotated[g*WORD_W+:WORD_W]),
          .check_i(check_rotated[g*8+:CHK_W]),
          .syn_o  (unused_syn),
          .ce_o   (unused_ce),
          .ue_o   (unused_ue),
          .data_o (words[g*WORD_W+:WORD_W]),
          .check_o(unused_check)
      );
    end
  endgenerate

  // VECTOR SELECT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [USED_BITS-1:0] words_shifted = words >> {addr_i[1], 4'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  assign vector_o = words_shifted[LDSP_VLEN-1:0];

  // SCALAR EXTRACT
  wire [WORD_W-1:0] word = words[WORD_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] word_at_byte = word >> {addr_i[1:0], 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [WORD_W-1:0] scalar;

  always @* begin
    case (op_i)
      LDSP_LS_LB:  scalar = {{24{word_at_byte[7]}}, word_at_byte[7:0]};
      LDSP_LS_LBU: scalar = {24'd0, word_at_byte[7:0]};
      LDSP_LS_LH:  scalar = {{16{word_at_byte[15]}}, word_at_byte[15:0]};
      LDSP_LS_LHU: scalar = {16'd0, word_at_byte[15:0]};
      default:     scalar = word;
    endcase
  end

  assign scalar_o = scalar;

  // FIRST FAILING WORD
  // An uncorrectable word is reported ahead of any correctable one. Both
  // searches run side by side and the class picks between them.
  wire [BANKS-1:0] failing_ue = ue_i & used_i;
  wire [BANKS-1:0] failing_ce = ce_i & used_i;
  wire [LDSP_DBANK_IDX_W-1:0] first_bank = addr_i[5:2];
  wire [2*BANKS-1:0] ue_twice = {failing_ue, failing_ue};
  wire [2*BANKS-1:0] ce_twice = {failing_ce, failing_ce};
  wire [BANKS-1:0] ue_order = ue_twice[{1'b0, first_bank}+:BANKS];
  wire [BANKS-1:0] ce_order = ce_twice[{1'b0, first_bank}+:BANKS];
  reg [LDSP_DBANK_IDX_W-1:0] ue_slot;
  reg [LDSP_DBANK_IDX_W-1:0] ce_slot;

  always @* begin
    ue_slot = {LDSP_DBANK_IDX_W{1'b0}};
    ce_slot = {LDSP_DBANK_IDX_W{1'b0}};
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      if (ue_order[i]) ue_slot = i[LDSP_DBANK_IDX_W-1:0];
      if (ce_order[i]) ce_slot = i[LDSP_DBANK_IDX_W-1:0];
    end
  end

  wire [LDSP_DBANK_IDX_W-1:0] first_slot = (|failing_ue) ? ue_slot : ce_slot;
  wire [LDSP_DBANK_IDX_W-1:0] failing_bank = first_bank + first_slot;
  wire [LDSP_DADDR_W-3:0] failing_word = addr_i[LDSP_DADDR_W-1:2] + {10'd0, first_slot};

  assign ce_o = |failing_ce;
  assign ue_o = |failing_ue;
  assign err_addr_o = {failing_word, 2'b00};
  assign err_syn_o = syn_i[failing_bank*CHK_W+:CHK_W];

endmodule
