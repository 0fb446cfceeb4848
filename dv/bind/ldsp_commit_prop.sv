// Commit atomicity, each property one clocked expression so that SymbiYosys proves the same text.
module ldsp_commit_prop (
    input logic        clk,
    input logic        rst_n,
    input logic        cm_commit_c,
    input logic [ 3:0] srf_we,
    input logic [ 3:0] srf_want,
    input logic [ 1:0] vrf_we,
    input logic        vrf_want,
    input logic        acc_we,
    input logic        acc_want,
    input logic        st_commit,
    input logic        st_want,
    input logic [18:0] cr_we,
    input logic        entry_write,
    input logic        loop_set,
    input logic        loop_lvl
);

  `include "ldsp_isa.vh"

  localparam logic [18:0] EntryWords = (19'd1 << 18) | (19'd1 << LDSP_CR_STATUS) |
      (19'd1 << LDSP_CR_EPC) | (19'd1 << LDSP_CR_CAUSE);
  localparam logic [18:0] Loop0Words = (19'd1 << LDSP_CR_LS0) | (19'd1 << LDSP_CR_LE0) |
      (19'd1 << LDSP_CR_LC0);
  localparam logic [18:0] Loop1Words = (19'd1 << LDSP_CR_LS1) | (19'd1 << LDSP_CR_LE1) |
      (19'd1 << LDSP_CR_LC1);

  wire [18:0] loop_words = loop_lvl ? Loop1Words : Loop0Words;

  // NOTHING WITHOUT COMMIT
  p_file_writes_need_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_commit_c || (srf_we == 4'd0 && vrf_we == 2'd0 && !acc_we && !st_commit));

  // Trap entry and a start from halt write the PC and trap state, never a bundle's result.
  p_ctrl_writes_need_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_commit_c || (cr_we & ~EntryWords) == 19'd0);

  p_entry_excludes_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(cm_commit_c && entry_write));

  // EVERYTHING AT COMMIT
  p_file_writes_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cm_commit_c ||
      (srf_we == srf_want && vrf_we[0] == vrf_want && acc_we == acc_want && st_commit == st_want));

  p_loop_setup_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cm_commit_c && loop_set) || (cr_we & loop_words) == loop_words);

  p_pc_written_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !cm_commit_c || cr_we[18]);

endmodule

bind ldsp_core ldsp_commit_prop u_commit_prop (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .cm_commit_c(cm_commit_c),
    .srf_we     (srf_we),
    .srf_want   ({va_sres_we_c, ls_ptr_we_c, ls_ld_we_c, sc_res_we_c}),
    .vrf_we     (vrf_we),
    .vrf_want   (va_vres_we_c || ls_vld_we_c || vm_vrd_we_c),
    .acc_we     (vm_acc_we_c),
    .acc_want   (u_vmac.vm_awr_c),
    .st_commit  (u_lsu.ls_st_commit),
    .st_want    (ls_st_v_c),
    .cr_we      (u_commit.cr_we),
    .entry_write(u_commit.entry_write),
    .loop_set   (sc_loop_set_c),
    .loop_lvl   (sc_loop_lvl_c)
);
