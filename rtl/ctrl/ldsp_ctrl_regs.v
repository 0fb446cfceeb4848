// Committed control state kept as SECDED code words and read through decoders.
module ldsp_ctrl_regs #(
    parameter integer N = 19,
    parameter [N-1:0] MTC_ONLY = {N{1'b0}}  // words written only with the MTC value
) (
    input wire clk,
    input wire rst_n,

    // WRITE
    input wire [   N-1:0] cr_we,
    input wire [N*32-1:0] cr_wdata,
    input wire [    31:0] cr_mtc_data,

    // READ, CORRECTED
    output wire [N*32-1:0] cr_rdata,

    // UPSETS
    output wire       cr_ce,
    output wire       cr_ue,
    output reg  [6:0] cr_err_syn
);

  localparam integer K = 32;
  localparam integer R = 7;
  localparam integer CodeW = K + R;

  reg [CodeW-1:0] cm_creg_mem_q[0:N-1];  // {check, data}, upset hook for the testbench

  // One encoder serves every word that only MTC writes. Its output has no
  // load when MTC_ONLY is empty.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [R-1:0] mtc_check;
  /* verilator lint_on UNUSEDSIGNAL */

  ldsp_secded_enc #(
      .K(K)
  ) u_mtc_enc (
      .data_i  (cr_mtc_data),
      .poison_i(1'b0),
      .check_o (mtc_check)
  );

  wire [  N-1:0] word_ce;
  wire [  N-1:0] word_ue;
  wire [N*R-1:0] word_syn;
  wire [N*K-1:0] next_data;
  wire [N*R-1:0] next_check;

  genvar w;
  generate
    for (w = 0; w < N; w = w + 1) begin : g_word
      wire [R-1:0] corrected_check;

      ldsp_secded_dec #(
          .K(K)
      ) u_dec (
          .data_i (cm_creg_mem_q[w][K-1:0]),
          .check_i(cm_creg_mem_q[w][CodeW-1:K]),
          .syn_o  (word_syn[w*R+:R]),
          .ce_o   (word_ce[w]),
          .ue_o   (word_ue[w]),
          .data_o (cr_rdata[w*K+:K]),
          .check_o(corrected_check)
      );

      wire [R-1:0] write_check;

      if (MTC_ONLY[w]) begin : g_shared
        assign write_check = mtc_check;
      end else begin : g_own
        ldsp_secded_enc #(
            .K(K)
        ) u_enc (
            .data_i  (cr_wdata[w*K+:K]),
            .poison_i(1'b0),
            .check_o (write_check)
        );
      end

      // A corrected word is written back as decoded.
      assign next_data[w*K+:K]  = cr_we[w] ? cr_wdata[w*K+:K] : cr_rdata[w*K+:K];
      assign next_check[w*R+:R] = cr_we[w] ? write_check : corrected_check;

      // An uncorrectable word is left as found so its syndrome stays readable.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cm_creg_mem_q[w] <= {CodeW{1'b0}};
        end else if (cr_we[w] || word_ce[w]) begin
          cm_creg_mem_q[w] <= {next_check[w*R+:R], next_data[w*K+:K]};
        end
      end
    end
  endgenerate

  // FIRST FAILING WORD
  // The syndrome of the lowest failing word is reported, an uncorrectable one
  // first. The lowest set bit is isolated in parallel to keep the mux shallow.
  wire [N-1:0] failing = (|word_ue) ? word_ue : word_ce;
  wire [N-1:0] first = failing & ~(failing -{{(N - 1) {1'b0}}, 1'b1});
  integer i;

  always @(*) begin
    cr_err_syn = {R{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      cr_err_syn = cr_err_syn | ({R{first[i]}} & word_syn[i*R+:R]);
    end
  end

  assign cr_ce = |word_ce;
  assign cr_ue = |word_ue;

endmodule
