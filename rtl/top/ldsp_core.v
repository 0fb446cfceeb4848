// Loughor-DSP core top level.
module ldsp_core #(
    parameter integer AXI_ID_W = 4
) (
    input clk,
    input rst_n,

    // AXI4 SLAVE
    input  [AXI_ID_W-1:0] s_axi_awid,
    input  [        31:0] s_axi_awaddr,
    input  [         7:0] s_axi_awlen,
    input  [         2:0] s_axi_awsize,
    input  [         1:0] s_axi_awburst,
    input                 s_axi_awvalid,
    output                s_axi_awready,
    input  [        63:0] s_axi_wdata,
    input  [         7:0] s_axi_wstrb,
    input                 s_axi_wlast,
    input                 s_axi_wvalid,
    output                s_axi_wready,
    output [AXI_ID_W-1:0] s_axi_bid,
    output [         1:0] s_axi_bresp,
    output                s_axi_bvalid,
    input                 s_axi_bready,
    input  [AXI_ID_W-1:0] s_axi_arid,
    input  [        31:0] s_axi_araddr,
    input  [         7:0] s_axi_arlen,
    input  [         2:0] s_axi_arsize,
    input  [         1:0] s_axi_arburst,
    input                 s_axi_arvalid,
    output                s_axi_arready,
    output [AXI_ID_W-1:0] s_axi_rid,
    output [        63:0] s_axi_rdata,
    output [         1:0] s_axi_rresp,
    output                s_axi_rlast,
    output                s_axi_rvalid,
    input                 s_axi_rready,

    // APB SLAVE
    input         psel,
    input         penable,
    input         pwrite,
    input  [11:0] paddr,
    input  [31:0] pwdata,
    output [31:0] prdata,
    output        pready,
    output        pslverr,

    // SYSTEM
    input  [7:0] irq_i,
    input        halt_i,
    input        run_i,
    output       err_irq_o,
    output       halted_o,
    output       fatal_o
);

  `include "ldsp_isa.vh"

  // RESET
  wire core_rst_n;
  wire port_rst_n;

  ldsp_reset_sync u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_rst_n_o(core_rst_n),
      .port_rst_n_o(port_rst_n)
  );

  // SYNCHRONIZERS
  wire [7:0] sync_irq;
  wire       sync_halt;
  wire       sync_run;

  ldsp_sync #(
      .WIDTH(10)
  ) u_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d_i  ({run_i, halt_i, irq_i}),
      .q_o  ({sync_run, sync_halt, sync_irq})
  );

  // FETCH
  wire          fe_req_f1;
  wire          fe_redirect_f1;
  wire [  10:0] fe_line_f1;
  wire [   9:0] fe_row_f1;
  wire          fe_seq_odd_f1;
  wire          pt_gnt_f1;
  wire [ 143:0] pt_line0_f2;
  wire [ 143:0] pt_line1_f2;
  wire          fe_v_d;
  wire [  14:0] fe_pc_d;
  wire [ 127:0] fe_syl_d;
  wire [   2:0] fe_len_d;
  wire          fe_nostop_d;
  wire [ 215:0] fe_cw_d;
  wire [  35:0] fe_cw_addr_d;
  wire [   1:0] fe_cw_n_d;
  wire [  14:0] fe_next_pc_d;
  wire [   1:0] fe_lpback_d;
  wire [   1:0] fe_lpend_d;

  // DECODE
  wire          dec_full_d;
  wire          dec_v_r;
  wire [  14:0] dec_pc_r;
  wire [   2:0] dec_len_r;
  wire [  14:0] dec_next_pc_r;
  wire [   1:0] dec_lpend_r;
  wire [   1:0] dec_lpback_r;
  wire          dec_sb_v_r;
  wire [  31:0] dec_sb_syl_r;
  wire          dec_ls_v_r;
  wire [  31:0] dec_ls_syl_r;
  wire          dec_vm_v_r;
  wire [  31:0] dec_vm_syl_r;
  wire          dec_va_v_r;
  wire [  31:0] dec_va_syl_r;
  wire          dec_illegal_r;
  wire          dec_ecc_ce_r;
  wire          dec_ecc_ue_r;
  wire [   7:0] dec_ecc_syn_r;
  wire [  11:0] dec_ecc_addr_r;
  wire [   1:0] dec_ecc_slot_r;
  wire          dec_par_r;
  wire [  29:0] dec_srd_idx_r;
  wire [   5:0] dec_srd_en_r;
  wire [   5:0] dec_srd_stage_r;
  wire [  19:0] dec_swr_idx_r;
  wire [   3:0] dec_swr_en_r;
  wire [   7:0] dec_swr_avail_r;
  wire [  19:0] dec_vrd_idx_r;
  wire [   4:0] dec_vrd_en_r;
  wire [  11:0] dec_vwr_idx_r;
  wire [   2:0] dec_vwr_en_r;
  wire          dec_acc_rd_en_r;
  wire          dec_acc_wr_en_r;
  wire [   1:0] dec_acc_idx_r;

  // ISSUE
  wire          iss_stall_r;
  wire          iss_issue_r;
  wire          iss_sb_ready_r;
  wire          iss_v_e1;
  wire          iss_v_e2;
  wire          iss_v_e3;
  wire          iss_v_c;
  wire [   2:0] iss_tag_e3;
  wire [   2:0] iss_tag_c;
  // Only the E3 and C tags have users outside issue.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   2:0] iss_tag_e1;
  wire [   2:0] iss_tag_e2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 191:0] iss_sop_r;
  wire [ 191:0] iss_sop_e1;
  wire [1279:0] iss_vop_e1;
  wire [  14:0] iss_pc_c;
  wire [   2:0] iss_len_c;
  wire          iss_illegal_c;
  wire          iss_ecc_ce_c;
  wire          iss_ecc_ue_c;
  wire [   7:0] iss_ecc_syn_c;
  wire [  11:0] iss_ecc_addr_c;
  wire [   1:0] iss_ecc_slot_c;
  wire          iss_serr_ce_c;
  wire          iss_serr_ue_c;
  wire [   4:0] iss_serr_idx_c;
  wire [   6:0] iss_serr_syn_c;
  wire [   1:0] iss_serr_slot_c;
  wire          iss_verr_ce_c;
  wire          iss_verr_ue_c;
  wire [   3:0] iss_verr_idx_c;
  wire [   2:0] iss_verr_gran_c;
  wire [   6:0] iss_verr_syn_c;
  wire [   1:0] iss_verr_slot_c;
  wire          iss_par_err_c;

  // REGISTER FILES
  wire [  29:0] srf_raddr;
  wire [ 191:0] srf_rdata;
  wire [   5:0] srf_rce;
  wire [   5:0] srf_rue;
  wire [  41:0] srf_rsyn;
  wire [   3:0] srf_we;
  wire [  19:0] srf_waddr;
  wire [ 127:0] srf_wdata;
  wire [  19:0] vrf_raddr;
  wire [1279:0] vrf_rdata;
  wire [  39:0] vrf_rce;
  wire [  39:0] vrf_rue;
  wire [ 279:0] vrf_rsyn;
  wire [   1:0] vrf_we;
  wire [   7:0] vrf_waddr;
  wire [ 511:0] vrf_wdata;
  wire [   1:0] vm_acc_raddr_e2;
  wire [ 639:0] acc_rdata;
  wire [  15:0] acc_rce;
  wire [  15:0] acc_rue;
  wire [ 111:0] acc_rsyn;

  // SCALAR SLOT
  wire [   4:0] sc_creg_ridx_e1;
  wire          sc_redirect_r;
  wire [  14:0] sc_target_r;
  wire [   9:0] sc_target_row_r;
  wire          sc_taken_r;
  wire          sc_loop_r;
  wire [  14:0] dec_target_r;
  wire [  14:0] dec_seq_pc_r;
  wire [   9:0] dec_target_row_r;
  wire [   9:0] dec_seq_row_r;
  wire          sc_loop_set_r;
  wire          sc_loop_lvl_r;
  wire [  14:0] sc_loop_ls_r;
  wire [  14:0] sc_loop_le_r;
  wire [  31:0] sc_loop_cnt_r;
  wire          sc_res_we_e2;
  wire [   4:0] sc_res_idx_e2;
  wire [  31:0] sc_res_data_e2;
  wire          sc_res_we_e3;
  wire [   4:0] sc_res_idx_e3;
  wire [  31:0] sc_res_data_e3;
  wire          sc_res_we_c;
  wire [   4:0] sc_res_idx_c;
  wire [  31:0] sc_res_data_c;
  wire          sc_mtc_c;
  wire          sc_mfc_c;
  wire [   4:0] sc_mtc_idx_c;
  wire [  31:0] sc_mtc_data_c;
  wire          sc_trap_c;
  wire          sc_rft_c;
  wire          sc_halt_c;
  wire          sc_loop_set_c;
  wire          sc_loop_lvl_c;
  wire [  14:0] sc_loop_ls_c;
  wire [  14:0] sc_loop_le_c;
  wire [  31:0] sc_loop_cnt_c;
  wire          sc_taken_c;
  wire [  14:0] sc_target_c;
  wire          sc_par_err_c;
  wire          sc_slot_v_e1;
  wire          sc_slot_v_e2;
  wire          sc_slot_v_e3;
  wire          sc_slot_v_c;

  // VECTOR SLOTS
  wire          vm_vrd_we_c;
  wire [   3:0] vm_vrd_idx_c;
  wire [ 255:0] vm_vrd_data_c;
  wire          vm_acc_we_c;
  wire [   1:0] vm_acc_idx_c;
  wire [ 639:0] vm_acc_data_c;
  wire          vm_aerr_ce_c;
  wire          vm_aerr_ue_c;
  wire [   3:0] vm_aerr_lane_c;
  wire [   6:0] vm_aerr_syn_c;
  wire          vm_busy_e1;
  wire          vm_par_err_c;
  wire          va_vres_we_e3;
  wire [   3:0] va_vres_idx_e3;
  wire [ 255:0] va_vres_data_e3;
  wire          va_vres_we_c;
  wire [   3:0] va_vres_idx_c;
  wire [ 255:0] va_vres_data_c;
  wire          va_sres_we_e3;
  wire [   4:0] va_sres_idx_e3;
  wire [  31:0] va_sres_data_e3;
  wire          va_sres_we_c;
  wire [   4:0] va_sres_idx_c;
  wire [  31:0] va_sres_data_c;
  wire          va_par_err_c;

  // LOAD-STORE SLOT
  // The load-store unit's own hold copy is brought out for the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire          ls_hold_e1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          ls_hold_e1_issue;
  wire          ls_hold_e1_scalar;
  wire          ls_hold_e1_vmac;
  wire          ls_hold_e1_valu;
  wire          ls_hold_e1_errctl;
  wire          ls_ptr_we_e1;
  wire [   4:0] ls_ptr_idx_e1;
  wire [  31:0] ls_ptr_data_e1;
  wire          ls_ptr_we_e2;
  wire [   4:0] ls_ptr_idx_e2;
  wire [  31:0] ls_ptr_data_e2;
  wire          ls_ptr_we_e3;
  wire [   4:0] ls_ptr_idx_e3;
  wire [  31:0] ls_ptr_data_e3;
  wire          ls_ptr_we_c;
  wire [   4:0] ls_ptr_idx_c;
  wire [  31:0] ls_ptr_data_c;
  wire          ls_ld_we_c;
  wire [   4:0] ls_ld_idx_c;
  wire [  31:0] ls_ld_data_c;
  wire          ls_vld_we_c;
  wire [   3:0] ls_vld_idx_c;
  wire [ 255:0] ls_vld_data_c;
  wire          ls_addr_exc_c;
  wire          ls_derr_ce_c;
  wire          ls_derr_ue_c;
  wire [  15:0] ls_derr_addr_c;
  wire [   6:0] ls_derr_syn_c;
  wire          ls_par_err_c;
  wire          ls_sb_wait_e1;
  wire [  15:0] ls_read_c;
  wire          ls_slot_v_e1;
  wire          ls_slot_v_e2;
  wire          ls_slot_v_e3;
  wire          ls_slot_v_c;
  wire          ls_st_v_c;
  wire [  15:0] ls_st_addr_c;
  wire [ 255:0] ls_st_data_c;
  wire [  31:0] ls_st_be_c;
  wire          ls_core_req_r;
  wire [  15:0] ls_core_bank_r;
  wire          dt_core_win_r;
  wire          ls_core_req_e1;
  wire [  15:0] ls_core_bank_e1;
  wire [ 159:0] ls_core_row_e1;
  wire          dt_core_gnt_e1;
  wire [ 623:0] dt_rdata_e2;
  wire          ls_drn_next_req;
  wire [  15:0] ls_drn_next_bank;
  wire [  15:0] ls_drn_next_part;
  wire          ls_drn_req;
  wire          ls_drn_urgent;
  wire [  15:0] ls_drn_bank;
  wire [ 159:0] ls_drn_row;
  wire [ 623:0] ls_drn_code;
  wire [  15:0] ls_drn_part;
  wire [  63:0] ls_drn_bmask;
  wire          dt_drn_gnt;
  wire          ls_sb_err_ev;
  wire          ls_sb_err_ue;
  wire [   6:0] ls_sb_err_syn;
  wire [   2:0] ls_sb_err_idx;
  wire [   3:0] dt_rmw_ev;
  wire [   3:0] dt_rmw_ue;
  wire [  63:0] dt_rmw_addr;
  wire [  27:0] dt_rmw_syn;

  // DMA
  wire          axi_pt_req;
  wire          axi_pt_we;
  wire [  11:0] axi_pt_addr;
  wire [  63:0] axi_pt_wdata;
  wire [   7:0] axi_pt_wstrb;
  wire          pt_dma_gnt;
  wire          pt_dma_rsp;
  wire [  63:0] pt_dma_rdata;
  wire          pt_dma_ce;
  wire          pt_dma_ue;
  wire [   7:0] pt_dma_syn;
  wire          axi_dt_req;
  wire          axi_dt_we;
  wire [  12:0] axi_dt_addr;
  wire [  63:0] axi_dt_wdata;
  wire [   7:0] axi_dt_wstrb;
  wire          dt_dma_gnt;
  wire          dt_dma_rsp;
  wire [  63:0] dt_dma_rdata;
  wire          dt_dma_ce;
  wire          dt_dma_ue;
  wire [  13:0] dt_dma_syn;

  // COMMIT
  wire          cm_commit_c;
  // Commit's own squash copy is read only by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire          cm_squash;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          cm_squash_fetch;
  wire          cm_squash_decode;
  wire          cm_squash_issue;
  wire          cm_squash_scalar;
  wire          cm_squash_vmac;
  wire          cm_squash_valu;
  wire          cm_squash_lsu;
  wire [  14:0] cm_restart_pc;
  wire          cm_fetch_en;
  wire [  14:0] cm_ls0;
  wire [  14:0] cm_le0;
  wire [  31:0] cm_lc0;
  wire [  14:0] cm_ls1;
  wire [  14:0] cm_le1;
  wire [  31:0] cm_lc1;
  wire [  31:0] cm_am0;
  wire [  31:0] cm_ab0;
  wire [  31:0] cm_al0;
  wire [  31:0] cm_am1;
  wire [  31:0] cm_ab1;
  wire [  31:0] cm_al1;
  wire [  31:0] cm_creg_rdata;
  wire [  14:0] cm_pc;
  wire          cm_halted;
  wire          cm_fatal;
  wire          cm_in_entry;
  wire          cm_ev_valid;
  wire          cm_ev_ue;
  wire [   3:0] cm_ev_array;
  wire [   2:0] cm_ev_source;
  wire [   1:0] cm_ev_slot;
  wire [  31:0] cm_ev_addr;
  wire [   7:0] cm_ev_syn;
  wire [  14:0] cm_ev_pc;
  wire          cm_ev_trap;
  wire [   1:0] cm_rev_valid;
  wire [   1:0] cm_rev_ue;
  wire [  15:0] cm_rev_syn;
  wire [   4:0] cm_rev_more;
  wire          cm_fatal_ev;
  wire          cm_replay;
  wire [   3:0] cm_rep_array;
  wire [  15:0] cm_rep_bank;
  // The locations in use fit the low half.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  31:0] cm_rep_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  // Fetch and the scrubber use the hold. Neither is built to take it yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire          cm_replay_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  // REPAIR
  wire          rp_srf_req;
  wire [   4:0] rp_srf_idx;
  wire          rp_vrf_req;
  wire [   6:0] rp_vrf_idx;
  wire          rp_acc_req;
  wire [   5:0] rp_acc_idx;
  // The TCM banks do not serve the re-reading repair yet, so its requests go
  // nowhere and are never granted.
  /* verilator lint_off UNUSEDSIGNAL */
  wire          rp_dt_req;
  wire [   3:0] rp_dt_bank;
  wire [   9:0] rp_dt_row;
  wire          rp_pt_req;
  wire [  11:0] rp_pt_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          dt_rp_gnt;
  wire          pt_rp_gnt;

  // ERROR CONTROL AND APB
  wire          axi_err_valid;
  wire          axi_err_ue;
  wire [   3:0] axi_err_array;
  wire [  31:0] axi_err_addr;
  wire [   7:0] axi_err_syn;
  wire          axi_err2_valid;
  wire          axi_err2_ue;
  wire [  31:0] axi_err2_addr;
  wire [   6:0] axi_err2_syn;
  wire          apb_run_req;
  wire          apb_halt_req;
  wire [  14:0] apb_boot;
  wire [   2:0] apb_elog_clr;
  wire [  15:0] apb_cnt_clr;
  wire [  31:0] ec_elog_info;
  wire [  31:0] ec_elog_addr;
  wire [  31:0] ec_elog_pc;
  wire [  31:0] ec_trec_info;
  wire [  31:0] ec_trec_addr;
  wire [  31:0] ec_trec_pc;
  wire [ 319:0] ec_errcnt;
  wire [  31:0] ec_cycles;
  wire [  31:0] ec_bundles;
  wire [  31:0] ec_macbusy;
  wire [  31:0] ec_stalls;
  wire [  31:0] ec_replays;
  wire          ec_err_irq;

  // COMMIT TRACE
  // The trace is only read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire          cm_trc_v;
  wire          cm_trc_commit;
  wire          cm_trc_trap;
  wire          cm_trc_irq;
  wire          cm_trc_refetch;
  wire          cm_trc_replay;
  wire [  31:0] cm_trc_cause;
  wire [  14:0] cm_trc_pc;
  wire [  14:0] cm_trc_next_pc;
  wire [   3:0] cm_trc_swe;
  wire [  19:0] cm_trc_sidx;
  wire [ 127:0] cm_trc_sdata;
  wire [   1:0] cm_trc_vwe;
  wire [   7:0] cm_trc_vidx;
  wire [ 511:0] cm_trc_vdata;
  wire          cm_trc_awe;
  wire [   1:0] cm_trc_aidx;
  wire [ 639:0] cm_trc_adata;
  wire          cm_trc_st_v;
  wire [  15:0] cm_trc_st_addr;
  wire [ 255:0] cm_trc_st_data;
  wire [  31:0] cm_trc_st_be;
  wire          cm_trc_halt;
  wire          cm_trc_fatal;
  /* verilator lint_on UNUSEDSIGNAL */

  // SCRUBBER AND INJECTION
  wire          apb_scr_ctrl_we;
  wire          apb_scr_pass_we;
  wire          apb_inj_array_we;
  wire          apb_inj_index_we;
  wire          apb_inj_mask0_we;
  wire          apb_inj_mask1_we;
  wire          apb_inj_arm_we;
  wire [  31:0] scr_ctrl;
  wire [  31:0] scr_stat;
  wire [  31:0] scr_pass;
  wire          scr_dt_req;
  wire [   3:0] scr_dt_bank;
  wire [   9:0] scr_dt_row;
  wire          scr_pt_req;
  wire [  11:0] scr_pt_addr;
  wire          ij_armed;
  wire [   3:0] ij_array;
  wire [  15:0] ij_index;
  wire [  71:0] ij_mask;
  wire          ij_par_fire;
  wire [   1:0] scr_ev_valid;
  wire [   1:0] scr_ev_ue;
  wire [  31:0] scr_ev_addr;
  wire [  15:0] scr_ev_syn;
  /* verilator lint_off UNUSEDSIGNAL */
  wire          ij_done;  // testbench view of each injection
  /* verilator lint_on UNUSEDSIGNAL */
  wire          ij_srf_fire;
  wire          ij_vrf_fire;
  wire          ij_acc_fire;
  wire          ij_ctrl_fire;
  wire          ij_sb_fire;
  wire          ij_fbuf_fire;
  wire          ij_dt_req;
  wire [   3:0] ij_dt_bank;
  wire [   9:0] ij_dt_row;
  wire [  38:0] ij_dt_mask;
  wire          ij_pt_req;
  wire [  11:0] ij_pt_addr;
  wire [  71:0] ij_pt_mask;
  wire          dt_scr_rsp;
  wire          dt_scr_ce;
  wire          dt_scr_ue;
  wire [   6:0] dt_scr_syn;
  wire          dt_ij_gnt;
  wire          pt_ij_gnt;

  // PROGRAM TCM AND FETCH
  wire          pt_poison_ev;
  wire          pt_fix_ev;
  wire [  14:0] pt_poison_addr;
  wire [   7:0] pt_poison_syn;
  wire          fe_replay_f1;
  wire          pt_scr_gnt;
  wire          pt_scr_rsp;
  wire          pt_scr_ce;
  wire          pt_scr_ue;
  wire [   7:0] pt_scr_syn;

  ldsp_ptcm u_ptcm (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .fe_req_f1     (fe_req_f1),
      .fe_redirect_f1(fe_redirect_f1),
      .fe_replay_f1  (fe_replay_f1),
      .fe_line_f1    (fe_line_f1),
      .fe_row_f1     (fe_row_f1),
      .fe_seq_odd_f1 (fe_seq_odd_f1),
      .pt_gnt_f1     (pt_gnt_f1),
      .pt_line0_f2   (pt_line0_f2),
      .pt_line1_f2   (pt_line1_f2),
      .cm_replay     (cm_replay),
      .axi_pt_req    (axi_pt_req),
      .axi_pt_we     (axi_pt_we),
      .axi_pt_addr   (axi_pt_addr),
      .axi_pt_wdata  (axi_pt_wdata),
      .axi_pt_wstrb  (axi_pt_wstrb),
      .pt_dma_gnt    (pt_dma_gnt),
      .pt_dma_rsp    (pt_dma_rsp),
      .pt_dma_rdata  (pt_dma_rdata),
      .pt_dma_ce     (pt_dma_ce),
      .pt_dma_ue     (pt_dma_ue),
      .pt_dma_syn    (pt_dma_syn),
      .pt_poison_ev  (pt_poison_ev),
      .pt_fix_ev     (pt_fix_ev),
      .pt_poison_addr(pt_poison_addr),
      .pt_poison_syn (pt_poison_syn),
      .rp_pt_req     (rp_pt_req),
      .rp_pt_addr    (rp_pt_addr),
      .pt_rp_gnt     (pt_rp_gnt),
      .ij_pt_req     (ij_pt_req),
      .ij_pt_addr    (ij_pt_addr),
      .ij_pt_mask    (ij_pt_mask),
      .pt_ij_gnt     (pt_ij_gnt),
      .scr_pt_req    (scr_pt_req),
      .scr_pt_addr   (scr_pt_addr),
      .pt_scr_gnt    (pt_scr_gnt),
      .pt_scr_rsp    (pt_scr_rsp),
      .pt_scr_ce     (pt_scr_ce),
      .pt_scr_ue     (pt_scr_ue),
      .pt_scr_syn    (pt_scr_syn)
  );

  ldsp_fetch u_fetch (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .fe_req_f1      (fe_req_f1),
      .fe_redirect_f1 (fe_redirect_f1),
      .fe_replay_f1   (fe_replay_f1),
      .fe_line_f1     (fe_line_f1),
      .fe_row_f1      (fe_row_f1),
      .fe_seq_odd_f1  (fe_seq_odd_f1),
      .pt_gnt_f1      (pt_gnt_f1),
      .pt_line0_f2    (pt_line0_f2),
      .pt_line1_f2    (pt_line1_f2),
      .fe_v_d         (fe_v_d),
      .fe_pc_d        (fe_pc_d),
      .fe_syl_d       (fe_syl_d),
      .fe_len_d       (fe_len_d),
      .fe_nostop_d    (fe_nostop_d),
      .fe_cw_d        (fe_cw_d),
      .fe_cw_addr_d   (fe_cw_addr_d),
      .fe_cw_n_d      (fe_cw_n_d),
      .fe_next_pc_d   (fe_next_pc_d),
      .fe_lpback_d    (fe_lpback_d),
      .fe_lpend_d     (fe_lpend_d),
      .dec_full_d     (dec_full_d),
      .sc_redirect_r  (sc_redirect_r),
      .sc_target_r    (sc_target_r),
      .sc_target_row_r(sc_target_row_r),
      .sc_taken_r     (sc_taken_r),
      .sc_loop_r      (sc_loop_r),
      .sc_loop_set_r  (sc_loop_set_r),
      .sc_loop_lvl_r  (sc_loop_lvl_r),
      .sc_loop_ls_r   (sc_loop_ls_r),
      .sc_loop_le_r   (sc_loop_le_r),
      .sc_loop_cnt_r  (sc_loop_cnt_r),
      .iss_issue_r    (iss_issue_r),
      .dec_lpend_r    (dec_lpend_r),
      .dec_v_r        (dec_v_r),
      .dec_sb_v_r     (dec_sb_v_r),
      .dec_sb_opcode_r(dec_sb_syl_r[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO]),
      .cm_squash      (cm_squash_fetch),
      .cm_restart_pc  (cm_restart_pc),
      .cm_ls0         (cm_ls0),
      .cm_le0         (cm_le0),
      .cm_lc0         (cm_lc0),
      .cm_ls1         (cm_ls1),
      .cm_le1         (cm_le1),
      .cm_lc1         (cm_lc1),
      .cm_fetch_en    (cm_fetch_en),
      .cm_replay      (cm_replay),
      .cm_rep_array   (cm_rep_array),
      .cm_rep_addr    (cm_rep_addr),
      .ij_fbuf_fire   (ij_fbuf_fire),
      .ij_index       (ij_index),
      .ij_mask        (ij_mask)
  );

  // DECODE AND ISSUE
  ldsp_decode u_decode (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .fe_v_d          (fe_v_d),
      .fe_pc_d         (fe_pc_d),
      .fe_syl_d        (fe_syl_d),
      .fe_len_d        (fe_len_d),
      .fe_nostop_d     (fe_nostop_d),
      .fe_cw_d         (fe_cw_d),
      .fe_cw_addr_d    (fe_cw_addr_d),
      .fe_cw_n_d       (fe_cw_n_d),
      .fe_next_pc_d    (fe_next_pc_d),
      .fe_lpback_d     (fe_lpback_d),
      .fe_lpend_d      (fe_lpend_d),
      .dec_full_d      (dec_full_d),
      .iss_issue_r     (iss_issue_r),
      .sc_redirect_r   (sc_redirect_r),
      .cm_squash       (cm_squash_decode),
      .dec_v_r         (dec_v_r),
      .dec_pc_r        (dec_pc_r),
      .dec_len_r       (dec_len_r),
      .dec_next_pc_r   (dec_next_pc_r),
      .dec_target_r    (dec_target_r),
      .dec_seq_pc_r    (dec_seq_pc_r),
      .dec_target_row_r(dec_target_row_r),
      .dec_seq_row_r   (dec_seq_row_r),
      .dec_lpend_r     (dec_lpend_r),
      .dec_lpback_r    (dec_lpback_r),
      .dec_sb_v_r      (dec_sb_v_r),
      .dec_sb_syl_r    (dec_sb_syl_r),
      .dec_ls_v_r      (dec_ls_v_r),
      .dec_ls_syl_r    (dec_ls_syl_r),
      .dec_vm_v_r      (dec_vm_v_r),
      .dec_vm_syl_r    (dec_vm_syl_r),
      .dec_va_v_r      (dec_va_v_r),
      .dec_va_syl_r    (dec_va_syl_r),
      .dec_illegal_r   (dec_illegal_r),
      .dec_ecc_ce_r    (dec_ecc_ce_r),
      .dec_ecc_ue_r    (dec_ecc_ue_r),
      .dec_ecc_syn_r   (dec_ecc_syn_r),
      .dec_ecc_addr_r  (dec_ecc_addr_r),
      .dec_ecc_slot_r  (dec_ecc_slot_r),
      .dec_par_r       (dec_par_r),
      .dec_srd_idx_r   (dec_srd_idx_r),
      .dec_srd_en_r    (dec_srd_en_r),
      .dec_srd_stage_r (dec_srd_stage_r),
      .dec_swr_idx_r   (dec_swr_idx_r),
      .dec_swr_en_r    (dec_swr_en_r),
      .dec_swr_avail_r (dec_swr_avail_r),
      .dec_vrd_idx_r   (dec_vrd_idx_r),
      .dec_vrd_en_r    (dec_vrd_en_r),
      .dec_vwr_idx_r   (dec_vwr_idx_r),
      .dec_vwr_en_r    (dec_vwr_en_r),
      .dec_acc_rd_en_r (dec_acc_rd_en_r),
      .dec_acc_wr_en_r (dec_acc_wr_en_r),
      .dec_acc_idx_r   (dec_acc_idx_r),
      .ij_par_fire     (ij_par_fire),
      .ij_index        (ij_index[5:0])
  );

  ldsp_issue u_issue (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .dec_v_r        (dec_v_r),
      .dec_pc_r       (dec_pc_r),
      .dec_len_r      (dec_len_r),
      .dec_next_pc_r  (dec_next_pc_r),
      .dec_lpend_r    (dec_lpend_r),
      .dec_lpback_r   (dec_lpback_r),
      .dec_sb_v_r     (dec_sb_v_r),
      .dec_sb_syl_r   (dec_sb_syl_r),
      .dec_ls_v_r     (dec_ls_v_r),
      .dec_ls_syl_r   (dec_ls_syl_r),
      .dec_vm_v_r     (dec_vm_v_r),
      .dec_vm_syl_r   (dec_vm_syl_r),
      .dec_va_v_r     (dec_va_v_r),
      .dec_va_syl_r   (dec_va_syl_r),
      .dec_illegal_r  (dec_illegal_r),
      .dec_ecc_ce_r   (dec_ecc_ce_r),
      .dec_ecc_ue_r   (dec_ecc_ue_r),
      .dec_ecc_syn_r  (dec_ecc_syn_r),
      .dec_ecc_addr_r (dec_ecc_addr_r),
      .dec_ecc_slot_r (dec_ecc_slot_r),
      .dec_par_r      (dec_par_r),
      .dec_srd_idx_r  (dec_srd_idx_r),
      .dec_srd_en_r   (dec_srd_en_r),
      .dec_srd_stage_r(dec_srd_stage_r),
      .dec_swr_idx_r  (dec_swr_idx_r),
      .dec_swr_en_r   (dec_swr_en_r),
      .dec_swr_avail_r(dec_swr_avail_r),
      .dec_vrd_idx_r  (dec_vrd_idx_r),
      .dec_vrd_en_r   (dec_vrd_en_r),
      .dec_vwr_idx_r  (dec_vwr_idx_r),
      .dec_vwr_en_r   (dec_vwr_en_r),
      .dec_acc_rd_en_r(dec_acc_rd_en_r),
      .dec_acc_wr_en_r(dec_acc_wr_en_r),
      .dec_acc_idx_r  (dec_acc_idx_r),
      .ls_hold_e1     (ls_hold_e1_issue),
      .cm_squash      (cm_squash_issue),
      .iss_stall_r    (iss_stall_r),
      .iss_issue_r    (iss_issue_r),
      .iss_sb_ready_r (iss_sb_ready_r),
      .iss_v_e1       (iss_v_e1),
      .iss_v_e2       (iss_v_e2),
      .iss_v_e3       (iss_v_e3),
      .iss_v_c        (iss_v_c),
      .iss_tag_e1     (iss_tag_e1),
      .iss_tag_e2     (iss_tag_e2),
      .iss_tag_e3     (iss_tag_e3),
      .iss_tag_c      (iss_tag_c),
      .sc_res_we_e2   (sc_res_we_e2),
      .sc_res_idx_e2  (sc_res_idx_e2),
      .sc_res_data_e2 (sc_res_data_e2),
      .sc_res_we_e3   (sc_res_we_e3),
      .sc_res_idx_e3  (sc_res_idx_e3),
      .sc_res_data_e3 (sc_res_data_e3),
      .sc_res_we_c    (sc_res_we_c),
      .sc_res_idx_c   (sc_res_idx_c),
      .sc_res_data_c  (sc_res_data_c),
      .ls_ptr_we_e1   (ls_ptr_we_e1),
      .ls_ptr_idx_e1  (ls_ptr_idx_e1),
      .ls_ptr_data_e1 (ls_ptr_data_e1),
      .ls_ptr_we_e2   (ls_ptr_we_e2),
      .ls_ptr_idx_e2  (ls_ptr_idx_e2),
      .ls_ptr_data_e2 (ls_ptr_data_e2),
      .ls_ptr_we_e3   (ls_ptr_we_e3),
      .ls_ptr_idx_e3  (ls_ptr_idx_e3),
      .ls_ptr_data_e3 (ls_ptr_data_e3),
      .ls_ptr_we_c    (ls_ptr_we_c),
      .ls_ptr_idx_c   (ls_ptr_idx_c),
      .ls_ptr_data_c  (ls_ptr_data_c),
      .va_sres_we_e3  (va_sres_we_e3),
      .va_sres_idx_e3 (va_sres_idx_e3),
      .va_sres_data_e3(va_sres_data_e3),
      .va_sres_we_c   (va_sres_we_c),
      .va_sres_idx_c  (va_sres_idx_c),
      .va_sres_data_c (va_sres_data_c),
      .ls_ld_we_c     (ls_ld_we_c),
      .ls_ld_idx_c    (ls_ld_idx_c),
      .ls_ld_data_c   (ls_ld_data_c),
      .va_vres_we_e3  (va_vres_we_e3),
      .va_vres_idx_e3 (va_vres_idx_e3),
      .va_vres_data_e3(va_vres_data_e3),
      .va_vres_we_c   (va_vres_we_c),
      .va_vres_idx_c  (va_vres_idx_c),
      .va_vres_data_c (va_vres_data_c),
      .ls_vld_we_c    (ls_vld_we_c),
      .ls_vld_idx_c   (ls_vld_idx_c),
      .ls_vld_data_c  (ls_vld_data_c),
      .vm_vrd_we_c    (vm_vrd_we_c),
      .vm_vrd_idx_c   (vm_vrd_idx_c),
      .vm_vrd_data_c  (vm_vrd_data_c),
      .srf_raddr      (srf_raddr),
      .srf_rdata      (srf_rdata),
      .srf_rce        (srf_rce),
      .srf_rue        (srf_rue),
      .srf_rsyn       (srf_rsyn),
      .vrf_raddr      (vrf_raddr),
      .vrf_rdata      (vrf_rdata),
      .vrf_rce        (vrf_rce),
      .vrf_rue        (vrf_rue),
      .vrf_rsyn       (vrf_rsyn),
      .iss_sop_r      (iss_sop_r),
      .iss_sop_e1     (iss_sop_e1),
      .iss_vop_e1     (iss_vop_e1),
      .iss_pc_c       (iss_pc_c),
      .iss_len_c      (iss_len_c),
      .iss_illegal_c  (iss_illegal_c),
      .iss_ecc_ce_c   (iss_ecc_ce_c),
      .iss_ecc_ue_c   (iss_ecc_ue_c),
      .iss_ecc_syn_c  (iss_ecc_syn_c),
      .iss_ecc_addr_c (iss_ecc_addr_c),
      .iss_ecc_slot_c (iss_ecc_slot_c),
      .iss_serr_ce_c  (iss_serr_ce_c),
      .iss_serr_ue_c  (iss_serr_ue_c),
      .iss_serr_idx_c (iss_serr_idx_c),
      .iss_serr_syn_c (iss_serr_syn_c),
      .iss_serr_slot_c(iss_serr_slot_c),
      .iss_verr_ce_c  (iss_verr_ce_c),
      .iss_verr_ue_c  (iss_verr_ue_c),
      .iss_verr_idx_c (iss_verr_idx_c),
      .iss_verr_gran_c(iss_verr_gran_c),
      .iss_verr_syn_c (iss_verr_syn_c),
      .iss_verr_slot_c(iss_verr_slot_c),
      .iss_par_err_c  (iss_par_err_c),
      .ij_par_fire    (ij_par_fire),
      .ij_index       (ij_index[5:0])
  );

  // REGISTER FILE WRITES
  // At most two vector results are legal in a bundle. They fill the two
  // write ports in the order VA, LS load, VM read-out, as the commit trace
  // lists them.
  wire vector_pair = (va_vres_we_c && (ls_vld_we_c || vm_vrd_we_c)) || (ls_vld_we_c && vm_vrd_we_c);
  wire load_on_port1 = va_vres_we_c && ls_vld_we_c;

  assign srf_we = {va_sres_we_c, ls_ptr_we_c, ls_ld_we_c, sc_res_we_c} & {4{cm_commit_c}};
  assign srf_waddr = {va_sres_idx_c, ls_ptr_idx_c, ls_ld_idx_c, sc_res_idx_c};
  assign srf_wdata = {va_sres_data_c, ls_ptr_data_c, ls_ld_data_c, sc_res_data_c};

  assign vrf_we[0] = cm_commit_c && (va_vres_we_c || ls_vld_we_c || vm_vrd_we_c);
  assign vrf_waddr[3:0] = va_vres_we_c ? va_vres_idx_c : (ls_vld_we_c ? ls_vld_idx_c : vm_vrd_idx_c);
  assign vrf_wdata[255:0] = va_vres_we_c ? va_vres_data_c :
      (ls_vld_we_c ? ls_vld_data_c : vm_vrd_data_c);
  assign vrf_we[1] = cm_commit_c && vector_pair;
  assign vrf_waddr[7:4] = load_on_port1 ? ls_vld_idx_c : vm_vrd_idx_c;
  assign vrf_wdata[511:256] = load_on_port1 ? ls_vld_data_c : vm_vrd_data_c;

  ldsp_srf u_srf (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .srf_raddr (srf_raddr),
      .srf_rdata (srf_rdata),
      .srf_rce   (srf_rce),
      .srf_rue   (srf_rue),
      .srf_rsyn  (srf_rsyn),
      .srf_we    (srf_we),
      .srf_waddr (srf_waddr),
      .srf_wdata (srf_wdata),
      .rp_srf_req(rp_srf_req),
      .rp_srf_idx(rp_srf_idx),
      .ij_fire   (ij_srf_fire),
      .ij_index  (ij_index),
      .ij_mask   (ij_mask[38:0])
  );

  ldsp_vrf u_vrf (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .vrf_raddr (vrf_raddr),
      .vrf_rdata (vrf_rdata),
      .vrf_rce   (vrf_rce),
      .vrf_rue   (vrf_rue),
      .vrf_rsyn  (vrf_rsyn),
      .vrf_we    (vrf_we),
      .vrf_waddr (vrf_waddr),
      .vrf_wdata (vrf_wdata),
      .rp_vrf_req(rp_vrf_req),
      .rp_vrf_idx(rp_vrf_idx),
      .ij_fire   (ij_vrf_fire),
      .ij_index  (ij_index),
      .ij_mask   (ij_mask[38:0])
  );

  // The MAC qualifies its accumulator write with the commit itself.
  ldsp_acc u_acc (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .acc_raddr (vm_acc_raddr_e2),
      .acc_rdata (acc_rdata),
      .acc_rce   (acc_rce),
      .acc_rue   (acc_rue),
      .acc_rsyn  (acc_rsyn),
      .acc_we    (vm_acc_we_c),
      .acc_waddr (vm_acc_idx_c),
      .acc_wdata (vm_acc_data_c),
      .rp_acc_req(rp_acc_req),
      .rp_acc_idx(rp_acc_idx),
      .ij_fire   (ij_acc_fire),
      .ij_index  (ij_index),
      .ij_mask   (ij_mask[46:0])
  );

  // EXECUTION UNITS
  ldsp_scalar u_scalar (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .dec_v_r         (dec_v_r),
      .dec_sb_v_r      (dec_sb_v_r),
      .dec_sb_syl_r    (dec_sb_syl_r),
      .dec_pc_r        (dec_pc_r),
      .dec_len_r       (dec_len_r),
      .dec_target_r    (dec_target_r),
      .dec_seq_pc_r    (dec_seq_pc_r),
      .dec_target_row_r(dec_target_row_r),
      .dec_seq_row_r   (dec_seq_row_r),
      .iss_sb_ready_r  (iss_sb_ready_r),
      .iss_sop_r       (iss_sop_r),
      .iss_issue_r     (iss_issue_r),
      .iss_sop_e1      (iss_sop_e1),
      .ls_hold_e1      (ls_hold_e1_scalar),
      .cm_creg_rdata   (cm_creg_rdata),
      .sc_creg_ridx_e1 (sc_creg_ridx_e1),
      .cm_squash       (cm_squash_scalar),
      .sc_redirect_r   (sc_redirect_r),
      .sc_target_r     (sc_target_r),
      .sc_target_row_r (sc_target_row_r),
      .sc_taken_r      (sc_taken_r),
      .sc_loop_r       (sc_loop_r),
      .sc_loop_set_r   (sc_loop_set_r),
      .sc_loop_lvl_r   (sc_loop_lvl_r),
      .sc_loop_ls_r    (sc_loop_ls_r),
      .sc_loop_le_r    (sc_loop_le_r),
      .sc_loop_cnt_r   (sc_loop_cnt_r),
      .sc_res_we_e2    (sc_res_we_e2),
      .sc_res_idx_e2   (sc_res_idx_e2),
      .sc_res_data_e2  (sc_res_data_e2),
      .sc_res_we_e3    (sc_res_we_e3),
      .sc_res_idx_e3   (sc_res_idx_e3),
      .sc_res_data_e3  (sc_res_data_e3),
      .sc_res_we_c     (sc_res_we_c),
      .sc_res_idx_c    (sc_res_idx_c),
      .sc_res_data_c   (sc_res_data_c),
      .sc_mtc_c        (sc_mtc_c),
      .sc_mfc_c        (sc_mfc_c),
      .sc_mtc_idx_c    (sc_mtc_idx_c),
      .sc_mtc_data_c   (sc_mtc_data_c),
      .sc_trap_c       (sc_trap_c),
      .sc_rft_c        (sc_rft_c),
      .sc_halt_c       (sc_halt_c),
      .sc_loop_set_c   (sc_loop_set_c),
      .sc_loop_lvl_c   (sc_loop_lvl_c),
      .sc_loop_ls_c    (sc_loop_ls_c),
      .sc_loop_le_c    (sc_loop_le_c),
      .sc_loop_cnt_c   (sc_loop_cnt_c),
      .sc_taken_c      (sc_taken_c),
      .sc_target_c     (sc_target_c),
      .sc_par_err_c    (sc_par_err_c),
      .sc_slot_v_e1    (sc_slot_v_e1),
      .sc_slot_v_e2    (sc_slot_v_e2),
      .sc_slot_v_e3    (sc_slot_v_e3),
      .sc_slot_v_c     (sc_slot_v_c),
      .ij_par_fire     (ij_par_fire),
      .ij_index        (ij_index[5:0])
  );

  ldsp_vmac u_vmac (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .dec_vm_v_r     (dec_vm_v_r),
      .dec_vm_syl_r   (dec_vm_syl_r),
      .iss_issue_r    (iss_issue_r),
      .ls_hold_e1     (ls_hold_e1_vmac),
      .cm_squash      (cm_squash_vmac),
      .cm_commit_c    (cm_commit_c),
      .iss_vop_e1     (iss_vop_e1),
      .iss_v_e3       (iss_v_e3),
      .iss_v_c        (iss_v_c),
      .iss_tag_e3     (iss_tag_e3),
      .iss_tag_c      (iss_tag_c),
      .vm_acc_raddr_e2(vm_acc_raddr_e2),
      .acc_rdata      (acc_rdata),
      .acc_rce        (acc_rce),
      .acc_rue        (acc_rue),
      .acc_rsyn       (acc_rsyn),
      .vm_vrd_we_c    (vm_vrd_we_c),
      .vm_vrd_idx_c   (vm_vrd_idx_c),
      .vm_vrd_data_c  (vm_vrd_data_c),
      .vm_acc_we_c    (vm_acc_we_c),
      .vm_acc_idx_c   (vm_acc_idx_c),
      .vm_acc_data_c  (vm_acc_data_c),
      .vm_aerr_ce_c   (vm_aerr_ce_c),
      .vm_aerr_ue_c   (vm_aerr_ue_c),
      .vm_aerr_lane_c (vm_aerr_lane_c),
      .vm_aerr_syn_c  (vm_aerr_syn_c),
      .vm_busy_e1     (vm_busy_e1),
      .vm_par_err_c   (vm_par_err_c),
      .ij_par_fire    (ij_par_fire),
      .ij_index       (ij_index[5:0])
  );

  ldsp_valu u_valu (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .dec_va_v_r     (dec_va_v_r),
      .dec_va_syl_r   (dec_va_syl_r),
      .iss_issue_r    (iss_issue_r),
      .ls_hold_e1     (ls_hold_e1_valu),
      .cm_squash      (cm_squash_valu),
      .iss_vop_e1     (iss_vop_e1),
      .iss_sop_e1     (iss_sop_e1),
      .va_vres_we_e3  (va_vres_we_e3),
      .va_vres_idx_e3 (va_vres_idx_e3),
      .va_vres_data_e3(va_vres_data_e3),
      .va_vres_we_c   (va_vres_we_c),
      .va_vres_idx_c  (va_vres_idx_c),
      .va_vres_data_c (va_vres_data_c),
      .va_sres_we_e3  (va_sres_we_e3),
      .va_sres_idx_e3 (va_sres_idx_e3),
      .va_sres_data_e3(va_sres_data_e3),
      .va_sres_we_c   (va_sres_we_c),
      .va_sres_idx_c  (va_sres_idx_c),
      .va_sres_data_c (va_sres_data_c),
      .va_par_err_c   (va_par_err_c),
      .ij_par_fire    (ij_par_fire),
      .ij_index       (ij_index[5:0])
  );

  ldsp_lsu u_lsu (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .dec_ls_v_r       (dec_ls_v_r),
      .dec_ls_syl_r     (dec_ls_syl_r),
      .iss_issue_r      (iss_issue_r),
      .iss_sop_r        (iss_sop_r),
      .iss_sop_e1       (iss_sop_e1),
      .iss_vop_e1       (iss_vop_e1),
      .cm_am0           (cm_am0),
      .cm_ab0           (cm_ab0),
      .cm_al0           (cm_al0),
      .cm_am1           (cm_am1),
      .cm_ab1           (cm_ab1),
      .cm_al1           (cm_al1),
      .cm_squash        (cm_squash_lsu),
      .cm_commit_c      (cm_commit_c),
      .ls_hold_e1       (ls_hold_e1),
      .ls_hold_e1_issue (ls_hold_e1_issue),
      .ls_hold_e1_scalar(ls_hold_e1_scalar),
      .ls_hold_e1_vmac  (ls_hold_e1_vmac),
      .ls_hold_e1_valu  (ls_hold_e1_valu),
      .ls_hold_e1_errctl(ls_hold_e1_errctl),
      .ls_ptr_we_e1     (ls_ptr_we_e1),
      .ls_ptr_idx_e1    (ls_ptr_idx_e1),
      .ls_ptr_data_e1   (ls_ptr_data_e1),
      .ls_ptr_we_e2     (ls_ptr_we_e2),
      .ls_ptr_idx_e2    (ls_ptr_idx_e2),
      .ls_ptr_data_e2   (ls_ptr_data_e2),
      .ls_ptr_we_e3     (ls_ptr_we_e3),
      .ls_ptr_idx_e3    (ls_ptr_idx_e3),
      .ls_ptr_data_e3   (ls_ptr_data_e3),
      .ls_ptr_we_c      (ls_ptr_we_c),
      .ls_ptr_idx_c     (ls_ptr_idx_c),
      .ls_ptr_data_c    (ls_ptr_data_c),
      .ls_ld_we_c       (ls_ld_we_c),
      .ls_ld_idx_c      (ls_ld_idx_c),
      .ls_ld_data_c     (ls_ld_data_c),
      .ls_vld_we_c      (ls_vld_we_c),
      .ls_vld_idx_c     (ls_vld_idx_c),
      .ls_vld_data_c    (ls_vld_data_c),
      .ls_addr_exc_c    (ls_addr_exc_c),
      .ls_derr_ce_c     (ls_derr_ce_c),
      .ls_derr_ue_c     (ls_derr_ue_c),
      .ls_derr_addr_c   (ls_derr_addr_c),
      .ls_derr_syn_c    (ls_derr_syn_c),
      .ls_par_err_c     (ls_par_err_c),
      .ls_read_c        (ls_read_c),
      .ls_slot_v_e1     (ls_slot_v_e1),
      .ls_slot_v_e2     (ls_slot_v_e2),
      .ls_slot_v_e3     (ls_slot_v_e3),
      .ls_slot_v_c      (ls_slot_v_c),
      .ls_st_v_c        (ls_st_v_c),
      .ls_st_addr_c     (ls_st_addr_c),
      .ls_st_data_c     (ls_st_data_c),
      .ls_st_be_c       (ls_st_be_c),
      .ls_core_req_r    (ls_core_req_r),
      .ls_core_bank_r   (ls_core_bank_r),
      .dt_core_win_r    (dt_core_win_r),
      .ls_core_req_e1   (ls_core_req_e1),
      .ls_sb_wait_e1    (ls_sb_wait_e1),
      .ls_core_bank_e1  (ls_core_bank_e1),
      .ls_core_row_e1   (ls_core_row_e1),
      .dt_core_gnt_e1   (dt_core_gnt_e1),
      .dt_rdata_e2      (dt_rdata_e2),
      .ls_drn_next_req  (ls_drn_next_req),
      .ls_drn_next_bank (ls_drn_next_bank),
      .ls_drn_next_part (ls_drn_next_part),
      .ls_drn_req       (ls_drn_req),
      .ls_drn_urgent    (ls_drn_urgent),
      .ls_drn_bank      (ls_drn_bank),
      .ls_drn_row       (ls_drn_row),
      .ls_drn_code      (ls_drn_code),
      .ls_drn_part      (ls_drn_part),
      .ls_drn_bmask     (ls_drn_bmask),
      .dt_drn_gnt       (dt_drn_gnt),
      .ij_sb_fire       (ij_sb_fire),
      .ij_index         (ij_index),
      .ij_mask          (ij_mask[38:0]),
      .ls_sb_err_ev     (ls_sb_err_ev),
      .ls_sb_err_ue     (ls_sb_err_ue),
      .ls_sb_err_syn    (ls_sb_err_syn),
      .ls_sb_err_idx    (ls_sb_err_idx),
      .ij_par_fire      (ij_par_fire)
  );

  // DATA TCM
  wire dt_scr_gnt;

  ldsp_dtcm u_dtcm (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ls_core_req_r   (ls_core_req_r),
      .ls_core_bank_r  (ls_core_bank_r),
      .dt_core_win_r   (dt_core_win_r),
      .ls_core_req_e1  (ls_core_req_e1),
      .ls_sb_wait_e1   (ls_sb_wait_e1),
      .ls_core_bank_e1 (ls_core_bank_e1),
      .ls_core_row_e1  (ls_core_row_e1),
      .dt_core_gnt_e1  (dt_core_gnt_e1),
      .dt_rdata_e2     (dt_rdata_e2),
      .ls_drn_next_req (ls_drn_next_req),
      .ls_drn_next_bank(ls_drn_next_bank),
      .ls_drn_next_part(ls_drn_next_part),
      .ls_drn_req      (ls_drn_req),
      .ls_drn_urgent   (ls_drn_urgent),
      .ls_drn_bank     (ls_drn_bank),
      .ls_drn_row      (ls_drn_row),
      .ls_drn_code     (ls_drn_code),
      .ls_drn_part     (ls_drn_part),
      .ls_drn_bmask    (ls_drn_bmask),
      .dt_drn_gnt      (dt_drn_gnt),
      .dt_rmw_ev       (dt_rmw_ev),
      .dt_rmw_ue       (dt_rmw_ue),
      .dt_rmw_addr     (dt_rmw_addr),
      .dt_rmw_syn      (dt_rmw_syn),
      .axi_dt_req      (axi_dt_req),
      .axi_dt_we       (axi_dt_we),
      .axi_dt_addr     (axi_dt_addr),
      .axi_dt_wdata    (axi_dt_wdata),
      .axi_dt_wstrb    (axi_dt_wstrb),
      .dt_dma_gnt      (dt_dma_gnt),
      .dt_dma_rsp      (dt_dma_rsp),
      .dt_dma_rdata    (dt_dma_rdata),
      .dt_dma_ce       (dt_dma_ce),
      .dt_dma_ue       (dt_dma_ue),
      .dt_dma_syn      (dt_dma_syn),
      .rp_dt_req       (rp_dt_req),
      .rp_dt_bank      (rp_dt_bank),
      .rp_dt_row       (rp_dt_row),
      .dt_rp_gnt       (dt_rp_gnt),
      .ij_dt_req       (ij_dt_req),
      .ij_dt_bank      (ij_dt_bank),
      .ij_dt_row       (ij_dt_row),
      .ij_dt_mask      (ij_dt_mask),
      .dt_ij_gnt       (dt_ij_gnt),
      .scr_dt_req      (scr_dt_req),
      .scr_dt_bank     (scr_dt_bank),
      .scr_dt_row      (scr_dt_row),
      .dt_scr_gnt      (dt_scr_gnt),
      .dt_scr_rsp      (dt_scr_rsp),
      .dt_scr_ce       (dt_scr_ce),
      .dt_scr_ue       (dt_scr_ue),
      .dt_scr_syn      (dt_scr_syn),
      .cm_replay       (cm_replay),
      .cm_rep_bank     (cm_rep_bank)
  );

  // REPAIR SEQUENCER

  ldsp_repair u_repair (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .cm_replay   (cm_replay),
      .cm_rep_array(cm_rep_array),
      .cm_rep_addr (cm_rep_addr[15:0]),
      .rp_srf_req  (rp_srf_req),
      .rp_srf_idx  (rp_srf_idx),
      .rp_vrf_req  (rp_vrf_req),
      .rp_vrf_idx  (rp_vrf_idx),
      .rp_acc_req  (rp_acc_req),
      .rp_acc_idx  (rp_acc_idx),
      .rp_dt_req   (rp_dt_req),
      .rp_dt_bank  (rp_dt_bank),
      .rp_dt_row   (rp_dt_row),
      .dt_rp_gnt   (dt_rp_gnt),
      .rp_pt_req   (rp_pt_req),
      .rp_pt_addr  (rp_pt_addr),
      .pt_rp_gnt   (pt_rp_gnt)
  );

  // COMMIT
  ldsp_commit u_commit (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .iss_v_c         (iss_v_c),
      .iss_pc_c        (iss_pc_c),
      .iss_len_c       (iss_len_c),
      .iss_illegal_c   (iss_illegal_c),
      .iss_par_err_c   (iss_par_err_c),
      .iss_ecc_ce_c    (iss_ecc_ce_c),
      .iss_ecc_ue_c    (iss_ecc_ue_c),
      .iss_ecc_syn_c   (iss_ecc_syn_c),
      .iss_ecc_addr_c  (iss_ecc_addr_c),
      .iss_ecc_slot_c  (iss_ecc_slot_c),
      .iss_serr_ce_c   (iss_serr_ce_c),
      .iss_serr_ue_c   (iss_serr_ue_c),
      .iss_serr_idx_c  (iss_serr_idx_c),
      .iss_serr_syn_c  (iss_serr_syn_c),
      .iss_serr_slot_c (iss_serr_slot_c),
      .iss_verr_ce_c   (iss_verr_ce_c),
      .iss_verr_ue_c   (iss_verr_ue_c),
      .iss_verr_idx_c  (iss_verr_idx_c),
      .iss_verr_gran_c (iss_verr_gran_c),
      .iss_verr_syn_c  (iss_verr_syn_c),
      .iss_verr_slot_c (iss_verr_slot_c),
      .sc_par_err_c    (sc_par_err_c),
      .sc_res_we_c     (sc_res_we_c),
      .sc_res_idx_c    (sc_res_idx_c),
      .sc_res_data_c   (sc_res_data_c),
      .sc_mtc_c        (sc_mtc_c),
      .sc_mfc_c        (sc_mfc_c),
      .sc_mtc_idx_c    (sc_mtc_idx_c),
      .sc_mtc_data_c   (sc_mtc_data_c),
      .sc_trap_c       (sc_trap_c),
      .sc_rft_c        (sc_rft_c),
      .sc_halt_c       (sc_halt_c),
      .sc_loop_set_c   (sc_loop_set_c),
      .sc_loop_lvl_c   (sc_loop_lvl_c),
      .sc_loop_ls_c    (sc_loop_ls_c),
      .sc_loop_le_c    (sc_loop_le_c),
      .sc_loop_cnt_c   (sc_loop_cnt_c),
      .sc_taken_c      (sc_taken_c),
      .sc_target_c     (sc_target_c),
      .sc_creg_ridx_e1 (sc_creg_ridx_e1),
      .ls_par_err_c    (ls_par_err_c),
      .ls_addr_exc_c   (ls_addr_exc_c),
      .ls_derr_ce_c    (ls_derr_ce_c),
      .ls_derr_ue_c    (ls_derr_ue_c),
      .ls_derr_addr_c  (ls_derr_addr_c),
      .ls_derr_syn_c   (ls_derr_syn_c),
      .ls_read_c       (ls_read_c),
      .ls_ld_we_c      (ls_ld_we_c),
      .ls_ld_idx_c     (ls_ld_idx_c),
      .ls_ld_data_c    (ls_ld_data_c),
      .ls_ptr_we_c     (ls_ptr_we_c),
      .ls_ptr_idx_c    (ls_ptr_idx_c),
      .ls_ptr_data_c   (ls_ptr_data_c),
      .ls_vld_we_c     (ls_vld_we_c),
      .ls_vld_idx_c    (ls_vld_idx_c),
      .ls_vld_data_c   (ls_vld_data_c),
      .ls_st_v_c       (ls_st_v_c),
      .ls_st_addr_c    (ls_st_addr_c),
      .ls_st_data_c    (ls_st_data_c),
      .ls_st_be_c      (ls_st_be_c),
      .vm_par_err_c    (vm_par_err_c),
      .vm_aerr_ce_c    (vm_aerr_ce_c),
      .vm_aerr_ue_c    (vm_aerr_ue_c),
      .vm_aerr_lane_c  (vm_aerr_lane_c),
      .vm_aerr_syn_c   (vm_aerr_syn_c),
      .vm_vrd_we_c     (vm_vrd_we_c),
      .vm_vrd_idx_c    (vm_vrd_idx_c),
      .vm_vrd_data_c   (vm_vrd_data_c),
      .vm_acc_we_c     (vm_acc_we_c),
      .vm_acc_idx_c    (vm_acc_idx_c),
      .vm_acc_data_c   (vm_acc_data_c),
      .va_par_err_c    (va_par_err_c),
      .va_sres_we_c    (va_sres_we_c),
      .va_sres_idx_c   (va_sres_idx_c),
      .va_sres_data_c  (va_sres_data_c),
      .va_vres_we_c    (va_vres_we_c),
      .va_vres_idx_c   (va_vres_idx_c),
      .va_vres_data_c  (va_vres_data_c),
      .sync_irq        (sync_irq),
      .sync_halt       (sync_halt),
      .sync_run        (sync_run),
      .apb_run_req     (apb_run_req),
      .apb_halt_req    (apb_halt_req),
      .apb_boot        (apb_boot),
      .ec_elog_info    (ec_elog_info),
      .ec_elog_addr    (ec_elog_addr),
      .ec_elog_pc      (ec_elog_pc),
      .ec_trec_info    (ec_trec_info),
      .ec_trec_addr    (ec_trec_addr),
      .ec_trec_pc      (ec_trec_pc),
      .ec_cycles       (ec_cycles),
      .ij_ctrl_fire    (ij_ctrl_fire),
      .ij_index        (ij_index),
      .ij_mask         (ij_mask[38:0]),
      .cm_commit_c     (cm_commit_c),
      .cm_squash       (cm_squash),
      .cm_squash_fetch (cm_squash_fetch),
      .cm_squash_decode(cm_squash_decode),
      .cm_squash_issue (cm_squash_issue),
      .cm_squash_scalar(cm_squash_scalar),
      .cm_squash_vmac  (cm_squash_vmac),
      .cm_squash_valu  (cm_squash_valu),
      .cm_squash_lsu   (cm_squash_lsu),
      .cm_restart_pc   (cm_restart_pc),
      .cm_fetch_en     (cm_fetch_en),
      .cm_ls0          (cm_ls0),
      .cm_le0          (cm_le0),
      .cm_lc0          (cm_lc0),
      .cm_ls1          (cm_ls1),
      .cm_le1          (cm_le1),
      .cm_lc1          (cm_lc1),
      .cm_am0          (cm_am0),
      .cm_ab0          (cm_ab0),
      .cm_al0          (cm_al0),
      .cm_am1          (cm_am1),
      .cm_ab1          (cm_ab1),
      .cm_al1          (cm_al1),
      .cm_creg_rdata   (cm_creg_rdata),
      .cm_pc           (cm_pc),
      .cm_halted       (cm_halted),
      .cm_fatal        (cm_fatal),
      .cm_in_entry     (cm_in_entry),
      .cm_ev_valid     (cm_ev_valid),
      .cm_ev_ue        (cm_ev_ue),
      .cm_ev_array     (cm_ev_array),
      .cm_ev_source    (cm_ev_source),
      .cm_ev_slot      (cm_ev_slot),
      .cm_ev_addr      (cm_ev_addr),
      .cm_ev_syn       (cm_ev_syn),
      .cm_ev_pc        (cm_ev_pc),
      .cm_ev_trap      (cm_ev_trap),
      .cm_rev_valid    (cm_rev_valid),
      .cm_rev_ue       (cm_rev_ue),
      .cm_rev_syn      (cm_rev_syn),
      .cm_rev_more     (cm_rev_more),
      .cm_fatal_ev     (cm_fatal_ev),
      .cm_replay       (cm_replay),
      .cm_rep_array    (cm_rep_array),
      .cm_rep_addr     (cm_rep_addr),
      .cm_rep_bank     (cm_rep_bank),
      .cm_replay_hold  (cm_replay_hold),
      .cm_trc_v        (cm_trc_v),
      .cm_trc_commit   (cm_trc_commit),
      .cm_trc_trap     (cm_trc_trap),
      .cm_trc_irq      (cm_trc_irq),
      .cm_trc_refetch  (cm_trc_refetch),
      .cm_trc_replay   (cm_trc_replay),
      .cm_trc_cause    (cm_trc_cause),
      .cm_trc_pc       (cm_trc_pc),
      .cm_trc_next_pc  (cm_trc_next_pc),
      .cm_trc_swe      (cm_trc_swe),
      .cm_trc_sidx     (cm_trc_sidx),
      .cm_trc_sdata    (cm_trc_sdata),
      .cm_trc_vwe      (cm_trc_vwe),
      .cm_trc_vidx     (cm_trc_vidx),
      .cm_trc_vdata    (cm_trc_vdata),
      .cm_trc_awe      (cm_trc_awe),
      .cm_trc_aidx     (cm_trc_aidx),
      .cm_trc_adata    (cm_trc_adata),
      .cm_trc_st_v     (cm_trc_st_v),
      .cm_trc_st_addr  (cm_trc_st_addr),
      .cm_trc_st_data  (cm_trc_st_data),
      .cm_trc_st_be    (cm_trc_st_be),
      .cm_trc_halt     (cm_trc_halt),
      .cm_trc_fatal    (cm_trc_fatal)
  );

  // ERROR LOG AND COUNTERS
  ldsp_errctl u_errctl (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .cm_ev_valid   (cm_ev_valid),
      .cm_ev_ue      (cm_ev_ue),
      .cm_ev_array   (cm_ev_array),
      .cm_ev_source  (cm_ev_source),
      .cm_ev_slot    (cm_ev_slot),
      .cm_ev_addr    (cm_ev_addr),
      .cm_ev_syn     (cm_ev_syn),
      .cm_ev_pc      (cm_ev_pc),
      .cm_ev_trap    (cm_ev_trap),
      .cm_rev_valid  (cm_rev_valid),
      .cm_rev_ue     (cm_rev_ue),
      .cm_rev_syn    (cm_rev_syn),
      .cm_rev_more   (cm_rev_more),
      .cm_fatal_ev   (cm_fatal_ev),
      .cm_replay     (cm_replay),
      .axi_err_valid (axi_err_valid),
      .axi_err_ue    (axi_err_ue),
      .axi_err_array (axi_err_array),
      .axi_err_addr  (axi_err_addr),
      .axi_err_syn   (axi_err_syn),
      .axi_err2_valid(axi_err2_valid),
      .axi_err2_ue   (axi_err2_ue),
      .axi_err2_addr (axi_err2_addr),
      .axi_err2_syn  (axi_err2_syn),
      .dt_rmw_ev     (dt_rmw_ev),
      .dt_rmw_ue     (dt_rmw_ue),
      .dt_rmw_addr   (dt_rmw_addr),
      .dt_rmw_syn    (dt_rmw_syn),
      .pt_poison_ev  (pt_poison_ev),
      .pt_fix_ev     (pt_fix_ev),
      .pt_poison_addr(pt_poison_addr),
      .pt_poison_syn (pt_poison_syn),
      .ls_sb_err_ev  (ls_sb_err_ev),
      .ls_sb_err_ue  (ls_sb_err_ue),
      .ls_sb_err_syn (ls_sb_err_syn),
      .ls_sb_err_idx (ls_sb_err_idx),
      .scr_ev_valid  (scr_ev_valid),
      .scr_ev_ue     (scr_ev_ue),
      .scr_ev_addr   (scr_ev_addr),
      .scr_ev_syn    (scr_ev_syn),
      .cm_halted     (cm_halted),
      .cm_commit_c   (cm_commit_c),
      .vm_busy_e1    (vm_busy_e1),
      .iss_stall_r   (iss_stall_r),
      .ls_hold_e1    (ls_hold_e1_errctl),
      .apb_elog_clr  (apb_elog_clr),
      .apb_cnt_clr   (apb_cnt_clr),
      .ec_elog_info  (ec_elog_info),
      .ec_elog_addr  (ec_elog_addr),
      .ec_elog_pc    (ec_elog_pc),
      .ec_trec_info  (ec_trec_info),
      .ec_trec_addr  (ec_trec_addr),
      .ec_trec_pc    (ec_trec_pc),
      .ec_errcnt     (ec_errcnt),
      .ec_cycles     (ec_cycles),
      .ec_bundles    (ec_bundles),
      .ec_macbusy    (ec_macbusy),
      .ec_stalls     (ec_stalls),
      .ec_replays    (ec_replays),
      .ec_err_irq    (ec_err_irq)
  );

  // The status outputs show reset as soon as rst_n falls, ahead of the core
  // reset.
  assign err_irq_o = ec_err_irq & port_rst_n;
  assign halted_o  = cm_halted | ~port_rst_n;
  assign fatal_o   = cm_fatal & port_rst_n;

  // BUS SLAVES
  ldsp_axi #(
      .AXI_ID_W(AXI_ID_W)
  ) u_axi (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .port_rst_n    (port_rst_n),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .axi_pt_req    (axi_pt_req),
      .axi_pt_we     (axi_pt_we),
      .axi_pt_addr   (axi_pt_addr),
      .axi_pt_wdata  (axi_pt_wdata),
      .axi_pt_wstrb  (axi_pt_wstrb),
      .pt_dma_gnt    (pt_dma_gnt),
      .pt_dma_rsp    (pt_dma_rsp),
      .pt_dma_rdata  (pt_dma_rdata),
      .pt_dma_ce     (pt_dma_ce),
      .pt_dma_ue     (pt_dma_ue),
      .pt_dma_syn    (pt_dma_syn),
      .axi_dt_req    (axi_dt_req),
      .axi_dt_we     (axi_dt_we),
      .axi_dt_addr   (axi_dt_addr),
      .axi_dt_wdata  (axi_dt_wdata),
      .axi_dt_wstrb  (axi_dt_wstrb),
      .dt_dma_gnt    (dt_dma_gnt),
      .dt_dma_rsp    (dt_dma_rsp),
      .dt_dma_rdata  (dt_dma_rdata),
      .dt_dma_ce     (dt_dma_ce),
      .dt_dma_ue     (dt_dma_ue),
      .dt_dma_syn    (dt_dma_syn),
      .axi_err_valid (axi_err_valid),
      .axi_err_ue    (axi_err_ue),
      .axi_err_array (axi_err_array),
      .axi_err_addr  (axi_err_addr),
      .axi_err_syn   (axi_err_syn),
      .axi_err2_valid(axi_err2_valid),
      .axi_err2_ue   (axi_err2_ue),
      .axi_err2_addr (axi_err2_addr),
      .axi_err2_syn  (axi_err2_syn)
  );

  ldsp_apb u_apb (
      .clk             (clk),
      .rst_n           (port_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .sync_irq        (sync_irq),
      .cm_pc           (cm_pc),
      .cm_halted       (cm_halted),
      .cm_fatal        (cm_fatal),
      .cm_in_entry     (cm_in_entry),
      .ec_err_irq      (ec_err_irq),
      .ec_elog_info    (ec_elog_info),
      .ec_elog_addr    (ec_elog_addr),
      .ec_elog_pc      (ec_elog_pc),
      .ec_trec_info    (ec_trec_info),
      .ec_trec_addr    (ec_trec_addr),
      .ec_trec_pc      (ec_trec_pc),
      .ec_errcnt       (ec_errcnt),
      .ec_cycles       (ec_cycles),
      .ec_bundles      (ec_bundles),
      .ec_macbusy      (ec_macbusy),
      .ec_stalls       (ec_stalls),
      .ec_replays      (ec_replays),
      .apb_run_req     (apb_run_req),
      .apb_halt_req    (apb_halt_req),
      .apb_boot        (apb_boot),
      .apb_elog_clr    (apb_elog_clr),
      .apb_cnt_clr     (apb_cnt_clr),
      .scr_ctrl        (scr_ctrl),
      .scr_stat        (scr_stat),
      .scr_pass        (scr_pass),
      .ij_armed        (ij_armed),
      .ij_array        (ij_array),
      .ij_index        (ij_index),
      .ij_mask         (ij_mask),
      .apb_scr_ctrl_we (apb_scr_ctrl_we),
      .apb_scr_pass_we (apb_scr_pass_we),
      .apb_inj_array_we(apb_inj_array_we),
      .apb_inj_index_we(apb_inj_index_we),
      .apb_inj_mask0_we(apb_inj_mask0_we),
      .apb_inj_mask1_we(apb_inj_mask1_we),
      .apb_inj_arm_we  (apb_inj_arm_we)
  );

  // SCRUBBER
  ldsp_scrub u_scrub (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .apb_scr_ctrl_we(apb_scr_ctrl_we),
      .apb_scr_pass_we(apb_scr_pass_we),
      .apb_wdata      (pwdata),
      .scr_ctrl       (scr_ctrl),
      .scr_stat       (scr_stat),
      .scr_pass       (scr_pass),
      .scr_dt_req     (scr_dt_req),
      .scr_dt_bank    (scr_dt_bank),
      .scr_dt_row     (scr_dt_row),
      .dt_scr_gnt     (dt_scr_gnt),
      .dt_scr_rsp     (dt_scr_rsp),
      .dt_scr_ce      (dt_scr_ce),
      .dt_scr_ue      (dt_scr_ue),
      .dt_scr_syn     (dt_scr_syn),
      .scr_pt_req     (scr_pt_req),
      .scr_pt_addr    (scr_pt_addr),
      .pt_scr_gnt     (pt_scr_gnt),
      .pt_scr_rsp     (pt_scr_rsp),
      .pt_scr_ce      (pt_scr_ce),
      .pt_scr_ue      (pt_scr_ue),
      .pt_scr_syn     (pt_scr_syn),
      .scr_ev_valid   (scr_ev_valid),
      .scr_ev_ue      (scr_ev_ue),
      .scr_ev_addr    (scr_ev_addr),
      .scr_ev_syn     (scr_ev_syn)
  );

  // ERROR INJECTION
  ldsp_inject u_inject (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .apb_inj_array_we(apb_inj_array_we),
      .apb_inj_index_we(apb_inj_index_we),
      .apb_inj_mask0_we(apb_inj_mask0_we),
      .apb_inj_mask1_we(apb_inj_mask1_we),
      .apb_inj_arm_we  (apb_inj_arm_we),
      .apb_wdata       (pwdata),
      .dec_v_r         (dec_v_r),
      .iss_v_e1        (iss_v_e1),
      .iss_v_e2        (iss_v_e2),
      .iss_v_e3        (iss_v_e3),
      .iss_v_c         (iss_v_c),
      .sc_slot_v_e1    (sc_slot_v_e1),
      .sc_slot_v_e2    (sc_slot_v_e2),
      .sc_slot_v_e3    (sc_slot_v_e3),
      .sc_slot_v_c     (sc_slot_v_c),
      .ls_slot_v_e1    (ls_slot_v_e1),
      .ls_slot_v_e2    (ls_slot_v_e2),
      .ls_slot_v_e3    (ls_slot_v_e3),
      .ls_slot_v_c     (ls_slot_v_c),
      .ij_armed        (ij_armed),
      .ij_array        (ij_array),
      .ij_index        (ij_index),
      .ij_mask         (ij_mask),
      .ij_done         (ij_done),
      .ij_srf_fire     (ij_srf_fire),
      .ij_vrf_fire     (ij_vrf_fire),
      .ij_acc_fire     (ij_acc_fire),
      .ij_ctrl_fire    (ij_ctrl_fire),
      .ij_sb_fire      (ij_sb_fire),
      .ij_fbuf_fire    (ij_fbuf_fire),
      .ij_par_fire     (ij_par_fire),
      .ij_dt_req       (ij_dt_req),
      .ij_dt_bank      (ij_dt_bank),
      .ij_dt_row       (ij_dt_row),
      .ij_dt_mask      (ij_dt_mask),
      .dt_ij_gnt       (dt_ij_gnt),
      .ij_pt_req       (ij_pt_req),
      .ij_pt_addr      (ij_pt_addr),
      .ij_pt_mask      (ij_pt_mask),
      .pt_ij_gnt       (pt_ij_gnt)
  );

endmodule
