// Background scrubber of the data and program TCMs.
module ldsp_scrub (
    input clk,
    input rst_n,

    // APB
    input         apb_scr_ctrl_we,
    input         apb_scr_pass_we,
    // SCRUB_CTRL has no field in bits 15:2.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [31:0] apb_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output [31:0] scr_ctrl,
    output [31:0] scr_stat,
    output [31:0] scr_pass,

    // DATA TCM
    output       scr_dt_req,
    output [3:0] scr_dt_bank,
    output [9:0] scr_dt_row,
    input        dt_scr_gnt,
    input        dt_scr_rsp,
    input        dt_scr_ce,
    input        dt_scr_ue,
    input  [6:0] dt_scr_syn,

    // PROGRAM TCM
    output        scr_pt_req,
    output [11:0] scr_pt_addr,  // 64-bit word index
    input         pt_scr_gnt,
    input         pt_scr_rsp,
    input         pt_scr_ce,
    input         pt_scr_ue,
    input  [ 7:0] pt_scr_syn,

    // FINDINGS, slot 0 data TCM and slot 1 program TCM
    output [ 1:0] scr_ev_valid,
    output [ 1:0] scr_ev_ue,
    output [31:0] scr_ev_addr,
    output [15:0] scr_ev_syn
);

  `include "ldsp_params.vh"

  localparam integer DPOS_W = LDSP_DBANK_IDX_W + LDSP_DROW_W;
  localparam integer PPOS_W = 12;

  // SCRUB_CTRL
  reg        den_q;
  reg        pen_q;
  reg [15:0] interval_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      den_q      <= 1'b0;
      pen_q      <= 1'b0;
      interval_q <= 16'd0;
    end else if (apb_scr_ctrl_we) begin
      den_q      <= apb_wdata[0];
      pen_q      <= apb_wdata[1];
      interval_q <= apb_wdata[31:16];
    end
  end

  assign scr_ctrl = {interval_q, 14'd0, pen_q, den_q};

  // DATA TCM WALK
  wire [DPOS_W-1:0] dpos;
  wire [      15:0] dpass;
  wire              dfix;
  wire              dbad;
  wire [DPOS_W-1:0] dev_pos;
  wire [       6:0] dev_syn;

  ldsp_scrub_walk #(
      .POS_W(DPOS_W),
      .SYN_W(LDSP_CHK32_W)
  ) u_dwalk (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_en      (den_q),
      .walk_interval(interval_q),
      .walk_pass_clr(apb_scr_pass_we),
      .walk_flag_clr(apb_scr_ctrl_we),
      .walk_req     (scr_dt_req),
      .walk_pos     (dpos),
      .walk_gnt     (dt_scr_gnt),
      .walk_rsp     (dt_scr_rsp),
      .walk_ce      (dt_scr_ce),
      .walk_ue      (dt_scr_ue),
      .walk_syn     (dt_scr_syn),
      .walk_pass    (dpass),
      .walk_fix     (dfix),
      .walk_bad     (dbad),
      .walk_ev_valid(scr_ev_valid[0]),
      .walk_ev_ue   (scr_ev_ue[0]),
      .walk_ev_pos  (dev_pos),
      .walk_ev_syn  (dev_syn)
  );

  assign scr_dt_bank = dpos[LDSP_DBANK_IDX_W-1:0];
  assign scr_dt_row  = dpos[DPOS_W-1:LDSP_DBANK_IDX_W];

  // PROGRAM TCM WALK
  wire [PPOS_W-1:0] ppos;
  wire [      15:0] ppass;
  wire              pfix;
  wire              pbad;
  wire [PPOS_W-1:0] pev_pos;
  wire [       7:0] pev_syn;

  ldsp_scrub_walk #(
      .POS_W(PPOS_W),
      .SYN_W(LDSP_CHK64_W)
  ) u_pwalk (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_en      (pen_q),
      .walk_interval(interval_q),
      .walk_pass_clr(apb_scr_pass_we),
      .walk_flag_clr(apb_scr_ctrl_we),
      .walk_req     (scr_pt_req),
      .walk_pos     (ppos),
      .walk_gnt     (pt_scr_gnt),
      .walk_rsp     (pt_scr_rsp),
      .walk_ce      (pt_scr_ce),
      .walk_ue      (pt_scr_ue),
      .walk_syn     (pt_scr_syn),
      .walk_pass    (ppass),
      .walk_fix     (pfix),
      .walk_bad     (pbad),
      .walk_ev_valid(scr_ev_valid[1]),
      .walk_ev_ue   (scr_ev_ue[1]),
      .walk_ev_pos  (pev_pos),
      .walk_ev_syn  (pev_syn)
  );

  assign scr_pt_addr = ppos;

  // STATUS
  assign scr_stat = {pbad, dbad, pfix, dfix, 2'd0, ppos[PPOS_W-1:2], 2'd0, dpos};
  assign scr_pass = {ppass, dpass};

  // EVENT ADDRESSES, byte address of the word
  assign scr_ev_addr = {1'b0, pev_pos, 3'b000, dev_pos, 2'b00};
  assign scr_ev_syn = {pev_syn, 1'b0, dev_syn};

endmodule
