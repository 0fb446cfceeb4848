// Bound checks for replay, the replay hold and the repair sequencer.
module ldsp_repair_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cm_replay,
    input logic        take_replay,
    input logic [ 3:0] cm_rep_array,
    input logic        cm_replay_hold,
    input logic        cm_squash,
    input logic        cm_commit_c,
    input logic [14:0] cm_restart_pc,
    input logic        cm_ev_valid,
    input logic        cm_ev_ue,
    input logic        cm_ev_trap,
    input logic        cm_fatal_ev,
    input logic        cm_trc_trap,
    input logic        cm_trc_irq,
    input logic [14:0] cm_trc_pc,
    input logic        take_halt,
    input logic [ 1:0] replay_count,
    input logic        dec_v_r,
    input logic        iss_v_e2,
    input logic        rp_srf_req,
    input logic        rp_vrf_req,
    input logic        rp_acc_req,
    input logic        srf_repair_we,
    input logic        srf_read_ce,
    input logic        srf_read_ue,
    input logic [38:0] srf_repair_word,
    input logic        vrf_repair_we,
    input logic        vrf_read_ce,
    input logic        vrf_read_ue,
    input logic [38:0] vrf_repair_word,
    input logic        acc_repair_we,
    input logic        acc_read_ce,
    input logic        acc_read_ue,
    input logic [46:0] acc_repair_word,
    input logic        ij_srf_fire,
    input logic        ij_vrf_fire,
    input logic        ij_acc_fire,
    input logic        rp_dt_req,
    input logic [ 3:0] rp_dt_bank,
    input logic [ 9:0] rp_dt_row,
    input logic        dt_rp_gnt,
    input logic        rp_pt_req,
    input logic [11:0] rp_pt_addr,
    input logic        pt_rp_gnt,
    input logic        queue_push,
    input logic        queue_full,
    input logic        queue_head_v
);

  localparam logic [3:0] ArrPtcm = 4'd1;
  localparam logic [3:0] ArrDtcm = 4'd7;

  // REPLAY AT COMMIT
  // The request and the squash leave commit one cycle after the decision.
  a_replay_request_registered :
  assert property (@(posedge clk) disable iff (!rst_n) take_replay |=> cm_replay);

  a_replay_squashes :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_replay |-> cm_squash && !cm_commit_c && !cm_trc_trap);

  a_replay_restarts_at_bundle :
  assert property (@(posedge clk) disable iff (!rst_n) cm_replay |-> cm_restart_pc == $past(
      cm_trc_pc
  ));

  a_replay_logged_without_trap :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_replay |-> cm_ev_valid && !cm_ev_ue && !cm_ev_trap);

  a_replay_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) replay_count <= 2'd2);

  a_replay_limit :
  assert property (@(posedge clk) disable iff (!rst_n) take_replay |-> replay_count < 2'd2);

  // REPLAY HOLD
  a_hold_starts_with_replay :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cm_replay_hold) |-> take_replay);

  a_hold_ends_at_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_replay_hold && !cm_commit_c && !cm_trc_trap && !cm_fatal_ev |=> cm_replay_hold);

  a_hold_clears_after_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_replay_hold && (cm_commit_c || cm_trc_trap || cm_fatal_ev) |=> !cm_replay_hold || take_replay);

  a_hold_blocks_halt_and_irq :
  assert property (@(posedge clk) disable iff (!rst_n) cm_replay_hold |-> !take_halt && !cm_trc_irq);

  // FLOP FILE REPAIRS
  wire flop_repair = rp_srf_req || rp_vrf_req || rp_acc_req;

  a_flop_repair_after_replay :
  assert property (@(posedge clk) disable iff (!rst_n) flop_repair |-> $past(cm_replay));

  a_one_flop_repair :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rp_srf_req, rp_vrf_req, rp_acc_req}
  ));

  a_flop_repair_in_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
    flop_repair |-> !dec_v_r && !iss_v_e2 && !cm_commit_c);

  a_srf_write_needs_ce :
  assert property (@(posedge clk) disable iff (!rst_n)
    srf_repair_we |-> rp_srf_req && srf_read_ce && !srf_read_ue);

  a_vrf_write_needs_ce :
  assert property (@(posedge clk) disable iff (!rst_n)
    vrf_repair_we |-> rp_vrf_req && vrf_read_ce && !vrf_read_ue);

  a_acc_write_needs_ce :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_repair_we |-> rp_acc_req && acc_read_ce && !acc_read_ue);

  // A clean or uncorrectable word is left exactly as found.
  a_srf_no_write_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_srf_req && !srf_repair_we && !ij_srf_fire |=> $stable(
      srf_repair_word
  ));

  a_vrf_no_write_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_vrf_req && !vrf_repair_we && !ij_vrf_fire |=> $stable(
      vrf_repair_word
  ));

  a_acc_no_write_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_acc_req && !acc_repair_we && !ij_acc_fire |=> $stable(
      acc_repair_word
  ));

  // TCM REPAIR REQUESTS
  a_one_tcm_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(rp_dt_req && rp_pt_req));

  a_dt_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_dt_req && !dt_rp_gnt |=> rp_dt_req && $stable(
      rp_dt_bank
  ) && $stable(
      rp_dt_row
  ));

  a_pt_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_pt_req && !pt_rp_gnt |=> rp_pt_req && $stable(
      rp_pt_addr
  ));

  a_tcm_replay_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_replay && (cm_rep_array == ArrDtcm || cm_rep_array == ArrPtcm) |=> queue_head_v);

  a_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && queue_full));

