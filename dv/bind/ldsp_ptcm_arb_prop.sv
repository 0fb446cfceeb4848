// Program TCM arbiter properties, each one clocked expression so that SymbiYosys proves the same text.
module ldsp_ptcm_arb_prop (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_req_f1,
    input logic        fe_redirect_f1,
    input logic        fe_seq_odd_f1,
    input logic        fe_replay_f1,
    input logic        cm_replay,
    input logic [10:0] fe_line_f1,
    input logic [ 9:0] fe_row_f1,
    input logic        pt_gnt_f1,
    input logic        pair_gnt,        // a two-line read, redirect or replay
    input logic [ 1:0] seq_gnt,
    input logic [ 1:0] dma_gnt,
    input logic [ 1:0] rep_gnt,
    input logic [ 1:0] inj_gnt,
    input logic [ 1:0] scr_gnt,
    input logic [ 1:0] rmw_write,
    input logic [ 1:0] hold,
    input logic        axi_pt_req,
    input logic        pt_dma_gnt,
    input logic        dma_due,         // waited AgeLimit cycles
    input logic        dma_ready,       // grantable but for the bank state
    input logic [ 1:0] dma_bank,
    input logic        rp_pt_req,
    input logic        rep_req,         // sequencer, rewrite or fix repair waiting
    input logic        ij_pt_req,
    input logic        dma_old,         // lost twice
    input logic        aged_req,        // redirect refused three times
    input logic        scr_pt_req,
    input logic        scr_bank,
    input logic        fix_empty,
    input logic        pt_scr_gnt,
    input logic [ 1:0] bank_read,
    input logic [ 1:0] bank_write,
    input logic [19:0] bank_row
);

  localparam int WaitLimit = 16;
  localparam int ScrubAged = 15;
  localparam int ScrubLate = 63;

  wire  [1:0] side_gnt = dma_gnt | rep_gnt | inj_gnt | scr_gnt;

  // Rows of a redirect, the even bank taking line + 1 when the line is odd
  // Fetch forms the even-bank row, and its own checker ties it to the line.
  wire  [9:0] even_row = fe_row_f1;
  wire  [9:0] odd_row = fe_line_f1[10:1];

  // Users of each bank, at most one bit set in each
  logic [1:0] single;
  logic [6:0] users;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      users = {
        pair_gnt,
        seq_gnt[bank],
        dma_gnt[bank],
        rep_gnt[bank],
        inj_gnt[bank],
        scr_gnt[bank],
        rmw_write[bank]
      };
      single[bank] = (users & (users - 7'd1)) == 7'd0;
    end
  end

  // Cycles the present DMA beat has waited for its grant
  logic [4:0] dma_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_wait_q <= 5'd0;
    else if (!axi_pt_req || pt_dma_gnt) dma_wait_q <= 5'd0;
    else if (dma_wait_q != 5'd31) dma_wait_q <= dma_wait_q + 5'd1;
  end

  // Banks that fetch asks for, and cycles the walk has waited ungranted, in
  // all and in a row without DMA, repairs, injections, replays or held banks
  wire [1:0] fetch_line = fe_redirect_f1 ? 2'b11 : {fe_seq_odd_f1, !fe_seq_odd_f1};
  wire [1:0] fetch_bank = {2{fe_req_f1}} & fetch_line;
  wire        busy = axi_pt_req || rep_req || ij_pt_req || cm_replay || fe_replay_f1 || !fix_empty ||
      hold != 2'b00;
  logic [6:0] walk_wait_q;
  logic [6:0] quiet_wait_q;
  logic [1:0] pair_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_wait_q <= 7'd0;
    else if (!scr_pt_req || pt_scr_gnt) walk_wait_q <= 7'd0;
    else if (walk_wait_q != 7'd127) walk_wait_q <= walk_wait_q + 7'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_seen_q <= 2'b00;
    else pair_seen_q <= {pair_seen_q[0], pair_gnt};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_wait_q <= 7'd0;
    else if (!scr_pt_req || pt_scr_gnt || busy) quiet_wait_q <= 7'd0;
    else if (quiet_wait_q != 7'd127) quiet_wait_q <= quiet_wait_q + 7'd1;
  end

  // ONE GRANT PER BANK
  p_one_grant_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) single == 2'b11);

  p_bank_busy_only_when_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bank_read | bank_write) ==
      ({2{pair_gnt}} | seq_gnt | side_gnt | rmw_write));

  // WHOLE OR NOTHING
  p_redirect_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pair_gnt ||
      (bank_read == 2'b11 && bank_write == 2'b00 && bank_row == {odd_row, even_row}));

  p_fetch_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_gnt_f1 == (pair_gnt || seq_gnt != 2'b00) && (!pair_gnt || (fe_req_f1 && fe_redirect_f1)) &&
      (seq_gnt == 2'b00 || (fe_req_f1 && !fe_redirect_f1)));

  // HELD BANK
  // Only a fetch may read a held bank, and only between the read and the write.
  p_hold_keeps_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (hold & side_gnt) == 2'b00);

  p_hold_writes_last :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_write & ~hold) == 2'b00);

  // OVERDUE DMA
  // An overdue beat keeps new injections and repair-client writes off both
  // banks, and only a held write or the sequencer's repair can delay it.
  p_due_keeps_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dma_due && dma_ready) || (inj_gnt == 2'b00 && (rep_gnt == 2'b00 || rp_pt_req)));

  p_due_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dma_due && dma_ready && (dma_bank & hold) == 2'b00 && !(rp_pt_req && rep_gnt != 2'b00)) ||
      pt_dma_gnt);

  // WALK SHARE
  // The walk takes a bank that fetch asked for only after ScrubLate cycles
  // without a grant, so at most once in 64 cycles, and the pipe from a
  // presented beat only after ScrubAged cycles. After ScrubLate cycles it is
  // granted unless a rank above it is present, and fetch alone, branches in R
  // included, holds it off at most two cycles more.
  p_walk_takes_fetch_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    (scr_gnt & fetch_bank) == 2'b00 || walk_wait_q >= 7'(ScrubLate));

  p_walk_takes_dma_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pt_scr_gnt && axi_pt_req) || walk_wait_q >= 7'(ScrubAged));

  p_walk_spares_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pair_seen_q != 2'b00 && fe_req_f1 && !fe_redirect_f1 && (scr_gnt & fetch_bank) != 2'b00));

  p_walk_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(scr_pt_req && walk_wait_q >= 7'(ScrubLate) && fix_empty && !cm_replay && !fe_replay_f1 &&
      !hold[scr_bank] && !rep_req && !ij_pt_req && !aged_req &&
      !(pair_seen_q != 2'b00 && fe_req_f1 && !fe_redirect_f1) &&
      !(axi_pt_req && (dma_old || dma_due))) || pt_scr_gnt);

  p_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_wait_q <= 7'(ScrubLate + 2));

  // DMA WAIT BOUND
  p_dma_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wait_q < 5'(WaitLimit));

