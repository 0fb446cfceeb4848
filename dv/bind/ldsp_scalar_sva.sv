module ldsp_scalar_sva (
    input logic clk,
    input logic rst_n,
    input logic dec_v_r,
    input logic dec_sb_v_r,
    input logic iss_sb_ready_r,
    input logic iss_issue_r,
    input logic cm_squash,
    input logic sc_redirect_r,
    input logic sc_taken_r,
    input logic sc_sent_q
);

  // EARLY REDIRECT
  a_redirect_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_redirect_r |-> sc_taken_r && dec_v_r && iss_sb_ready_r);

  // One redirect per bundle in R, and the bundle that sent it stays there until it issues.
  a_redirect_once :
  assert property (@(posedge clk) disable iff (!rst_n) sc_sent_q |-> !sc_redirect_r);

  a_sent_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_redirect_r && !iss_issue_r && !cm_squash |=> sc_sent_q && dec_v_r && dec_sb_v_r);

  a_sent_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_issue_r || cm_squash || !dec_v_r |=> !sc_sent_q);

  // A bundle that leaves R sent its redirect, unless it takes no transfer.
  a_issue_redirected :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_issue_r && sc_taken_r |-> sc_sent_q || sc_redirect_r);

endmodule

bind ldsp_scalar ldsp_scalar_sva u_scalar_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .dec_v_r       (dec_v_r),
    .dec_sb_v_r    (dec_sb_v_r),
    .iss_sb_ready_r(iss_sb_ready_r),
    .iss_issue_r   (iss_issue_r),
    .cm_squash     (cm_squash),
    .sc_redirect_r (sc_redirect_r),
    .sc_taken_r    (sc_taken_r),
    .sc_sent_q     (sc_sent_q)
);
