// Data TCM arbiter properties, each one clocked expression so that SymbiYosys proves the same text.
module ldsp_dtcm_arb_prop (
    input logic         clk,
    input logic         rst_n,
    input logic         ls_core_req_r,
    input logic [ 15:0] ls_core_bank_r,
    input logic         dt_core_win_r,
    input logic [ 15:0] replay_keep,      // banks kept for a replayed access
    input logic         ls_core_req_e1,
    input logic [ 15:0] ls_core_bank_e1,
    input logic [159:0] ls_core_row_e1,
    input logic         dt_core_gnt_e1,
    input logic         ls_drn_req,
    input logic [ 15:0] ls_drn_bank,
    input logic [159:0] ls_drn_row,
    input logic         dt_drn_gnt,
    input logic         axi_dt_req,
    input logic         axi_dt_we,
    input logic [  7:0] axi_dt_wstrb,
    input logic [ 15:0] dma_mask,
    input logic         dt_dma_gnt,
    input logic [ 15:0] fix_owned,        // repair operations granted this cycle
    input logic [ 15:0] ij_owned,         // injection granted this cycle
    input logic [ 15:0] scr_owned,        // scrubber read granted this cycle
    input logic [ 15:0] rmw_hold,
    input logic [ 15:0] rmw_write,
    input logic [ 15:0] bank_en,
    input logic [ 15:0] bank_we,
    input logic [159:0] bank_row
);

  localparam int WaitLimit = 16;  // refusals of one beat at most

  wire  [15:0] core_owned = dt_core_gnt_e1 ? ls_core_bank_e1 : 16'd0;
  wire  [15:0] drn_owned = dt_drn_gnt ? ls_drn_bank : 16'd0;
  wire  [15:0] dma_owned = dt_dma_gnt ? dma_mask : 16'd0;
  wire  [15:0] side_owned = fix_owned | ij_owned | scr_owned;
  wire  [15:0] any_owned = core_owned | drn_owned | dma_owned | side_owned;

  // A DMA write word with no strobes leaves its bank idle.
  wire  [15:0] dma_strobe_banks = {8{|axi_dt_wstrb[7:4], |axi_dt_wstrb[3:0]}};
  wire  [15:0] dma_active = dma_owned & (axi_dt_we ? dma_strobe_banks : 16'hffff);

  // Banks reading for the core and for the drain at the row each asked for
  logic [15:0] core_row_ok;
  logic [15:0] drn_row_ok;

  always_comb begin
    for (int bank = 0; bank < 16; bank++) begin
      core_row_ok[bank] = bank_en[bank] && !bank_we[bank] &&
          bank_row[bank*10+:10] == ls_core_row_e1[bank*10+:10];
      drn_row_ok[bank] = bank_en[bank] && bank_row[bank*10+:10] == ls_drn_row[bank*10+:10];
    end
  end

  // Cycles the present DMA beat has waited for its grant
  logic [4:0] dma_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_wait_q <= 5'd0;
    else if (!axi_dt_req || dt_dma_gnt) dma_wait_q <= 5'd0;
    else if (dma_wait_q != 5'd31) dma_wait_q <= dma_wait_q + 5'd1;
  end

  // ONE GRANT PER BANK
  p_one_grant_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((core_owned & drn_owned) | (core_owned & dma_owned) | (drn_owned & dma_owned) |
     ((core_owned | drn_owned | dma_owned) & side_owned) | (fix_owned & ij_owned) |
     (fix_owned & scr_owned) | (ij_owned & scr_owned)) == 16'd0);

  // WHOLE OR NOTHING
  p_banks_match_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_en == (core_owned | drn_owned | dma_active | side_owned | rmw_write));

  p_core_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dt_core_gnt_e1 || (core_row_ok & ls_core_bank_e1) == ls_core_bank_e1);

  p_drain_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dt_drn_gnt || (drn_row_ok & ls_drn_bank) == ls_drn_bank);

  p_grant_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!dt_core_gnt_e1 || ls_core_req_e1) && (!dt_drn_gnt || ls_drn_req) &&
    (!dt_dma_gnt || axi_dt_req));

  // HELD BANK
  p_hold_keeps_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_hold & any_owned) == 16'd0);

  p_hold_writes_last :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_write & ~rmw_hold) == 16'd0);

  // REPLAYED ACCESS
  // A core request inside the kept banks loses at most two decisions in a row.
  wire kept_ask = replay_keep != 16'd0 && ls_core_req_r && (ls_core_bank_r & ~replay_keep) == 16'd0;
  logic [1:0] kept_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kept_lost_q <= 2'd0;
    else if (kept_ask && !dt_core_win_r && kept_lost_q != 2'd3) kept_lost_q <= kept_lost_q + 2'd1;
    else if (!kept_ask || dt_core_win_r) kept_lost_q <= 2'd0;
  end

  p_replay_access_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(kept_ask && kept_lost_q == 2'd2) || dt_core_win_r);

  // DMA WAIT BOUND
  p_dma_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wait_q <= 5'(WaitLimit));

endmodule

bind ldsp_dtcm ldsp_dtcm_arb_prop u_dtcm_arb_prop (
    .clk(clk),
    .rst_n(rst_n),
    .ls_core_req_r(ls_core_req_r),
    .ls_core_bank_r(ls_core_bank_r),
    .dt_core_win_r(dt_core_win_r),
    .replay_keep(replay_keep_q),
    .ls_core_req_e1(ls_core_req_e1),
    .ls_core_bank_e1(ls_core_bank_e1),
    .ls_core_row_e1(ls_core_row_e1),
    .dt_core_gnt_e1(dt_core_gnt_e1),
    .ls_drn_req(ls_drn_req),
    .ls_drn_bank(ls_drn_bank),
    .ls_drn_row(ls_drn_row),
    .dt_drn_gnt(dt_drn_gnt),
    .axi_dt_req(axi_dt_req),
    .axi_dt_we(axi_dt_we),
    .axi_dt_wstrb(axi_dt_wstrb),
    .dma_mask(dma_mask),
    .dt_dma_gnt(dt_dma_gnt),
    .fix_owned(rep_here | dfix_now | sfix_now),
    .ij_owned(dt_ij_gnt ? ij_mask : 16'd0),
    .scr_owned(dt_scr_gnt ? scr_mask : 16'd0),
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
    }),
    .bank_we({
      g_bank[15].u_bank.sram_we,
      g_bank[14].u_bank.sram_we,
      g_bank[13].u_bank.sram_we,
      g_bank[12].u_bank.sram_we,
      g_bank[11].u_bank.sram_we,
      g_bank[10].u_bank.sram_we,
      g_bank[9].u_bank.sram_we,
      g_bank[8].u_bank.sram_we,
      g_bank[7].u_bank.sram_we,
      g_bank[6].u_bank.sram_we,
      g_bank[5].u_bank.sram_we,
      g_bank[4].u_bank.sram_we,
      g_bank[3].u_bank.sram_we,
      g_bank[2].u_bank.sram_we,
      g_bank[1].u_bank.sram_we,
      g_bank[0].u_bank.sram_we
    }),
    .bank_row({
      g_bank[15].u_bank.sram_row,
      g_bank[14].u_bank.sram_row,
      g_bank[13].u_bank.sram_row,
      g_bank[12].u_bank.sram_row,
      g_bank[11].u_bank.sram_row,
      g_bank[10].u_bank.sram_row,
      g_bank[9].u_bank.sram_row,
      g_bank[8].u_bank.sram_row,
      g_bank[7].u_bank.sram_row,
      g_bank[6].u_bank.sram_row,
      g_bank[5].u_bank.sram_row,
      g_bank[4].u_bank.sram_row,
      g_bank[3].u_bank.sram_row,
      g_bank[2].u_bank.sram_row,
      g_bank[1].u_bank.sram_row,
      g_bank[0].u_bank.sram_row
    })
);