endmodule

bind ldsp_ptcm ldsp_ptcm_arb_prop u_ptcm_arb_prop (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_req_f1     (fe_req_f1),
    .fe_redirect_f1(fe_redirect_f1),
    .fe_seq_odd_f1 (fe_seq_odd_f1),
    .fe_replay_f1  (fe_replay_f1),
    .cm_replay     (cm_replay),
    .fe_line_f1    (fe_line_f1),
    .fe_row_f1     (fe_row_f1),
    .pt_gnt_f1     (pt_gnt_f1),
    .pair_gnt      (pair_gnt),
    .seq_gnt       (seq_gnt),
    .dma_gnt       (dma_gnt),
    .rep_gnt       (rep_gnt),
    .inj_gnt       (inj_gnt),
    .scr_gnt       (scr_gnt),
    .rmw_write     (rmw_write),
    .hold          (hold),
    .axi_pt_req    (axi_pt_req),
    .pt_dma_gnt    (pt_dma_gnt),
    .dma_due       (dma_due),
    .dma_ready     (dma_ok),
    .dma_bank      (dma_bank),
    .rp_pt_req     (rp_pt_req),
    .rep_req       (rep_req),
    .ij_pt_req     (ij_pt_req),
    .dma_old       (dma_old),
    .aged_req      (aged_req),
    .scr_pt_req    (scr_pt_req),
    .scr_bank      (scr_pt_addr[1]),
    .fix_empty     (fix_empty),
    .pt_scr_gnt    (pt_scr_gnt),
    .bank_read     ({g_bank[1].read, g_bank[0].read}),
    .bank_write    ({g_bank[1].write, g_bank[0].write}),
    .bank_row      ({g_bank[1].row, g_bank[0].row})
);
