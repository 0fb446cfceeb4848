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
    input logic [ 6:0] apb_reg_we,    // scrubber and injection register writes
    input logic [ 3:0] own_we         // CTRL, BOOT, ELOG_CLR and counter clear decode flops
);

  `include "ldsp_params.vh"

  // Offsets of apb_reg_we, bit 6 first
  localparam logic [11:0] RegAddr[7] = '{
      LDSP_APB_SCRUB_CTRL,
      LDSP_APB_SCRUB_PASS,
      LDSP_APB_INJ_ARRAY,
      LDSP_APB_INJ_INDEX,
      LDSP_APB_INJ_MASK0,
      LDSP_APB_INJ_MASK1,
      LDSP_APB_INJ_ARM
  };

  wire access = psel & penable;
  wire write_end = access & pready & pwrite;

  // BUS PROTOCOL
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // Address, direction and data hold from the setup phase to the end of the
  // access phase, wait states included.
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> access &&
      $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // READY AND RESET
  // PREADY is low in reset and in the first cycle after it, and 1 from then on.
  // The reset checks start one edge into the first reset, because simulation
  // starts with rst_n already low and the flops take their reset values only at
  // that edge.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_not_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready);

  a_not_ready_after_release :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !pready);

  a_no_wait_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);

  a_nothing_accepted_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !apb_run_req && !apb_halt_req &&
      apb_elog_clr == 3'd0 && apb_cnt_clr == 16'd0 && apb_boot == 15'd0 && apb_reg_we == 7'd0);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !pwrite && pslverr |-> prdata == 32'd0);

  // ONE-CYCLE PULSES
  a_run_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_run_req |-> $past(
      access && pready && pwrite && paddr == LDSP_APB_CTRL && pwdata[0]
  ) ##1 !apb_run_req);

  a_halt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_halt_req |-> $past(
      access && pready && pwrite && paddr == LDSP_APB_CTRL && pwdata[1]
  ) ##1 !apb_halt_req);

  a_clear_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_elog_clr != 3'd0 || apb_cnt_clr != 16'd0) |-> write_end ##1
      (apb_elog_clr == 3'd0 && apb_cnt_clr == 16'd0));

  a_one_counter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(apb_cnt_clr));

  // REGISTER WRITES IN OTHER UNITS
  for (genvar i = 0; i < 7; i++) begin : g_reg_we
    localparam int Bit = 6 - i;

    a_write_needs_access :
    assert property (@(posedge clk) disable iff (!rst_n)
      apb_reg_we[Bit] |-> write_end && paddr == RegAddr[i]);

    a_access_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_end && paddr == RegAddr[i] |-> apb_reg_we[Bit]);

    a_write_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) apb_reg_we[Bit] |=> !apb_reg_we[Bit]);
  end

  // OWN REGISTER WRITES
  a_own_write_needs_access :
  assert property (@(posedge clk) disable iff (!rst_n) own_we != 4'd0 |-> write_end);

  function automatic logic [15:0] clear_of(logic [11:0] addr);
    logic [11:0] offset = addr - LDSP_APB_ERRCNT0;
    clear_of = 16'd0;
    if (addr >= LDSP_APB_ERRCNT0 && offset < 12'd40 && addr[1:0] == 2'b00)
      clear_of[offset[5:2]] = 1'b1;
    if (addr == LDSP_APB_CYCLES) clear_of[10] = 1'b1;
    if (addr == LDSP_APB_BUNDLES) clear_of[11] = 1'b1;
    if (addr == LDSP_APB_MACBUSY) clear_of[12] = 1'b1;
    if (addr == LDSP_APB_STALLS) clear_of[13] = 1'b1;
    if (addr == LDSP_APB_REPLAYS) clear_of[14] = 1'b1;
  endfunction

  a_ctrl_write_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) write_end && paddr == LDSP_APB_CTRL |=>
      apb_run_req == $past(
      pwdata[0]
  ) && apb_halt_req == $past(
      pwdata[1]
  ));

  a_elog_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_end && paddr == LDSP_APB_ELOG_CLR |->
      apb_elog_clr == pwdata[2:0]);

  a_counter_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> apb_cnt_clr == clear_of(
      paddr
  ));

  a_boot_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_end && paddr == LDSP_APB_BOOT |=>
      apb_boot == {$past(
      pwdata[14:2]
  ), 2'b00});

  a_boot_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_end && paddr == LDSP_APB_BOOT) |=>
      $stable(
      apb_boot
  ));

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
    }),
    .own_we({ctrl_we_q, boot_we_q, elog_clr_q != 3'd0, cnt_clr_we_q != 16'd0})
);
