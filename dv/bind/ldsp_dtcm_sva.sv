// Bound checks for the data TCM arbiter, its grant registers, the read-modify-write holds and the repair slots.
module ldsp_dtcm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ls_core_req_r,
    input logic [15:0] ls_core_bank_r,
    input logic        core_win,
    input logic        ls_core_req_e1,
    input logic [15:0] ls_core_bank_e1,
    input logic        dt_core_gnt_e1,
    input logic        ls_drn_next_req,
    input logic [15:0] ls_drn_next_bank,
    input logic [15:0] ls_drn_next_part,
    input logic        drn_win,
    input logic        drn_win_any,
    input logic        ls_drn_req,
    input logic [15:0] ls_drn_bank,
    input logic        dt_drn_gnt,
    input logic        axi_dt_req,
    input logic        axi_dt_we,
    input logic [ 7:0] axi_dt_wstrb,
    input logic [15:0] dma_mask,
    input logic        dma_read_blocked,
    input logic        dt_dma_gnt,
    input logic        dt_dma_rsp,
    input logic        dma_retry,
    input logic        dma_aged,
    input logic        dma_win,
    input logic        dma_win_any,
    input logic [15:0] dma_part_mask,
    input logic [15:0] rep_here,
    input logic [15:0] rep_claim,
    input logic [15:0] dfix_gnt_q,
    input logic [15:0] sfix_gnt_q,
    input logic [15:0] dfix_win,
    input logic [15:0] sfix_win,
    input logic        dt_ij_gnt,
    input logic        ij_win,
    input logic [15:0] ij_mask,
    input logic        dt_scr_gnt,
    input logic [15:0] scr_mask,
    input logic        dt_scr_rsp,
    input logic [15:0] dfix_v,
    input logic [15:0] dfix_set,
    input logic [15:0] dfix_same_row,
    input logic [15:0] sfix_v,
    input logic [15:0] sfix_set,
    input logic [15:0] rmw_hold,
    input logic [15:0] rmw_hold_next,
    input logic [15:0] core_kept,         // banks of a core request inside those kept for a replay
    input logic [15:0] replay_first,      // kept banks on which no read-modify-write starts
    input logic [15:0] rmw_write,
    input logic [15:0] bank_en
);

  // BANKS OWNED IN THIS CYCLE
  wire [15:0] core_owned = dt_core_gnt_e1 ? ls_core_bank_e1 : 16'd0;
  wire [15:0] drn_owned = dt_drn_gnt ? ls_drn_bank : 16'd0;
  wire [15:0] dma_owned = dt_dma_gnt ? dma_mask : 16'd0;
  wire [15:0] ij_owned = dt_ij_gnt ? ij_mask : 16'd0;
  wire [15:0] scr_owned = dt_scr_gnt ? scr_mask : 16'd0;
  wire [15:0] fix_owned = rep_here | dfix_gnt_q | sfix_gnt_q;
  wire [15:0] any_owned = core_owned | drn_owned | dma_owned | ij_owned | scr_owned | fix_owned;

  // BANKS CLAIMED FOR THE NEXT CYCLE
  wire [15:0] core_claim = core_win ? ls_core_bank_r : 16'd0;
  wire [15:0] drn_claim = drn_win_any ? ls_drn_next_bank : 16'd0;
  wire [15:0] ij_claim = ij_win ? ij_mask : 16'd0;
  wire [15:0] fix_claim = rep_claim | dfix_win | sfix_win;

  // A DMA write word with no strobes leaves its bank idle.
  wire [15:0] dma_strobe_banks = {8{|axi_dt_wstrb[7:4], |axi_dt_wstrb[3:0]}};
  wire [15:0] dma_active = dma_owned & (axi_dt_we ? dma_strobe_banks : 16'hffff);

  function automatic bit one_owner(input logic [15:0] owners[8]);
    for (int b = 0; b < 16; b++) begin
      int count = 0;
      for (int k = 0; k < 8; k++) count += owners[k][b];
      if (count > 1) return 0;
    end
    return 1;
  endfunction

  logic [15:0] owners[8];
  assign owners[0] = core_owned;
  assign owners[1] = drn_owned;
  assign owners[2] = dma_owned;
  assign owners[3] = ij_owned;
  assign owners[4] = scr_owned;
  assign owners[5] = rep_here;
  assign owners[6] = dfix_gnt_q;
  assign owners[7] = sfix_gnt_q;

  // ONE OWNER PER BANK
  a_one_grant_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) one_owner(owners));

  a_hold_keeps_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_hold & any_owned) == 16'd0);

  a_hold_writes_last :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_write & ~rmw_hold) == 16'd0);

  a_hold_known_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_hold == $past(rmw_hold_next));

  // GRANT REGISTERS
  // Every grant in this cycle was decided in the cycle before.
  a_core_grant_registered :
  assert property (@(posedge clk) disable iff (!rst_n) dt_core_gnt_e1 |-> $past(
      core_win
  ) && ls_core_bank_e1 == $past(
      ls_core_bank_r
  ));

  a_drain_grant_registered :
  assert property (@(posedge clk) disable iff (!rst_n) dt_drn_gnt |-> $past(
      drn_win_any
  ) && ls_drn_bank == $past(
      ls_drn_next_bank
  ));

  // WHOLE OR NOTHING
  // Every bank works for exactly the granted requesters and the held writes.
  a_banks_match_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_en == (core_owned | drn_owned | dma_active | ij_owned | scr_owned | fix_owned | rmw_write));

  a_core_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    dt_core_gnt_e1 |-> (ls_core_bank_e1 & (bank_en & ~core_owned)) == 16'd0);

  a_drain_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    dt_drn_gnt |-> (ls_drn_bank & (bank_en & ~drn_owned)) == 16'd0);

  // DECISION FOR THE NEXT CYCLE
  wire [15:0] dma_reserved = dma_retry || dma_aged ? dma_mask : 16'd0;
  wire [15:0] core_waiting = ls_core_req_r && !core_win ? ls_core_bank_r : 16'd0;

  a_claims_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((core_claim & drn_claim) | ((core_claim | drn_claim) & (fix_claim | ij_claim)) |
     ((dma_win_any ? dma_mask : 16'd0) & (core_claim | drn_claim | fix_claim | ij_claim)) |
     ((core_claim | drn_claim | fix_claim | ij_claim) & rmw_hold_next)) == 16'd0);

  a_core_denial_justified :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_core_req_r && !core_win |->
      (ls_core_bank_r & (rmw_hold_next | fix_claim | ij_claim | drn_claim | dma_reserved)) != 16'd0);

  a_drain_denial_justified :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_drn_next_req && !drn_win_any |->
      ((ls_drn_next_bank & (rmw_hold_next | fix_claim | ij_claim | core_claim |
                            (dma_win ? dma_mask : 16'd0) | (dma_win_any ? dma_mask : 16'd0) |
                            dma_reserved | core_kept)) |
       (ls_drn_next_part & (core_waiting | replay_first))) != 16'd0);

  // A waiting core access sees no new read-modify-write from below it on its banks.
  a_core_wait_blocks_rmw :
  assert property (@(posedge clk) disable iff (!rst_n)
    (core_waiting & ((dma_win ? dma_part_mask : 16'd0) | (drn_win ? ls_drn_next_part : 16'd0))) ==
      16'd0);

  // REPAIR SLOTS
  // A finding never lands on a slot that holds another word.
  a_dma_slot_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfix_set & dfix_v & ~dfix_gnt_q & ~dfix_same_row) == 16'd0);

  // A slot waits at most a hold, a repair and the banks kept for a replay.
  a_dma_slot_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfix_v != 16'd0) |-> ##[0:11] (dfix_gnt_q != 16'd0));

  a_scrub_slot_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) (sfix_set & sfix_v) == 16'd0);

  a_scrub_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_scr_gnt |-> ##2 dt_scr_rsp);

  a_scrub_response_only_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) dt_scr_rsp |-> $past(dt_scr_gnt, 2));

  // DMA WAIT BOUND
  a_dma_retry_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_retry && !dma_read_blocked &&
      (dma_mask & (rmw_hold_next | fix_claim | ij_claim | core_kept)) == 16'd0 &&
      (dma_part_mask & replay_first) == 16'd0 |-> dma_win_any);

  a_dma_aged_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_aged && (dma_mask & (rmw_hold_next | rep_claim | core_kept)) == 16'd0 &&
      (dma_part_mask & replay_first) == 16'd0 |-> dma_win_any);

  // A waiting retry keeps its banks, so no lower requester can start an RMW
  // there. Only a replayed core access takes its kept banks from them.
  a_dma_retry_reserves :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_retry || dma_aged |-> (((core_claim & ~core_kept) | drn_claim) & dma_mask) == 16'd0);

  a_scrub_leaves_dma_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    dt_scr_gnt && axi_dt_req |-> (scr_mask & dma_mask) == 16'd0);

  a_dma_aged_reserves :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_aged |-> ((dfix_win | sfix_win | ij_claim) & dma_mask) == 16'd0);

  int dma_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_wait <= 0;
    else if (!axi_dt_req || dt_dma_gnt) dma_wait <= 0;
    else dma_wait <= dma_wait + 1;
  end

  a_dma_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) axi_dt_req && dma_wait >= 16 |-> dt_dma_gnt);

  a_dma_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_dma_gnt |-> ##2 dt_dma_rsp);

  a_dma_response_only_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) dt_dma_rsp |-> $past(dt_dma_gnt, 2));

