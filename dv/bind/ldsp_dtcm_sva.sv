// Bound checks for the data TCM arbiter and its read-modify-write holds.
module ldsp_dtcm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ls_core_req_e1,
    input logic [15:0] ls_core_bank_e1,
    input logic        dt_core_gnt_e1,
    input logic        ls_drn_req,
    input logic [15:0] ls_drn_bank,
    input logic        dt_drn_gnt,
    input logic        axi_dt_req,
    input logic        axi_dt_we,
    input logic [ 7:0] axi_dt_wstrb,
    input logic [15:0] dma_mask,
    input logic        dt_dma_gnt,
    input logic        dt_dma_rsp,
    input logic        dma_lost_q,
    input logic        dt_rep_gnt,
    input logic [15:0] rep_mask,
    input logic        dt_scr_gnt,
    input logic [15:0] scr_mask,
    input logic [15:0] rmw_hold,
    input logic [15:0] rmw_write,
    input logic [15:0] bank_en
);

  wire [15:0] core_owned = dt_core_gnt_e1 ? ls_core_bank_e1 : 16'd0;
  wire [15:0] drn_owned = dt_drn_gnt ? ls_drn_bank : 16'd0;
  wire [15:0] dma_owned = dt_dma_gnt ? dma_mask : 16'd0;
  wire [15:0] rep_owned = dt_rep_gnt ? rep_mask : 16'd0;
  wire [15:0] scr_owned = dt_scr_gnt ? scr_mask : 16'd0;

  // A DMA write word with no strobes leaves its bank idle.
  wire [15:0] dma_strobe_banks = {8{|axi_dt_wstrb[7:4], |axi_dt_wstrb[3:0]}};
  wire [15:0] dma_active = dma_owned & (axi_dt_we ? dma_strobe_banks : 16'hffff);

  // ONE OWNER PER BANK
  a_one_grant_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((core_owned & drn_owned) | (core_owned & dma_owned) | (drn_owned & dma_owned) |
     ((core_owned | drn_owned | dma_owned) & (rep_owned | scr_owned)) |
     (rep_owned & scr_owned)) == 16'd0);

  a_hold_keeps_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rmw_hold & (core_owned | drn_owned | dma_owned | rep_owned | scr_owned)) == 16'd0);

  a_hold_writes_last :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_write & ~rmw_hold) == 16'd0);

  // WHOLE OR NOTHING
  // Every bank works for exactly the granted requesters and the RMW writes.
  a_banks_match_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_en == (core_owned | drn_owned | dma_active | rep_owned | scr_owned | rmw_write));

  a_core_denial_justified :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_core_req_e1 && !dt_core_gnt_e1 |->
      (ls_core_bank_e1 & (rmw_hold | rep_owned | drn_owned | (dma_lost_q ? dma_mask : 16'd0)))
      != 16'd0);

  a_drain_denial_justified :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_drn_req && !dt_drn_gnt |->
      (ls_drn_bank & (rmw_hold | rep_owned | core_owned | dma_owned |
                      (dma_lost_q && axi_dt_req ? dma_mask : 16'd0))) != 16'd0);

  // DMA WAIT BOUND
  a_dma_retry_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_dt_req && dma_lost_q && (dma_mask & (rmw_hold | rep_owned)) == 16'd0 |-> dt_dma_gnt);

  // A waiting retry keeps its banks, so no lower requester can start an RMW there.
  a_dma_retry_reserves :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_dt_req && dma_lost_q |-> ((core_owned | drn_owned | scr_owned) & dma_mask) == 16'd0);

  a_dma_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_dma_gnt |-> ##2 dt_dma_rsp);

  a_dma_response_only_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) dt_dma_rsp |-> $past(dt_dma_gnt, 2));

endmodule

bind ldsp_dtcm ldsp_dtcm_sva u_dtcm_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ls_core_req_e1(ls_core_req_e1),
    .ls_core_bank_e1(ls_core_bank_e1),
    .dt_core_gnt_e1(dt_core_gnt_e1),
    .ls_drn_req(ls_drn_req),
    .ls_drn_bank(ls_drn_bank),
    .dt_drn_gnt(dt_drn_gnt),
    .axi_dt_req(axi_dt_req),
    .axi_dt_we(axi_dt_we),
    .axi_dt_wstrb(axi_dt_wstrb),
    .dma_mask(dma_mask),
    .dt_dma_gnt(dt_dma_gnt),
    .dt_dma_rsp(dt_dma_rsp),
    .dma_lost_q(dma_lost_q),
    .dt_rep_gnt(dt_rep_gnt),
    .rep_mask(rep_mask),
    .dt_scr_gnt(dt_scr_gnt),
    .scr_mask(scr_mask),
    .rmw_hold(rmw_hold),
    .rmw_write({
      g_bank[15].u_bank.rmw_write,
      g_bank[14].u_bank.rmw_write,
      g_bank[13].u_bank.rmw_write,
      g_bank[12].u_bank.rmw_write,
      g_bank[11].u_bank.rmw_write,
      g_bank[10].u_bank.rmw_write,
      g_bank[9].u_bank.rmw_write,
      g_bank[8].u_bank.rmw_write,
      g_bank[7].u_bank.rmw_write,
      g_bank[6].u_bank.rmw_write,
      g_bank[5].u_bank.rmw_write,
      g_bank[4].u_bank.rmw_write,
      g_bank[3].u_bank.rmw_write,
      g_bank[2].u_bank.rmw_write,
      g_bank[1].u_bank.rmw_write,
      g_bank[0].u_bank.rmw_write
    }),
    .bank_en({
      g_bank[15].u_bank.sram_en,
      g_bank[14].u_bank.sram_en,
      g_bank[13].u_bank.sram_en,
      g_bank[12].u_bank.sram_en,
      g_bank[11].u_bank.sram_en,
      g_bank[10].u_bank.sram_en,
      g_bank[9].u_bank.sram_en,
      g_bank[8].u_bank.sram_en,
      g_bank[7].u_bank.sram_en,
      g_bank[6].u_bank.sram_en,
      g_bank[5].u_bank.sram_en,
      g_bank[4].u_bank.sram_en,
      g_bank[3].u_bank.sram_en,
      g_bank[2].u_bank.sram_en,
      g_bank[1].u_bank.sram_en,
      g_bank[0].u_bank.sram_en
    })
);
