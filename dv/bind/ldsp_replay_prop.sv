// Replay progress, each property one clocked expression so that SymbiYosys proves the same text.
module ldsp_replay_prop (
    input logic clk,
    input logic rst_n,
    input logic cm_replay,
    input logic cm_trc_replay,
    input logic cm_replay_hold,
    input logic cm_squash,
    input logic cm_commit_c,
    input logic cm_trc_trap,
    input logic cm_trc_irq,
    input logic cm_trc_refetch,
    input logic cm_fatal_ev,
    input logic cm_halted,
    input logic iss_v_c,
    input logic e1_hold
);

  // A replayed bundle is back in C this many cycles after its squash, plus E1 holds. The
  // squash acts a cycle after the decision and the replay fetch a cycle after that, so the
  // bundle is back 8 cycles after the squash, or 9 when a program TCM read-modify-write
  // granted before the squash still holds its line bank.
  localparam int ReturnCycles = 9;
  localparam int ReplayLimit = 2;

  // Cycles since the last squash of the hold, E1 holds left out
  logic [5:0] age_q;
  logic       waiting_q;
  // Cycles of the whole hold, E1 holds left out, and replays in it
  logic [6:0] total_q;
  logic [1:0] replays_q;

  // The hold of one bundle ends when it commits or traps. A new replay may
  // start the next hold in the cycle after, so every count restarts there.
  wire        outcome = cm_commit_c || cm_trc_trap || cm_fatal_ev;
  wire        idle = !cm_replay_hold || outcome;
  wire        restart = cm_replay_hold && cm_squash;
  wire        back = cm_replay_hold && waiting_q && iss_v_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= 6'd0;
      waiting_q <= 1'b0;
      total_q <= 7'd0;
      replays_q <= 2'd0;
    end else begin
      if (idle) age_q <= 6'd0;
      else if (restart) age_q <= 6'd1;
      else if (!e1_hold && age_q != 6'd63) age_q <= age_q + 6'd1;

      if (idle) waiting_q <= 1'b0;
      else if (restart) waiting_q <= 1'b1;
      else if (back) waiting_q <= 1'b0;

      // A refetch follows an upset, so the whole hold is counted from there.
      if (idle || cm_trc_refetch) total_q <= 7'd0;
      else if (!e1_hold && total_q != 7'd127) total_q <= total_q + 7'd1;

      if (idle) replays_q <= 2'd0;
      else if (cm_replay && replays_q != 2'd3) replays_q <= replays_q + 2'd1;
    end
  end

  // NOTHING OVERTAKES A REPLAY
  // Every bundle in C during the hold commits, traps, replays or is refetched,
  // unless the squash of the cycle before removes it, and no interrupt or halt
  // request is taken before it.
  p_replay_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cm_replay_hold && iss_v_c && !cm_halted && !cm_squash) ||
      outcome || cm_trc_replay || cm_trc_refetch);

  p_replay_no_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) !(cm_replay_hold && cm_trc_irq));

  // BOUNDS
  p_replay_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(waiting_q && cm_replay_hold && age_q >= 6'(ReturnCycles)) || iss_v_c);

  p_replay_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !cm_replay || replays_q < 2'(ReplayLimit));

  // The hold starts with the replay decision, one cycle ahead of its squash.
  p_replay_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    total_q <= 7'(ReplayLimit * (ReturnCycles + 1)));

endmodule

`ifndef FORMAL
bind ldsp_core ldsp_replay_prop u_replay_prop (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .cm_replay     (cm_replay),
    .cm_trc_replay (cm_trc_replay),
    .cm_replay_hold(cm_replay_hold),
    .cm_squash     (cm_squash),
    .cm_commit_c   (cm_commit_c),
    .cm_trc_trap   (cm_trc_trap),
    .cm_trc_irq    (cm_trc_irq),
    .cm_trc_refetch(cm_trc_refetch),
    .cm_fatal_ev   (cm_fatal_ev),
    .cm_halted     (cm_halted),
    .iss_v_c       (iss_v_c),
    .e1_hold       (ls_hold_e1)
);
`endif
