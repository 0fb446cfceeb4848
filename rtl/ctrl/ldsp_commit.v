// Commit stage: bundle checks, traps, run control and committed control state.
module ldsp_commit (
    input wire clk,
    input wire rst_n,

    // BUNDLE IN C
    input wire        iss_v_c,
    input wire [14:0] iss_pc_c,
    input wire [ 2:0] iss_len_c,
    input wire        iss_illegal_c,
    input wire        iss_par_err_c,
    input wire        iss_ecc_ce_c,
    input wire        iss_ecc_ue_c,
    input wire [ 7:0] iss_ecc_syn_c,
    input wire [11:0] iss_ecc_addr_c,
    input wire [ 1:0] iss_ecc_slot_c,

    // OPERAND READ ERRORS
    input wire       iss_serr_ce_c,
    input wire       iss_serr_ue_c,
    input wire [4:0] iss_serr_idx_c,
    input wire [6:0] iss_serr_syn_c,
    input wire [1:0] iss_serr_slot_c,
    input wire       iss_verr_ce_c,
    input wire       iss_verr_ue_c,
    input wire [3:0] iss_verr_idx_c,
    input wire [2:0] iss_verr_gran_c,
    input wire [6:0] iss_verr_syn_c,
    input wire [1:0] iss_verr_slot_c,

    // SCALAR SLOT
    input wire        sc_par_err_c,
    input wire        sc_res_we_c,
    input wire [ 4:0] sc_res_idx_c,
    input wire [31:0] sc_res_data_c,
    input wire        sc_mtc_c,
    input wire        sc_mfc_c,
    input wire [ 4:0] sc_mtc_idx_c,
    input wire [31:0] sc_mtc_data_c,
    input wire        sc_trap_c,
    input wire        sc_rft_c,
    input wire        sc_halt_c,
    input wire        sc_loop_set_c,
    input wire        sc_loop_lvl_c,
    input wire [14:0] sc_loop_ls_c,
    input wire [14:0] sc_loop_le_c,
    input wire [31:0] sc_loop_cnt_c,
    input wire        sc_taken_c,
    input wire [14:0] sc_target_c,
    input wire [ 4:0] sc_creg_ridx_e1,

    // LOAD-STORE SLOT
    input wire         ls_par_err_c,
    input wire         ls_addr_exc_c,
    input wire         ls_derr_ce_c,
    input wire         ls_derr_ue_c,
    input wire [ 15:0] ls_derr_addr_c,
    input wire [  6:0] ls_derr_syn_c,
    input wire [ 15:0] ls_read_c,
    input wire         ls_ld_we_c,
    input wire [  4:0] ls_ld_idx_c,
    input wire [ 31:0] ls_ld_data_c,
    input wire         ls_ptr_we_c,
    input wire [  4:0] ls_ptr_idx_c,
    input wire [ 31:0] ls_ptr_data_c,
    input wire         ls_vld_we_c,
    input wire [  3:0] ls_vld_idx_c,
    input wire [255:0] ls_vld_data_c,
    input wire         ls_st_v_c,
    input wire [ 15:0] ls_st_addr_c,
    input wire [255:0] ls_st_data_c,
    input wire [ 31:0] ls_st_be_c,

    // VECTOR SLOTS
    input wire         vm_par_err_c,
    input wire         vm_aerr_ce_c,
    input wire         vm_aerr_ue_c,
    input wire [  3:0] vm_aerr_lane_c,
    input wire [  6:0] vm_aerr_syn_c,
    input wire         vm_vrd_we_c,
    input wire [  3:0] vm_vrd_idx_c,
    input wire [255:0] vm_vrd_data_c,
    input wire         vm_acc_we_c,
    input wire [  1:0] vm_acc_idx_c,
    input wire [639:0] vm_acc_data_c,
    input wire         va_par_err_c,
    input wire         va_sres_we_c,
    input wire [  4:0] va_sres_idx_c,
    input wire [ 31:0] va_sres_data_c,
    input wire         va_vres_we_c,
    input wire [  3:0] va_vres_idx_c,
    input wire [255:0] va_vres_data_c,

    // RUN CONTROL AND INTERRUPTS
    input wire [ 7:0] sync_irq,
    input wire        sync_halt,
    input wire        sync_run,
    input wire        apb_run_req,
    input wire        apb_halt_req,
    input wire [14:0] apb_boot,

    // ERROR LOG VALUES FOR MFC
    input wire [31:0] ec_elog_info,
    input wire [31:0] ec_elog_addr,
    input wire [31:0] ec_elog_pc,
    input wire [31:0] ec_trec_info,
    input wire [31:0] ec_trec_addr,
    input wire [31:0] ec_trec_pc,
    input wire [31:0] ec_cycles,

    // CONTROL WORD INJECTION
    input wire        ij_ctrl_fire,
    input wire [15:0] ij_index,
    input wire [38:0] ij_mask,

    // PIPELINE CONTROL
    output wire        cm_commit_c,
    output wire        cm_squash,
    output wire        cm_squash_fetch,
    output wire        cm_squash_decode,
    output wire        cm_squash_issue,
    output wire        cm_squash_scalar,
    output wire        cm_squash_vmac,
    output wire        cm_squash_valu,
    output wire        cm_squash_lsu,
    output reg  [14:0] cm_restart_pc,
    output wire        cm_fetch_en,
    output wire [14:0] cm_ls0,
    output wire [14:0] cm_le0,
    output wire [31:0] cm_lc0,
    output wire [14:0] cm_ls1,
    output wire [14:0] cm_le1,
    output wire [31:0] cm_lc1,
    output wire [31:0] cm_am0,
    output wire [31:0] cm_ab0,
    output wire [31:0] cm_al0,
    output wire [31:0] cm_am1,
    output wire [31:0] cm_ab1,
    output wire [31:0] cm_al1,
    output reg  [31:0] cm_creg_rdata,

    // STATUS
    output wire [14:0] cm_pc,
    output wire        cm_halted,
    output wire        cm_fatal,
    output wire        cm_in_entry,

    // ERROR EVENTS
    output reg         cm_ev_valid,
    output reg         cm_ev_ue,
    output reg  [ 3:0] cm_ev_array,
    output reg  [ 2:0] cm_ev_source,
    output reg  [ 1:0] cm_ev_slot,
    output reg  [31:0] cm_ev_addr,
    output reg  [ 7:0] cm_ev_syn,
    output wire [14:0] cm_ev_pc,
    output wire        cm_ev_trap,
    output wire [ 1:0] cm_rev_valid,  // control-state upsets, array CTRL, two slots
    output wire [ 1:0] cm_rev_ue,
    output wire [15:0] cm_rev_syn,
    output reg  [ 4:0] cm_rev_more,   // failing control words past the two slots, a cycle late
    output wire        cm_fatal_ev,

    // REPLAY
    output wire        cm_replay,
    output reg  [ 3:0] cm_rep_array,
    output reg  [31:0] cm_rep_addr,
    output reg  [15:0] cm_rep_bank,
    output wire        cm_replay_hold,

    // COMMIT TRACE
    output wire         cm_trc_v,
    output wire         cm_trc_commit,
    output wire         cm_trc_trap,
    output wire         cm_trc_irq,
    output wire         cm_trc_refetch,
    output wire         cm_trc_replay,
    output wire [ 31:0] cm_trc_cause,
    output wire [ 14:0] cm_trc_pc,
    output wire [ 14:0] cm_trc_next_pc,
    output wire [  3:0] cm_trc_swe,
    output wire [ 19:0] cm_trc_sidx,
    output wire [127:0] cm_trc_sdata,
    output wire [  1:0] cm_trc_vwe,
    output wire [  7:0] cm_trc_vidx,
    output wire [511:0] cm_trc_vdata,
    output wire         cm_trc_awe,
    output wire [  1:0] cm_trc_aidx,
    output wire [639:0] cm_trc_adata,
    output wire         cm_trc_st_v,
    output wire [ 15:0] cm_trc_st_addr,
    output wire [255:0] cm_trc_st_data,
    output wire [ 31:0] cm_trc_st_be,
    output wire         cm_trc_halt,
    output wire         cm_trc_fatal
);

  // The shared includes define more names than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PcW = LDSP_PC_W;
  localparam integer XLen = LDSP_XLEN;

  // PROTECTED WORDS
  // Words 0 to 16 use the control register numbering, then SCRATCH and PC.
  localparam integer NWords = 19;
  localparam integer WordScratch = 17;
  localparam integer WordPc = 18;
  localparam [LDSP_PC_W-1:0] PcAlign = ~15'd3;
  localparam [1:0] ReplayLimit = 2'd2;

  // TVEC, AGU, IRQEN and SCRATCH change only through MTC.
  localparam [NWords-1:0] MtcOnly = (19'd1 << LDSP_CR_TVEC) | (19'd63 << LDSP_CR_AM0) |
      (19'd1 << LDSP_CR_IRQEN) | (19'd1 << WordScratch);

  // MTC WRITE MASKS
  localparam [31:0] MaskStatus = 32'h0000_0003;
  localparam [31:0] MaskPc = 32'h0000_7ffc;
  localparam [31:0] MaskCause = 32'h8000_001f;
  localparam [31:0] MaskAgu = 32'h0000_00f3;
  localparam [31:0] MaskIrqen = 32'h0000_00ff;

  function automatic [31:0] mtc_mask(input [4:0] index);
    case (index)
      LDSP_CR_STATUS: mtc_mask = MaskStatus;
      LDSP_CR_EPC, LDSP_CR_TVEC, LDSP_CR_LS0, LDSP_CR_LE0, LDSP_CR_LS1, LDSP_CR_LE1:
      mtc_mask = MaskPc;
      LDSP_CR_CAUSE: mtc_mask = MaskCause;
      LDSP_CR_AM0, LDSP_CR_AM1: mtc_mask = MaskAgu;
      LDSP_CR_IRQEN: mtc_mask = MaskIrqen;
      default: mtc_mask = 32'hffff_ffff;
    endcase
  endfunction

  // Read-only indices map to no word, and decode already rejects them.
  function automatic [4:0] mtc_word(input [4:0] index);
    if (index == LDSP_CR_SCRATCH) mtc_word = WordScratch[4:0];
    else if (index < LDSP_CR_IRQPEND) mtc_word = index;
    else mtc_word = 5'd31;
  endfunction

  function automatic [31:0] pc_word(input [PcW-1:0] pc);
    pc_word = {{(XLen - PcW) {1'b0}}, pc};
  endfunction

  // COMMITTED STATE
  wire [       XLen-1:0] mtc_value = sc_mtc_data_c & mtc_mask(sc_mtc_idx_c);
  reg  [     NWords-1:0] cr_we;
  reg  [NWords*XLen-1:0] cr_wdata;
  wire [NWords*XLen-1:0] cr_rdata;
  wire                   cr_ue;
  wire [            1:0] cr_err_valid;
  wire [            1:0] cr_err_ue;
  wire [           13:0] cr_err_syn;
  wire [            4:0] cr_more_ce;
  wire [            4:0] cr_more_ue;

  ldsp_ctrl_regs #(
      .N       (NWords),
      .MTC_ONLY(MtcOnly)
  ) u_ctrl_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .cr_we       (cr_we),
      .cr_wdata    (cr_wdata),
      .cr_mtc_data (mtc_value),
      .ij_ctrl_fire(ij_ctrl_fire),
      .ij_index    (ij_index),
      .ij_mask     (ij_mask),
      .cr_rdata    (cr_rdata),
      .cr_ue       (cr_ue),
      .cr_err_valid(cr_err_valid),
      .cr_err_ue   (cr_err_ue),
      .cr_err_syn  (cr_err_syn),
      .cr_more_ce  (cr_more_ce),
      .cr_more_ue  (cr_more_ue)
  );

  wire [XLen-1:0] status = cr_rdata[LDSP_CR_STATUS*XLen+:XLen];
  wire [PcW-1:0] epc = cr_rdata[LDSP_CR_EPC*XLen+:PcW];
  wire [PcW-1:0] tvec = cr_rdata[LDSP_CR_TVEC*XLen+:PcW];
  wire [PcW-1:0] ls0 = cr_rdata[LDSP_CR_LS0*XLen+:PcW];
  wire [PcW-1:0] le0 = cr_rdata[LDSP_CR_LE0*XLen+:PcW];
  wire [XLen-1:0] lc0 = cr_rdata[LDSP_CR_LC0*XLen+:XLen];
  wire [PcW-1:0] ls1 = cr_rdata[LDSP_CR_LS1*XLen+:PcW];
  wire [PcW-1:0] le1 = cr_rdata[LDSP_CR_LE1*XLen+:PcW];
  wire [XLen-1:0] lc1 = cr_rdata[LDSP_CR_LC1*XLen+:XLen];
  wire [7:0] irqen = cr_rdata[LDSP_CR_IRQEN*XLen+:8];
  wire [PcW-1:0] pc = cr_rdata[WordPc*XLen+:PcW];

  // RUN STATE
  reg halted_q;
  reg fatal_q;
  reg booted_q;
  reg in_entry_q;  // trap taken, first handler bundle not yet committed
  reg halt_pend_q;
  reg run_prev_q;
  reg [2:0] loop_hist_q;  // loop registers changed 1, 2 and 3 cycles ago
  reg [1:0] replay_count_q;  // replays of the bundle at the committed PC

  wire squashed;  // the squash decided last cycle is acting

  wire running = !halted_q;
  wire halt_req = sync_halt || halt_pend_q || apb_halt_req;
  wire run_req = ((sync_run && !run_prev_q) || apb_run_req) && halted_q && !fatal_q && !cr_ue &&
      !halt_req;
  wire checked = running && !squashed;
  wire bundle = iss_v_c && checked;

  // REFETCH CHECKS
  // Parity covers the valid bits, so a parity error refetches with or without
  // a bundle in C.
  wire parity_err = iss_par_err_c || sc_par_err_c || ls_par_err_c || vm_par_err_c || va_par_err_c;
  wire pc_mismatch = (iss_pc_c != pc);
  wire mfc_loop = (sc_mtc_idx_c >= LDSP_CR_LS0) && (sc_mtc_idx_c <= LDSP_CR_LC1);

  // An MFC of a loop register read its value in E1, before older bundles
  // finished their loop-end updates, so it is refetched when one of them did.
  wire mfc_stale = sc_mfc_c && mfc_loop && (|loop_hist_q);
  wire refetch = parity_err || (iss_v_c && (pc_mismatch || mfc_stale));

  // EXCEPTIONS
  wire fetch_ecc = iss_ecc_ce_c || iss_ecc_ue_c;
  wire sreg_ecc = iss_serr_ce_c || iss_serr_ue_c;
  wire vreg_ecc = iss_verr_ce_c || iss_verr_ue_c;
  wire acc_ecc = vm_aerr_ce_c || vm_aerr_ue_c;
  wire data_ecc = ls_derr_ce_c || ls_derr_ue_c;
  wire ecc_err = fetch_ecc || sreg_ecc || vreg_ecc || acc_ecc || data_ecc;
  wire exception = ecc_err || iss_illegal_c || ls_addr_exc_c || sc_trap_c;

  reg [4:0] exc_cause;

  always @(*) begin
    if (ecc_err) exc_cause = LDSP_CAUSE_ECC;
    else if (iss_illegal_c) exc_cause = LDSP_CAUSE_ILLEGAL;
    else if (ls_addr_exc_c) exc_cause = LDSP_CAUSE_ADDRESS;
    else exc_cause = LDSP_CAUSE_TRAP;
  end

  // INTERRUPT SELECT
  wire [7:0] irq_active = sync_irq & irqen;
  wire irq_pending = status[LDSP_ST_IE] && (|irq_active);

  reg [2:0] irq_line;
  integer line;

  always @(*) begin
    irq_line = 3'd0;
    for (line = 7; line >= 0; line = line - 1) begin
      if (irq_active[line]) irq_line = line[2:0];
    end
  end

  // REPLAY DECISION
  // The first-ranked read error decides. A correctable one replays unless the
  // bundle has replayed twice already, and then it traps like any ECC error.
  wire first_ue;
  wire replay_busy = (replay_count_q != 2'd0);
  wire replay_limit = (replay_count_q == ReplayLimit);
  wire ecc_replay = ecc_err && !first_ue && !replay_limit;

  // OUTCOME
  // Halt requests and interrupts wait from the replay decision until the
  // replayed bundle commits or traps, so the replay cannot be overtaken.
  wire ctrl_fatal = cr_ue && !fatal_q;
  wire take_refetch = checked && !ctrl_fatal && refetch;
  wire take_error = bundle && !ctrl_fatal && !refetch && exception;
  wire take_replay = take_error && ecc_replay;
  wire take_exc = take_error && !ecc_replay;
  wire quiet = !ctrl_fatal && !take_refetch && !(bundle && exception);
  wire halt_act = halt_req && !replay_busy;
  wire irq_act = irq_pending && !replay_busy;
  wire take_halt = checked && halt_act && quiet;
  wire take_irq = bundle && quiet && !halt_act && irq_act;
  wire trap_entry = take_exc || take_irq;
  wire nested_fatal = trap_entry && in_entry_q;
  wire enter_fatal = ctrl_fatal || nested_fatal;
  wire commit = bundle && quiet && !halt_act && !irq_act;
  wire serialize = commit && (sc_mtc_c || sc_rft_c || sc_halt_c);
  wire halt_now = take_halt || (commit && sc_halt_c) || enter_fatal;

  // The squash does not wait for the choice between replay and trap.
  wire squash_next = halted_q || take_refetch || take_error || take_irq || halt_now || serialize;

  assign cm_commit_c = commit;
  assign cm_fetch_en = running;

  // SUCCESSOR AND LOOP RULE
  wire [PcW-1:0] bundle_end = iss_pc_c + {10'd0, iss_len_c, 2'b00};
  wire end0 = (bundle_end == le0) && (lc0 != {XLen{1'b0}});
  wire end1 = (bundle_end == le1) && (lc1 != {XLen{1'b0}});
  wire last0 = (lc0 == {{(XLen - 1) {1'b0}}, 1'b1});
  wire last1 = (lc1 == {{(XLen - 1) {1'b0}}, 1'b1});
  wire linear = !sc_taken_c && !sc_rft_c;
  wire back0 = linear && end0 && !last0;
  wire step0 = linear && end0;
  wire back1 = linear && !back0 && end1 && !last1;
  wire step1 = linear && !back0 && end1;

  reg [PcW-1:0] successor;

  always @(*) begin
    if (sc_rft_c) successor = epc & PcAlign;
    else if (sc_taken_c) successor = sc_target_c;
    else if (back0) successor = ls0;
    else if (back1) successor = ls1;
    else successor = bundle_end;
  end

  // TRAP CAUSE
  wire [XLen-1:0] trap_cause = take_irq ?
      {1'b1, {(XLen - 6) {1'b0}}, LDSP_CAUSE_IRQ | {2'b00, irq_line}} :
      {{(XLen - 5) {1'b0}}, exc_cause};

  // ARCHITECTURAL WRITES
  wire mtc_commit = commit && sc_mtc_c;
  wire [4:0] mtc_target = mtc_word(sc_mtc_idx_c);
  wire [4:0] setup_ls = sc_loop_lvl_c ? LDSP_CR_LS1 : LDSP_CR_LS0;
  wire [4:0] setup_le = sc_loop_lvl_c ? LDSP_CR_LE1 : LDSP_CR_LE0;
  wire [4:0] setup_lc = sc_loop_lvl_c ? LDSP_CR_LC1 : LDSP_CR_LC0;
  wire entry_write = trap_entry && !nested_fatal;
  wire [PcW-1:0] start_pc = booted_q ? pc : apb_boot & PcAlign;
  integer word;

  always @(*) begin
    cr_we = {NWords{1'b0}};
    cr_wdata = cr_rdata;

    // Program counter
    if (run_req) begin
      cr_we[WordPc] = 1'b1;
      cr_wdata[WordPc*XLen+:XLen] = pc_word(start_pc);
    end else if (commit) begin
      cr_we[WordPc] = 1'b1;
      cr_wdata[WordPc*XLen+:XLen] = pc_word(successor);
    end else if (entry_write) begin
      cr_we[WordPc] = 1'b1;
      cr_wdata[WordPc*XLen+:XLen] = pc_word(tvec & PcAlign);
    end

    // Loop counts at a loop end
    if (commit && step0) begin
      cr_we[LDSP_CR_LC0] = 1'b1;
      cr_wdata[LDSP_CR_LC0*XLen+:XLen] = lc0 - 1'b1;
    end
    if (commit && step1) begin
      cr_we[LDSP_CR_LC1] = 1'b1;
      cr_wdata[LDSP_CR_LC1*XLen+:XLen] = lc1 - 1'b1;
    end

    // Loop setup
    if (commit && sc_loop_set_c) begin
      cr_we[setup_ls] = 1'b1;
      cr_we[setup_le] = 1'b1;
      cr_we[setup_lc] = 1'b1;
      cr_wdata[setup_ls*XLen+:XLen] = pc_word(sc_loop_ls_c);
      cr_wdata[setup_le*XLen+:XLen] = pc_word(sc_loop_le_c);
      cr_wdata[setup_lc*XLen+:XLen] = sc_loop_cnt_c;
    end

    // Return from trap
    if (commit && sc_rft_c) begin
      cr_we[LDSP_CR_STATUS] = 1'b1;
      cr_wdata[LDSP_CR_STATUS*XLen+:XLen] = {status[XLen-1:1], status[LDSP_ST_PIE]};
    end

    // Trap entry
    if (entry_write) begin
      cr_we[LDSP_CR_STATUS] = 1'b1;
      cr_we[LDSP_CR_EPC] = 1'b1;
      cr_we[LDSP_CR_CAUSE] = 1'b1;
      cr_wdata[LDSP_CR_STATUS*XLen+:XLen] = {status[XLen-1:2], status[LDSP_ST_IE], 1'b0};
      cr_wdata[LDSP_CR_EPC*XLen+:XLen] = pc_word(iss_pc_c);
      cr_wdata[LDSP_CR_CAUSE*XLen+:XLen] = trap_cause;
    end

    // MTC last, so that it wins over a loop-end count update
    for (word = 0; word < NWords; word = word + 1) begin
      if (mtc_commit && (mtc_target == word[4:0])) begin
        cr_we[word] = 1'b1;
        cr_wdata[word*XLen+:XLen] = mtc_value;
      end
    end
  end

  function automatic [PcW-1:0] next_pc_field(input [4:0] index);
    next_pc_field = cr_we[index] ? cr_wdata[index*XLen+:PcW] : cr_rdata[index*XLen+:PcW];
  endfunction

  wire loop_change = |cr_we[LDSP_CR_LC1:LDSP_CR_LS0];

  // RUN STATE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q       <= 1'b1;
      fatal_q        <= 1'b0;
      booted_q       <= 1'b0;
      in_entry_q     <= 1'b0;
      halt_pend_q    <= 1'b0;
      run_prev_q     <= 1'b0;
      loop_hist_q    <= 3'b000;
      replay_count_q <= 2'd0;
    end else begin
      run_prev_q  <= sync_run;
      loop_hist_q <= {loop_hist_q[1:0], loop_change};

      if (run_req) begin
        halted_q <= 1'b0;
        booted_q <= 1'b1;
      end else if (halt_now) begin
        halted_q <= 1'b1;
      end

      if (enter_fatal) fatal_q <= 1'b1;

      if (entry_write) in_entry_q <= 1'b1;
      else if (commit) in_entry_q <= 1'b0;

      if (halted_q || take_halt) halt_pend_q <= 1'b0;
      else if (apb_halt_req) halt_pend_q <= 1'b1;

      // The count survives refetches of the replayed bundle.
      if (commit || trap_entry || enter_fatal) replay_count_q <= 2'd0;
      else if (take_replay) replay_count_q <= replay_count_q + 2'd1;
    end
  end

  // SQUASH AND REPLAY REQUEST
  // Each consumer has its own voted copy, so one upset cannot split a bundle
  // between units. The commit copy masks every outcome of the bundle in C.
  wire [PcW-1:0] next_pc = next_pc_field(WordPc[4:0]);

  ldsp_tmr_reg u_squash_commit (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (squashed)
  );

  ldsp_tmr_reg u_squash_fetch (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_fetch)
  );

  ldsp_tmr_reg u_squash_decode (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_decode)
  );

  ldsp_tmr_reg u_squash_issue (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_issue)
  );

  ldsp_tmr_reg u_squash_scalar (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_scalar)
  );

  ldsp_tmr_reg u_squash_vmac (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_vmac)
  );

  ldsp_tmr_reg u_squash_valu (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_valu)
  );

  ldsp_tmr_reg u_squash_lsu (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (squash_next),
      .q_o  (cm_squash_lsu)
  );

  ldsp_tmr_reg u_replay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (take_replay),
      .q_o  (cm_replay)
  );

  assign cm_squash = squashed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cm_restart_pc <= {PcW{1'b0}};
    else if (squash_next) cm_restart_pc <= next_pc;
  end

  // COMMITTED LOOP AND AGU VALUES
  // Fetch samples the loop registers only with its squash copy. Commit writes
  // nothing in that cycle, so the stored values are the committed ones.
  assign cm_ls0 = ls0;
  assign cm_le0 = le0;
  assign cm_lc0 = lc0;
  assign cm_ls1 = ls1;
  assign cm_le1 = le1;
  assign cm_lc1 = lc1;
  assign cm_am0 = cr_rdata[LDSP_CR_AM0*XLen+:XLen];
  assign cm_ab0 = cr_rdata[LDSP_CR_AB0*XLen+:XLen];
  assign cm_al0 = cr_rdata[LDSP_CR_AL0*XLen+:XLen];
  assign cm_am1 = cr_rdata[LDSP_CR_AM1*XLen+:XLen];
  assign cm_ab1 = cr_rdata[LDSP_CR_AB1*XLen+:XLen];
  assign cm_al1 = cr_rdata[LDSP_CR_AL1*XLen+:XLen];

  assign cm_pc = pc;
  assign cm_halted = halted_q;
  assign cm_fatal = fatal_q;
  assign cm_in_entry = in_entry_q;

  // MFC READ
  always @(*) begin
    case (sc_creg_ridx_e1)
      LDSP_CR_IRQPEND: cm_creg_rdata = {{(XLen - 8) {1'b0}}, sync_irq};
      LDSP_CR_ELOG_INFO: cm_creg_rdata = ec_elog_info;
      LDSP_CR_ELOG_ADDR: cm_creg_rdata = ec_elog_addr;
      LDSP_CR_ELOG_PC: cm_creg_rdata = ec_elog_pc;
      LDSP_CR_TREC_INFO: cm_creg_rdata = ec_trec_info;
      LDSP_CR_TREC_ADDR: cm_creg_rdata = ec_trec_addr;
      LDSP_CR_TREC_PC: cm_creg_rdata = ec_trec_pc;
      LDSP_CR_CYCLE: cm_creg_rdata = ec_cycles;
      LDSP_CR_SCRATCH: cm_creg_rdata = cr_rdata[WordScratch*XLen+:XLen];
      default: begin
        if (sc_creg_ridx_e1 < LDSP_CR_IRQPEND) begin
          cm_creg_rdata = cr_rdata[sc_creg_ridx_e1*XLen+:XLen];
        end else begin
          cm_creg_rdata = {XLen{1'b0}};
        end
      end
    endcase
  end

  // PRECISE ERROR EVENT
  // Read errors are ranked fetch, operand, data, and the first one present is
  // logged. Among operand reads an uncorrectable error goes first, then the
  // order is scalar, vector, accumulator.
  localparam integer ErrW = 1 + 4 + 3 + 2 + XLen + 8;
  localparam integer NReads = 5;

  wire [2:0] operand_ue = {vm_aerr_ue_c, iss_verr_ue_c, iss_serr_ue_c};
  wire [2:0] operand_hit = (|operand_ue) ? operand_ue : {acc_ecc, vreg_ecc, sreg_ecc};
  wire [NReads-1:0] read_hit = {data_ecc, operand_hit, fetch_ecc};
  wire [NReads*ErrW-1:0] read_record = {
    {
      ls_derr_ue_c,
      LDSP_ARR_DTCM,
      LDSP_SRC_LOAD,
      LDSP_SLOT_LS,
      16'd0,
      ls_derr_addr_c,
      1'b0,
      ls_derr_syn_c
    },
    {
      vm_aerr_ue_c,
      LDSP_ARR_ACC,
      LDSP_SRC_OPERAND,
      LDSP_SLOT_VM,
      26'd0,
      vm_acc_idx_c,
      vm_aerr_lane_c,
      1'b0,
      vm_aerr_syn_c
    },
    {
      iss_verr_ue_c,
      LDSP_ARR_VRF,
      LDSP_SRC_OPERAND,
      iss_verr_slot_c,
      25'd0,
      iss_verr_idx_c,
      iss_verr_gran_c,
      1'b0,
      iss_verr_syn_c
    },
    {
      iss_serr_ue_c,
      LDSP_ARR_SRF,
      LDSP_SRC_OPERAND,
      iss_serr_slot_c,
      27'd0,
      iss_serr_idx_c,
      1'b0,
      iss_serr_syn_c
    },
    {
      iss_ecc_ue_c,
      LDSP_ARR_PTCM,
      LDSP_SRC_FETCH,
      iss_ecc_slot_c,
      17'd0,
      iss_ecc_addr_c,
      3'b000,
      iss_ecc_syn_c
    }
  };

  reg [ErrW-1:0] first_read;
  reg [1:0] parity_slot;
  integer read;

  assign first_ue = first_read[ErrW-1];

  always @(*) begin
    first_read = {ErrW{1'b0}};
    for (read = NReads - 1; read >= 0; read = read - 1) begin
      if (read_hit[read]) first_read = read_record[read*ErrW+:ErrW];
    end
  end

  always @(*) begin
    if (ls_par_err_c) parity_slot = LDSP_SLOT_LS;
    else if (vm_par_err_c) parity_slot = LDSP_SLOT_VM;
    else if (va_par_err_c) parity_slot = LDSP_SLOT_VA;
    else parity_slot = LDSP_SLOT_SB;
  end

  always @(*) begin
    if (take_refetch) begin
      cm_ev_valid = parity_err || pc_mismatch;
      {cm_ev_ue, cm_ev_array, cm_ev_source, cm_ev_slot, cm_ev_addr, cm_ev_syn} = {
        1'b0,
        parity_err ? LDSP_ARR_PIPE : LDSP_ARR_CTRL,
        LDSP_SRC_CHECK,
        parity_slot,
        {XLen{1'b0}},
        8'd0
      };
    end else begin
      cm_ev_valid = (take_exc || take_replay) && ecc_err;
      {cm_ev_ue, cm_ev_array, cm_ev_source, cm_ev_slot, cm_ev_addr, cm_ev_syn} = first_read;
    end
  end

  // A refetch logs the committed PC, because the carried copy may be the one that failed.
  assign cm_ev_pc   = take_refetch ? pc : iss_pc_c;
  assign cm_ev_trap = take_exc && ecc_err;

  // REPLAY LOCATION
  // A bundle with a fetch error went down the pipe with empty slots, and a
  // scalar register may be the base or index of its access, so in both cases
  // the data TCM keeps every bank for the replay. The other read errors leave
  // the address alone, and the banks read in E1 are those of the replay.
  wire [3:0] first_array = first_read[ErrW-2-:4];
  wire any_bank = first_array == LDSP_ARR_PTCM || first_array == LDSP_ARR_SRF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_rep_array <= 4'd0;
      cm_rep_addr  <= {XLen{1'b0}};
      cm_rep_bank  <= 16'd0;
    end else if (take_replay) begin
      cm_rep_array <= first_array;
      cm_rep_addr  <= first_read[8+:XLen];
      cm_rep_bank  <= any_bank ? 16'hffff : ls_read_c;
    end
  end

  // REPLAY HOLD
  assign cm_replay_hold = take_replay || replay_busy;

  // CONTROL STATE UPSET EVENTS
  // An uncorrectable word stays uncorrectable, so it is logged once, on the
  // way into the fatal halt. Corrected words are logged as they are fixed.
  assign cm_rev_valid = cr_err_valid & (~cr_err_ue | {2{ctrl_fatal}});
  assign cm_rev_ue = cr_err_ue;
  assign cm_rev_syn = {1'b0, cr_err_syn[13:7], 1'b0, cr_err_syn[6:0]};
  assign cm_fatal_ev = enter_fatal;

  // The count of the words past the two slots needs the decode of every word,
  // so it leaves a flop and error control adds it one cycle after the slots.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cm_rev_more <= 5'd0;
    else cm_rev_more <= cr_more_ce + (ctrl_fatal ? cr_more_ue : 5'd0);
  end

  // COMMIT TRACE
  // Vector writes are listed in the order VA, LS load, VM read-out. At most
  // two of them are legal in one bundle.
  wire [3:0] vector_first_idx = va_vres_we_c ? va_vres_idx_c :
      ls_vld_we_c ? ls_vld_idx_c : vm_vrd_idx_c;
  wire [255:0] vector_first_data = va_vres_we_c ? va_vres_data_c :
      ls_vld_we_c ? ls_vld_data_c : vm_vrd_data_c;
  wire [3:0] vector_second_idx = (va_vres_we_c && ls_vld_we_c) ? ls_vld_idx_c : vm_vrd_idx_c;
  wire [255:0] vector_second_data = (va_vres_we_c && ls_vld_we_c) ? ls_vld_data_c : vm_vrd_data_c;
  wire trace_halt = (bundle && take_halt) || (commit && sc_halt_c);

  // A control-state upset halts without a bundle outcome, so it leaves no record.
  assign cm_trc_v = (bundle || take_refetch) && !ctrl_fatal;
  assign cm_trc_commit = commit;
  assign cm_trc_trap = trap_entry;  // interrupts included, cm_trc_irq tells them apart
  assign cm_trc_irq = take_irq;
  assign cm_trc_refetch = take_refetch;
  assign cm_trc_replay = take_replay;
  assign cm_trc_cause = trap_entry ? trap_cause : {XLen{1'b0}};
  assign cm_trc_pc = iss_pc_c;
  assign cm_trc_next_pc = next_pc;
  assign cm_trc_swe = {va_sres_we_c, ls_ptr_we_c, ls_ld_we_c, sc_res_we_c} & {4{commit}};
  assign cm_trc_sidx = {va_sres_idx_c, ls_ptr_idx_c, ls_ld_idx_c, sc_res_idx_c};
  assign cm_trc_sdata = {va_sres_data_c, ls_ptr_data_c, ls_ld_data_c, sc_res_data_c};
  assign cm_trc_vwe = {
    (va_vres_we_c || ls_vld_we_c) && vm_vrd_we_c || va_vres_we_c && ls_vld_we_c,
    va_vres_we_c || ls_vld_we_c || vm_vrd_we_c
  } & {2{commit}};
  assign cm_trc_vidx = {vector_second_idx, vector_first_idx};
  assign cm_trc_vdata = {vector_second_data, vector_first_data};
  assign cm_trc_awe = vm_acc_we_c && commit;
  assign cm_trc_aidx = vm_acc_idx_c;
  assign cm_trc_adata = vm_acc_data_c;
  assign cm_trc_st_v = ls_st_v_c && commit;
  assign cm_trc_st_addr = ls_st_addr_c;
  assign cm_trc_st_data = ls_st_data_c;
  assign cm_trc_st_be = ls_st_be_c;
  assign cm_trc_halt = trace_halt;
  assign cm_trc_fatal = nested_fatal;

endmodule
