// Environment of the data TCM arbiter proof: free requesters with the port rules as assumptions.
module ldsp_dtcm_env (
    input logic         clk,
    input logic         rst_n,
    input logic         ls_core_req_r,
    input logic [ 15:0] ls_core_bank_r,
    input logic         ls_core_req_e1,
    input logic         ls_sb_wait_e1,
    input logic [ 15:0] ls_core_bank_e1,
    input logic [159:0] ls_core_row_e1,
    input logic         ls_drn_next_req,
    input logic [ 15:0] ls_drn_next_bank,
    input logic [ 15:0] ls_drn_next_part,
    input logic         ls_drn_req,
    input logic         ls_drn_urgent,
    input logic [ 15:0] ls_drn_bank,
    input logic [159:0] ls_drn_row,
    input logic [623:0] ls_drn_code,
    input logic [ 15:0] ls_drn_part,
    input logic [ 63:0] ls_drn_bmask,
    input logic         axi_dt_req,
    input logic         axi_dt_we,
    input logic [ 12:0] axi_dt_addr,
    input logic [ 63:0] axi_dt_wdata,
    input logic [  7:0] axi_dt_wstrb,
    input logic         rp_dt_req,
    input logic [  3:0] rp_dt_bank,
    input logic [  9:0] rp_dt_row,
    input logic         ij_dt_req,
    input logic [  3:0] ij_dt_bank,
    input logic [  9:0] ij_dt_row,
    input logic [ 38:0] ij_dt_mask,
    input logic         scr_dt_req,
    input logic [  3:0] scr_dt_bank,
    input logic [  9:0] scr_dt_row,
    input logic         cm_replay,
    input logic [ 15:0] cm_rep_bank
);

  logic         dt_core_win_r;
  logic         dt_core_gnt_e1;
  logic [623:0] dt_rdata_e2;
  logic         dt_drn_gnt;
  logic [  3:0] dt_rmw_ev;
  logic [  3:0] dt_rmw_ue;
  logic [ 63:0] dt_rmw_addr;
  logic [ 27:0] dt_rmw_syn;
  logic         dt_dma_gnt;
  logic         dt_dma_rsp;
  logic [ 63:0] dt_dma_rdata;
  logic         dt_dma_ce;
  logic         dt_dma_ue;
  logic [ 13:0] dt_dma_syn;
  logic         dt_rp_gnt;
  logic         dt_ij_gnt;
  logic         dt_scr_gnt;
  logic         dt_scr_rsp;
  logic         dt_scr_ce;
  logic         dt_scr_ue;
  logic [  6:0] dt_scr_syn;

  ldsp_dtcm u_dtcm (.*);

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PORT RULES
  // The load-store unit shows a core request in E1 only for an access that
  // was granted its banks from R in the cycle before, with that bank set.
  logic        core_win_q;
  logic [15:0] core_bank_q;

  always_ff @(posedge clk) begin
    core_win_q  <= rst_n && dt_core_win_r;
    core_bank_q <= ls_core_bank_r;
  end

  always_comb begin
    if (started_q && ls_core_req_e1) assume (core_win_q && ls_core_bank_e1 == core_bank_q);
  end

  // The drain of a cycle is the head that was asked for in the cycle before,
  // with the same partial words.
  logic [15:0] drn_bank_q;
  logic [15:0] drn_part_q;

  always_ff @(posedge clk) begin
    drn_bank_q <= ls_drn_next_bank;
    drn_part_q <= ls_drn_next_part;
  end

  always_comb begin
    if (started_q && ls_drn_req && ls_drn_bank == drn_bank_q) assume (ls_drn_part == drn_part_q);
  end

  // A DMA beat stays until granted. The specification's bound holds under
  // core traffic without upsets: no read finds a correctable word, and no
  // repair or injection is asked for. With UPSETS a repair follows a replay
  // and an injection an APB write, each at least eight cycles after the last
  // of its kind, and any read may find a correctable word.
  ldsp_request_rule #(
      .W  (22),
      .GAP(0)
  ) u_dma_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (axi_dt_req),
      .gnt    (dt_dma_gnt),
      .payload({axi_dt_we, axi_dt_addr, axi_dt_wstrb})
  );

  // The scrubber's position moves only on its grant, so a read keeps its bank
  // from the decision to the grant. Its request can drop at any time.
  logic        scr_live_q;
  logic        scr_gnt_q;
  logic [13:0] scr_pos_q;

  always_ff @(posedge clk) begin
    scr_live_q <= started_q && rst_n;
    scr_gnt_q  <= dt_scr_gnt;
    scr_pos_q  <= {scr_dt_bank, scr_dt_row};
  end

  always_comb begin
    if (scr_live_q && rst_n && !scr_gnt_q) assume ({scr_dt_bank, scr_dt_row} == scr_pos_q);
  end

  // REPLAYS
  // Replays come nine or more cycles apart. The squash empties R and E1, so
  // the core asks for no bank in the four cycles from cm_replay. After that
  // the core may ask late or not at all, because the replayed access may
  // wait for an older store, and for banks outside the kept set. An access
  // that has asked and lost holds in E1 and asks again with the same banks,
  // since no squash comes before the replayed bundle reaches C. A data TCM
  // repair follows cm_replay in the next cycle or not at all.
  logic [3:0] replay_step_q;  // cycles since cm_replay, saturating
  logic       core_lost_q;
  logic       core_req_q;
  logic       keep_q;
  logic       sb_wait_q;

  always_ff @(posedge clk) begin
    if (!started_q || !rst_n) replay_step_q <= 4'd15;
    else if (cm_replay) replay_step_q <= 4'd1;
    else if (replay_step_q != 4'd15) replay_step_q <= replay_step_q + 4'd1;
    core_lost_q <= rst_n && ls_core_req_r && !dt_core_win_r;
    core_req_q  <= rst_n && ls_core_req_r;
    keep_q      <= u_dtcm.replay_keep_q != 16'd0;
    sb_wait_q   <= rst_n && ls_sb_wait_e1;
  end

  wire replay_empty = cm_replay || (replay_step_q >= 4'd1 && replay_step_q <= 4'd3);

  // An access that waits for older stores did not ask in the cycle before
  // and stops waiting by asking, and one that asked and lost asks again.
  always_comb begin
    if (started_q && rst_n) begin
      if (cm_replay) assume (replay_step_q >= 4'd9);
      if (replay_empty) assume (!ls_core_req_r);
      if (core_lost_q && keep_q) assume (ls_core_req_r && ls_core_bank_r == core_bank_q);
      if (ls_sb_wait_e1) assume (!core_req_q && replay_step_q >= 4'd5 && replay_step_q != 4'd15);
      if (sb_wait_q && !ls_sb_wait_e1) assume (core_req_q);
    end
  end

`ifdef UPSETS
  ldsp_request_rule #(
      .W  (14),
      .GAP(8)
  ) u_repair_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (rp_dt_req),
      .gnt    (dt_rp_gnt),
      .payload({rp_dt_bank, rp_dt_row})
  );

  // The repaired word is one that the replayed access reads, and an access
  // with a repaired word asks for exactly the banks kept for it. Its first
  // pass read those banks, so no older store is left for it to wait for.
  logic replay_repair_q;

  always_ff @(posedge clk) begin
    if (!started_q || !rst_n || cm_replay) replay_repair_q <= 1'b0;
    else if (rp_dt_req && !u_repair_rule.pending_q) replay_repair_q <= 1'b1;
  end

  always_comb begin
    if (started_q && rst_n && rp_dt_req && !u_repair_rule.pending_q)
      assume (replay_step_q == 4'd1 && u_dtcm.replay_bank_q[rp_dt_bank]);
    if (started_q && rst_n && replay_repair_q && ls_core_req_r && u_dtcm.core_inside)
      assume (ls_core_bank_r == u_dtcm.replay_keep_q);
    if (started_q && rst_n && replay_repair_q) assume (!ls_sb_wait_e1);
  end

  ldsp_request_rule #(
      .W  (53),
      .GAP(8)
  ) u_inject_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (ij_dt_req),
      .gnt    (dt_ij_gnt),
      .payload({ij_dt_bank, ij_dt_row, ij_dt_mask})
  );
`else
  // Without upsets nothing is corrected, so no bundle replays.
  always_comb begin
    if (started_q) assume (!rp_dt_req && !ij_dt_req && u_dtcm.done_ce == 16'd0 && !cm_replay);
  end
`endif

  // LONGEST WAIT
  // The proof bounds the wait by the specification's limit. This cover shows a
  // beat that waits three cycles, and with upsets longer waits are reachable.
  c_longest_dma_wait :
  cover property (@(posedge clk) disable iff (!rst_n) u_dtcm.u_dtcm_arb_prop.dma_wait_q == 5'd3);

  // A replayed access that loses twice, to the repair or to a write started
  // before it asked, still wins the third decision.
  c_replay_third_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_dtcm.u_dtcm_arb_prop.kept_lost_q == 2'd2 && u_dtcm.u_dtcm_arb_prop.kept_ask && dt_core_win_r);

endmodule
