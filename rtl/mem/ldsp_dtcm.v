// Data TCM of sixteen interleaved banks with the per-bank arbiter.
module ldsp_dtcm (
    input clk,
    input rst_n,

    // CORE ACCESS
    input          ls_core_req_r,    // access in E1 next cycle reads these banks
    input  [ 15:0] ls_core_bank_r,
    output         dt_core_win_r,    // and is granted them
    input          ls_core_req_e1,
    input          ls_sb_wait_e1,    // access in E1 waits for older stores
    input  [ 15:0] ls_core_bank_e1,
    input  [159:0] ls_core_row_e1,
    output         dt_core_gnt_e1,
    output [623:0] dt_rdata_e2,

    // DRAIN
    input          ls_drn_next_req,   // head entry of the next cycle
    input  [ 15:0] ls_drn_next_bank,
    input  [ 15:0] ls_drn_next_part,
    input          ls_drn_req,
    input          ls_drn_urgent,
    input  [ 15:0] ls_drn_bank,
    input  [159:0] ls_drn_row,
    input  [623:0] ls_drn_code,
    input  [ 15:0] ls_drn_part,
    input  [ 63:0] ls_drn_bmask,
    output         dt_drn_gnt,

    // READ-MODIFY-WRITE EVENTS, TWO DRAIN AND TWO DMA SLOTS
    output [ 3:0] dt_rmw_ev,
    output [ 3:0] dt_rmw_ue,
    output [63:0] dt_rmw_addr,
    output [27:0] dt_rmw_syn,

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

    // REPAIR
    input        rp_dt_req,
    input  [3:0] rp_dt_bank,
    input  [9:0] rp_dt_row,
    output       dt_rp_gnt,

    // INJECTION
    input         ij_dt_req,
    input  [ 3:0] ij_dt_bank,
    input  [ 9:0] ij_dt_row,
    input  [38:0] ij_dt_mask,
    output        dt_ij_gnt,

    // SCRUB READ
    input        scr_dt_req,
    input  [3:0] scr_dt_bank,
    input  [9:0] scr_dt_row,
    output       dt_scr_gnt,
    output       dt_scr_rsp,
    output       dt_scr_ce,
    output       dt_scr_ue,
    output [6:0] dt_scr_syn,

    // REPLAY
    input        cm_replay,
    input [15:0] cm_rep_bank
);

  `include "ldsp_params.vh"

  localparam integer BANKS = LDSP_DBANKS;
  localparam integer BANK_W = LDSP_DBANK_IDX_W;
  localparam integer ROW_W = LDSP_DROW_W;
  localparam integer WORD_W = LDSP_DWORD_W;
  localparam integer CHK_W = LDSP_CHK32_W;
  localparam integer CODE_W = LDSP_DCODE_W;
  localparam integer PAIR_W = BANK_W - 1;
  localparam integer ADDR_W = LDSP_DADDR_W;
  localparam [3:0] AGE_LIMIT = 4'd8;  // DMA wait before it outranks the internal repairs
  localparam [2:0] KEEP_FIRST = 3'd4;  // replayed access requests from this step
  localparam [2:0] KEEP_LAST = 3'd7;

  integer i;
  integer bank;
  genvar g;

  // BANK STATUS
  wire [BANKS-1:0] rmw_hold;
  wire [BANKS-1:0] rmw_hold_next;
  wire [BANKS-1:0] done_v;
  wire [BANKS-1:0] done_dma;
  wire [BANKS-1:0] done_ce;
  wire [BANKS-1:0] done_ue;
  wire [BANKS-1:0] done_log;
  wire [BANKS-1:0] done_log_ue;
  wire [BANKS*ROW_W-1:0] done_row;
  wire [BANKS*WORD_W-1:0] done_data;
  wire [BANKS*CHK_W-1:0] done_syn;

  // REPAIR SLOTS
  // One slot per bank for the rewrite of a word that a DMA read found
  // correctable, and one per bank for the scrubber's fix.
  reg [BANKS-1:0] dfix_v;
  reg [ROW_W-1:0] dfix_row[0:BANKS-1];
  reg [BANKS-1:0] sfix_v;
  reg [ROW_W-1:0] sfix_row[0:BANKS-1];

  // REQUESTS IN FLIGHT
  reg dma_sent_v;
  reg dma_due_v;
  reg dma_sent_read;
  reg dma_due_read;
  reg [PAIR_W-1:0] dma_sent_pair;
  reg [PAIR_W-1:0] dma_due_pair;
  reg [ROW_W-1:0] dma_sent_row;
  reg [ROW_W-1:0] dma_due_row;
  reg scr_sent_v;
  reg scr_due_v;
  reg [BANK_W-1:0] scr_sent_bank;
  reg [BANK_W-1:0] scr_due_bank;

  // REQUEST MASKS
  wire [PAIR_W-1:0] dma_pair = axi_dt_addr[PAIR_W-1:0];
  wire [ROW_W-1:0] dma_row = axi_dt_addr[PAIR_W+:ROW_W];
  wire [BANKS-1:0] dma_mask = {{(BANKS - 2) {1'b0}}, 2'b11} << {dma_pair, 1'b0};
  wire [BANKS-1:0] rep_mask = {{(BANKS - 1) {1'b0}}, 1'b1} << rp_dt_bank;
  wire [BANKS-1:0] ij_mask = {{(BANKS - 1) {1'b0}}, 1'b1} << ij_dt_bank;
  wire [BANKS-1:0] scr_mask = {{(BANKS - 1) {1'b0}}, 1'b1} << scr_dt_bank;
  reg dma_lost_q;
  reg [3:0] dma_age_q;

  // REPLAY RESERVATION
  reg [2:0] replay_step_q;  // cycles since the replay request
  reg [BANKS-1:0] replay_bank_q;
  reg [BANKS-1:0] replay_keep_q;
  reg [BANKS-1:0] replay_first_q;  // kept from a late partial DMA write in this cycle

  // In the decision before the first kept one, and in that one unless the
  // access waits for older stores, no read-modify-write starts on the kept
  // banks, so none holds them past the replayed access's second try.
  wire replay_early = replay_step_q == KEEP_FIRST - 3'd1 ||
                      (replay_step_q == KEEP_FIRST && !ls_sb_wait_e1);
  wire [BANKS-1:0] replay_first = replay_early ? replay_bank_q : {BANKS{1'b0}};

  // SLOT CONFLICTS
  // A DMA read waits while one of its banks has a rewrite pending, or a read
  // in flight, for another row, so a slot never has to hold two words. The
  // scrubber waits likewise for its own slot.
  wire [BANKS-1:0] dfix_other_row;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_conflict
      assign dfix_other_row[g] = dfix_v[g] && dfix_row[g] != dma_row;
    end
  endgenerate

  wire sent_other = dma_sent_v && dma_sent_read && dma_sent_pair == dma_pair &&
                    dma_sent_row != dma_row;
  wire due_other = dma_due_v && dma_due_read && dma_due_pair == dma_pair && dma_due_row != dma_row;
  wire dma_read_blocked = !axi_dt_we && (|(dfix_other_row & dma_mask) || sent_other || due_other);
  wire scr_blocked = sfix_v[scr_dt_bank] || (scr_sent_v && scr_sent_bank == scr_dt_bank) ||
                     (scr_due_v && scr_due_bank == scr_dt_bank);

  // GRANT REGISTERS
  // Grants are decided in the cycle before the access, from requests that are
  // flops of their requester or known a cycle ahead. The core grant lives in
  // the hold copies of the load-store unit.
  reg drn_gnt_q;
  reg [BANKS-1:0] drn_bank_q;
  reg rep_gnt_q;
  reg ij_gnt_q;
  reg dma_gnt_q;
  reg [BANKS-1:0] core_claim_q;  // banks given to the access entering E1
  reg [BANKS-1:0] core_reserved_q;
  reg [BANKS-1:0] dfix_gnt_q;
  reg [BANKS-1:0] sfix_gnt_q;

  // Partial DMA words
  wire dma_part_low = axi_dt_we && axi_dt_wstrb[3:0] != 4'hf && axi_dt_wstrb[3:0] != 4'h0;
  wire dma_part_high = axi_dt_we && axi_dt_wstrb[7:4] != 4'hf && axi_dt_wstrb[7:4] != 4'h0;
  wire [BANKS-1:0] dma_part_mask = dma_mask & {(BANKS / 2) {dma_part_high, dma_part_low}};

  // GRANTS IN THIS CYCLE
  // The E1 read follows the voted hold in the load-store unit, so no single
  // grant flop decides it. The other registered grants stand back from a bank
  // that the E1 read or a held write uses, and the drain also from the side
  // grants. Only an upset in a grant flop can bring them together.
  wire [BANKS-1:0] core_now = ls_core_req_e1 ? ls_core_bank_e1 : {BANKS{1'b0}};
  wire [BANKS-1:0] side_block = core_now | rmw_hold;
  wire rep_ok = rep_gnt_q && rp_dt_req && !(|(rep_mask & side_block));
  wire [BANKS-1:0] rep_here = rep_ok ? rep_mask : {BANKS{1'b0}};
  wire [BANKS-1:0] dfix_now = dfix_gnt_q & ~side_block & ~rep_here;
  wire [BANKS-1:0] sfix_now = sfix_gnt_q & ~side_block & ~rep_here & ~dfix_now;
  wire ij_ok = ij_gnt_q && ij_dt_req && !(|(ij_mask & (side_block | rep_here | dfix_now | sfix_now)));
  wire [BANKS-1:0] side_now = rep_here | dfix_now | sfix_now | (ij_ok ? ij_mask : {BANKS{1'b0}});

  assign dt_rp_gnt = rep_ok;
  assign dt_ij_gnt = ij_ok;
  assign dt_drn_gnt = drn_gnt_q && ls_drn_req && ls_drn_bank == drn_bank_q &&
                      !(|(ls_drn_bank & (side_block | side_now)));
  assign dt_core_gnt_e1 = ls_core_req_e1;

  // LATE ARRIVALS
  // A DMA beat and the scrubber take banks that the registered grants and holds
  // leave idle in this cycle. A beat that won the decision always finds its
  // banks idle, and one that appeared behind a granted beat was out of sight of
  // the decision, so no request that was seen loses to it and the port keeps
  // one beat per cycle. A late partial DMA write stays off the banks of a core
  // access that lost the decision, and the scrubber off those of a DMA beat.
  // Banks granted to an R access that then stayed in R count as busy too.
  wire [BANKS-1:0] busy_now = rmw_hold | core_now | core_claim_q | drn_bank_q | side_now;

  assign dt_dma_gnt = axi_dt_req && !(|(dma_mask & busy_now)) &&
                      (dma_gnt_q || (!dma_read_blocked &&
                                     !(|(dma_part_mask & (core_reserved_q | replay_first_q)))));
  assign dt_scr_gnt = scr_dt_req && !scr_blocked &&
                      !(|(scr_mask & (busy_now | (axi_dt_req ? dma_mask : {BANKS{1'b0}}))));

  // NEXT-CYCLE REQUESTS
  // A requester granted in this cycle may show a new request in the next one,
  // which is not known yet, so it is considered again a cycle later. A refused
  // request stays on its port unchanged until its grant.
  wire dma_next = axi_dt_req && !dt_dma_gnt;
  wire rep_next = rp_dt_req && !dt_rp_gnt;
  wire ij_next = ij_dt_req && !dt_ij_gnt;
  wire [BANKS-1:0] dfix_next = dfix_v & ~dfix_now;
  wire [BANKS-1:0] sfix_next = sfix_v & ~sfix_now;

  // ARBITRATION FOR THE NEXT CYCLE
  // Requesters are served in priority order, each granted whole when none of
  // its banks is taken by a higher one. A DMA beat that lost to the core or a
  // drain is promoted, and one that has waited AGE_LIMIT cycles ranks just
  // below the replay repair. Both keep their banks reserved even when they
  // cannot be granted yet, to bound the wait. An aged read that waits for a
  // rewrite slot reserves nothing, so the slot's repair can go first.
  wire [BANKS-1:0] taken_hold = rmw_hold_next;
  wire rep_win = rep_next && !(|(rep_mask & taken_hold));
  wire [BANKS-1:0] rep_claim = rep_win ? rep_mask : {BANKS{1'b0}};
  wire [BANKS-1:0] taken_fix = taken_hold | rep_claim;
  wire dma_aged = dma_next && dma_age_q == AGE_LIMIT && !dma_read_blocked;
  wire dma_aged_win = dma_aged && !(|(dma_mask & taken_fix));
  wire [BANKS-1:0] taken_aged = taken_fix | (dma_aged ? dma_mask : {BANKS{1'b0}});
  wire [BANKS-1:0] dfix_win = dfix_next & ~taken_aged;
  wire [BANKS-1:0] sfix_win = sfix_next & ~taken_aged & ~dfix_win;
  wire [BANKS-1:0] taken_rep = taken_aged | dfix_win | sfix_win;
  wire ij_win = ij_next && !(|(ij_mask & taken_rep));
  wire [BANKS-1:0] taken_ij = taken_rep | (ij_win ? ij_mask : {BANKS{1'b0}});
  wire dma_retry = dma_next && dma_lost_q && !dma_aged;
  wire dma_retry_win = dma_retry && !dma_read_blocked && !(|(dma_mask & taken_ij));
  wire [BANKS-1:0] taken_retry = taken_ij | (dma_retry ? dma_mask : {BANKS{1'b0}});
  wire drn_urgent_win = ls_drn_next_req && ls_drn_urgent && !(|(ls_drn_next_bank & taken_retry));
  wire [BANKS-1:0] taken_urgent = taken_retry | (drn_urgent_win ? ls_drn_next_bank : {BANKS{1'b0}});

  // The core request is formed late in R and ends at the grant and hold flops.
  // A request inside the banks kept for a replayed access ranks just below
  // the repair, so every requester between them gives way to it.
  wire core_inside = replay_keep_q != {BANKS{1'b0}} && !(|(ls_core_bank_r & ~replay_keep_q));
  wire core_blocked = core_inside ? |(ls_core_bank_r & taken_fix) : |(ls_core_bank_r & taken_urgent);
  wire core_win = ls_core_req_r && !core_blocked;
  wire [BANKS-1:0] taken_core = taken_urgent | (core_win ? ls_core_bank_r : {BANKS{1'b0}});
  wire [BANKS-1:0] core_kept = ls_core_req_r && core_inside ? ls_core_bank_r : {BANKS{1'b0}};

  // While the core access waits, nothing below it starts a read-modify-write
  // on its banks, so a stream of partial writes cannot hold it off.
  wire [BANKS-1:0] core_reserved = ls_core_req_r && !core_win ? ls_core_bank_r : {BANKS{1'b0}};
  wire dma_fresh = dma_next && !dma_lost_q && !dma_aged;
  wire dma_win = dma_fresh && !dma_read_blocked && !(|(dma_mask & taken_core)) &&
                 !(|(dma_part_mask & core_reserved));
  wire [BANKS-1:0] taken_dma = taken_core | (dma_win ? dma_mask : {BANKS{1'b0}});
  wire drn_win = ls_drn_next_req && !ls_drn_urgent && !(|(ls_drn_next_bank & taken_dma)) &&
                 !(|(ls_drn_next_part & core_reserved));

  // Wins that stand, after giving way on kept banks that the core asks for
  wire dma_gives_way = |(dma_mask & core_kept) || |(dma_part_mask & replay_first);
  wire [BANKS-1:0] dfix_win_kept = dfix_win & ~core_kept & ~replay_first;
  wire [BANKS-1:0] sfix_win_kept = sfix_win & ~core_kept & ~replay_first;
  wire ij_win_kept = ij_win && !(|(ij_mask & (core_kept | replay_first)));
  wire dma_win_any = (dma_aged_win || dma_retry_win || dma_win) && !dma_gives_way;
  wire drn_win_any = (drn_urgent_win || drn_win) && !(|(ls_drn_next_bank & core_kept)) &&
                     !(|(ls_drn_next_part & replay_first));

  assign dt_core_win_r = core_win;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_gnt_q <= 1'b0;
      drn_bank_q <= {BANKS{1'b0}};
      rep_gnt_q <= 1'b0;
      ij_gnt_q <= 1'b0;
      dma_gnt_q <= 1'b0;
      core_claim_q <= {BANKS{1'b0}};
      core_reserved_q <= {BANKS{1'b0}};
      dfix_gnt_q <= {BANKS{1'b0}};
      sfix_gnt_q <= {BANKS{1'b0}};
    end else begin
      drn_gnt_q <= drn_win_any;
      drn_bank_q <= drn_win_any ? ls_drn_next_bank : {BANKS{1'b0}};
      rep_gnt_q <= rep_win;
      ij_gnt_q <= ij_win_kept;
      dma_gnt_q <= dma_win_any;
      core_claim_q <= core_win ? ls_core_bank_r : {BANKS{1'b0}};
      core_reserved_q <= core_reserved;
      dfix_gnt_q <= dfix_win_kept;
      sfix_gnt_q <= sfix_win_kept;
    end
  end

  // DMA PROMOTION AND AGE
  // Only a loss to the core or a drain promotes a beat. One that waits for a
  // held bank stays below the core, so the core access gets the bank first.
  wire [BANKS-1:0] core_drain_owned = (core_win ? ls_core_bank_r : {BANKS{1'b0}}) |
                                      (drn_win_any ? ls_drn_next_bank : {BANKS{1'b0}});
  wire dma_waiting = axi_dt_req && !dt_dma_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_lost_q <= 1'b0;
      dma_age_q  <= 4'd0;
    end else begin
      dma_lost_q <= dma_next && !dma_win_any && (dma_lost_q || |(dma_mask & core_drain_owned));
      if (!dma_waiting) dma_age_q <= 4'd0;
      else if (dma_age_q != AGE_LIMIT) dma_age_q <= dma_age_q + 4'd1;
    end
  end

  // REPLAY RESERVATION UPDATE
  // The replayed bundle reaches R four cycles after cm_replay, or five when
  // its fetch waits. Its banks are kept from the decision of that first cycle
  // until the access wins them, and at most until KEEP_LAST, so a replay
  // without a data access cannot keep them longer. The repair and any write
  // granted before KEEP_FIRST have written by the third kept decision, and
  // the last step covers an access that arrives late behind a write granted
  // in the cycle before it asked. While the access waits for older stores the
  // count stays at KEEP_FIRST, so it has the whole reservation after it asks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_step_q  <= 3'd0;
      replay_bank_q  <= {BANKS{1'b0}};
      replay_keep_q  <= {BANKS{1'b0}};
      replay_first_q <= {BANKS{1'b0}};
    end else if (cm_replay) begin
      replay_first_q <= {BANKS{1'b0}};
      replay_step_q  <= 3'd1;
      replay_bank_q  <= cm_rep_bank;
      replay_keep_q  <= {BANKS{1'b0}};
    end else if (replay_step_q >= KEEP_FIRST && core_win) begin
      replay_first_q <= replay_first;
      replay_step_q  <= 3'd0;
      replay_keep_q  <= {BANKS{1'b0}};
    end else begin
      replay_first_q <= replay_first;
      if (replay_step_q >= KEEP_FIRST && ls_sb_wait_e1) replay_step_q <= KEEP_FIRST;
      else if (replay_step_q == KEEP_LAST) replay_step_q <= 3'd0;
      else if (replay_step_q != 3'd0) replay_step_q <= replay_step_q + 3'd1;
      if (replay_step_q == KEEP_FIRST - 3'd1) replay_keep_q <= replay_bank_q;
      else if (replay_step_q == KEEP_LAST && !ls_sb_wait_e1) replay_keep_q <= {BANKS{1'b0}};
    end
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
      wire fix_here = rep_here[g] || dfix_now[g] || sfix_now[g];
      wire ij_here = dt_ij_gnt && ij_mask[g];
      wire dma_here = dt_dma_gnt && dma_mask[g];
      wire drn_here = dt_drn_gnt && ls_drn_bank[g];
      wire core_here = dt_core_gnt_e1 && ls_core_bank_e1[g];
      wire scr_here = dt_scr_gnt && scr_mask[g];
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
        if (rep_here[g]) row = rp_dt_row;
        else if (dfix_now[g]) row = dfix_row[g];
        else if (sfix_now[g]) row = sfix_row[g];
        else if (ij_here) row = ij_dt_row;
        else if (dma_here) row = dma_row;
        else if (drn_here) row = ls_drn_row[g*ROW_W+:ROW_W];
        else if (core_here) row = ls_core_row_e1[g*ROW_W+:ROW_W];
        else row = scr_dt_row;
      end

      ldsp_dbank u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .op_read_i(core_here || scr_here || dma_read),
          .op_keep_i(dma_read || scr_here),
          .op_write_i(dma_full || (drn_here && !drn_part)),
          .op_rmw_i(dma_part || drn_part),
          .op_repair_i(fix_here),
          .op_inject_i(ij_here),
          .op_dma_i(dma_here),
          .op_row_i(row),
          .op_code_i(ij_here ? ij_dt_mask : dma_here ? dma_code : ls_drn_code[g*CODE_W+:CODE_W]),
          .op_bmask_i(dma_here ? strobe : ls_drn_bmask[g*4+:4]),
          .rdata_o(dt_rdata_e2[g*CODE_W+:CODE_W]),
          .hold_o(rmw_hold[g]),
          .hold_next_o(rmw_hold_next[g]),
          .done_v_o(done_v[g]),
          .done_dma_o(done_dma[g]),
          .done_row_o(done_row[g*ROW_W+:ROW_W]),
          .done_data_o(done_data[g*WORD_W+:WORD_W]),
          .done_ce_o(done_ce[g]),
          .done_ue_o(done_ue[g]),
          .done_log_o(done_log[g]),
          .done_log_ue_o(done_log_ue[g]),
          .done_syn_o(done_syn[g*CHK_W+:CHK_W])
      );
    end
  endgenerate

  // DMA AND SCRUB RESPONSE PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_sent_v <= 1'b0;
      dma_due_v <= 1'b0;
      dma_sent_pair <= {PAIR_W{1'b0}};
      dma_due_pair <= {PAIR_W{1'b0}};
      dma_sent_read <= 1'b0;
      dma_due_read <= 1'b0;
      scr_sent_v <= 1'b0;
      scr_due_v <= 1'b0;
    end else begin
      dma_sent_v <= dt_dma_gnt;
      dma_due_v  <= dma_sent_v;
      if (dt_dma_gnt) begin
        dma_sent_pair <= dma_pair;
        dma_sent_read <= !axi_dt_we;
      end
      if (dma_sent_v) begin
        dma_due_pair <= dma_sent_pair;
        dma_due_read <= dma_sent_read;
      end
      scr_sent_v <= dt_scr_gnt;
      scr_due_v  <= scr_sent_v;
    end
  end

  always @(posedge clk) begin
    if (dt_dma_gnt) dma_sent_row <= dma_row;
    if (dma_sent_v) dma_due_row <= dma_sent_row;
    if (dt_scr_gnt) scr_sent_bank <= scr_dt_bank;
    if (scr_sent_v) scr_due_bank <= scr_sent_bank;
  end

  // DMA RESPONSE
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
  // The AXI port logs the first word of a write beat that shows a syndrome,
  // so a write beat shows only the syndromes of the words it poisoned.
  wire [1:0] pair_shown = pair_done & (dma_due_read ? 2'b11 : pair_ue);

  assign dt_dma_syn = {
    pair_shown[1] ? pair_syn[CHK_W+:CHK_W] : {CHK_W{1'b0}},
    pair_shown[0] ? pair_syn[0+:CHK_W] : {CHK_W{1'b0}}
  };

  // SCRUB RESPONSE
  assign dt_scr_rsp = scr_due_v;
  assign dt_scr_ce = scr_due_v && done_ce[scr_due_bank];
  assign dt_scr_ue = scr_due_v && done_ue[scr_due_bank];
  assign dt_scr_syn = done_syn[scr_due_bank*CHK_W+:CHK_W];

  // REPAIR SLOT UPDATE
  // A slot granted in the same cycle as a new finding on its own row needs no
  // second repair, because the granted one reads the word afresh.
  wire [BANKS-1:0] dfix_set = dma_due_v && dma_due_read ?
      {{(BANKS - 2) {1'b0}}, pair_ce} << {dma_due_pair, 1'b0} : {BANKS{1'b0}};
  wire [BANKS-1:0] sfix_set = dt_scr_ce ? {{(BANKS - 1) {1'b0}}, 1'b1} << scr_due_bank :
                                          {BANKS{1'b0}};
  wire [BANKS-1:0] dfix_same_row;
  wire [BANKS-1:0] dfix_covered = dfix_now & dfix_same_row;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_covered
      assign dfix_same_row[g] = dfix_row[g] == done_row[g*ROW_W+:ROW_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfix_v <= {BANKS{1'b0}};
      sfix_v <= {BANKS{1'b0}};
    end else begin
      dfix_v <= (dfix_v & ~dfix_now) | (dfix_set & ~dfix_covered);
      sfix_v <= (sfix_v & ~sfix_now) | sfix_set;
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (dfix_set[bank]) dfix_row[bank] <= done_row[bank*ROW_W+:ROW_W];
      if (sfix_set[bank]) sfix_row[bank] <= done_row[bank*ROW_W+:ROW_W];
    end
  end

  // READ-MODIFY-WRITE EVENTS
  // Every word that a merge found failing is logged, whether it was corrected
  // or poisoned. A drain has at most two partial words, the first and the
  // last, so the lowest and the highest bank fill the two drain slots.
  wire [ BANKS-1:0] rmw_log = done_v & done_log;
  wire [ BANKS-1:0] drain_log = rmw_log & ~done_dma;
  reg  [BANK_W-1:0] low_bank;
  reg  [BANK_W-1:0] high_bank;

  always @* begin
    low_bank  = {BANK_W{1'b0}};
    high_bank = {BANK_W{1'b0}};
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      if (drain_log[i]) low_bank = i[BANK_W-1:0];
    end
    for (i = 0; i < BANKS; i = i + 1) begin
      if (drain_log[i]) high_bank = i[BANK_W-1:0];
    end
  end

  wire any_drain = |drain_log;
  wire two_drain = any_drain && high_bank != low_bank;

  // The DMA slots hold the two words of the beat's bank pair. The AXI port
  // reports the first poisoned word with the write response, so that word
  // is left out here.
  wire [BANK_W-1:0] pair_low_bank = {dma_due_pair, 1'b0};
  wire [BANK_W-1:0] pair_high_bank = {dma_due_pair, 1'b1};
  wire [1:0] pair_log = rmw_log[pair_low_bank+:2] & done_dma[pair_low_bank+:2];
  wire [1:0] axi_logged = pair_ue[0] ? 2'b01 : {pair_ue[1], 1'b0};
  wire [1:0] dma_log = pair_log & ~axi_logged;

  function automatic [ADDR_W-1:0] word_addr;
    input [BANK_W-1:0] bank_index;
    begin
      word_addr = {done_row[bank_index*ROW_W+:ROW_W], bank_index, 2'b00};
    end
  endfunction

  assign dt_rmw_ev = {dma_log, two_drain, any_drain};
  assign dt_rmw_ue = {
    done_log_ue[pair_high_bank],
    done_log_ue[pair_low_bank],
    done_log_ue[high_bank],
    done_log_ue[low_bank]
  };
  assign dt_rmw_addr = {
    word_addr(pair_high_bank), word_addr(pair_low_bank), word_addr(high_bank), word_addr(low_bank)
  };
  assign dt_rmw_syn = {
    done_syn[pair_high_bank*CHK_W+:CHK_W],
    done_syn[pair_low_bank*CHK_W+:CHK_W],
    done_syn[high_bank*CHK_W+:CHK_W],
    done_syn[low_bank*CHK_W+:CHK_W]
  };

endmodule
