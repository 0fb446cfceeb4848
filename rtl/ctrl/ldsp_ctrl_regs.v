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

    // INJECTION
    input wire        ij_ctrl_fire,
    input wire [15:0] ij_index,
    input wire [38:0] ij_mask,

    // READ, CORRECTED
    output wire [N*32-1:0] cr_rdata,

    // UPSETS, two report slots and counts of the rest
    output wire        cr_ue,
    output wire [ 1:0] cr_err_valid,
    output wire [ 1:0] cr_err_ue,
    output reg  [13:0] cr_err_syn,
    output reg  [ 4:0] cr_more_ce,
    output reg  [ 4:0] cr_more_ue
);

  localparam integer K = 32;
  localparam integer R = 7;
  localparam integer CodeW = K + R;
  localparam integer Slots = 2;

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

  // REPORTED WORDS
  // Two failing words are reported per cycle, the lowest uncorrectable one
  // first, then the lowest of the rest, and the others are only counted.
  // Every correctable word is corrected in the cycle it is found, so a commit
  // write in the next cycle cannot hide an upset.
  wire [  N-1:0] failing = word_ce | word_ue;
  wire [  N-1:0] first_pick = (|word_ue) ? word_ue : word_ce;
  wire [  N-1:0] first = first_pick & ~(first_pick -{{(N - 1) {1'b0}}, 1'b1});
  wire [  N-1:0] rest = failing & ~first;
  wire [  N-1:0] second = rest & ~(rest -{{(N - 1) {1'b0}}, 1'b1});
  wire [  N-1:0] unreported = rest & ~second;
  wire [  N-1:0] fix = word_ce;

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

      // An injection flips the word after any write of the same cycle.
      localparam [15:0] Index = w;
      wire inject = ij_ctrl_fire && (ij_index == Index);
      wire [CodeW-1:0] flip = inject ? ij_mask : {CodeW{1'b0}};
      wire [CodeW-1:0] kept = (cr_we[w] || fix[w]) ?
          {next_check[w*R+:R], next_data[w*K+:K]} : cm_creg_mem_q[w];

      // An uncorrectable word is left as found so its syndrome stays readable.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cm_creg_mem_q[w] <= {CodeW{1'b0}};
        end else if (cr_we[w] || fix[w] || inject) begin
          cm_creg_mem_q[w] <= kept ^ flip;
        end
      end
    end
  endgenerate

  // SLOT SYNDROMES
  // The slot words are one-hot, so an OR tree selects them.
  wire [Slots*N-1:0] slot_word = {second, first};
  integer slot;
  integer i;

  always @(*) begin
    cr_err_syn = {Slots * R{1'b0}};
    for (slot = 0; slot < Slots; slot = slot + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        cr_err_syn[slot*R+:R] = cr_err_syn[slot*R+:R] | ({R{slot_word[slot*N+i]}} & word_syn[i*R+:R]);
      end
    end
  end

  // UNREPORTED WORDS
  integer word;

  always @(*) begin
    cr_more_ce = 5'd0;
    cr_more_ue = 5'd0;
    for (word = 0; word < N; word = word + 1) begin
      cr_more_ce = cr_more_ce + {4'd0, unreported[word] & word_ce[word]};
      cr_more_ue = cr_more_ue + {4'd0, unreported[word] & word_ue[word]};
    end
  end

  assign cr_ue = |word_ue;
  assign cr_err_valid = {|second, |first};
  assign cr_err_ue = {|(second & word_ue), |(first & word_ue)};

endmodule
