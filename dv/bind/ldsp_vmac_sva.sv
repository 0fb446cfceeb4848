// Bound checks for the vector MAC: accumulator forwarding and commit rules.
module ldsp_vmac_sva (
    input logic             clk,
    input logic             rst_n,
    input logic             cm_squash,
    input logic             cm_commit_c,
    input logic             ls_hold_e1,
    input logic             vm_v_e1,
    input logic             vm_v_e3,
    input logic [      1:0] acc_idx_e3,
    input logic             reads_e3,
    input logic             adds_e3,
    input logic [     15:0] active_e3,
    input logic             read_err_e3,
    input logic [16*40-1:0] addend_e3,
    input logic             vm_v_c,
    input logic             vm_awr_c,
    input logic [      1:0] vm_acc_idx_q,
    input logic [16*40-1:0] vm_acc_res_c,
    input logic             vm_acc_we_c,
    input logic [      1:0] vm_acc_idx_c,
    input logic [16*40-1:0] vm_acc_data_c,
    input logic             vm_vrd_we_c,
    input logic             vm_aerr_ce_c,
    input logic             vm_aerr_ue_c,
    input logic             vm_busy_e1
);

  // ARCHITECTURAL ACCUMULATORS
  // The checker keeps its own copy of the committed accumulators, so the
  // addend check does not depend on the forwarding logic or the file.
  logic [16*40-1:0] shadow_q[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 4; index++) begin
        shadow_q[index] <= '0;
      end
    end else if (vm_acc_we_c) begin
      shadow_q[vm_acc_idx_c] <= vm_acc_data_c;
    end
  end

  // The only older write still in flight when an operation is in E3 is the
  // one in C.
  logic [16*40-1:0] expected_addend;

  assign expected_addend = (vm_v_c && vm_awr_c && (vm_acc_idx_q == acc_idx_e3))
                         ? vm_acc_res_c : shadow_q[acc_idx_e3];

  // ADDEND
  // Lanes that the operation replaces are left out, and so is a read with an
  // error. The file returns raw lanes, and that bundle replays or traps.
  logic [15:0] lane_used;
  logic [15:0] lane_match;

  always_comb begin
    for (int lane = 0; lane < 16; lane++) begin
      lane_used[lane]  = reads_e3 && (!active_e3[lane] || adds_e3);
      lane_match[lane] = addend_e3[lane*40+:40] == expected_addend[lane*40+:40];
    end
  end

  a_addend_architectural :
  assert property (@(posedge clk) disable iff (!rst_n || cm_squash)
    vm_v_e3 && !read_err_e3 |-> ((lane_used & ~lane_match) == 16'd0));

  // COMMIT
  a_acc_write_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n) vm_acc_we_c |-> cm_commit_c);

  a_acc_write_from_c :
  assert property (@(posedge clk) disable iff (!rst_n) vm_acc_we_c |-> vm_v_c && vm_awr_c);

  a_write_or_readout :
  assert property (@(posedge clk) disable iff (!rst_n) !(vm_awr_c && vm_vrd_we_c));

  a_vrd_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) vm_vrd_we_c |-> vm_v_c);

  // READ ERRORS
  a_error_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (vm_aerr_ce_c || vm_aerr_ue_c) |-> vm_v_c);

  a_error_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(vm_aerr_ce_c && vm_aerr_ue_c));

  // BUSY COUNT
  a_busy_leaves_e1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    vm_busy_e1 |-> vm_v_e1 && !ls_hold_e1 && !cm_squash);

  // SQUASH
  a_squash_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_squash |=> !vm_v_e1 && !vm_v_e3 && !vm_v_c);

endmodule

bind ldsp_vmac ldsp_vmac_sva u_vmac_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cm_squash    (cm_squash),
    .cm_commit_c  (cm_commit_c),
    .ls_hold_e1   (ls_hold_e1),
    .vm_v_e1      (vm_v_e1),
    .vm_v_e3      (vm_v_e3),
    .acc_idx_e3   (acc_idx_e3),
    .reads_e3     (vm_ctl_e3[CTL_RD]),
    .adds_e3      (vm_ctl_e3[CTL_ADD]),
    .active_e3    (vm_active_e3),
    .read_err_e3  (vm_ace_e3 || vm_aue_e3),
    .addend_e3    (addend_e3),
    .vm_v_c       (vm_v_c),
    .vm_awr_c     (vm_awr_c),
    .vm_acc_idx_q (vm_acc_idx_q),
    .vm_acc_res_c (vm_acc_res_c),
    .vm_acc_we_c  (vm_acc_we_c),
    .vm_acc_idx_c (vm_acc_idx_c),
    .vm_acc_data_c(vm_acc_data_c),
    .vm_vrd_we_c  (vm_vrd_we_c),
    .vm_aerr_ce_c (vm_aerr_ce_c),
    .vm_aerr_ue_c (vm_aerr_ue_c),
    .vm_busy_e1   (vm_busy_e1)
);
