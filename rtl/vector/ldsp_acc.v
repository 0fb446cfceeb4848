// Accumulator file: four registers of sixteen 40-bit lanes, SECDED per lane.
module ldsp_acc (
    input wire clk,
    input wire rst_n,

    // READ PORT
    input  wire [      1:0] acc_raddr,
    output wire [16*40-1:0] acc_rdata,
    output wire [     15:0] acc_rce,
    output wire [     15:0] acc_rue,
    output wire [ 16*7-1:0] acc_rsyn,

    // WRITE PORT
    input wire             acc_we,
    input wire [      1:0] acc_waddr,
    input wire [16*40-1:0] acc_wdata
);

  `include "ldsp_params.vh"

  localparam integer WORDS = LDSP_NACC * LDSP_LANES;

  // CODE WORDS
  // Entry acc*16+lane holds {check, data}, so the index matches the error log.
  reg [LDSP_ACC_CODE_W-1:0] acc_mem_q[0:WORDS-1];

  wire [LDSP_LANES*LDSP_CHK40_W-1:0] write_check;

  always @(posedge clk or negedge rst_n) begin : write_lanes
    integer word;
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        acc_mem_q[word] <= {LDSP_ACC_CODE_W{1'b0}};
      end
    end else if (acc_we) begin
      for (word = 0; word < LDSP_LANES; word = word + 1) begin
        acc_mem_q[{
          acc_waddr, word[3:0]
        }] <= {
          write_check[word*LDSP_CHK40_W+:LDSP_CHK40_W], acc_wdata[word*LDSP_ACC_W+:LDSP_ACC_W]
        };
      end
    end
  end

  // ENCODE AND DECODE PER LANE
  genvar gl;
  generate
    for (gl = 0; gl < LDSP_LANES; gl = gl + 1) begin : g_lane
      wire [LDSP_ACC_CODE_W-1:0] read_word;
      // The corrected check bits are not written back, because no read repairs the file.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LDSP_CHK40_W-1:0] corrected_check;
      /* verilator lint_on UNUSEDSIGNAL */

      assign read_word = acc_mem_q[{acc_raddr, gl[3:0]}];

      ldsp_secded_enc #(
          .K(LDSP_ACC_W)
      ) u_enc (
          .data_i  (acc_wdata[gl*LDSP_ACC_W+:LDSP_ACC_W]),
          .poison_i(1'b0),
          .check_o (write_check[gl*LDSP_CHK40_W+:LDSP_CHK40_W])
      );

      ldsp_secded_dec #(
          .K(LDSP_ACC_W)
      ) u_dec (
          .data_i (read_word[LDSP_ACC_W-1:0]),
          .check_i(read_word[LDSP_ACC_CODE_W-1:LDSP_ACC_W]),
          .syn_o  (acc_rsyn[gl*LDSP_CHK40_W+:LDSP_CHK40_W]),
          .ce_o   (acc_rce[gl]),
          .ue_o   (acc_rue[gl]),
          .data_o (acc_rdata[gl*LDSP_ACC_W+:LDSP_ACC_W]),
          .check_o(corrected_check)
      );
    end
  endgenerate

endmodule
