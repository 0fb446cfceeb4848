// Repair sequencer: rewrites the word that a replay logged, corrected, while it is still correctable.
module ldsp_repair (
    input wire clk,
    input wire rst_n,

    // REPLAY FROM COMMIT
    input wire        cm_replay,
    input wire [ 3:0] cm_rep_array,
    input wire [15:0] cm_rep_addr,   // low half of the logged location

    // FLOP FILES, one cycle after the replay
    output wire       rp_srf_req,
    output reg  [4:0] rp_srf_idx,
    output wire       rp_vrf_req,
    output reg  [6:0] rp_vrf_idx,  // index*8+granule
    output wire       rp_acc_req,
    output reg  [5:0] rp_acc_idx,  // index*16+lane

    // DATA TCM
    output wire       rp_dt_req,
    output wire [3:0] rp_dt_bank,
    output wire [9:0] rp_dt_row,
    input  wire       dt_rp_gnt,

    // PROGRAM TCM
    output wire        rp_pt_req,
    output wire [11:0] rp_pt_addr,  // 64-bit word index
    input  wire        pt_rp_gnt
);

  // The shared includes define more names than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ldsp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WordW = 14;  // data TCM word index, wider than the program one

  // FLOP FILE REPAIRS
  // The pipeline is empty in the cycle after a replay, so the file re-reads
  // and rewrites the word through a borrowed read port at once. The requests
  // are voted, because a lone request would rewrite a word under a bundle.
  wire [2:0] flop_req_next = {
    cm_replay && (cm_rep_array == LDSP_ARR_ACC),
    cm_replay && (cm_rep_array == LDSP_ARR_VRF),
    cm_replay && (cm_rep_array == LDSP_ARR_SRF)
  };

  ldsp_tmr_reg #(
      .WIDTH(3)
  ) u_flop_req (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (flop_req_next),
      .q_o  ({rp_acc_req, rp_vrf_req, rp_srf_req})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_srf_idx <= 5'd0;
      rp_vrf_idx <= 7'd0;
      rp_acc_idx <= 6'd0;
    end else if (cm_replay) begin
      rp_srf_idx <= cm_rep_addr[4:0];
      rp_vrf_idx <= cm_rep_addr[6:0];
      rp_acc_idx <= cm_rep_addr[5:0];
    end
  end

  // TCM REPAIR QUEUE
  // Two entries in replay order, the head requesting its bank until granted.
  // A replay of a word already queued adds nothing, because the queued repair
  // re-reads the word after that replay's read.
  wire new_tcm = cm_replay && ((cm_rep_array == LDSP_ARR_DTCM) || (cm_rep_array == LDSP_ARR_PTCM));
  wire new_pt = (cm_rep_array == LDSP_ARR_PTCM);
  wire [WordW-1:0] new_word = new_pt ? {2'b00, cm_rep_addr[14:3]} : cm_rep_addr[15:2];

  wire [1:0] entry_v_q;  // voted, the head valid is the TCM request
  reg [1:0] entry_pt_q;
  reg [WordW-1:0] head_word_q;
  reg [WordW-1:0] tail_word_q;

  wire head_same = entry_v_q[0] && (entry_pt_q[0] == new_pt) && (head_word_q == new_word);
  wire tail_same = entry_v_q[1] && (entry_pt_q[1] == new_pt) && (tail_word_q == new_word);
  wire push = new_tcm && !head_same && !tail_same;
  wire pop = (rp_dt_req && dt_rp_gnt) || (rp_pt_req && pt_rp_gnt);

  // Entries left after this cycle's pop, and where a new one lands
  wire tail_left = entry_v_q[1] && !pop;
  wire head_left = (entry_v_q[0] && !pop) || entry_v_q[1];
  wire push_head = push && !head_left;
  wire push_tail = push && head_left && !tail_left;

  ldsp_tmr_reg #(
      .WIDTH(2)
  ) u_entry_v (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  ({tail_left || push_tail, head_left || push_head}),
      .q_o  (entry_v_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_pt_q  <= 2'b00;
      head_word_q <= {WordW{1'b0}};
      tail_word_q <= {WordW{1'b0}};
    end else begin
      if (push_head) begin
        entry_pt_q[0] <= new_pt;
        head_word_q   <= new_word;
      end else if (pop) begin
        entry_pt_q[0] <= entry_pt_q[1];
        head_word_q   <= tail_word_q;
      end

      if (push_tail) begin
        entry_pt_q[1] <= new_pt;
        tail_word_q   <= new_word;
      end
    end
  end

  // REQUESTS
  assign rp_dt_req  = entry_v_q[0] && !entry_pt_q[0];
  assign rp_dt_bank = head_word_q[3:0];
  assign rp_dt_row  = head_word_q[13:4];
  assign rp_pt_req  = entry_v_q[0] && entry_pt_q[0];
  assign rp_pt_addr = head_word_q[11:0];

endmodule
