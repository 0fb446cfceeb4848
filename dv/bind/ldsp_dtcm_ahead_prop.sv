// Data TCM grants decided a cycle ahead, each property one clocked expression so that SymbiYosys proves the same text.
module ldsp_dtcm_ahead_prop (
    input logic        clk,
    input logic        rst_n,
    input logic        dt_core_win_r,
    input logic [15:0] ls_core_bank_r,
    input logic        dt_core_gnt_e1,
    input logic [15:0] ls_core_bank_e1,
    input logic        drn_win,           // drain decision for the next cycle
    input logic [15:0] ls_drn_next_bank,
    input logic        dt_drn_gnt,
    input logic [15:0] ls_drn_bank,
    input logic        dma_win,           // DMA decision for the next cycle
    input logic        axi_dt_req,
    input logic        dt_dma_gnt,
    input logic [15:0] rmw_hold,
    input logic [15:0] rmw_hold_next
);

  // Decisions of the previous cycle
  logic        core_win_q;
  logic [15:0] core_bank_q;
  logic        drn_win_q;
  logic [15:0] drn_bank_q;
  logic        dma_win_q;
  logic [15:0] hold_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_win_q  <= 1'b0;
      core_bank_q <= 16'd0;
      drn_win_q   <= 1'b0;
      drn_bank_q  <= 16'd0;
      dma_win_q   <= 1'b0;
      hold_next_q <= 16'd0;
    end else begin
      core_win_q  <= dt_core_win_r;
      core_bank_q <= ls_core_bank_r;
      drn_win_q   <= drn_win;
      drn_bank_q  <= ls_drn_next_bank;
      dma_win_q   <= dma_win;
      hold_next_q <= rmw_hold_next;
    end
  end

  // GRANTS FROM THE DECISION A CYCLE AHEAD
  p_core_decided_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dt_core_gnt_e1 || (core_win_q && ls_core_bank_e1 == core_bank_q));

  p_drain_decided_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dt_drn_gnt || (drn_win_q && ls_drn_bank == drn_bank_q));

  // A DMA beat may also take banks left idle, but one that won the decision is served.
  p_dma_decision_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(dma_win_q && axi_dt_req) || dt_dma_gnt);

  // Every bank held in this cycle was known to be held when its grants were decided.
  p_hold_known_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_hold & ~hold_next_q) == 16'd0);

endmodule

bind ldsp_dtcm ldsp_dtcm_ahead_prop u_dtcm_ahead_prop (
    .clk             (clk),
    .rst_n           (rst_n),
    .dt_core_win_r   (dt_core_win_r),
    .ls_core_bank_r  (ls_core_bank_r),
    .dt_core_gnt_e1  (dt_core_gnt_e1),
    .ls_core_bank_e1 (ls_core_bank_e1),
    .drn_win         (drn_win_any),
    .ls_drn_next_bank(ls_drn_next_bank),
    .dt_drn_gnt      (dt_drn_gnt),
    .ls_drn_bank     (ls_drn_bank),
    .dma_win         (dma_win_any),
    .axi_dt_req      (axi_dt_req),
    .dt_dma_gnt      (dt_dma_gnt),
    .rmw_hold        (rmw_hold),
    .rmw_hold_next   (rmw_hold_next)
);
