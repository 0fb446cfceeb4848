// Bound checks for commit: write gating, squash, successor PC and run state.
module ldsp_commit_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cm_commit_c,
    input logic        cm_squash,
    input logic [ 6:0] cm_squash_copies,
    input logic        squash_next,
    input logic [14:0] cm_restart_pc,
    input logic        cm_halted,
    input logic        cm_fatal,
    input logic        dec_v_r,
    input logic        iss_v_e1,
    input logic        iss_v_e2,
    input logic        iss_v_e3,
    input logic        iss_v_c,
    input logic [ 3:0] srf_we,
    input logic [ 1:0] vrf_we,
    input logic        acc_we,
    input logic [18:0] cr_we,
    input logic        cm_trc_v,
    input logic        cm_trc_commit,
    input logic        cm_trc_trap,
    input logic        cm_trc_irq,
    input logic        cm_trc_refetch,
    input logic        cm_trc_st_v,
    input logic [14:0] cm_trc_pc,
    input logic [14:0] cm_trc_next_pc
);

  // ARCHITECTURAL WRITES
  a_file_write_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((|srf_we) || (|vrf_we) || acc_we || cm_trc_st_v) |-> cm_commit_c);

  // Trap entry and a start from halt also write control state, and both squash.
  a_ctrl_write_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (|cr_we) |-> (cm_commit_c || squash_next));

  // SQUASH
  a_squash_one_cycle_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) squash_next |=> cm_squash);

  a_squash_masks_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) cm_squash |-> !cm_commit_c && !cm_trc_v);

  a_squash_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) cm_squash_copies == {7{cm_squash}});

  a_squash_empties_younger :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_squash |=> !dec_v_r && !iss_v_e1 && !iss_v_e2 && !iss_v_e3 && !iss_v_c);

  // SUCCESSOR PC
  // A shadow of the next PC follows the trace and every restart.
  logic [14:0] expected_pc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected_pc_q <= 15'd0;
    else if (cm_squash) expected_pc_q <= cm_restart_pc;
    else if (cm_trc_v) expected_pc_q <= cm_trc_next_pc;
  end

  a_commit_pc_is_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_commit_c |-> (cm_trc_pc == expected_pc_q));

  // RUN STATE
  a_no_commit_while_halted :
  assert property (@(posedge clk) disable iff (!rst_n) cm_commit_c |-> !cm_halted);

  a_trap_excludes_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cm_commit_c && (cm_trc_trap || cm_trc_irq || cm_trc_refetch)));

  a_trace_matches_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cm_trc_commit == cm_commit_c);

  a_fatal_is_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cm_fatal |=> cm_fatal && cm_halted);

endmodule

bind ldsp_core ldsp_commit_sva u_commit_sva (
    .clk(clk),
    .rst_n(core_rst_n),
    .cm_commit_c(cm_commit_c),
    .cm_squash(cm_squash),
    .cm_squash_copies({
      cm_squash_fetch,
      cm_squash_decode,
      cm_squash_issue,
      cm_squash_scalar,
      cm_squash_vmac,
      cm_squash_valu,
      cm_squash_lsu
    }),
    .squash_next(u_commit.squash_next),
    .cm_restart_pc(cm_restart_pc),
    .cm_halted(cm_halted),
    .cm_fatal(cm_fatal),
    .dec_v_r(dec_v_r),
    .iss_v_e1(iss_v_e1),
    .iss_v_e2(iss_v_e2),
    .iss_v_e3(iss_v_e3),
    .iss_v_c(iss_v_c),
    .srf_we(srf_we),
    .vrf_we(vrf_we),
    .acc_we(vm_acc_we_c),
    .cr_we(u_commit.cr_we),
    .cm_trc_v(cm_trc_v),
    .cm_trc_commit(cm_trc_commit),
    .cm_trc_trap(cm_trc_trap),
    .cm_trc_irq(cm_trc_irq),
    .cm_trc_refetch(cm_trc_refetch),
    .cm_trc_st_v(cm_trc_st_v),
    .cm_trc_pc(cm_trc_pc),
    .cm_trc_next_pc(cm_trc_next_pc)
);
