// Bundle issue in R: hazards, operand delivery and the control pipe to C.
module ldsp_issue (
    input clk,
    input rst_n,

    // D TO R REGISTER
    input        dec_v_r,
    input [14:0] dec_pc_r,
    input [ 2:0] dec_len_r,
    input [14:0] dec_next_pc_r,
    input [ 1:0] dec_lpend_r,
    input [ 1:0] dec_lpback_r,
    input        dec_sb_v_r,
    input [31:0] dec_sb_syl_r,
    input        dec_ls_v_r,
    input [31:0] dec_ls_syl_r,
    input        dec_vm_v_r,
    input [31:0] dec_vm_syl_r,
    input        dec_va_v_r,
    input [31:0] dec_va_syl_r,
    input        dec_illegal_r,
    input        dec_ecc_ce_r,
    input        dec_ecc_ue_r,
    input [ 7:0] dec_ecc_syn_r,
    input [11:0] dec_ecc_addr_r,
    input [ 1:0] dec_ecc_slot_r,
    input        dec_par_r,
    input [29:0] dec_srd_idx_r,
    input [ 5:0] dec_srd_en_r,
    input [ 5:0] dec_srd_stage_r,
    input [19:0] dec_swr_idx_r,
    input [ 3:0] dec_swr_en_r,
    input [ 7:0] dec_swr_avail_r,
    input [19:0] dec_vrd_idx_r,
    input [ 4:0] dec_vrd_en_r,
    input [11:0] dec_vwr_idx_r,
    input [ 2:0] dec_vwr_en_r,
    input        dec_acc_rd_en_r,
    input        dec_acc_wr_en_r,
    input [ 1:0] dec_acc_idx_r,

    // PIPELINE CONTROL
    input  ls_hold_e1,
    input  cm_squash,
    output iss_stall_r,
    output iss_issue_r,
    output iss_sb_ready_r, // the branch slot's R operands are ready

    // STAGE VALIDS AND TAGS
    output       iss_v_e1,
    output       iss_v_e2,
    output       iss_v_e3,
    output       iss_v_c,
    output [2:0] iss_tag_e1,
    output [2:0] iss_tag_e2,
    output [2:0] iss_tag_e3,
    output [2:0] iss_tag_c,

    // SCALAR FORWARD BUS
    input        sc_res_we_e2,
    input [ 4:0] sc_res_idx_e2,
    input [31:0] sc_res_data_e2,
    input        sc_res_we_e3,
    input [ 4:0] sc_res_idx_e3,
    input [31:0] sc_res_data_e3,
    input        sc_res_we_c,
    input [ 4:0] sc_res_idx_c,
    input [31:0] sc_res_data_c,
    input        ls_ptr_we_e1,
    input [ 4:0] ls_ptr_idx_e1,
    input [31:0] ls_ptr_data_e1,
    input        ls_ptr_we_e2,
    input [ 4:0] ls_ptr_idx_e2,
    input [31:0] ls_ptr_data_e2,
    input        ls_ptr_we_e3,
    input [ 4:0] ls_ptr_idx_e3,
    input [31:0] ls_ptr_data_e3,
    input        ls_ptr_we_c,
    input [ 4:0] ls_ptr_idx_c,
    input [31:0] ls_ptr_data_c,
    input        va_sres_we_e3,
    input [ 4:0] va_sres_idx_e3,
    input [31:0] va_sres_data_e3,
    input        va_sres_we_c,
    input [ 4:0] va_sres_idx_c,
    input [31:0] va_sres_data_c,
    input        ls_ld_we_c,
    input [ 4:0] ls_ld_idx_c,
    input [31:0] ls_ld_data_c,

    // VECTOR FORWARD BUS
    input         va_vres_we_e3,
    input [  3:0] va_vres_idx_e3,
    input [255:0] va_vres_data_e3,
    input         va_vres_we_c,
    input [  3:0] va_vres_idx_c,
    input [255:0] va_vres_data_c,
    input         ls_vld_we_c,
    input [  3:0] ls_vld_idx_c,
    input [255:0] ls_vld_data_c,
    input         vm_vrd_we_c,
    input [  3:0] vm_vrd_idx_c,
    input [255:0] vm_vrd_data_c,

    // REGISTER FILE READS
    output [  29:0] srf_raddr,
    input  [ 191:0] srf_rdata,
    input  [   5:0] srf_rce,
    input  [   5:0] srf_rue,
    input  [  41:0] srf_rsyn,
    output [  19:0] vrf_raddr,
    input  [1279:0] vrf_rdata,
    input  [  39:0] vrf_rce,
    input  [  39:0] vrf_rue,
    input  [ 279:0] vrf_rsyn,

    // OPERANDS
    output [ 191:0] iss_sop_r,
    output [ 191:0] iss_sop_e1,
    output [1279:0] iss_vop_e1,

    // BUNDLE IN C
    output [14:0] iss_pc_c,
    output [ 2:0] iss_len_c,
    output        iss_illegal_c,
    output        iss_ecc_ce_c,
    output        iss_ecc_ue_c,
    output [ 7:0] iss_ecc_syn_c,
    output [11:0] iss_ecc_addr_c,
    output [ 1:0] iss_ecc_slot_c,
    output        iss_serr_ce_c,
    output        iss_serr_ue_c,
    output [ 4:0] iss_serr_idx_c,
    output [ 6:0] iss_serr_syn_c,
    output [ 1:0] iss_serr_slot_c,
    output        iss_verr_ce_c,
    output        iss_verr_ue_c,
    output [ 3:0] iss_verr_idx_c,
    output [ 2:0] iss_verr_gran_c,
    output [ 6:0] iss_verr_syn_c,
    output [ 1:0] iss_verr_slot_c,
    output        iss_par_err_c,

    // PARITY INJECTION
    input       ij_par_fire,
    input [5:0] ij_index      // unit and stage
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer NSRD = 6;
  localparam integer NVRD = 5;
  localparam integer NSSRC = 9;
  localparam integer NSSRC_R = NSSRC + 1;
  localparam integer NVSRC = 4;
  localparam integer NVSRC_R = NVSRC - 1;
  localparam integer VLEN = LDSP_VLEN;

  // Write port numbers, as decode lists the writes.
  localparam [1:0] SPORT_SB = 2'd0;
  localparam [1:0] SPORT_LOAD = 2'd1;
  localparam [1:0] SPORT_PTR = 2'd2;
  localparam [1:0] SPORT_VA = 2'd3;
  localparam [1:0] VPORT_VA = 2'd0;
  localparam [1:0] VPORT_LOAD = 2'd1;
  localparam [1:0] VPORT_RDO = 2'd2;

  // The load-store base and index are consumed in R, where the address is formed.
  localparam [NSRD-1:0] R_PORTS = 6'b001100;

  integer k;
  integer m;

  // D TO R PARITY
  wire dec_par_bad = ^{
    dec_v_r,
    dec_pc_r,
    dec_len_r,
    dec_next_pc_r,
    dec_lpend_r,
    dec_lpback_r,
    dec_sb_v_r,
    dec_sb_syl_r,
    dec_ls_v_r,
    dec_ls_syl_r,
    dec_vm_v_r,
    dec_vm_syl_r,
    dec_va_v_r,
    dec_va_syl_r,
    dec_illegal_r,
    dec_ecc_ce_r,
    dec_ecc_ue_r,
    dec_ecc_syn_r,
    dec_ecc_addr_r,
    dec_ecc_slot_r,
    dec_srd_idx_r,
    dec_srd_en_r,
    dec_srd_stage_r,
    dec_swr_idx_r,
    dec_swr_en_r,
    dec_swr_avail_r,
    dec_vrd_idx_r,
    dec_vrd_en_r,
    dec_vwr_idx_r,
    dec_vwr_en_r,
    dec_acc_rd_en_r,
    dec_acc_wr_en_r,
    dec_acc_idx_r,
    dec_par_r
  };

  // TAG COUNTER
  reg [2:0] iss_tag_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) iss_tag_r <= 3'd0;
    else if (iss_issue_r) iss_tag_r <= iss_tag_r + 3'd1;
  end

  // SCOREBOARD
  wire [  NSRD-1:0] sbusy_r;
  wire [3*NSRD-1:0] stag_r;
  wire [2*NSRD-1:0] sport_r;
  wire [2*NSRD-1:0] savail_r;
  wire [  NVRD-1:0] vbusy_r;
  wire [3*NVRD-1:0] vtag_r;
  wire [2*NVRD-1:0] vport_r;
  wire [2*NVRD-1:0] vavail_r;

  ldsp_scoreboard u_scoreboard (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_issue_r    (iss_issue_r),
      .iss_tag_r      (iss_tag_r),
      .iss_v_c        (iss_v_c),
      .iss_tag_c      (iss_tag_c),
      .cm_squash      (cm_squash),
      .dec_swr_idx_r  (dec_swr_idx_r),
      .dec_swr_en_r   (dec_swr_en_r),
      .dec_swr_avail_r(dec_swr_avail_r),
      .dec_vwr_idx_r  (dec_vwr_idx_r),
      .dec_vwr_en_r   (dec_vwr_en_r),
      .dec_srd_idx_r  (dec_srd_idx_r),
      .iss_sbusy_r    (sbusy_r),
      .iss_stag_r     (stag_r),
      .iss_sport_r    (sport_r),
      .iss_savail_r   (savail_r),
      .dec_vrd_idx_r  (dec_vrd_idx_r),
      .iss_vbusy_r    (vbusy_r),
      .iss_vtag_r     (vtag_r),
      .iss_vport_r    (vport_r),
      .iss_vavail_r   (vavail_r)
  );

  // FORWARD BUS
  wire [NSSRC-1:0] ssrc_v = {
    iss_v_c, iss_v_e3, iss_v_c, iss_v_e3, iss_v_e2, iss_v_c, iss_v_c, iss_v_e3, iss_v_e2
  };
  wire [3*NSSRC-1:0] ssrc_tag = {
    iss_tag_c,
    iss_tag_e3,
    iss_tag_c,
    iss_tag_e3,
    iss_tag_e2,
    iss_tag_c,
    iss_tag_c,
    iss_tag_e3,
    iss_tag_e2
  };
  wire [2*NSSRC-1:0] ssrc_port = {
    SPORT_VA, SPORT_VA, SPORT_PTR, SPORT_PTR, SPORT_PTR, SPORT_LOAD, SPORT_SB, SPORT_SB, SPORT_SB
  };
  wire [NSSRC-1:0] ssrc_we = {
    va_sres_we_c,
    va_sres_we_e3,
    ls_ptr_we_c,
    ls_ptr_we_e3,
    ls_ptr_we_e2,
    ls_ld_we_c,
    sc_res_we_c,
    sc_res_we_e3,
    sc_res_we_e2
  };
  wire [5*NSSRC-1:0] ssrc_idx = {
    va_sres_idx_c,
    va_sres_idx_e3,
    ls_ptr_idx_c,
    ls_ptr_idx_e3,
    ls_ptr_idx_e2,
    ls_ld_idx_c,
    sc_res_idx_c,
    sc_res_idx_e3,
    sc_res_idx_e2
  };
  wire [32*NSSRC-1:0] ssrc_data = {
    va_sres_data_c,
    va_sres_data_e3,
    ls_ptr_data_c,
    ls_ptr_data_e3,
    ls_ptr_data_e2,
    ls_ld_data_c,
    sc_res_data_c,
    sc_res_data_e3,
    sc_res_data_e2
  };

  wire [NVSRC-1:0] vsrc_v = {iss_v_c, iss_v_c, iss_v_c, iss_v_e3};
  wire [3*NVSRC-1:0] vsrc_tag = {iss_tag_c, iss_tag_c, iss_tag_c, iss_tag_e3};
  wire [2*NVSRC-1:0] vsrc_port = {VPORT_RDO, VPORT_LOAD, VPORT_VA, VPORT_VA};
  wire [NVSRC-1:0] vsrc_we = {vm_vrd_we_c, ls_vld_we_c, va_vres_we_c, va_vres_we_e3};
  wire [4*NVSRC-1:0] vsrc_idx = {vm_vrd_idx_c, ls_vld_idx_c, va_vres_idx_c, va_vres_idx_e3};
  wire [VLEN*NVSRC-1:0] vsrc_data = {vm_vrd_data_c, ls_vld_data_c, va_vres_data_c, va_vres_data_e3};

  // The post-modified pointer in E1 is a source for R consumers only.
  wire [NSSRC_R-1:0] ssrc_v_r = {iss_v_e1, ssrc_v};
  wire [3*NSSRC_R-1:0] ssrc_tag_r = {iss_tag_e1, ssrc_tag};
  wire [2*NSSRC_R-1:0] ssrc_port_r = {SPORT_PTR, ssrc_port};
  wire [NSSRC_R-1:0] ssrc_we_r = {ls_ptr_we_e1, ssrc_we};
  wire [5*NSSRC_R-1:0] ssrc_idx_r = {ls_ptr_idx_e1, ssrc_idx};
  wire [32*NSSRC_R-1:0] ssrc_data_r = {ls_ptr_data_e1, ssrc_data};

  // R OPERANDS
  wire [NSRD-1:0] stage_r = dec_srd_stage_r | R_PORTS;
  wire [NSRD-1:0] shit_r;
  // Vector reads are all E1 consumers, the hit is kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVRD-1:0] vhit_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VLEN*NVRD-1:0] vop_r;

  assign srf_raddr = dec_srd_idx_r;
  assign vrf_raddr = dec_vrd_idx_r;

  ldsp_fwd #(
      .W    (32),
      .IDX_W(5),
      .NSRC (NSSRC_R),
      .NCON (NSRD)
  ) u_sfwd_r (
      .src_v   (ssrc_v_r),
      .src_tag (ssrc_tag_r),
      .src_port(ssrc_port_r),
      .src_we  (ssrc_we_r),
      .src_idx (ssrc_idx_r),
      .src_data(ssrc_data_r),
      .con_busy(sbusy_r),
      .con_tag (stag_r),
      .con_port(sport_r),
      .con_idx (dec_srd_idx_r),
      .con_base(srf_rdata),
      .con_hit (shit_r),
      .con_data(iss_sop_r)
  );

  // A vector producer in E3 is in C during its consumer's first E1 cycle,
  // where the E1 network reaches it, so the R network takes only C sources.
  ldsp_fwd #(
      .W    (VLEN),
      .IDX_W(4),
      .NSRC (NVSRC_R),
      .NCON (NVRD)
  ) u_vfwd_r (
      .src_v   (vsrc_v[NVSRC-1:1]),
      .src_tag (vsrc_tag[3*NVSRC-1:3]),
      .src_port(vsrc_port[2*NVSRC-1:2]),
      .src_we  (vsrc_we[NVSRC-1:1]),
      .src_idx (vsrc_idx[4*NVSRC-1:4]),
      .src_data(vsrc_data[VLEN*NVSRC-1:VLEN]),
      .con_busy(vbusy_r),
      .con_tag (vtag_r),
      .con_port(vport_r),
      .con_idx (dec_vrd_idx_r),
      .con_base(vrf_rdata),
      .con_hit (vhit_r),
      .con_data(vop_r)
  );

  // An E1 consumer waits while its producer could not reach the availability
  // stage by the next cycle. An R consumer waits until the value is on the bus.
  reg [NSRD-1:0] swait_r;
  reg [NVRD-1:0] vwait_r;

  function late;
    input busy;
    input [2:0] tag;
    input [1:0] avail;
    reg in_e1;
    reg in_e2;
    begin
      in_e1 = iss_v_e1 && (iss_tag_e1 == tag);
      in_e2 = iss_v_e2 && (iss_tag_e2 == tag);
      late  = busy && ((in_e1 && (avail != LDSP_AVAIL_E2)) || (in_e2 && (avail == LDSP_AVAIL_C)));
    end
  endfunction

  always @* begin
    for (k = 0; k < NSRD; k = k + 1) begin
      swait_r[k] = dec_srd_en_r[k] && (stage_r[k] ? (sbusy_r[k] && !shit_r[k]) :
                                       late(sbusy_r[k], stag_r[3*k+:3], savail_r[2*k+:2]));
    end
    for (k = 0; k < NVRD; k = k + 1) begin
      vwait_r[k] = dec_vrd_en_r[k] && late(vbusy_r[k], vtag_r[3*k+:3], vavail_r[2*k+:2]);
    end
  end

  // A producer in C is written to the file at the end of this cycle. The R
  // forward already holds its value, so E1 stops looking for it.
  reg [NSRD-1:0] sleave_r;
  reg [NVRD-1:0] vleave_r;

  always @* begin
    for (m = 0; m < NSRD; m = m + 1) sleave_r[m] = iss_v_c && (iss_tag_c == stag_r[3*m+:3]);
    for (m = 0; m < NVRD; m = m + 1) vleave_r[m] = iss_v_c && (iss_tag_c == vtag_r[3*m+:3]);
  end

  assign iss_stall_r = dec_v_r && ((|swait_r) || (|vwait_r));

  // SCALAR SLOT READINESS
  // Ports 0 and 1 carry the branch compare, JR and CALLR target and LOOP
  // count. The early redirect waits only for these, so a stall on another
  // slot's operand hides in the branch shadow.
  assign iss_sb_ready_r = !(|swait_r[1:0]);
  assign iss_issue_r = dec_v_r && !iss_stall_r && !ls_hold_e1 && !cm_squash;

  // READ ERRORS
  wire serr_ce;
  wire serr_ue;
  wire [4:0] serr_idx;
  wire [6:0] serr_syn;
  wire [1:0] serr_slot;
  wire verr_ce;
  wire verr_ue;
  wire [3:0] verr_idx;
  wire [2:0] verr_gran;
  wire [6:0] verr_syn;
  wire [1:0] verr_slot;

  ldsp_read_err u_read_err (
      .dec_srd_en_r   (dec_srd_en_r),
      .dec_srd_idx_r  (dec_srd_idx_r),
      .iss_sbusy_r    (sbusy_r),
      .srf_rce        (srf_rce),
      .srf_rue        (srf_rue),
      .srf_rsyn       (srf_rsyn),
      .iss_serr_ce_r  (serr_ce),
      .iss_serr_ue_r  (serr_ue),
      .iss_serr_idx_r (serr_idx),
      .iss_serr_syn_r (serr_syn),
      .iss_serr_slot_r(serr_slot),
      .dec_vrd_en_r   (dec_vrd_en_r),
      .dec_vrd_idx_r  (dec_vrd_idx_r),
      .iss_vbusy_r    (vbusy_r),
      .vrf_rce        (vrf_rce),
      .vrf_rue        (vrf_rue),
      .vrf_rsyn       (vrf_rsyn),
      .iss_verr_ce_r  (verr_ce),
      .iss_verr_ue_r  (verr_ue),
      .iss_verr_idx_r (verr_idx),
      .iss_verr_gran_r(verr_gran),
      .iss_verr_syn_r (verr_syn),
      .iss_verr_slot_r(verr_slot)
  );

  // E1 OPERANDS
  // Forward sources keep the value until the producer leaves C, so an operand
  // reloads from the bus every cycle that E1 holds. After that it holds still.
  reg [32*NSRD-1:0] sop_e1_q;
  reg [NSRD-1:0] sbusy_e1_q;
  reg [3*NSRD-1:0] stag_e1_q;
  reg [2*NSRD-1:0] sport_e1_q;
  reg [5*NSRD-1:0] sidx_e1_q;
  reg [VLEN*NVRD-1:0] vop_e1_q;
  reg [NVRD-1:0] vbusy_e1_q;
  reg [3*NVRD-1:0] vtag_e1_q;
  reg [2*NVRD-1:0] vport_e1_q;
  reg [4*NVRD-1:0] vidx_e1_q;
  // E1 hits are only watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NSRD-1:0] shit_e1;
  wire [NVRD-1:0] vhit_e1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbusy_e1_q <= {NSRD{1'b0}};
      stag_e1_q  <= {3 * NSRD{1'b0}};
      sport_e1_q <= {2 * NSRD{1'b0}};
      sidx_e1_q  <= {5 * NSRD{1'b0}};
      vbusy_e1_q <= {NVRD{1'b0}};
      vtag_e1_q  <= {3 * NVRD{1'b0}};
      vport_e1_q <= {2 * NVRD{1'b0}};
      vidx_e1_q  <= {4 * NVRD{1'b0}};
    end else if (iss_issue_r) begin
      sbusy_e1_q <= sbusy_r & dec_srd_en_r & ~sleave_r;
      stag_e1_q  <= stag_r;
      sport_e1_q <= sport_r;
      sidx_e1_q  <= dec_srd_idx_r;
      vbusy_e1_q <= vbusy_r & dec_vrd_en_r & ~vleave_r;
      vtag_e1_q  <= vtag_r;
      vport_e1_q <= vport_r;
      vidx_e1_q  <= dec_vrd_idx_r;
    end
  end

  // The wide operand registers load on the hold alone, so the enable tree does
  // not wait for issue. A bundle that does not issue leaves a bubble in E1,
  // whose operands nothing uses.
  always @(posedge clk) begin
    if (!ls_hold_e1) begin
      sop_e1_q <= iss_sop_r;
      vop_e1_q <= vop_r;
    end else begin
      sop_e1_q <= iss_sop_e1;
      vop_e1_q <= iss_vop_e1;
    end
  end

  ldsp_fwd #(
      .W    (32),
      .IDX_W(5),
      .NSRC (NSSRC),
      .NCON (NSRD)
  ) u_sfwd_e1 (
      .src_v   (ssrc_v),
      .src_tag (ssrc_tag),
      .src_port(ssrc_port),
      .src_we  (ssrc_we),
      .src_idx (ssrc_idx),
      .src_data(ssrc_data),
      .con_busy(sbusy_e1_q),
      .con_tag (stag_e1_q),
      .con_port(sport_e1_q),
      .con_idx (sidx_e1_q),
      .con_base(sop_e1_q),
      .con_hit (shit_e1),
      .con_data(iss_sop_e1)
  );

  ldsp_fwd #(
      .W    (VLEN),
      .IDX_W(4),
      .NSRC (NVSRC),
      .NCON (NVRD)
  ) u_vfwd_e1 (
      .src_v   (vsrc_v),
      .src_tag (vsrc_tag),
      .src_port(vsrc_port),
      .src_we  (vsrc_we),
      .src_idx (vsrc_idx),
      .src_data(vsrc_data),
      .con_busy(vbusy_e1_q),
      .con_tag (vtag_e1_q),
      .con_port(vport_e1_q),
      .con_idx (vidx_e1_q),
      .con_base(vop_e1_q),
      .con_hit (vhit_e1),
      .con_data(iss_vop_e1)
  );

  // CONTROL PIPE
  localparam integer CTL_W = 3 + 15 + 3 + 1 + 1 + 1 + 8 + 12 + 2 + 1 + 1 + 5 + 7 + 2 + 1 + 1 +
      4 + 3 + 7 + 2;

  wire [CTL_W-1:0] ctl_r = {
    iss_tag_r,
    dec_pc_r,
    dec_len_r,
    dec_illegal_r,
    dec_ecc_ce_r,
    dec_ecc_ue_r,
    dec_ecc_syn_r,
    dec_ecc_addr_r,
    dec_ecc_slot_r,
    serr_ce,
    serr_ue,
    serr_idx,
    serr_syn,
    serr_slot,
    verr_ce,
    verr_ue,
    verr_idx,
    verr_gran,
    verr_syn,
    verr_slot
  };

  reg [CTL_W-1:0] ctl_e1;
  reg [CTL_W-1:0] ctl_e2;
  reg [CTL_W-1:0] ctl_e3;
  reg [CTL_W-1:0] ctl_c;
  reg v_e1;
  reg v_e2;
  reg v_e3;
  reg v_c;
  reg iss_e1_par_q;
  reg iss_e2_par_q;
  reg iss_e3_par_q;
  reg iss_c_par_q;

  // PARITY INJECTION
  wire par_flip_e1;
  wire par_flip_e2;
  wire par_flip_e3;
  wire par_flip_c;
  wire iss_e1_par;
  wire iss_e2_par;
  wire iss_e3_par;
  wire iss_c_par;

  assign par_flip_e1 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_BUNDLE, LDSP_PAR_STAGE_E1};
  assign par_flip_e2 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_BUNDLE, LDSP_PAR_STAGE_E2};
  assign par_flip_e3 = ij_par_fire && ij_index == {LDSP_PAR_UNIT_BUNDLE, LDSP_PAR_STAGE_E3};
  assign par_flip_c  = ij_par_fire && ij_index == {LDSP_PAR_UNIT_BUNDLE, LDSP_PAR_STAGE_C};
  assign iss_e1_par  = iss_e1_par_q ^ par_flip_e1;
  assign iss_e2_par  = iss_e2_par_q ^ par_flip_e2;
  assign iss_e3_par  = iss_e3_par_q ^ par_flip_e3;
  assign iss_c_par   = iss_c_par_q ^ par_flip_c;

  // Parity is handed down with the fields and only adjusted for a change of
  // the valid bit, so an upset anywhere from R to C shows at C. A bubble left
  // behind a held E1 and every stage flushed by a squash take fresh parity
  // instead, so one upset reaches C at most once.
  wire v_e1_next = !ls_hold_e1 ? iss_issue_r : (v_e1 && !cm_squash);
  wire v_e2_next = v_e1 && !ls_hold_e1 && !cm_squash;
  wire v_e3_next = v_e2 && !cm_squash;
  wire v_c_next = v_e3 && !cm_squash;

  // A parity error in the D to R register goes into E1 once, when R issues or
  // its valid bit is clear, so an upset of that bit still reaches C. Behind a
  // held E1 it waits in a flag for the next bubble or bundle.
  reg  dec_par_pend_q;

  wire leave_r = !dec_v_r || iss_issue_r;
  wire dec_par_fold = ((dec_par_bad && leave_r) || dec_par_pend_q) && !cm_squash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_par_pend_q <= 1'b0;
    else dec_par_pend_q <= ls_hold_e1 && dec_par_fold;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_e1 <= {CTL_W{1'b0}};
      ctl_e2 <= {CTL_W{1'b0}};
      ctl_e3 <= {CTL_W{1'b0}};
      ctl_c <= {CTL_W{1'b0}};
      v_e1 <= 1'b0;
      v_e2 <= 1'b0;
      v_e3 <= 1'b0;
      v_c <= 1'b0;
      iss_e1_par_q <= 1'b0;
      iss_e2_par_q <= 1'b0;
      iss_e3_par_q <= 1'b0;
      iss_c_par_q <= 1'b0;
    end else begin
      if (!ls_hold_e1) begin
        ctl_e1 <= ctl_r;
        iss_e1_par_q <= (^ctl_r) ^ iss_issue_r ^ dec_par_fold;
      end else if (cm_squash) begin
        iss_e1_par_q <= ^ctl_e1;
      end else begin
        iss_e1_par_q <= iss_e1_par ^ v_e1 ^ v_e1_next;
      end
      v_e1   <= v_e1_next;

      ctl_e2 <= ctl_e1;
      v_e2   <= v_e2_next;
      if (ls_hold_e1 || cm_squash) iss_e2_par_q <= ^ctl_e1;
      else iss_e2_par_q <= iss_e1_par ^ v_e1 ^ v_e2_next;

      ctl_e3 <= ctl_e2;
      v_e3   <= v_e3_next;
      if (cm_squash) iss_e3_par_q <= ^ctl_e2;
      else iss_e3_par_q <= iss_e2_par ^ v_e2 ^ v_e3_next;

      ctl_c <= ctl_e3;
      v_c   <= v_c_next;
      if (cm_squash) iss_c_par_q <= ^ctl_e3;
      else iss_c_par_q <= iss_e3_par ^ v_e3 ^ v_c_next;
    end
  end

  assign iss_v_e1 = v_e1;
  assign iss_v_e2 = v_e2;
  assign iss_v_e3 = v_e3;
  assign iss_v_c = v_c;
  assign iss_tag_e1 = ctl_e1[CTL_W-1-:3];
  assign iss_tag_e2 = ctl_e2[CTL_W-1-:3];
  assign iss_tag_e3 = ctl_e3[CTL_W-1-:3];

  wire [2:0] tag_c;

  assign {
    tag_c,
    iss_pc_c,
    iss_len_c,
    iss_illegal_c,
    iss_ecc_ce_c,
    iss_ecc_ue_c,
    iss_ecc_syn_c,
    iss_ecc_addr_c,
    iss_ecc_slot_c,
    iss_serr_ce_c,
    iss_serr_ue_c,
    iss_serr_idx_c,
    iss_serr_syn_c,
    iss_serr_slot_c,
    iss_verr_ce_c,
    iss_verr_ue_c,
    iss_verr_idx_c,
    iss_verr_gran_c,
    iss_verr_syn_c,
    iss_verr_slot_c
  } = ctl_c;

  assign iss_tag_c = tag_c;
  assign iss_par_err_c = (^ctl_c) ^ v_c ^ iss_c_par;

endmodule
