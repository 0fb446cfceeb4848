module ldsp_ptcm_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       fe_req_f1,
    input logic       fe_redirect_f1,
    input logic       fe_seq_odd_f1,
    input logic       fe_line_odd,
    input logic       fe_replay_f1,
    input logic       pt_gnt_f1,
    input logic       cm_replay,
    input logic       pair_gnt,
    input logic       replay_gnt,
    input logic [1:0] seq_gnt,
    input logic [1:0] dma_gnt,
    input logic [1:0] rep_gnt,
    input logic [1:0] inj_gnt,
    input logic [1:0] scr_gnt,
    input logic [1:0] rmw_write,
    input logic [1:0] hold,
    input logic [1:0] write_hold,
    input logic       s1_holds,
    input logic       s2_v_q,
    input logic [2:0] s2_op_q,
    input logic       s2_write,
    input logic       read_ce,
    input logic       dma_part,
    input logic       axi_pt_req,
    input logic       dma_bank,
    input logic       dma_old,
    input logic       rep_req,
    input logic       ij_pt_req,
    input logic       pt_dma_gnt,
    input logic       pt_dma_rsp,
    input logic       pt_scr_gnt,
    input logic       pt_scr_rsp,
    input logic       pt_rp_gnt,
    input logic       pt_ij_gnt,
    input logic       rewrite_push,
    input logic       rewrite_full,
    input logic       fix_push,
    input logic       fix_full
);

  localparam logic [2:0] OpDmaMerge = 3'd2;
  localparam logic [2:0] OpRepair = 3'd4;
  localparam logic [2:0] OpInject = 3'd5;
  localparam int DmaBound = 16;
  localparam int RedirectBound = 3;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [6:0] users;

    assign users = {
      pair_gnt,
      seq_gnt[bank],
      dma_gnt[bank],
      rep_gnt[bank],
      inj_gnt[bank],
      scr_gnt[bank],
      rmw_write[bank]
    };

    // ONE GRANT PER BANK
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users));

    // READ-MODIFY-WRITE HOLD
    // In the cycle after the read only fetch may read the bank, and in the
    // cycle after that only the read-modify-write may write it.
    a_rmw_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_gnt[bank] && dma_part || rep_gnt[bank] || inj_gnt[bank] |=>
        ((users & 7'b0011111) == 7'd0) ##1 ((users & 7'b1111110) == 7'd0));

    a_hold_blocks :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold[bank] |-> !dma_gnt[bank] && !rep_gnt[bank] && !inj_gnt[bank] && !scr_gnt[bank]);

    a_write_blocks_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_hold[bank] |-> !pair_gnt && !seq_gnt[bank]);
  end

  // ONE OPERATION BESIDES FETCH PER CYCLE
  a_one_slow :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({pt_dma_gnt, pt_scr_gnt, rep_gnt != 2'b00, pt_ij_gnt}));

  // REDIRECT IS WHOLE
  a_redirect_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_req_f1 && fe_redirect_f1 && pt_gnt_f1 |->
      pair_gnt && (seq_gnt == 2'b00) && (dma_gnt == 2'b00) && (rep_gnt == 2'b00)
      && (inj_gnt == 2'b00) && (scr_gnt == 2'b00) && (rmw_write == 2'b00));

  // The row mux follows fe_redirect_f1 alone, so it must never come without
  // a request.
  a_redirect_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) fe_redirect_f1 |-> fe_req_f1);

  a_redirect_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_gnt |-> fe_req_f1 && fe_redirect_f1);

  // The arbiter takes the bank of a one-line read from the early parity,
  // because fe_line_f1 carries the late redirect.
  a_sequential_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_req_f1 && !fe_redirect_f1 |-> fe_seq_odd_f1 == fe_line_odd);

  a_replay_is_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_replay_f1 |-> fe_req_f1 && fe_redirect_f1);

  // REPAIR
  // A repair writes only after its own read found the word correctable,
  // and an injection always writes its flipped word back.
  a_repair_write_ce :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_v_q && (s2_op_q == OpRepair) |-> (s2_write == read_ce));

  a_inject_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_v_q && (s2_op_q inside {OpInject, OpDmaMerge}) |-> s2_write);

  a_write_from_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_write |-> $past(s1_holds));

  a_repair_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rep_gnt != 2'b00) |-> rep_req);

  a_port_grant :
  assert property (@(posedge clk) disable iff (!rst_n) pt_rp_gnt |-> (rep_gnt != 2'b00));

  a_inject_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pt_ij_gnt |-> ij_pt_req);

  // REPLAY WINDOW
  // From cm_replay until the replay's two-line read is granted, nothing but
  // that read and a held write may use the banks.
  logic replay_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replay_open_q <= 1'b0;
    else if (replay_gnt) replay_open_q <= 1'b0;
    else if (cm_replay) replay_open_q <= 1'b1;
    else if (!fe_replay_f1) replay_open_q <= 1'b0;
  end

  wire replay_window = cm_replay || (replay_open_q && fe_replay_f1);

  a_replay_no_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_window |-> (rep_gnt == 2'b00) && !pt_rp_gnt);

  a_replay_no_dma :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_window |-> !pt_dma_gnt && !pt_scr_gnt && !pt_ij_gnt);

  a_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_replay_f1 && (hold == 2'b00) |-> replay_gnt);

  // DMA RESPONSE
  a_dma_response_two :
  assert property (@(posedge clk) disable iff (!rst_n) pt_dma_gnt |-> ##2 pt_dma_rsp);

  a_dma_response_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pt_dma_rsp |-> $past(pt_dma_gnt, 2));

  a_scrub_response_two :
  assert property (@(posedge clk) disable iff (!rst_n) pt_scr_gnt |-> ##2 pt_scr_rsp);

  a_dma_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_dma_gnt |-> axi_pt_req && (dma_gnt == (dma_bank ? 2'b10 : 2'b01)));

  // A beat that has lost twice wins unless its bank is held or claimed by a
  // replay, repair, injection or a redirect refused three times.
  a_dma_old_only_outranked :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pt_req && dma_old && !pt_dma_gnt |->
      hold[dma_bank] || cm_replay || fe_replay_f1 || rep_req || ij_pt_req
      || (fe_req_f1 && fe_redirect_f1));

  // REPAIR QUEUES NEVER OVERFLOW
  a_rewrite_room :
  assert property (@(posedge clk) disable iff (!rst_n) rewrite_push |-> !rewrite_full);

  a_fix_room :
  assert property (@(posedge clk) disable iff (!rst_n) fix_push |-> !fix_full);

  // WAIT BOUNDS
  // A DMA beat is granted within 16 cycles. DMA beats alone refuse a
  // redirect for three cycles at most, counted from the last repair,
  // injection or replay, which rank above it.
  int dma_wait;
  int redirect_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wait <= 0;
      redirect_wait <= 0;
    end else begin
      dma_wait <= (axi_pt_req && !pt_dma_gnt) ? dma_wait + 1 : 0;
      if (!(fe_req_f1 && fe_redirect_f1) || pt_gnt_f1 || fe_replay_f1 || cm_replay || rep_req
          || ij_pt_req || (rep_gnt != 2'b00) || (inj_gnt != 2'b00))
        redirect_wait <= 0;
      else redirect_wait <= redirect_wait + 1;
    end
  end

  a_dma_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wait < DmaBound);

  a_redirect_bound :
  assert property (@(posedge clk) disable iff (!rst_n) redirect_wait <= RedirectBound);

