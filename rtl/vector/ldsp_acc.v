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
    input wire [16*40-1:0] acc_wdata,

    // REPAIR, index*16+lane
    input wire       rp_acc_req,
    input wire [5:0] rp_acc_idx,

    // INJECTION
    input wire        ij_fire,
    input wire [15:0] ij_index,
    input wire [46:0] ij_mask
);

  `include "ldsp_params.vh"

  localparam integer WORDS = LDSP_NACC * LDSP_LANES;

  // CODE WORDS
  // Entry acc*16+lane holds {check, data}, so the index matches the error log.
  reg [LDSP_ACC_CODE_W-1:0] acc_mem_q[0:WORDS-1];

  wire [LDSP_LANES*LDSP_CHK40_W-1:0] write_check;

  // REPAIR PORT
  // The repair borrows the read port in the cycle after a replay, when E2 is
  // empty, and picks its lane from the sixteen decoders. The read itself
  // returns the raw lanes, so the corrected lanes feed only the repair write.
  wire [LDSP_ACC_IDX_W-1:0] read_addr = rp_acc_req ? rp_acc_idx[5:4] : acc_raddr;
  wire [LDSP_LANES*LDSP_ACC_W-1:0] read_fixed;
  wire [LDSP_LANES*LDSP_CHK40_W-1:0] read_check;
  wire [3:0] repair_lane = rp_acc_idx[3:0];
  wire repair_we = rp_acc_req && acc_rce[repair_lane] && !acc_rue[repair_lane];
  wire [LDSP_ACC_CODE_W-1:0] repair_code = {
    read_check[repair_lane*LDSP_CHK40_W+:LDSP_CHK40_W],
    read_fixed[repair_lane*LDSP_ACC_W+:LDSP_ACC_W]
  };

  // WRITE
  // A commit write wins over a repair, and an injection flips whatever is
  // written.
  wire [WORDS-1:0] repair_hit = repair_we ? ({{(WORDS - 1) {1'b0}}, 1'b1} << rp_acc_idx) :
      {WORDS{1'b0}};
  wire [WORDS-1:0] inject_hit = (ij_fire && (ij_index[15:6] == 10'd0)) ?
      ({{(WORDS - 1) {1'b0}}, 1'b1} << ij_index[5:0]) : {WORDS{1'b0}};
  reg [LDSP_ACC_CODE_W-1:0] next_mem[0:WORDS-1];
  integer acc;
  integer lane;

  always @(*) begin
    for (acc = 0; acc < LDSP_NACC; acc = acc + 1) begin
      for (lane = 0; lane < LDSP_LANES; lane = lane + 1) begin
        next_mem[acc*LDSP_LANES+lane] = acc_mem_q[acc*LDSP_LANES+lane];
        if (repair_hit[acc*LDSP_LANES+lane]) next_mem[acc*LDSP_LANES+lane] = repair_code;
        if (acc_we && (acc_waddr == acc[1:0])) begin
          next_mem[acc*LDSP_LANES+lane] = {
            write_check[lane*LDSP_CHK40_W+:LDSP_CHK40_W], acc_wdata[lane*LDSP_ACC_W+:LDSP_ACC_W]
          };
        end
        if (inject_hit[acc*LDSP_LANES+lane]) begin
          next_mem[acc*LDSP_LANES+lane] = next_mem[acc*LDSP_LANES+lane] ^ ij_mask;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : write_lanes
    integer entry;
    if (!rst_n) begin
      for (entry = 0; entry < WORDS; entry = entry + 1) begin
        acc_mem_q[entry] <= {LDSP_ACC_CODE_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < WORDS; entry = entry + 1) begin
        acc_mem_q[entry] <= next_mem[entry];
      end
    end
  end

  // ENCODE AND DECODE PER LANE
  genvar gl;
  generate
    for (gl = 0; gl < LDSP_LANES; gl = gl + 1) begin : g_lane
      wire [LDSP_ACC_CODE_W-1:0] read_word;

      assign read_word = acc_mem_q[{read_addr, gl[3:0]}];
      assign acc_rdata[gl*LDSP_ACC_W+:LDSP_ACC_W] = read_word[LDSP_ACC_W-1:0];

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
          .data_o (read_fixed[gl*LDSP_ACC_W+:LDSP_ACC_W]),
          .check_o(read_check[gl*LDSP_CHK40_W+:LDSP_CHK40_W])
      );
    end
  endgenerate

endmodule
