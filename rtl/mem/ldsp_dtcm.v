// Data TCM of sixteen interleaved banks with the per-bank arbiter.
module ldsp_dtcm (
    input clk,
    input rst_n,

    // CORE ACCESS
    input          ls_core_req_e1,
    input  [ 15:0] ls_core_bank_e1,
    input  [159:0] ls_core_row_e1,
    output         dt_core_gnt_e1,
    output [623:0] dt_rdata_e2,

    // DRAIN
    input          ls_drn_req,
    input          ls_drn_urgent,
    input  [ 15:0] ls_drn_bank,
    input  [159:0] ls_drn_row,
    input  [623:0] ls_drn_code,
    input  [ 15:0] ls_drn_part,
    input  [ 63:0] ls_drn_bmask,
    output         dt_drn_gnt,

    // DRAIN POISON EVENT
    output        dt_poison_ev,
    output [15:0] dt_poison_addr,
    output [ 6:0] dt_poison_syn,

    // DMA
    input         axi_dt_req,
    input         axi_dt_we,
    input  [12:0] axi_dt_addr,
    input  [63:0] axi_dt_wdata,
    input  [ 7:0] axi_dt_wstrb,
    output        dt_dma_gnt,
    output        dt_dma_rsp,
    output [63:0] dt_dma_rdata,
    output        dt_dma_ce,
    output        dt_dma_ue,
    output [13:0] dt_dma_syn,

    // REPAIR WRITE
    input         rep_req,
    input  [ 3:0] rep_bank,
    input  [ 9:0] rep_row,
    input  [38:0] rep_code,
    output        dt_rep_gnt,

    // SCRUB READ
    input        scr_req,
    input  [3:0] scr_bank,
    input  [9:0] scr_row,
    output       dt_scr_gnt
);

  `include "ldsp_params.vh"

  localparam integer BANKS = LDSP_DBANKS;
  localparam integer BANK_W = LDSP_DBANK_IDX_W;
  localparam integer ROW_W = LDSP_DROW_W;
  localparam integer WORD_W = LDSP_DWORD_W;
  localparam integer CHK_W = LDSP_CHK32_W;
  localparam integer CODE_W = LDSP_DCODE_W;
  localparam integer PAIR_W = BANK_W - 1;

  integer i;
  genvar g;

  // BANK STATUS
  wire [BANKS-1:0] rmw_hold;
  wire [BANKS-1:0] done_v;
  wire [BANKS-1:0] done_rmw;
  wire [BANKS-1:0] done_dma;
  wire [BANKS-1:0] done_ce;
  wire [BANKS-1:0] done_ue;
  wire [BANKS*ROW_W-1:0] done_row;
  wire [BANKS*WORD_W-1:0] done_data;
  wire [BANKS*CHK_W-1:0] done_syn;

  // REQUEST MASKS
  wire [PAIR_W-1:0] dma_pair = axi_dt_addr[PAIR_W-1:0];
  wire [ROW_W-1:0] dma_row = axi_dt_addr[PAIR_W+:ROW_W];
  wire [BANKS-1:0] dma_mask = {{(BANKS - 2) {1'b0}}, 2'b11} << {dma_pair, 1'b0};
  wire [BANKS-1:0] rep_mask = {{(BANKS - 1) {1'b0}}, 1'b1} << rep_bank;
  wire [BANKS-1:0] scr_mask = {{(BANKS - 1) {1'b0}}, 1'b1} << scr_bank;
  reg dma_lost_q;

  // ARBITRATION
  // Requesters are served in priority order, each granted whole when none of
  // its banks is taken by a higher one. A DMA beat that lost keeps its banks
  // reserved even when it cannot be granted yet, to bound its wait.
  wire [BANKS-1:0] taken_hold = rmw_hold;
  wire rep_win = rep_req && !(|(rep_mask & taken_hold));
  wire [BANKS-1:0] taken_rep = taken_hold | (rep_win ? rep_mask : {BANKS{1'b0}});
  wire dma_retry = axi_dt_req && dma_lost_q;
  wire dma_retry_win = dma_retry && !(|(dma_mask & taken_rep));
  wire [BANKS-1:0] taken_retry = taken_rep | (dma_retry ? dma_mask : {BANKS{1'b0}});
  wire drn_urgent_win = ls_drn_req && ls_drn_urgent && !(|(ls_drn_bank & taken_retry));
  wire [BANKS-1:0] taken_urgent = taken_retry | (drn_urgent_win ? ls_drn_bank : {BANKS{1'b0}});
  wire core_win = ls_core_req_e1 && !(|(ls_core_bank_e1 & taken_urgent));
  wire [BANKS-1:0] taken_core = taken_urgent | (core_win ? ls_core_bank_e1 : {BANKS{1'b0}});
  wire dma_win = axi_dt_req && !dma_lost_q && !(|(dma_mask & taken_core));
  wire [BANKS-1:0] taken_dma = taken_core | (dma_win ? dma_mask : {BANKS{1'b0}});
  wire drn_win = ls_drn_req && !ls_drn_urgent && !(|(ls_drn_bank & taken_dma));
  wire [BANKS-1:0] taken_drn = taken_dma | (drn_win ? ls_drn_bank : {BANKS{1'b0}});
  wire scr_win = scr_req && !(|(scr_mask & taken_drn));

  assign dt_rep_gnt = rep_win;
  assign dt_dma_gnt = dma_retry_win || dma_win;
  assign dt_drn_gnt = drn_urgent_win || drn_win;
  assign dt_core_gnt_e1 = core_win;
  assign dt_scr_gnt = scr_win;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_lost_q <= 1'b0;
    else dma_lost_q <= axi_dt_req && !dt_dma_gnt;
  end

  // DMA WRITE WORDS
  wire [2*CHK_W-1:0] dma_check;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_dma_enc
      ldsp_secded_enc #(
          .K(WORD_W)
      ) u_enc (
          .data_i  (axi_dt_wdata[g*WORD_W+:WORD_W]),
          .poison_i(1'b0),
          .check_o (dma_check[g*CHK_W+:CHK_W])
      );
    end
  endgenerate

  // BANKS
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire rep_here = rep_win && rep_bank == g[BANK_W-1:0];
      wire dma_here = dt_dma_gnt && dma_mask[g];
      wire drn_here = dt_drn_gnt && ls_drn_bank[g];
      wire core_here = core_win && ls_core_bank_e1[g];
      wire scr_here = scr_win && scr_bank == g[BANK_W-1:0];
      wire [3:0] strobe = axi_dt_wstrb[(g%2)*4+:4];
      wire [CODE_W-1:0] dma_code = {
        dma_check[(g%2)*CHK_W+:CHK_W], axi_dt_wdata[(g%2)*WORD_W+:WORD_W]
      };
      wire dma_read = dma_here && !axi_dt_we;
      wire dma_full = dma_here && axi_dt_we && strobe == 4'hf;
      wire dma_part = dma_here && axi_dt_we && strobe != 4'hf && strobe != 4'h0;
      wire drn_part = drn_here && ls_drn_part[g];
      reg [ROW_W-1:0] row;

      always @* begin
        if (rep_here) row = rep_row;
        else if (dma_here) row = dma_row;
        else if (drn_here) row = ls_drn_row[g*ROW_W+:ROW_W];
        else if (core_here) row = ls_core_row_e1[g*ROW_W+:ROW_W];
        else row = scr_row;
      end

      ldsp_dbank u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .op_read_i  (core_here || scr_here || dma_read),
          .op_keep_i  (dma_read),
          .op_write_i (rep_here || dma_full || (drn_here && !drn_part)),
          .op_rmw_i   (dma_part || drn_part),
          .op_dma_i   (dma_here),
          .op_row_i   (row),
          .op_code_i  (rep_here ? rep_code : dma_here ? dma_code : ls_drn_code[g*CODE_W+:CODE_W]),
          .op_bmask_i (dma_here ? strobe : ls_drn_bmask[g*4+:4]),
          .rdata_o    (dt_rdata_e2[g*CODE_W+:CODE_W]),
          .hold_o     (rmw_hold[g]),
          .done_v_o   (done_v[g]),
          .done_rmw_o (done_rmw[g]),
          .done_dma_o (done_dma[g]),
          .done_row_o (done_row[g*ROW_W+:ROW_W]),
          .done_data_o(done_data[g*WORD_W+:WORD_W]),
          .done_ce_o  (done_ce[g]),
          .done_ue_o  (done_ue[g]),
          .done_syn_o (done_syn[g*CHK_W+:CHK_W])
      );
    end
  endgenerate

  // DMA RESPONSE
  reg dma_sent_v;
  reg dma_due_v;
  reg [PAIR_W-1:0] dma_sent_pair;
  reg [PAIR_W-1:0] dma_due_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_sent_v <= 1'b0;
      dma_due_v  <= 1'b0;
    end else begin
      dma_sent_v <= dt_dma_gnt;
      dma_due_v  <= dma_sent_v;
    end
  end

  always @(posedge clk) begin
    if (dt_dma_gnt) dma_sent_pair <= dma_pair;
    if (dma_sent_v) dma_due_pair <= dma_sent_pair;
  end

  // Only words read or merged for this beat report errors.
  wire [BANKS-1:0] dma_done = done_v & done_dma;
  wire [1:0] pair_done = dma_done[{dma_due_pair, 1'b0}+:2];
  wire [1:0] pair_ce = done_ce[{dma_due_pair, 1'b0}+:2] & pair_done;
  wire [1:0] pair_ue = done_ue[{dma_due_pair, 1'b0}+:2] & pair_done;
  wire [2*CHK_W-1:0] pair_syn = done_syn[{dma_due_pair, 1'b0}*CHK_W+:2*CHK_W];

  assign dt_dma_rsp = dma_due_v;
  assign dt_dma_rdata = done_data[{dma_due_pair, 1'b0}*WORD_W+:2*WORD_W];
  assign dt_dma_ce = dma_due_v && |pair_ce;
  assign dt_dma_ue = dma_due_v && |pair_ue;
  assign dt_dma_syn = {
    pair_done[1] ? pair_syn[CHK_W+:CHK_W] : {CHK_W{1'b0}},
    pair_done[0] ? pair_syn[0+:CHK_W] : {CHK_W{1'b0}}
  };

  // DRAIN POISON
  // Both partial words of one drain can be poisoned in the same cycle. The
  // higher bank waits one cycle in a pending slot, and an event is lost only
  // when two such drains follow back to back.
  wire [ BANKS-1:0] drain_poison = done_v & done_rmw & ~done_dma & done_ue;
  reg  [BANK_W-1:0] low_bank;
  reg  [BANK_W-1:0] high_bank;

  always @* begin
    low_bank  = {BANK_W{1'b0}};
    high_bank = {BANK_W{1'b0}};
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      if (drain_poison[i]) low_bank = i[BANK_W-1:0];
    end
    for (i = 0; i < BANKS; i = i + 1) begin
      if (drain_poison[i]) high_bank = i[BANK_W-1:0];
    end
  end

  wire any_poison = |drain_poison;
  wire two_poison = any_poison && high_bank != low_bank;
  wire [LDSP_DADDR_W-1:0] low_addr = {done_row[low_bank*ROW_W+:ROW_W], low_bank, 2'b00};
  wire [LDSP_DADDR_W-1:0] high_addr = {done_row[high_bank*ROW_W+:ROW_W], high_bank, 2'b00};
  wire [CHK_W-1:0] low_syn = done_syn[low_bank*CHK_W+:CHK_W];
  wire [CHK_W-1:0] high_syn = done_syn[high_bank*CHK_W+:CHK_W];
  reg pending_v;
  reg [LDSP_DADDR_W-1:0] pending_addr;
  reg [CHK_W-1:0] pending_syn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_v <= 1'b0;
    else pending_v <= pending_v ? any_poison : two_poison;
  end

  always @(posedge clk) begin
    if (pending_v) begin
      pending_addr <= low_addr;
      pending_syn  <= low_syn;
    end else begin
      pending_addr <= high_addr;
      pending_syn  <= high_syn;
    end
  end

  assign dt_poison_ev   = pending_v || any_poison;
  assign dt_poison_addr = pending_v ? pending_addr : low_addr;
  assign dt_poison_syn  = pending_v ? pending_syn : low_syn;

endmodule
