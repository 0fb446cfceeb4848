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

  integer i;
  genvar g;

  // CORRECTION
  wire [ROW_BITS-1:0] row;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      // Detection was done in E2.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHK_W-1:0] unused_syn;
      wire unused_ce;
      wire unused_ue;
      wire [CHK_W-1:0] unused_check;
      /* verilator lint_on UNUSEDSIGNAL */

      ldsp_secded_dec #(
          .K(WORD_W)
      ) u_dec (
          .data_i (raw_i[g*CODE_W+:WORD_W]),
          .check_i(raw_i[g*CODE_W+WORD_W+:CHK_W]),
          .syn_o  (unused_syn),
          .ce_o   (unused_ce),
          .ue_o   (unused_ue),
          .data_o (row[g*WORD_W+:WORD_W]),
          .check_o(unused_check)
      );
    end
  endgenerate

  // VECTOR ROTATE
  // The row is circular because wrapped banks were read one row higher. Only
  // the low slice of each shifter below is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*ROW_BITS-1:0] row_rotated = {row, row} >> {addr_i[5:1], 4'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  assign vector_o = row_rotated[LDSP_VLEN-1:0];

  // SCALAR EXTRACT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_BITS-1:0] word_shifted = row >> {addr_i[5:2], 5'd0};
  wire [  WORD_W-1:0] word_at_byte = word_shifted[WORD_W-1:0] >> {addr_i[1:0], 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  WORD_W-1:0] word = word_shifted[WORD_W-1:0];
  reg  [  WORD_W-1:0] scalar;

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
  wire [BANKS-1:0] failing = (ce_i | ue_i) & used_i;
  wire [LDSP_DBANK_IDX_W-1:0] first_bank = addr_i[5:2];
  wire [2*BANKS-1:0] failing_twice = {failing, failing};
  wire [BANKS-1:0] failing_order = failing_twice[{1'b0, first_bank}+:BANKS];
  reg [LDSP_DBANK_IDX_W-1:0] first_slot;

  always @* begin
    first_slot = {LDSP_DBANK_IDX_W{1'b0}};
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      if (failing_order[i]) first_slot = i[LDSP_DBANK_IDX_W-1:0];
    end
  end

  wire [LDSP_DBANK_IDX_W-1:0] failing_bank = first_bank + first_slot;
  wire [LDSP_DADDR_W-3:0] failing_word = addr_i[LDSP_DADDR_W-1:2] + {10'd0, first_slot};

  assign ce_o = |(ce_i & used_i);
  assign ue_o = |(ue_i & used_i);
  assign err_addr_o = {failing_word, 2'b00};
  assign err_syn_o = syn_i[failing_bank*CHK_W+:CHK_W];

endmodule