endmodule

// Bound checks for one bank's held operations.
module ldsp_dbank_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        op_repair_i,
    input logic        op_inject_i,
    input logic        op_rmw_i,
    input logic        hold_o,
    input logic        captured_v,
    input logic        captured_repair,
    input logic        captured_inject,
    input logic        old_ce,
    input logic        sram_we,
    input logic [38:0] sram_wdata,
    input logic [38:0] captured_raw,
    input logic [38:0] captured_code
);

  a_held_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_repair_i || op_inject_i || op_rmw_i |=> hold_o ##1 hold_o);

  a_repair_writes_only_correctable :
  assert property (@(posedge clk) disable iff (!rst_n)
    captured_v && captured_repair |-> sram_we == old_ce);

  a_repair_write_after_its_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    captured_v && captured_repair && sram_we |-> $past(
      op_repair_i, 2
  ));

  a_inject_writes_flipped_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
    captured_v && captured_inject |-> sram_we && sram_wdata == (captured_raw ^ captured_code));

endmodule

bind ldsp_dbank ldsp_dbank_sva u_dbank_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .op_repair_i    (op_repair_i),
    .op_inject_i    (op_inject_i),
    .op_rmw_i       (op_rmw_i),
    .hold_o         (hold_o),
    .captured_v     (captured_v),
    .captured_repair(captured_repair),
    .captured_inject(captured_inject),
    .old_ce         (old_ce),
    .sram_we        (sram_we),
    .sram_wdata     (sram_wdata),
    .captured_raw   (captured_raw),
    .captured_code  (captured_code)
);

