module ldsp_ptcm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_req_f1,
    input logic        fe_redirect_f1,
    input logic        pt_gnt_f1,
    input logic        redirect_gnt,
    input logic [ 1:0] seq_gnt,
    input logic [ 1:0] dma_gnt,
    input logic [ 1:0] rep_gnt,
    input logic [ 1:0] scr_gnt,
    input logic [ 1:0] rmw_write,
    input logic [ 1:0] hold,
    input logic        dma_part,
    input logic        axi_pt_req,
    input logic        dma_bank,
    input logic        dma_old,
    input logic        rep_pt_req,
    input logic        pt_dma_gnt,
    input logic        pt_dma_rsp,
    input logic        pt_scr_gnt,
    input logic        pt_scr_rsp
);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [5:0] users;

    assign users = {
      redirect_gnt, seq_gnt[bank], dma_gnt[bank], rep_gnt[bank], scr_gnt[bank], rmw_write[bank]
    };

    // ONE GRANT PER BANK
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users));

    // READ-MODIFY-WRITE HOLD
    // The bank is idle in the cycle after the read and written by the
    // read-modify-write alone in the cycle after that.
    a_rmw_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_gnt[bank] && dma_part |=> (users == 6'd0) ##1 (users == 6'b000001));

    a_hold_blocks :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold[bank] |-> !redirect_gnt && !seq_gnt[bank] && !dma_gnt[bank] && !rep_gnt[bank]
                     && !scr_gnt[bank]);
  end

  // REDIRECT IS WHOLE
  a_redirect_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_req_f1 && fe_redirect_f1 && pt_gnt_f1 |->
      redirect_gnt && (seq_gnt == 2'b00) && (dma_gnt == 2'b00) && (rep_gnt == 2'b00)
      && (scr_gnt == 2'b00) && (rmw_write == 2'b00));

  // The row mux follows fe_redirect_f1 alone, so it must never come without
  // a request.
  a_redirect_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) fe_redirect_f1 |-> fe_req_f1);

  a_redirect_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect_gnt |-> fe_req_f1 && fe_redirect_f1);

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

  // A beat that has lost twice wins unless a read-modify-write or a repair
  // owns its bank.
  a_dma_aged_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pt_req && dma_old && !hold[dma_bank] && !rep_pt_req |-> pt_dma_gnt);

endmodule

bind ldsp_ptcm ldsp_ptcm_sva u_ptcm_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_req_f1     (fe_req_f1),
    .fe_redirect_f1(fe_redirect_f1),
    .pt_gnt_f1     (pt_gnt_f1),
    .redirect_gnt  (redirect_gnt),
    .seq_gnt       (seq_gnt),
    .dma_gnt       (dma_gnt),
    .rep_gnt       (rep_gnt),
    .scr_gnt       (scr_gnt),
    .rmw_write     (rmw_write),
    .hold          (hold),
    .dma_part      (dma_part),
    .axi_pt_req    (axi_pt_req),
    .dma_bank      (axi_pt_addr[1]),
    .dma_old       (dma_old),
    .rep_pt_req    (rep_pt_req),
    .pt_dma_gnt    (pt_dma_gnt),
    .pt_dma_rsp    (pt_dma_rsp),
    .pt_scr_gnt    (pt_scr_gnt),
    .pt_scr_rsp    (pt_scr_rsp)
);