endmodule

bind ldsp_core ldsp_repair_sva u_repair_sva (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .cm_replay      (cm_replay),
    .take_replay    (u_commit.take_replay),
    .cm_rep_array   (cm_rep_array),
    .cm_replay_hold (cm_replay_hold),
    .cm_squash      (cm_squash),
    .cm_commit_c    (cm_commit_c),
    .cm_restart_pc  (cm_restart_pc),
    .cm_ev_valid    (cm_ev_valid),
    .cm_ev_ue       (cm_ev_ue),
    .cm_ev_trap     (cm_ev_trap),
    .cm_fatal_ev    (cm_fatal_ev),
    .cm_trc_trap    (cm_trc_trap),
    .cm_trc_irq     (cm_trc_irq),
    .cm_trc_pc      (cm_trc_pc),
    .take_halt      (u_commit.take_halt),
    .replay_count   (u_commit.replay_count_q),
    .dec_v_r        (dec_v_r),
    .iss_v_e2       (iss_v_e2),
    .rp_srf_req     (rp_srf_req),
    .rp_vrf_req     (rp_vrf_req),
    .rp_acc_req     (rp_acc_req),
    .srf_repair_we  (u_srf.repair_we),
    .srf_read_ce    (srf_rce[0]),
    .srf_read_ue    (srf_rue[0]),
    .srf_repair_word(u_srf.srf_mem_q[rp_srf_idx]),
    .vrf_repair_we  (u_vrf.repair_we),
    .vrf_read_ce    (u_vrf.port0_ce[rp_vrf_idx[2:0]]),
    .vrf_read_ue    (u_vrf.port0_ue[rp_vrf_idx[2:0]]),
    .vrf_repair_word(u_vrf.vrf_mem_q[rp_vrf_idx]),
    .acc_repair_we  (u_acc.repair_we),
    .acc_read_ce    (acc_rce[rp_acc_idx[3:0]]),
    .acc_read_ue    (acc_rue[rp_acc_idx[3:0]]),
    .acc_repair_word(u_acc.acc_mem_q[rp_acc_idx]),
    .ij_srf_fire    (ij_srf_fire),
    .ij_vrf_fire    (ij_vrf_fire),
    .ij_acc_fire    (ij_acc_fire),
    .rp_dt_req      (rp_dt_req),
    .rp_dt_bank     (rp_dt_bank),
    .rp_dt_row      (rp_dt_row),
    .dt_rp_gnt      (dt_rp_gnt),
    .rp_pt_req      (rp_pt_req),
    .rp_pt_addr     (rp_pt_addr),
    .pt_rp_gnt      (pt_rp_gnt),
    .queue_push     (u_repair.push),
    .queue_full     (u_repair.head_left && u_repair.tail_left),
    .queue_head_v   (u_repair.entry_v_q[0])
);