bind ldsp_dtcm ldsp_dtcm_sva u_dtcm_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ls_core_req_r(ls_core_req_r),
    .ls_core_bank_r(ls_core_bank_r),
    .core_win(core_win),
    .ls_core_req_e1(ls_core_req_e1),
    .ls_core_bank_e1(ls_core_bank_e1),
    .dt_core_gnt_e1(dt_core_gnt_e1),
    .ls_drn_next_req(ls_drn_next_req),
    .ls_drn_next_bank(ls_drn_next_bank),
    .ls_drn_next_part(ls_drn_next_part),
    .drn_win(drn_win),
    .drn_win_any(drn_win_any),
    .ls_drn_req(ls_drn_req),
    .ls_drn_bank(ls_drn_bank),
    .dt_drn_gnt(dt_drn_gnt),
    .axi_dt_req(axi_dt_req),
    .axi_dt_we(axi_dt_we),
    .axi_dt_wstrb(axi_dt_wstrb),
    .dma_mask(dma_mask),
    .dma_read_blocked(dma_read_blocked),
    .dt_dma_gnt(dt_dma_gnt),
    .dt_dma_rsp(dt_dma_rsp),
    .dma_retry(dma_retry),
    .dma_aged(dma_aged),
    .dma_win(dma_win),
    .dma_win_any(dma_win_any),
    .dma_part_mask(dma_part_mask),
    .rep_here(rep_here),
    .rep_claim(rep_claim),
    .dfix_gnt_q(dfix_now),
    .sfix_gnt_q(sfix_now),
    .dfix_win(dfix_win_kept),
    .sfix_win(sfix_win_kept),
    .dt_ij_gnt(dt_ij_gnt),
    .ij_win(ij_win_kept),
    .ij_mask(ij_mask),
    .dt_scr_gnt(dt_scr_gnt),
    .scr_mask(scr_mask),
    .dt_scr_rsp(dt_scr_rsp),
    .dfix_v(dfix_v),
    .dfix_set(dfix_set),
    .dfix_same_row(dfix_same_row),
    .sfix_v(sfix_v),
    .sfix_set(sfix_set),
    .rmw_hold(rmw_hold),
    .rmw_hold_next(rmw_hold_next),
    .core_kept(core_kept),
    .replay_first(replay_first),
    .rmw_write({
      g_bank[15].u_bank.rmw_write,
      g_bank[14].u_bank.rmw_write,
      g_bank[13].u_bank.rmw_write,
      g_bank[12].u_bank.rmw_write,
      g_bank[11].u_bank.rmw_write,
      g_bank[10].u_bank.rmw_write,
      g_bank[9].u_bank.rmw_write,
      g_bank[8].u_bank.rmw_write,
      g_bank[7].u_bank.rmw_write,
      g_bank[6].u_bank.rmw_write,
      g_bank[5].u_bank.rmw_write,
      g_bank[4].u_bank.rmw_write,
      g_bank[3].u_bank.rmw_write,
      g_bank[2].u_bank.rmw_write,
      g_bank[1].u_bank.rmw_write,
      g_bank[0].u_bank.rmw_write
    }),
    .bank_en({
      g_bank[15].u_bank.sram_en,
      g_bank[14].u_bank.sram_en,
      g_bank[13].u_bank.sram_en,
      g_bank[12].u_bank.sram_en,
      g_bank[11].u_bank.sram_en,
      g_bank[10].u_bank.sram_en,
      g_bank[9].u_bank.sram_en,
      g_bank[8].u_bank.sram_en,
      g_bank[7].u_bank.sram_en,
      g_bank[6].u_bank.sram_en,
      g_bank[5].u_bank.sram_en,
      g_bank[4].u_bank.sram_en,
      g_bank[3].u_bank.sram_en,
      g_bank[2].u_bank.sram_en,
      g_bank[1].u_bank.sram_en,
      g_bank[0].u_bank.sram_en
    })
);
