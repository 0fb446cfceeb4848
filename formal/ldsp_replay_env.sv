// Environment of the replay proof: the pipeline returns a squashed bundle to C within the specified cycles.
module ldsp_replay_env (
    input logic        clk,
    input logic        rst_n,
    input logic        cm_replay,
    input logic        cm_trc_replay,
    input logic        cm_replay_hold,
    input logic        cm_squash,
    input logic        cm_commit_c,
    input logic        cm_trc_trap,
    input logic        cm_trc_irq,
    input logic        cm_trc_refetch,
    input logic        cm_fatal_ev,
    input logic        cm_halted,
    input logic [14:0] cm_pc,
    input logic        iss_v_c,
    input logic [14:0] iss_pc_c,
    input logic        iss_par_err_c,
    input logic        sc_par_err_c,
    input logic        ls_par_err_c,
    input logic        vm_par_err_c,
    input logic        va_par_err_c,
    input logic        ij_ctrl_fire
);

  // The proof script makes this a free input.
  logic e1_hold;

  ldsp_replay_prop u_replay_prop (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .e1_hold       (e1_hold)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // NO NEW UPSETS
  // No control word is flipped, and a bundle back from a replay carries no
  // parity error and the committed PC. Read errors stay free, so a further
  // correctable or uncorrectable word replays or traps.
  wire returning = cm_replay_hold && u_replay_prop.waiting_q;

  always_comb begin
    if (started_q) assume (!ij_ctrl_fire);
    if (started_q && returning && iss_v_c)
      assume (iss_pc_c == cm_pc && !iss_par_err_c && !sc_par_err_c && !ls_par_err_c &&
              !vm_par_err_c && !va_par_err_c);
  end

  // PIPELINE RETURN
  // After a squash the pipeline is empty until the bundle is back in C, at
  // most nine cycles later plus E1 holds.
  always_comb begin
    if (started_q && returning && !iss_v_c) assume (u_replay_prop.age_q < 6'd9);
  end

  // LONGEST HOLD
  // A bundle found correctable three times traps after two replays, each
  // back in C nine cycles after its decision.
  c_longest_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_replay_prop.total_q == 7'd18 && cm_trc_trap);

endmodule

bind ldsp_commit ldsp_replay_env u_replay_env (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .cm_pc         (cm_pc),
    .iss_v_c       (iss_v_c),
    .iss_pc_c      (iss_pc_c),
    .iss_par_err_c (iss_par_err_c),
    .sc_par_err_c  (sc_par_err_c),
    .ls_par_err_c  (ls_par_err_c),
    .vm_par_err_c  (vm_par_err_c),
    .va_par_err_c  (va_par_err_c),
    .ij_ctrl_fire  (ij_ctrl_fire)
);
