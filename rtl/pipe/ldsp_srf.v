// Scalar register file, 32 SECDED-protected words in flops.
module ldsp_srf (
    input clk,
    input rst_n,

    // READ PORTS
    input  [ 29:0] srf_raddr,
    output [191:0] srf_rdata,
    output [  5:0] srf_rce,
    output [  5:0] srf_rue,
    output [ 41:0] srf_rsyn,

    // WRITE PORTS
    input [  3:0] srf_we,
    input [ 19:0] srf_waddr,
    input [127:0] srf_wdata,

    // REPAIR
    input       rp_srf_req,
    input [4:0] rp_srf_idx,

    // INJECTION
    input        ij_fire,
    input [15:0] ij_index,
    input [38:0] ij_mask
);

  `include "ldsp_params.vh"

  localparam integer NREAD = 6;
  localparam integer NWRITE = 4;
  localparam integer CODE_W = LDSP_XLEN + LDSP_CHK32_W;

  reg [CODE_W-1:0] srf_mem_q[0:LDSP_NSREG-1];

  // REPAIR PORT
  // The repair borrows read port 0 in the cycle after a replay, when R is
  // empty. Its select comes from a flop, so the read path gains one mux level.
  wire [4:0] port0_addr = rp_srf_req ? rp_srf_idx : srf_raddr[4:0];

  // Only port 0 writes its corrected check bits back, for the repair.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LDSP_CHK32_W*NREAD-1:0] read_check;
  /* verilator lint_on UNUSEDSIGNAL */

  wire repair_we = rp_srf_req && srf_rce[0] && !srf_rue[0];
  wire [CODE_W-1:0] repair_code = {read_check[LDSP_CHK32_W-1:0], srf_rdata[LDSP_XLEN-1:0]};

  // WRITE ENCODE
  wire [LDSP_CHK32_W*NWRITE-1:0] write_check;

  genvar p;
  generate
    for (p = 0; p < NWRITE; p = p + 1) begin : g_write
      ldsp_secded_enc #(
          .K(LDSP_XLEN)
      ) u_enc (
          .data_i  (srf_wdata[LDSP_XLEN*p+:LDSP_XLEN]),
          .poison_i(1'b0),
          .check_o (write_check[LDSP_CHK32_W*p+:LDSP_CHK32_W])
      );
    end
  endgenerate

  // Commit never writes one register from two ports, so the port order
  // below only settles what an illegal bundle would do. A commit write wins
  // over a repair, and an injection flips whatever is written.
  reg [CODE_W-1:0] next_mem[0:LDSP_NSREG-1];
  integer r;
  integer w;
  integer q;

  always @* begin
    for (r = 0; r < LDSP_NSREG; r = r + 1) begin
      next_mem[r] = srf_mem_q[r];
      if (repair_we && (rp_srf_idx == r[4:0])) next_mem[r] = repair_code;
      for (w = 0; w < NWRITE; w = w + 1) begin
        if (srf_we[w] && (srf_waddr[5*w+:5] == r[4:0])) begin
          next_mem[r] = {
            write_check[LDSP_CHK32_W*w+:LDSP_CHK32_W], srf_wdata[LDSP_XLEN*w+:LDSP_XLEN]
          };
        end
      end
      if (ij_fire && (ij_index == r[15:0])) next_mem[r] = next_mem[r] ^ ij_mask;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < LDSP_NSREG; q = q + 1) srf_mem_q[q] <= {CODE_W{1'b0}};
    end else begin
      for (q = 0; q < LDSP_NSREG; q = q + 1) srf_mem_q[q] <= next_mem[q];
    end
  end

  // READ DECODE
  generate
    for (p = 0; p < NREAD; p = p + 1) begin : g_read
      wire [4:0] addr = (p == 0) ? port0_addr : srf_raddr[5*p+:5];
      wire [CODE_W-1:0] word = srf_mem_q[addr];

      ldsp_secded_dec #(
          .K(LDSP_XLEN)
      ) u_dec (
          .data_i (word[LDSP_XLEN-1:0]),
          .check_i(word[CODE_W-1:LDSP_XLEN]),
          .syn_o  (srf_rsyn[LDSP_CHK32_W*p+:LDSP_CHK32_W]),
          .ce_o   (srf_rce[p]),
          .ue_o   (srf_rue[p]),
          .data_o (srf_rdata[LDSP_XLEN*p+:LDSP_XLEN]),
          .check_o(read_check[LDSP_CHK32_W*p+:LDSP_CHK32_W])
      );
    end
  endgenerate

endmodule
