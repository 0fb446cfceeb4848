module ldsp_apb_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        apb_run_req,
    input logic        apb_halt_req,
    input logic [ 2:0] apb_elog_clr,
    input logic [15:0] apb_cnt_clr,
    input logic [14:0] apb_boot,
    input logic [ 6:0] apb_reg_we     // scrubber and injection register writes
);

  localparam logic [11:0] CTRL = 12'h004;

  wire access = psel & penable;

  // BUS PROTOCOL
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // READY AND RESET
  // PREADY is low in reset and in the first cycle after it, and 1 from then on.
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_not_ready_after_release :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !pready);

  a_no_wait_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);

  a_nothing_accepted_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_run_req && !apb_halt_req &&
      apb_elog_clr == 3'd0 && apb_cnt_clr == 16'd0 && apb_boot == 15'd0 && apb_reg_we == 7'd0);

  a_register_write_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_reg_we != 7'd0 |-> access && pready &&
      pwrite);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !pwrite && pslverr |-> prdata == 32'd0);

  // ONE-CYCLE PULSES
  a_run_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_run_req |-> $past(
      access && pready && pwrite && paddr == CTRL && pwdata[0]
  ) ##1 !apb_run_req);

  a_halt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_halt_req |-> $past(
      access && pready && pwrite && paddr == CTRL && pwdata[1]
  ) ##1 !apb_halt_req);

  a_clear_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_elog_clr != 3'd0 || apb_cnt_clr != 16'd0) |-> $past(
      access && pready && pwrite
  ) ##1 (apb_elog_clr == 3'd0 && apb_cnt_clr == 16'd0));

  a_one_counter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(apb_cnt_clr));

endmodule

bind ldsp_apb ldsp_apb_sva u_apb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .apb_run_req(apb_run_req),
    .apb_halt_req(apb_halt_req),
    .apb_elog_clr(apb_elog_clr),
    .apb_cnt_clr(apb_cnt_clr),
    .apb_boot(apb_boot),
    .apb_reg_we({
      apb_scr_ctrl_we,
      apb_scr_pass_we,
      apb_inj_array_we,
      apb_inj_index_we,
      apb_inj_mask0_we,
      apb_inj_mask1_we,
      apb_inj_arm_we
    })
);
