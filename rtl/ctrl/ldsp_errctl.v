// Error log, trap record, error and performance counters and the error interrupt.
module ldsp_errctl (
    input wire clk,
    input wire rst_n,

    // PRECISE EVENT FROM COMMIT
    input wire        cm_ev_valid,
    input wire        cm_ev_ue,
    input wire [ 3:0] cm_ev_array,
    input wire [ 2:0] cm_ev_source,
    input wire [ 1:0] cm_ev_slot,
    input wire [31:0] cm_ev_addr,
    input wire [ 7:0] cm_ev_syn,
    input wire [14:0] cm_ev_pc,
    input wire        cm_ev_trap,

    // CONTROL STATE UPSETS, TWO SLOTS AND A COUNT OF THE REST, AND FATAL HALT
    input wire [ 1:0] cm_rev_valid,
    input wire [ 1:0] cm_rev_ue,
    input wire [15:0] cm_rev_syn,
    input wire [ 4:0] cm_rev_more,
    input wire        cm_fatal_ev,

    // REPLAY
    input wire cm_replay,

    // DMA
    input wire        axi_err_valid,
    input wire        axi_err_ue,
    input wire [ 3:0] axi_err_array,
    input wire [31:0] axi_err_addr,
    input wire [ 7:0] axi_err_syn,
    input wire        axi_err2_valid,
    input wire        axi_err2_ue,
    input wire [31:0] axi_err2_addr,
    input wire [ 6:0] axi_err2_syn,

    // DATA TCM READ-MODIFY-WRITES, TWO DRAIN AND TWO DMA SLOTS
    input wire [ 3:0] dt_rmw_ev,
    input wire [ 3:0] dt_rmw_ue,
    input wire [63:0] dt_rmw_addr,
    input wire [27:0] dt_rmw_syn,

    // PROGRAM TCM READ-MODIFY-WRITES OF PARTIAL DMA WRITES
    input wire        pt_poison_ev,
    input wire        pt_fix_ev,
    input wire [14:0] pt_poison_addr,
    input wire [ 7:0] pt_poison_syn,

    // STORE BUFFER ENTRY UPSET AT DRAIN
    input wire       ls_sb_err_ev,
    input wire       ls_sb_err_ue,
    input wire [6:0] ls_sb_err_syn,
    input wire [2:0] ls_sb_err_idx,

    // SCRUBBER FINDINGS, SLOT 0 DATA TCM, SLOT 1 PROGRAM TCM
    input wire [ 1:0] scr_ev_valid,
    input wire [ 1:0] scr_ev_ue,
    input wire [31:0] scr_ev_addr,
    input wire [15:0] scr_ev_syn,

    // ACTIVITY
    input wire cm_halted,
    input wire cm_commit_c,
    input wire vm_busy_e1,
    input wire iss_stall_r,
    input wire ls_hold_e1,

    // CLEARS FROM APB
    input wire [ 2:0] apb_elog_clr,
    // Bit 15 is spare.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] apb_cnt_clr,
    /* verilator lint_on UNUSEDSIGNAL */

    // REGISTER VALUES
    output wire [ 31:0] ec_elog_info,
    output wire [ 31:0] ec_elog_addr,
    output wire [ 31:0] ec_elog_pc,
    output wire [ 31:0] ec_trec_info,
    output wire [ 31:0] ec_trec_addr,
    output wire [ 31:0] ec_trec_pc,
    output wire [319:0] ec_errcnt,
    output wire [ 31:0] ec_cycles,
    output wire [ 31:0] ec_bundles,
    output wire [ 31:0] ec_macbusy,
    output wire [ 31:0] ec_stalls,
    output wire [ 31:0] ec_replays,
    output wire         ec_err_irq
);

  // The shared includes define more names than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer XLen = LDSP_XLEN;
  localparam integer PcW = LDSP_PC_W;
  localparam integer NArrays = LDSP_NARRAYS;

  // EVENT RECORD
  localparam integer RecPcLo = 0;
  localparam integer RecSynLo = RecPcLo + PcW;
  localparam integer RecAddrLo = RecSynLo + 8;
  localparam integer RecSlotLo = RecAddrLo + XLen;
  localparam integer RecSourceLo = RecSlotLo + 2;
  localparam integer RecArrayLo = RecSourceLo + 3;
  localparam integer RecUe = RecArrayLo + 4;
  localparam integer RecTrap = RecUe + 1;
  localparam integer RecW = RecTrap + 1;

  localparam integer NSources = 14;
  localparam integer SrcCommit = 0;  // the only source of precise traps
  localparam integer CountW = 6;

  // CLEAR BITS
  localparam integer ClrElog = 0;
  localparam integer ClrTrec = 1;
  localparam integer ClrIrq = 2;
  localparam integer CntCycles = 10;
  localparam integer CntBundles = 11;
  localparam integer CntMacbusy = 12;
  localparam integer CntStalls = 13;
  localparam integer CntReplays = 14;

  // EVENT SOURCES, in log priority order for equal rank
  // Events without a bundle log slot 0, address 0 for CTRL and NONE, and PC 0.
  wire [NSources-1:0] event_valid = {
    cm_fatal_ev,
    scr_ev_valid,
    ls_sb_err_ev,
    pt_poison_ev || pt_fix_ev,
    dt_rmw_ev[1:0],
    dt_rmw_ev[3:2],
    axi_err2_valid,
    axi_err_valid,
    cm_rev_valid,
    cm_ev_valid
  };

  wire [PcW-1:0] no_pc = {PcW{1'b0}};
  wire [XLen-1:0] no_addr = {XLen{1'b0}};

  function automatic [RecW-1:0] rmw_record;
    input ue;
    input [2:0] source_code;
    input [15:0] addr;
    input [6:0] syn;
    begin
      rmw_record = {
        1'b0, ue, LDSP_ARR_DTCM, source_code, LDSP_SLOT_SB, 16'd0, addr, 1'b0, syn, no_pc
      };
    end
  endfunction

  wire [NSources*RecW-1:0] event_record = {
    {1'b0, 1'b1, LDSP_ARR_NONE, LDSP_SRC_CHECK, LDSP_SLOT_SB, no_addr, 8'd0, no_pc},
    {
      1'b0,
      scr_ev_ue[1],
      LDSP_ARR_PTCM,
      LDSP_SRC_SCRUB,
      LDSP_SLOT_SB,
      16'd0,
      scr_ev_addr[31:16],
      scr_ev_syn[15:8],
      no_pc
    },
    {
      1'b0,
      scr_ev_ue[0],
      LDSP_ARR_DTCM,
      LDSP_SRC_SCRUB,
      LDSP_SLOT_SB,
      16'd0,
      scr_ev_addr[15:0],
      scr_ev_syn[7:0],
      no_pc
    },
    {
      1'b0,
      ls_sb_err_ue,
      LDSP_ARR_STBUF,
      LDSP_SRC_DRAIN,
      LDSP_SLOT_SB,
      29'd0,
      ls_sb_err_idx,
      1'b0,
      ls_sb_err_syn,
      no_pc
    },
    {
      1'b0,
      pt_poison_ev,
      LDSP_ARR_PTCM,
      LDSP_SRC_DMA,
      LDSP_SLOT_SB,
      17'd0,
      pt_poison_addr,
      pt_poison_syn,
      no_pc
    },
    rmw_record(dt_rmw_ue[1], LDSP_SRC_DRAIN, dt_rmw_addr[31:16], dt_rmw_syn[13:7]),
    rmw_record(dt_rmw_ue[0], LDSP_SRC_DRAIN, dt_rmw_addr[15:0], dt_rmw_syn[6:0]),
    rmw_record(dt_rmw_ue[3], LDSP_SRC_DMA, dt_rmw_addr[63:48], dt_rmw_syn[27:21]),
    rmw_record(dt_rmw_ue[2], LDSP_SRC_DMA, dt_rmw_addr[47:32], dt_rmw_syn[20:14]),
    {
      1'b0,
      axi_err2_ue,
      LDSP_ARR_DTCM,
      LDSP_SRC_DMA,
      LDSP_SLOT_SB,
      axi_err2_addr,
      1'b0,
      axi_err2_syn,
      no_pc
    },
    {1'b0, axi_err_ue, axi_err_array, LDSP_SRC_DMA, LDSP_SLOT_SB, axi_err_addr, axi_err_syn, no_pc},
    {
      1'b0,
      cm_rev_ue[1],
      LDSP_ARR_CTRL,
      LDSP_SRC_CHECK,
      LDSP_SLOT_SB,
      no_addr,
      cm_rev_syn[15:8],
      no_pc
    },
    {
      1'b0,
      cm_rev_ue[0],
      LDSP_ARR_CTRL,
      LDSP_SRC_CHECK,
      LDSP_SLOT_SB,
      no_addr,
      cm_rev_syn[7:0],
      no_pc
    },
    {cm_ev_trap, cm_ev_ue, cm_ev_array, cm_ev_source, cm_ev_slot, cm_ev_addr, cm_ev_syn, cm_ev_pc}
  };

  // LOGGED EVENT SELECT
  // Rank is trap, then uncorrectable, and the lowest source wins a tie.
  reg [RecW-1:0] chosen;
  reg [1:0] chosen_rank;
  reg [CountW-1:0] event_count;
  integer source;

  always @(*) begin
    chosen = {RecW{1'b0}};
    chosen_rank = 2'd0;
    event_count = {CountW{1'b0}};
    for (source = NSources - 1; source >= 0; source = source - 1) begin
      if (event_valid[source]) begin
        event_count = event_count + {{(CountW - 1) {1'b0}}, 1'b1};
        if ({event_record[source*RecW+RecTrap], event_record[source*RecW+RecUe]} >= chosen_rank) begin
          chosen = event_record[source*RecW+:RecW];
          chosen_rank = {chosen[RecTrap], chosen[RecUe]};
        end
      end
    end
  end

  wire any_event = |event_valid;

  // CONTROL WORDS PAST THE TWO SLOTS
  // They count without a record, because a slot word always ranks above them.
  // Commit sends their count a cycle late, so they are events of the cycle
  // before. A clear in the cycle they arrive drops them, and they set OVERFLOW
  // only if that cycle wrote the log.
  wire [CountW-1:0] more_count = {{(CountW - 5) {1'b0}}, cm_rev_more};
  wire more_late = |cm_rev_more;

  // ERROR LOG AND TRAP RECORD
  reg elog_valid_q;
  reg elog_overflow_q;
  reg [RecW-1:0] elog_q;
  reg trec_valid_q;
  reg trec_overflow_q;
  reg [RecW-1:0] trec_q;
  reg errirq_q;
  reg logged_q;  // the log was written last cycle

  wire trap_event = cm_ev_valid && cm_ev_trap;
  wire elog_live = elog_valid_q && !apb_elog_clr[ClrElog];
  wire trec_live = trec_valid_q && !apb_elog_clr[ClrTrec];
  wire errirq_set = cm_fatal_ev || (axi_err_valid && axi_err_ue) || (axi_err2_valid && axi_err2_ue) ||
      (|(dt_rmw_ev & dt_rmw_ue)) || pt_poison_ev || (ls_sb_err_ev && ls_sb_err_ue) ||
      (|(scr_ev_valid & scr_ev_ue));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elog_valid_q    <= 1'b0;
      elog_overflow_q <= 1'b0;
      elog_q          <= {RecW{1'b0}};
      trec_valid_q    <= 1'b0;
      trec_overflow_q <= 1'b0;
      trec_q          <= {RecW{1'b0}};
      errirq_q        <= 1'b0;
      logged_q        <= 1'b0;
    end else begin
      logged_q <= any_event;

      if (any_event) begin
        elog_valid_q <= 1'b1;
        elog_overflow_q <= elog_live || (event_count > {{(CountW - 1) {1'b0}}, 1'b1});
        elog_q <= chosen;
      end else if (apb_elog_clr[ClrElog]) begin
        elog_valid_q    <= 1'b0;
        elog_overflow_q <= 1'b0;
      end else if (more_late && logged_q) begin
        elog_overflow_q <= 1'b1;
      end

      if (trap_event && trec_live) begin
        trec_overflow_q <= 1'b1;
      end else if (trap_event) begin
        trec_valid_q    <= 1'b1;
        trec_overflow_q <= 1'b0;
        trec_q          <= event_record[SrcCommit*RecW+:RecW];
      end else if (apb_elog_clr[ClrTrec]) begin
        trec_valid_q    <= 1'b0;
        trec_overflow_q <= 1'b0;
        trec_q          <= {RecW{1'b0}};
      end

      if (errirq_set) errirq_q <= 1'b1;
      else if (apb_elog_clr[ClrIrq]) errirq_q <= 1'b0;
    end
  end

  function automatic [XLen-1:0] info_word(input valid, input overflow, input [RecW-1:0] record);
    info_word = {
      8'd0,
      record[RecSynLo+:8],
      2'd0,
      record[RecSlotLo+:2],
      1'b0,
      record[RecSourceLo+:3],
      record[RecArrayLo+:4],
      1'b0,
      record[RecUe],
      overflow,
      valid
    };
  endfunction

  assign ec_elog_info = info_word(elog_valid_q, elog_overflow_q, elog_q);
  assign ec_elog_addr = elog_q[RecAddrLo+:XLen];
  assign ec_elog_pc   = {{(XLen - PcW) {1'b0}}, elog_q[RecPcLo+:PcW]};
  assign ec_trec_info = info_word(trec_valid_q, trec_overflow_q, trec_q);
  assign ec_trec_addr = trec_q[RecAddrLo+:XLen];
  assign ec_trec_pc   = {{(XLen - PcW) {1'b0}}, trec_q[RecPcLo+:PcW]};
  assign ec_err_irq   = errirq_q;

  // ERROR COUNTERS
  // Events of one array in the same cycle all count, so the step can exceed one.
  genvar array;
  generate
    for (array = 0; array < NArrays; array = array + 1) begin : g_errcnt
      reg     [  XLen-1:0] count_q;
      reg     [CountW-1:0] step;
      integer              index;

      always @(*) begin
        step = (array == LDSP_ARR_CTRL && !apb_cnt_clr[array]) ? more_count : {CountW{1'b0}};
        for (index = 0; index < NSources; index = index + 1) begin
          if (event_valid[index] && (event_record[index*RecW+RecArrayLo+:4] == array)) begin
            step = step + {{(CountW - 1) {1'b0}}, 1'b1};
          end
        end
      end

      // A clear from APB applies before an event of the same cycle, and after
      // the late control word count, which belongs to the cycle before.
      wire [XLen-1:0] base = apb_cnt_clr[array] ? {XLen{1'b0}} : count_q;
      wire [  XLen:0] sum = {1'b0, base} + {{(XLen + 1 - CountW) {1'b0}}, step};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {XLen{1'b0}};
        end else if (sum[XLen]) begin
          count_q <= {XLen{1'b1}};
        end else begin
          count_q <= sum[XLen-1:0];
        end
      end

      assign ec_errcnt[array*XLen+:XLen] = count_q;
    end
  endgenerate

  // PERFORMANCE COUNTERS
  wire running = !cm_halted;

  ldsp_errctl_count u_cycles (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(apb_cnt_clr[CntCycles]),
      .step_i (running),
      .count_o(ec_cycles)
  );

  ldsp_errctl_count u_bundles (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(apb_cnt_clr[CntBundles]),
      .step_i (cm_commit_c),
      .count_o(ec_bundles)
  );

  ldsp_errctl_count u_macbusy (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(apb_cnt_clr[CntMacbusy]),
      .step_i (vm_busy_e1),
      .count_o(ec_macbusy)
  );

  ldsp_errctl_count u_stalls (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(apb_cnt_clr[CntStalls]),
      .step_i (running && (iss_stall_r || ls_hold_e1)),
      .count_o(ec_stalls)
  );

  ldsp_errctl_count u_replays (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(apb_cnt_clr[CntReplays]),
      .step_i (cm_replay),
      .count_o(ec_replays)
  );

endmodule