endmodule

bind ldsp_ptcm ldsp_ptcm_sva u_ptcm_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_req_f1     (fe_req_f1),
    .fe_redirect_f1(fe_redirect_f1),
    .fe_seq_odd_f1 (fe_seq_odd_f1),
    .fe_line_odd   (fe_line_f1[0]),
    .fe_replay_f1  (fe_replay_f1),
    .pt_gnt_f1     (pt_gnt_f1),
    .cm_replay     (cm_replay),
    .pair_gnt      (pair_gnt),
    .replay_gnt    (replay_gnt),
    .seq_gnt       (seq_gnt),
    .dma_gnt       (dma_gnt),
    .rep_gnt       (rep_gnt),
    .inj_gnt       (inj_gnt),
    .scr_gnt       (scr_gnt),
    .rmw_write     (rmw_write),
    .hold          (hold),
    .write_hold    (write_hold),
    .s1_holds      (s1_holds),
    .s2_v_q        (s2_v_q),
    .s2_op_q       (s2_op_q),
    .s2_write      (s2_write),
    .read_ce       (read_ce),
    .dma_part      (dma_part),
    .axi_pt_req    (axi_pt_req),
    .dma_bank      (axi_pt_addr[1]),
    .dma_old       (dma_old),
    .rep_req       (rep_req),
    .ij_pt_req     (ij_pt_req),
    .pt_dma_gnt    (pt_dma_gnt),
    .pt_dma_rsp    (pt_dma_rsp),
    .pt_scr_gnt    (pt_scr_gnt),
    .pt_scr_rsp    (pt_scr_rsp),
    .pt_rp_gnt     (pt_rp_gnt),
    .pt_ij_gnt     (pt_ij_gnt),
    .rewrite_push  (s2_dma_read && read_ce),
    .rewrite_full  (rewrite_full),
    .fix_push      (s2_scrub && read_ce),
    .fix_full      (fix_full)
);
