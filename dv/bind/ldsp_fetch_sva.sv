module ldsp_fetch_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] occupancy,
    input logic         inflight_q,
    input logic         last_v_q,
    input logic         restart_q,
    input logic         capture,
    input logic         line1_live,
    input logic         flush,
    input logic [  1:0] advance,
    input logic         fe_req_f1,
    input logic         fe_redirect_f1,
    input logic [ 10:0] fe_line_f1,
    input logic [  9:0] fe_row_f1,
    input logic         redirect_r,
    input logic         transfer_claim,
    input logic [ 10:0] target_line,
    input logic         fe_v_d,
    input logic         align_take,
    input logic [ 14:0] fe_pc_d,
    input logic [127:0] fe_syl_d,
    input logic [  2:0] fe_len_d,
    input logic [ 14:0] fe_next_pc_d,
    input logic [  1:0] fe_cw_n_d,
    input logic         replay_q,
    input logic         fe_replay_f1,
    input logic         cm_replay,
    input logic         cm_squash,
    input logic [ 14:0] cm_restart_pc,
    input logic         armed_q,
    input logic         keep_named,
    input logic         keep_owned_q,
    input logic         keep_buffered_q,
    input logic [ 11:0] keep_addr_q,
    input logic         ij_fbuf_fire
);

  // BUFFER BOUNDS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 3'd4);

  a_capture_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture |-> ({1'b0, occupancy} + (line1_live ? 4'd2 : 4'd1) <= 4'd4));

  a_advance_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) {1'b0, advance} <= occupancy);

  a_capture_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> inflight_q);

  // REQUEST
  // Fetch always has a line to follow on from or a restart to make.
  a_fetch_alive :
  assert property (@(posedge clk) disable iff (!rst_n) last_v_q || restart_q);

  a_redirect_is_request :
  assert property (@(posedge clk) disable iff (!rst_n) fe_redirect_f1 |-> fe_req_f1);

  // The target line pair goes to the program TCM in the redirect cycle.
  a_redirect_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect_r |-> fe_req_f1 && fe_redirect_f1 && (fe_line_f1 == target_line));

  // The program TCM grants a redirect only through the two-line request that
  // a transfer in R raises, so a redirect without one would find the banks
  // given away.
  a_redirect_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) redirect_r |-> transfer_claim);

  a_claim_is_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer_claim |-> fe_req_f1 && fe_redirect_f1);

  // The even-bank row comes with the line, one row on from an odd line. A
  // redirect's row and line come from D under parity, so an upset there
  // breaks this by design and is caught at C instead.
  a_even_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_req_f1 && !redirect_r |-> (fe_row_f1 == fe_line_f1[10:1] + {9'd0, fe_line_f1[0]}));

  // D STAGE
  a_length_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_v_d |-> (fe_len_d >= 3'd1) && (fe_len_d <= 3'd4));

  a_words_range :
  assert property (@(posedge clk) disable iff (!rst_n) fe_v_d |-> fe_cw_n_d != 2'd0);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) align_take |-> fe_v_d);

  // A bundle that is not taken stays put unless fetch is redirected or a
  // buffer injection flips it. The syllables past its end may change as the
  // next line arrives.
  logic [127:0] bundle_syl;

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      bundle_syl[32*index+:32] = (index < fe_len_d) ? fe_syl_d[32*index+:32] : 32'd0;
    end
  end

  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_v_d && !align_take && !flush && !ij_fbuf_fire |=>
      fe_v_d && $stable(
      fe_pc_d
  ) && $stable(
      bundle_syl
  ) && $stable(
      fe_len_d
  ) && $stable(
      fe_next_pc_d
  ));

  // SQUASH FIRST
  // A squash wins over a redirect from R in the same cycle, so fetch and the
  // aligner restart at the squash PC.
  a_squash_restart :
  assert property (@(posedge clk) disable iff (!rst_n) cm_squash |=> restart_q && !last_v_q);

  a_squash_pc :
  assert property (@(posedge clk) disable iff (!rst_n) cm_squash |=> fe_pc_d == $past(
      cm_restart_pc
  ));

  // REPLAY FETCH
  // The restart after a replay meets no R redirect, because the pipeline
  // behind fetch is empty.
  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n) replay_q |-> !redirect_r);

  a_replay_with_squash :
  assert property (@(posedge clk) disable iff (!rst_n) cm_replay |-> cm_squash);

  a_replay_restart :
  assert property (@(posedge clk) disable iff (!rst_n) cm_replay |=> replay_q);

  // Substitution is armed only by a replay that names the kept word.
  a_armed_by_replay :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      armed_q
  ) |-> $past(
      cm_replay && keep_named
  ));

  // The word of the oldest bundle in flight stays until that bundle leaves.
  a_owned_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    keep_owned_q && !cm_squash && !(keep_buffered_q && redirect_r) |=>
      keep_owned_q && $stable(
      keep_addr_q
  ));

  a_buffered_owned :
  assert property (@(posedge clk) disable iff (!rst_n) keep_buffered_q |-> keep_owned_q);

endmodule

bind ldsp_fetch ldsp_fetch_sva u_fetch_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .occupancy      (occupancy),
    .inflight_q     (inflight_q),
    .last_v_q       (last_v_q),
    .restart_q      (restart_q),
    .capture        (capture),
    .line1_live     (line1_live),
    .flush          (flush),
    .advance        (advance),
    .fe_req_f1      (fe_req_f1),
    .fe_redirect_f1 (fe_redirect_f1),
    .fe_line_f1     (fe_line_f1),
    .fe_row_f1      (fe_row_f1),
    .redirect_r     (redirect_r),
    .transfer_claim (transfer_claim),
    .target_line    (sc_target_r[14:4]),
    .fe_v_d         (fe_v_d),
    .align_take     (align_take),
    .fe_pc_d        (fe_pc_d),
    .fe_syl_d       (fe_syl_d),
    .fe_len_d       (fe_len_d),
    .fe_next_pc_d   (fe_next_pc_d),
    .fe_cw_n_d      (fe_cw_n_d),
    .replay_q       (replay_q),
    .fe_replay_f1   (fe_replay_f1),
    .cm_replay      (cm_replay),
    .cm_squash      (cm_squash),
    .cm_restart_pc  (cm_restart_pc),
    .armed_q        (armed_q),
    .keep_named     (keep_named),
    .keep_owned_q   (keep_owned_q),
    .keep_buffered_q(keep_buffered_q),
    .keep_addr_q    (keep_addr_q),
    .ij_fbuf_fire   (ij_fbuf_fire)
);
