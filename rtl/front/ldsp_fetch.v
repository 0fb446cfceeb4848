// Instruction fetch from the program TCM into the fetch buffer and aligner.
module ldsp_fetch (
    input wire clk,
    input wire rst_n,

    // D STAGE
    output wire         fe_v_d,
    output wire [ 14:0] fe_pc_d,
    output wire [127:0] fe_syl_d,
    output wire [  2:0] fe_len_d,
    output wire         fe_nostop_d,
    output wire [215:0] fe_cw_d,
    output wire [ 35:0] fe_cw_addr_d,
    output wire [  1:0] fe_cw_n_d,
    output wire [ 14:0] fe_next_pc_d,
    output wire [  1:0] fe_lpback_d,
    output wire [  1:0] fe_lpend_d,
    input  wire         dec_full_d,    // the D to R buffer is full, so D holds

    // R STAGE
    input wire        sc_redirect_r,
    input wire [14:0] sc_target_r,
    input wire [ 9:0] sc_target_row_r,
    input wire        sc_taken_r,
    input wire        sc_loop_r,
    input wire        sc_loop_set_r,
    input wire        sc_loop_lvl_r,
    input wire [14:0] sc_loop_ls_r,
    input wire [14:0] sc_loop_le_r,
    input wire [31:0] sc_loop_cnt_r,
    input wire        iss_issue_r,
    input wire [ 1:0] dec_lpend_r,
    input wire        dec_v_r,
    input wire        dec_sb_v_r,
    input wire [ 5:0] dec_sb_opcode_r,

    // COMMIT
    input wire        cm_squash,
    input wire [14:0] cm_restart_pc,
    input wire [14:0] cm_ls0,
    input wire [14:0] cm_le0,
    input wire [31:0] cm_lc0,
    input wire [14:0] cm_ls1,
    input wire [14:0] cm_le1,
    input wire [31:0] cm_lc1,
    input wire        cm_fetch_en,
    input wire        cm_replay,
    input wire [ 3:0] cm_rep_array,
    input wire [31:0] cm_rep_addr,

    // FETCH BUFFER INJECTION
    input wire        ij_fbuf_fire,
    input wire [15:0] ij_index,
    input wire [71:0] ij_mask,

    // PROGRAM TCM
    output wire fe_req_f1,
    output wire fe_redirect_f1,
    output wire fe_replay_f1,
    output wire [10:0] fe_line_f1,
    output wire [9:0] fe_row_f1,  // even-bank row, one on from an odd line of a two-line read
    output wire fe_seq_odd_f1,  // line parity of a one-line read, from registers
    input wire pt_gnt_f1,
    input wire [143:0] pt_line0_f2,
    input wire [143:0] pt_line1_f2
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer PcW = 15;
  localparam integer LineW = 11;
  localparam integer WordCodeW = 72;
  localparam integer WordW = 64;
  localparam integer AddrW = 12;
  localparam [2:0] Entries = 3'd4;

  // A loop setup redirects like a taken branch, to LS or, with count 0, LE.
  wire             redirect_r = sc_redirect_r || sc_loop_set_r;

  wire [     29:0] loop_start;
  wire [     29:0] loop_end;
  wire [     25:0] loop_last;  // syllable address of the last body syllable
  wire [      1:0] fetch_live;
  wire [      1:0] fetch_many;
  wire [      1:0] align_live;
  wire [      1:0] align_many;

  wire [      2:0] occupancy;
  wire [    143:0] head_code;
  wire [LineW-1:0] head_line;
  wire [    143:0] next_code;
  wire [LineW-1:0] next_line;
  wire [      1:0] advance;
  wire             align_take;
  wire [      1:0] align_step;
  wire             align_restart;
  wire [LineW-1:0] align_line;
  wire [      2:0] align_entry;

  // LAST GRANTED REQUEST
  reg              last_v_q;  // fetch follows on from the last request
  reg              last_pend_q;  // the last request was dropped and is read again
  reg              inflight_q;  // the last request was granted in the previous cycle
  reg              restart_q;  // a two-line read at the aligner PC is due
  reg              reread_q;  // the request in flight reads a dropped line again
  reg              cautious_q;  // a read-again was dropped, so wait for real room
  reg  [      2:0] restart_entry_q;
  reg  [LineW-1:0] last_line_q;
  reg  [      2:0] last_entry_q;
  reg              last_pair_q;

  // SUCCESSOR OF THE LAST REQUEST
  wire [LineW-1:0] last_line1 = last_line_q + 11'd1;
  wire             back0;
  wire             back_level0;
  wire [      1:0] step0;
  wire             back1;
  wire             back_level1;
  wire [      1:0] step1;

  ldsp_loop_pred u_pred0 (
      .line       (last_line_q),
      .entry      (last_entry_q),
      .live       (fetch_live),
      .many       (fetch_many),
      .end_line0  (loop_last[12:2]),
      .end_offset0(loop_last[1:0]),
      .end_line1  (loop_last[25:15]),
      .end_offset1(loop_last[14:13]),
      .back       (back0),
      .back_level (back_level0),
      .step       (step0)
  );

  // A level that line0 steps without a loop-back had a count of one, so it is
  // spent for line1.
  ldsp_loop_pred u_pred1 (
      .line       (last_line1),
      .entry      (3'd0),
      .live       (fetch_live & ~step0),
      .many       (fetch_many & ~step0),
      .end_line0  (loop_last[12:2]),
      .end_offset0(loop_last[1:0]),
      .end_line1  (loop_last[25:15]),
      .end_offset1(loop_last[14:13]),
      .back       (back1),
      .back_level (back_level1),
      .step       (step1)
  );

  // Line1 of a two-line read is kept only when the path reaches it.
  wire line1_live = last_pair_q && !back0;
  wire succ_back = back0 || (line1_live && back1);
  wire succ_level = back0 ? back_level0 : back_level1;
  wire [PcW-1:2] succ_start = succ_level ? loop_start[2*PcW-1:PcW+2] : loop_start[PcW-1:2];
  wire [LineW-1:0] succ_last_line = succ_level ? loop_last[25:15] : loop_last[12:2];
  wire [LineW-1:0] succ_line = succ_back ? succ_start[PcW-1:4] :
      (line1_live ? last_line_q + 11'd2 : last_line1);
  wire [2:0] succ_entry = succ_back ? {1'b0, succ_start[3:2]} : 3'd0;
  wire succ_pair = succ_back && (succ_start[PcW-1:4] != succ_last_line);
  wire [1:0] succ_step = line1_live ? (step0 | step1) : step0;

  // F2 CAPTURE
  // Fetch reads ahead as if the aligner frees two entries in the request
  // cycle, which keeps the stop-bit decode out of the request. A line that
  // finds the buffer still full is dropped and read again. A second drop
  // means decode is stalled, so further reads wait for real room to leave
  // the banks to DMA. Flushes do not gate the capture, because the flushed
  // pointers leave the entry dead, and this keeps the redirect and the
  // aligner compare off the write and TCM enables.
  wire flush = cm_squash || redirect_r || align_restart;
  wire [2:0] cap_count = line1_live ? 3'd2 : 3'd1;
  wire cap_fit = (occupancy + cap_count) <= Entries;
  wire capture = inflight_q && cap_fit;
  wire drop = inflight_q && !cap_fit;
  wire reread = drop || last_pend_q;

  // F1 REQUEST
  wire req_pair = restart_q || (reread ? last_pair_q : succ_pair);
  wire [LineW-1:0] req_line = restart_q ? align_line : (reread ? last_line_q : succ_line);
  wire [9:0] req_row = req_line[LineW-1:1] + {9'd0, req_line[0]};
  wire [2:0] req_entry = restart_q ? restart_entry_q : (reread ? last_entry_q : succ_entry);
  wire [2:0] incoming = capture ? cap_count : 3'd0;
  wire [3:0] demand = {1'b0, occupancy} + {1'b0, incoming} + (req_pair ? 4'd2 : 4'd1);
  wire [3:0] hoped = cautious_q ? 4'd0 : 4'd2;
  wire room = demand <= ({1'b0, Entries} + hoped);
  wire cautious_next = (drop && reread_q) || (cautious_q && !capture);
  wire line_req = cm_fetch_en && (restart_q || last_v_q) && room;
  wire line_gnt = line_req && pt_gnt_f1;

  // While the bundle in R holds a branch, jump or loop setup, fetch asks for
  // a two-line read from decode's registers, so the program TCM grants the
  // redirect before it resolves. The R stage redirect then only selects the
  // line, which keeps the TCM address one mux away from sc_target_r. Without
  // a redirect the read is fetch's own line and the one after it.
  wire transfer_claim = dec_v_r && dec_sb_v_r && (dec_sb_opcode_r >= LDSP_SB_BEQ) &&
      (dec_sb_opcode_r <= LDSP_SB_LOOPI);

  assign fe_req_f1 = transfer_claim || line_req;
  assign fe_redirect_f1 = transfer_claim || (line_req && req_pair);
  assign fe_line_f1 = redirect_r ? sc_target_r[PcW-1:4] : req_line;
  assign fe_row_f1 = redirect_r ? sc_target_row_r : req_row;
  assign fe_seq_odd_f1 = req_line[0];

  // REPLAY FETCH
  // The restart after cm_replay reads the bundle's two lines at the replay
  // rank. The pipeline is empty then, so no R redirect can meet it.
  reg replay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) replay_q <= 1'b0;
    else if (cm_squash) replay_q <= cm_replay;
    else if (line_gnt || redirect_r) replay_q <= 1'b0;
  end

  assign fe_replay_f1 = replay_q && restart_q && line_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_v_q <= 1'b0;
      last_pend_q <= 1'b0;
      inflight_q <= 1'b0;
      restart_q <= 1'b1;
      reread_q <= 1'b0;
      cautious_q <= 1'b0;
      restart_entry_q <= 3'd0;
      last_line_q <= {LineW{1'b0}};
      last_entry_q <= 3'd0;
      last_pair_q <= 1'b0;
    end else if (cm_squash || (redirect_r && !pt_gnt_f1) || (!redirect_r && align_restart)) begin
      last_v_q <= 1'b0;
      last_pend_q <= 1'b0;
      inflight_q <= 1'b0;
      restart_q <= 1'b1;
      reread_q <= 1'b0;
      cautious_q <= 1'b0;
      if (cm_squash) restart_entry_q <= {1'b0, cm_restart_pc[3:2]};
      else if (redirect_r) restart_entry_q <= {1'b0, sc_target_r[3:2]};
      else restart_entry_q <= align_entry;
    end else if (redirect_r) begin
      last_v_q <= 1'b1;
      last_pend_q <= 1'b0;
      inflight_q <= 1'b1;
      restart_q <= 1'b0;
      reread_q <= 1'b0;
      cautious_q <= 1'b0;
      last_line_q <= sc_target_r[PcW-1:4];
      last_entry_q <= {1'b0, sc_target_r[3:2]};
      last_pair_q <= 1'b1;
    end else if (line_gnt) begin
      last_v_q <= 1'b1;
      last_pend_q <= 1'b0;
      inflight_q <= 1'b1;
      restart_q <= 1'b0;
      reread_q <= reread && !restart_q;
      cautious_q <= cautious_next;
      last_line_q <= req_line;
      last_entry_q <= req_entry;
      last_pair_q <= req_pair;
    end else begin
      last_pend_q <= reread;
      inflight_q <= 1'b0;
      reread_q <= 1'b0;
      cautious_q <= cautious_next;
    end
  end

  // LOOP STATE
  wire fetch_load = line_gnt && !flush && !restart_q && !reread;
  wire fetch_resync = align_restart && !cm_squash && !redirect_r;

  ldsp_loop_ctl u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .cm_squash      (cm_squash),
      .cm_ls0         (cm_ls0),
      .cm_le0         (cm_le0),
      .cm_lc0         (cm_lc0),
      .cm_ls1         (cm_ls1),
      .cm_le1         (cm_le1),
      .cm_lc1         (cm_lc1),
      .sc_redirect_r  (redirect_r),
      .sc_taken_r     (sc_taken_r),
      .sc_loop_r      (sc_loop_r),
      .sc_loop_set_r  (sc_loop_set_r),
      .sc_loop_lvl_r  (sc_loop_lvl_r),
      .sc_loop_ls_r   (sc_loop_ls_r),
      .sc_loop_le_r   (sc_loop_le_r),
      .sc_loop_cnt_r  (sc_loop_cnt_r),
      .iss_issue_r    (iss_issue_r),
      .dec_lpend_r    (dec_lpend_r),
      .fe_align_take  (align_take),
      .fe_align_step  (align_step),
      .fe_fetch_load  (fetch_load),
      .fe_fetch_step  (succ_step),
      .fe_fetch_resync(fetch_resync),
      .fe_loop_start  (loop_start),
      .fe_loop_end    (loop_end),
      .fe_loop_last   (loop_last),
      .fe_fetch_live  (fetch_live),
      .fe_fetch_many  (fetch_many),
      .fe_align_live  (align_live),
      .fe_align_many  (align_many)
  );

  // CORRECTABLE WORD SEEN IN D
  // The first failing word of a bundle that D takes is kept with its
  // correction when it is correctable, as decode reports it. A replay that
  // names the word arms it, and from then on a fetched copy that is still the
  // same raw word enters the buffer corrected.
  wire [3*WordCodeW-1:0] cw_fixed;
  wire [            2:0] cw_ce;
  wire [            2:0] cw_ue;

  genvar word;
  generate
    for (word = 0; word < 3; word = word + 1) begin : g_word
      /* verilator lint_off UNUSEDSIGNAL */
      wire [7:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      ldsp_secded_dec #(
          .K(WordW)
      ) u_secded (
          .data_i (fe_cw_d[WordCodeW*word+:WordW]),
          .check_i(fe_cw_d[WordCodeW*word+WordW+:8]),
          .syn_o  (syndrome),
          .ce_o   (cw_ce[word]),
          .ue_o   (cw_ue[word]),
          .data_o (cw_fixed[WordCodeW*word+:WordW]),
          .check_o(cw_fixed[WordCodeW*word+WordW+:8])
      );
    end
  endgenerate

  reg                     found;
  reg                     found_ce;
  reg     [WordCodeW-1:0] found_raw;
  reg     [WordCodeW-1:0] found_fixed;
  reg     [    AddrW-1:0] found_addr;
  integer                 index;

  always @(*) begin
    found = 1'b0;
    found_ce = 1'b0;
    found_raw = fe_cw_d[WordCodeW-1:0];
    found_fixed = cw_fixed[WordCodeW-1:0];
    found_addr = fe_cw_addr_d[AddrW-1:0];
    for (index = 0; index < 3; index = index + 1) begin
      if (!found && (index < fe_cw_n_d) && (cw_ce[index] || cw_ue[index])) begin
        found = 1'b1;
        found_ce = cw_ce[index];
        found_raw = fe_cw_d[WordCodeW*index+:WordCodeW];
        found_fixed = cw_fixed[WordCodeW*index+:WordCodeW];
        found_addr = fe_cw_addr_d[AddrW*index+:AddrW];
      end
    end
  end

  reg keep_v_q;
  reg keep_owned_q;  // the bundle that found the word is in flight
  reg keep_buffered_q;  // that bundle waits in the D to R buffer
  reg armed_q;
  reg [WordCodeW-1:0] keep_raw_q;
  reg [WordCodeW-1:0] keep_fixed_q;
  reg [AddrW-1:0] keep_addr_q;

  // A bundle with a correctable fetched word never commits, so the oldest
  // such bundle in flight is the next to replay for a fetched word. Its word
  // is kept until a squash, or until a redirect empties the D to R buffer
  // that holds it, and younger words wait.
  // The front end's take ignores the redirect and squash, which override
  // every other use of it, so the keep checks them itself.
  wire release_r = !dec_v_r || iss_issue_r;
  wire keep_new = align_take && !redirect_r && !cm_squash && found_ce && !keep_owned_q;
  wire keep_named = keep_v_q && (cm_rep_array == LDSP_ARR_PTCM) &&
      (cm_rep_addr == {17'd0, keep_addr_q, 3'b000});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_v_q <= 1'b0;
      keep_owned_q <= 1'b0;
      keep_buffered_q <= 1'b0;
      armed_q <= 1'b0;
    end else if (cm_squash) begin
      keep_owned_q <= 1'b0;
      keep_buffered_q <= 1'b0;
      if (cm_replay) armed_q <= keep_named;
    end else if (keep_new) begin
      keep_v_q <= 1'b1;
      keep_owned_q <= 1'b1;
      keep_buffered_q <= !release_r;
      armed_q <= 1'b0;
    end else begin
      if (keep_buffered_q && redirect_r) keep_owned_q <= 1'b0;
      if (redirect_r || release_r) keep_buffered_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (keep_new) begin
      keep_raw_q   <= found_raw;
      keep_fixed_q <= found_fixed;
      keep_addr_q  <= found_addr;
    end
  end

  // The line compare uses registers only, so it settles while the TCM reads.
  wire sub_line0 = armed_q && (keep_addr_q[AddrW-1:1] == last_line_q);
  wire sub_line1 = armed_q && (keep_addr_q[AddrW-1:1] == last_line1);

  // BUFFER AND ALIGNER
  ldsp_fetch_buf u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_flush    (flush),
      .fe_cap0     (capture),
      .fe_cap1     (capture && line1_live),
      .fe_cap_line (last_line_q),
      .pt_line0_f2 (pt_line0_f2),
      .pt_line1_f2 (pt_line1_f2),
      .fe_sub_line0(sub_line0),
      .fe_sub_line1(sub_line1),
      .fe_sub_word (keep_addr_q[0]),
      .fe_sub_raw  (keep_raw_q),
      .fe_sub_fixed(keep_fixed_q),
      .ij_fbuf_fire(ij_fbuf_fire),
      .ij_index    (ij_index),
      .ij_mask     (ij_mask),
      .fe_advance  (advance),
      .fe_occupancy(occupancy),
      .fe_head_code(head_code),
      .fe_head_line(head_line),
      .fe_next_code(next_code),
      .fe_next_line(next_line)
  );

  ldsp_align u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .cm_squash     (cm_squash),
      .cm_restart_pc (cm_restart_pc),
      .sc_redirect_r (redirect_r),
      .sc_target_r   (sc_target_r),
      .fe_occupancy  (occupancy),
      .fe_head_code  (head_code),
      .fe_head_line  (head_line),
      .fe_next_code  (next_code),
      .fe_next_line  (next_line),
      .fe_loop_start (loop_start),
      .fe_loop_end   (loop_end),
      .fe_align_live (align_live),
      .fe_align_many (align_many),
      .fe_v_d        (fe_v_d),
      .fe_pc_d       (fe_pc_d),
      .fe_syl_d      (fe_syl_d),
      .fe_len_d      (fe_len_d),
      .fe_nostop_d   (fe_nostop_d),
      .fe_cw_d       (fe_cw_d),
      .fe_cw_addr_d  (fe_cw_addr_d),
      .fe_cw_n_d     (fe_cw_n_d),
      .fe_next_pc_d  (fe_next_pc_d),
      .fe_lpback_d   (fe_lpback_d),
      .fe_lpend_d    (fe_lpend_d),
      .dec_full_d    (dec_full_d),
      .fe_advance    (advance),
      .fe_align_take (align_take),
      .fe_align_step (align_step),
      .fe_restart    (align_restart),
      .fe_align_line (align_line),
      .fe_align_entry(align_entry)
  );

endmodule
