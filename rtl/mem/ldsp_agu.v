// Load-store address and post-modify pointer generation.
module ldsp_agu (
    input  [ 1:0] mode_i,
    input  [31:0] base_i,
    input  [31:0] index_i,
    input  [12:0] imm_i,
    input  [31:0] cm_am0,
    input  [31:0] cm_ab0,
    input  [31:0] cm_al0,
    input  [31:0] cm_am1,
    input  [31:0] cm_ab1,
    input  [31:0] cm_al1,
    output [31:0] addr_o,
    output [31:0] ptr_o
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer REV_W = 16;

  function automatic [REV_W-1:0] reverse;
    input [REV_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < REV_W; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[REV_W-1-bit_index];
      end
    end
  endfunction

  // ACCESS ADDRESS
  wire [LDSP_XLEN-1:0] offset = {{(LDSP_XLEN - 13) {imm_i[12]}}, imm_i};
  reg  [LDSP_XLEN-1:0] addr;

  always @* begin
    case (mode_i)
      LDSP_LS_MODE_OFF: addr = base_i + offset;
      LDSP_LS_MODE_IDX: addr = base_i + index_i;
      default:          addr = base_i;
    endcase
  end

  assign addr_o = addr;

  // GENERATOR SELECT
  wire unit = imm_i[LDSP_LS_AGU];
  // Only the mode and the bit-reverse width of the control register are defined.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LDSP_XLEN-1:0] control = unit ? cm_am1 : cm_am0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LDSP_XLEN-1:0] circ_base = unit ? cm_ab1 : cm_ab0;
  wire [LDSP_XLEN-1:0] circ_length = unit ? cm_al1 : cm_al0;
  wire [LDSP_XLEN-1:0] increment = {{(LDSP_XLEN - 12) {imm_i[LDSP_LS_INC_HI]}}, imm_i[11:0]};

  // LINEAR AND CIRCULAR
  wire [LDSP_XLEN-1:0] linear = base_i + increment;
  wire [LDSP_XLEN:0] circ_end = {1'b0, circ_base} + {1'b0, circ_length};
  wire above = {1'b0, linear} >= circ_end;
  wire below = linear < circ_base;
  wire [LDSP_XLEN-1:0] circular = above ? linear - circ_length :
                                  below ? linear + circ_length : linear;

  // BIT-REVERSED
  wire [3:0] rev_width = control[7:4];
  wire [LDSP_XLEN-1:0] low_mask = (32'd1 << rev_width) - 32'd1;
  wire [REV_W-1:0] top_mask = reverse(low_mask[REV_W-1:0]);
  wire [REV_W-1:0] rev_sum = (reverse(
      base_i[REV_W-1:0]
  ) & top_mask) + (reverse(
      increment[REV_W-1:0]
  ) & top_mask);
  wire [LDSP_XLEN-1:0] bitrev = (base_i & ~low_mask) | ({{(LDSP_XLEN - REV_W) {1'b0}}, reverse(
      rev_sum
  )} & low_mask);

  reg [LDSP_XLEN-1:0] ptr;

  always @* begin
    case (control[1:0])
      LDSP_AGU_CIRC:   ptr = circular;
      LDSP_AGU_BITREV: ptr = bitrev;
      default:         ptr = linear;
    endcase
  end

  assign ptr_o = ptr;

endmodule
