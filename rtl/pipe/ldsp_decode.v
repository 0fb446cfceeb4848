// Bundle decode in D: slot routing, legality, register use and fetch ECC check.
module ldsp_decode (
    input clk,
    input rst_n,

    // FETCH BUFFER
    input          fe_v_d,
    input  [ 14:0] fe_pc_d,
    input  [127:0] fe_syl_d,
    input  [  2:0] fe_len_d,
    input          fe_nostop_d,
    input  [215:0] fe_cw_d,
    input  [ 35:0] fe_cw_addr_d,
    input  [  1:0] fe_cw_n_d,
    input  [ 14:0] fe_next_pc_d,
    input  [  1:0] fe_lpback_d,
    input  [  1:0] fe_lpend_d,
    output         dec_full_d,

    // PIPELINE CONTROL
    input iss_issue_r,
    input sc_redirect_r,
    input cm_squash,

    // D TO R REGISTER
    output        dec_v_r,
    output [14:0] dec_pc_r,
    output [ 2:0] dec_len_r,
    output [14:0] dec_next_pc_r,
    output [14:0] dec_target_r,
    output [14:0] dec_seq_pc_r,
    output [ 9:0] dec_target_row_r,  // even-bank row of the target's two-line read
    output [ 9:0] dec_seq_row_r,     // even-bank row of the fall-through's two-line read
    output [ 1:0] dec_lpend_r,
    output [ 1:0] dec_lpback_r,
    output        dec_sb_v_r,
    output [31:0] dec_sb_syl_r,
    output        dec_ls_v_r,
    output [31:0] dec_ls_syl_r,
    output        dec_vm_v_r,
    output [31:0] dec_vm_syl_r,
    output        dec_va_v_r,
    output [31:0] dec_va_syl_r,
    output        dec_illegal_r,
    output        dec_ecc_ce_r,
    output        dec_ecc_ue_r,
    output [ 7:0] dec_ecc_syn_r,
    output [11:0] dec_ecc_addr_r,
    output [ 1:0] dec_ecc_slot_r,
    output        dec_par_r,

    // REGISTER USE
    output [29:0] dec_srd_idx_r,
    output [ 5:0] dec_srd_en_r,
    output [ 5:0] dec_srd_stage_r,
    output [19:0] dec_swr_idx_r,
    output [ 3:0] dec_swr_en_r,
    output [ 7:0] dec_swr_avail_r,
    output [19:0] dec_vrd_idx_r,
    output [ 4:0] dec_vrd_en_r,
    output [11:0] dec_vwr_idx_r,
    output [ 2:0] dec_vwr_en_r,
    output        dec_acc_rd_en_r,
    output        dec_acc_wr_en_r,
    output [ 1:0] dec_acc_idx_r,

    // PARITY INJECTION
    input       ij_par_fire,
    input [5:0] ij_index      // unit and stage
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer NWORDS = 3;
  localparam integer CW_W = LDSP_PCODE_W;

  // SLOT ROUTING
  reg [3:0] slot_hit[0:3];
  reg [3:0] slot_dup;
  reg [3:0] slot_present;
  reg [31:0] slot_syl[0:3];
  integer s;
  integer i;

  always @* begin
    for (s = 0; s < 4; s = s + 1) begin
      slot_syl[s] = 32'd0;
      for (i = 0; i < 4; i = i + 1) begin
        slot_hit[s][i] = (i < fe_len_d) && (fe_syl_d[32*i+LDSP_SYL_SLOT_LO+:2] == s[1:0]);
        if (slot_hit[s][i]) slot_syl[s] = slot_syl[s] | fe_syl_d[32*i+:32];
      end
      slot_present[s] = |slot_hit[s];
      slot_dup[s] = (slot_hit[s][0] & slot_hit[s][1]) | (slot_hit[s][0] & slot_hit[s][2]) |
          (slot_hit[s][0] & slot_hit[s][3]) | (slot_hit[s][1] & slot_hit[s][2]) |
          (slot_hit[s][1] & slot_hit[s][3]) | (slot_hit[s][2] & slot_hit[s][3]);
    end
  end

  wire [31:0] sb_syl = slot_syl[LDSP_SLOT_SB];
  wire [31:0] ls_syl = slot_syl[LDSP_SLOT_LS];
  wire [31:0] vm_syl = slot_syl[LDSP_SLOT_VM];
  wire [31:0] va_syl = slot_syl[LDSP_SLOT_VA];

  wire [5:0] sb_opc = sb_syl[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
  wire [5:0] vm_opc = vm_syl[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
  wire [5:0] va_opc = va_syl[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
  wire [1:0] ls_mode = ls_syl[LDSP_LS_MODE_HI:LDSP_LS_MODE_LO];
  wire [3:0] ls_op = ls_syl[LDSP_SYL_OPC_LO+:4];

  // SCALAR SLOT CLASSES
  wire sb_rr = (sb_opc >= LDSP_SB_ADD) && (sb_opc <= LDSP_SB_MAX);
  wire sb_ri = (sb_opc >= LDSP_SB_ADDI) && (sb_opc <= LDSP_SB_SLTIU);
  wire sb_movi = sb_opc == LDSP_SB_MOVI;
  wire sb_movhi = sb_opc == LDSP_SB_MOVHI;
  wire sb_branch = (sb_opc >= LDSP_SB_BEQ) && (sb_opc <= LDSP_SB_BGEU);
  wire sb_jump = sb_opc == LDSP_SB_J;
  wire sb_call = sb_opc == LDSP_SB_CALL;
  wire sb_jr = sb_opc == LDSP_SB_JR;
  wire sb_callr = sb_opc == LDSP_SB_CALLR;
  wire sb_loop = sb_opc == LDSP_SB_LOOP;
  wire sb_loopi = sb_opc == LDSP_SB_LOOPI;
  wire sb_mfc = sb_opc == LDSP_SB_MFC;
  wire sb_mtc = sb_opc == LDSP_SB_MTC;
  wire sb_misc = (sb_opc == LDSP_SB_NOP) || (sb_opc == LDSP_SB_TRAP) ||
      (sb_opc == LDSP_SB_RFT) || (sb_opc == LDSP_SB_HALT);
  wire sb_known = sb_rr | sb_ri | sb_movi | sb_movhi | sb_branch | sb_jump | sb_call | sb_jr |
      sb_callr | sb_loop | sb_loopi | sb_mfc | sb_mtc | sb_misc;

  wire [4:0] sb_creg = sb_syl[LDSP_SB_CREG_HI:LDSP_SB_CREG_LO];
  wire sb_creg_bad = sb_creg >= LDSP_CR_COUNT[4:0];
  wire sb_creg_ro = (sb_creg >= LDSP_CR_IRQPEND) && (sb_creg <= LDSP_CR_CYCLE);

  wire sb_bad = !sb_known || (sb_rr && (sb_syl[7:0] != 8'd0)) ||
      (sb_movhi && (sb_syl[17:16] != 2'd0)) ||
      ((sb_loop || sb_loopi) && (sb_syl[LDSP_SB_LEND_HI:0] == 13'd0)) ||
      (sb_mfc && sb_creg_bad) || (sb_mtc && (sb_creg_bad || sb_creg_ro));

  // LOAD-STORE SLOT CLASSES
  wire ls_nop = (ls_mode == LDSP_LS_MODE_OFF) && (ls_op == LDSP_LS_NOP);
  wire ls_sload = (ls_op >= LDSP_LS_LB) && (ls_op <= LDSP_LS_LW);
  wire ls_vld = ls_op == LDSP_LS_VLD;
  wire ls_sstore = (ls_op >= LDSP_LS_SB) && (ls_op <= LDSP_LS_SW);
  wire ls_vst = ls_op == LDSP_LS_VST;
  wire ls_access = ls_sload | ls_vld | ls_sstore | ls_vst;
  wire ls_idx = ls_mode == LDSP_LS_MODE_IDX;
  wire ls_pm = ls_mode == LDSP_LS_MODE_PM;

  // An access-free syllable in the indexed or post-modify mode is reserved.
  wire ls_bad = !(ls_nop || (ls_access && (ls_mode != 2'd3))) ||
      (ls_access && ls_idx && (ls_syl[7:0] != 8'd0)) ||
      ((ls_vld || ls_vst) && ls_syl[LDSP_LS_RT_HI]);

  // VECTOR MAC SLOT CLASSES
  wire vm_mul = (vm_opc >= LDSP_VM_VMUL) && (vm_opc <= LDSP_VM_CMSUI);
  wire vm_vmul = vm_opc == LDSP_VM_VMUL;
  wire vm_vrd = vm_opc == LDSP_VM_VRD;
  wire vm_aclr = vm_opc == LDSP_VM_ACLR;
  wire vm_nop = vm_opc == LDSP_VM_NOP;
  wire vm_known = vm_mul | vm_vrd | vm_aclr | vm_nop;
  wire [5:0] vm_shift = vm_syl[LDSP_VM_SHIFT_HI:LDSP_VM_SHIFT_LO];

  wire vm_bad = !vm_known || vm_syl[6] ||
      ((vm_vrd || vm_aclr) && ((vm_syl[LDSP_VM_VA_HI:LDSP_VM_VA_LO] != 4'd0) ||
      vm_syl[LDSP_VM_CONJ])) || (vm_vrd && (vm_shift > LDSP_VM_SHIFT_MAX[5:0]));

  // VECTOR ALU SLOT CLASSES
  wire va_binary = ((va_opc >= LDSP_VA_VADD) && (va_opc <= LDSP_VA_VSUBS)) ||
      ((va_opc >= LDSP_VA_VAND) && (va_opc <= LDSP_VA_VMAX)) || (va_opc == LDSP_VA_VSHUF);
  wire va_shift = (va_opc >= LDSP_VA_VSLL) && (va_opc <= LDSP_VA_VSRA);
  wire va_cmp = (va_opc >= LDSP_VA_VCMPEQ) && (va_opc <= LDSP_VA_VCMPLE);
  wire va_vsel = va_opc == LDSP_VA_VSEL;
  wire va_reduce = (va_opc >= LDSP_VA_VRSUM) && (va_opc <= LDSP_VA_VRMIN);
  wire va_bcast = va_opc == LDSP_VA_VBCAST;
  wire va_vext = va_opc == LDSP_VA_VEXT;
  wire va_vins = va_opc == LDSP_VA_VINS;
  wire va_vmov = va_opc == LDSP_VA_VMOV;
  wire va_nop = va_opc == LDSP_VA_NOP;
  wire va_known = va_binary | va_shift | va_cmp | va_vsel | va_reduce | va_bcast | va_vext |
      va_vins | va_vmov | va_nop;

  wire va_bad = !va_known || (va_shift && (va_syl[5:4] != 2'd0));

  // SCALAR READS
  reg [29:0] srd_idx;
  reg [5:0] srd_use;
  reg [5:0] srd_stage;

  always @* begin
    srd_idx   = 30'd0;
    srd_use   = 6'd0;
    srd_stage = 6'd0;

    if (sb_branch) begin
      srd_idx[4:0]   = sb_syl[LDSP_SB_BRS1_HI:LDSP_SB_BRS1_LO];
      srd_idx[9:5]   = sb_syl[LDSP_SB_BRS2_HI:LDSP_SB_BRS2_LO];
      srd_use[1:0]   = 2'b11;
      srd_stage[1:0] = 2'b11;
    end else if (sb_movhi) begin
      srd_idx[4:0] = sb_syl[LDSP_SB_RD_HI:LDSP_SB_RD_LO];
      srd_use[0]   = 1'b1;
    end else begin
      srd_idx[4:0] = sb_syl[LDSP_SB_RS1_HI:LDSP_SB_RS1_LO];
      srd_idx[9:5] = sb_syl[LDSP_SB_RS2_HI:LDSP_SB_RS2_LO];
      srd_use[0]   = sb_rr | sb_ri | sb_jr | sb_callr | sb_loop | sb_mtc;
      srd_use[1]   = sb_rr;
      srd_stage[0] = sb_jr | sb_callr | sb_loop;
    end

    srd_idx[14:10] = ls_syl[LDSP_LS_RB_HI:LDSP_LS_RB_LO];
    srd_idx[19:15] = ls_syl[LDSP_LS_RI_HI:LDSP_LS_RI_LO];
    srd_idx[24:20] = ls_syl[LDSP_LS_RT_HI:LDSP_LS_RT_LO];
    srd_use[2] = ls_access;
    srd_use[3] = ls_access & ls_idx;
    srd_use[4] = ls_sstore;

    srd_idx[29:25] = va_syl[LDSP_VA_RS_HI:LDSP_VA_RS_LO];
    srd_use[5] = va_vsel | va_bcast | va_vins;
  end

  // SCALAR WRITES
  reg [19:0] swr_idx;
  reg [ 3:0] swr_use;
  reg [ 7:0] swr_avail;

  always @* begin
    swr_idx[4:0] = (sb_call || sb_callr) ? LDSP_LINK_REG : sb_syl[LDSP_SB_RD_HI:LDSP_SB_RD_LO];
    swr_use[0] = sb_rr | sb_ri | sb_movi | sb_movhi | sb_mfc | sb_call | sb_callr;
    swr_avail[1:0] = (sb_opc == LDSP_SB_MUL) ? LDSP_AVAIL_E3 : LDSP_AVAIL_E2;

    swr_idx[9:5] = ls_syl[LDSP_LS_RT_HI:LDSP_LS_RT_LO];
    swr_use[1] = ls_sload;
    swr_avail[3:2] = LDSP_AVAIL_C;

    swr_idx[14:10] = ls_syl[LDSP_LS_RB_HI:LDSP_LS_RB_LO];
    swr_use[2] = ls_access & ls_pm;
    swr_avail[5:4] = LDSP_AVAIL_E2;

    swr_idx[19:15] = va_syl[LDSP_VA_RS_HI:LDSP_VA_RS_LO];
    swr_use[3] = va_cmp | va_reduce | va_vext;
    swr_avail[7:6] = LDSP_AVAIL_E3;
  end

  // VECTOR READS AND WRITES
  wire [19:0] vrd_idx = {
    ls_syl[LDSP_LS_RT_LO+:4],
    va_syl[LDSP_VA_VB_HI:LDSP_VA_VB_LO],
    va_syl[LDSP_VA_VA_HI:LDSP_VA_VA_LO],
    vm_syl[LDSP_VM_VB_HI:LDSP_VM_VB_LO],
    vm_syl[LDSP_VM_VA_HI:LDSP_VM_VA_LO]
  };
  wire va_reads_va = !(va_bcast | va_nop);
  wire va_reads_vb = va_binary | va_cmp | va_vsel;
  wire [4:0] vrd_use = {ls_vst, va_reads_vb, va_reads_va, vm_mul, vm_mul};

  wire [11:0] vwr_idx = {
    vm_syl[LDSP_VM_VB_HI:LDSP_VM_VB_LO],
    ls_syl[LDSP_LS_RT_LO+:4],
    va_syl[LDSP_VA_VD_HI:LDSP_VA_VD_LO]
  };
  wire [2:0] vwr_use = {
    vm_vrd, ls_vld, va_binary | va_shift | va_vsel | va_bcast | va_vins | va_vmov
  };

  wire acc_rd_use = (vm_mul & !vm_vmul) | vm_vrd;
  wire acc_wr_use = vm_mul | vm_aclr;

  // WRITE CONFLICTS
  reg [3:0] swr_live;
  reg [2:0] vwr_live;
  reg swr_clash;
  reg vwr_clash;
  integer a;
  integer b;
  integer word;

  always @* begin
    swr_live = swr_use & {slot_present[LDSP_SLOT_VA], slot_present[LDSP_SLOT_LS],
        slot_present[LDSP_SLOT_LS], slot_present[LDSP_SLOT_SB]};
    vwr_live = vwr_use & {slot_present[LDSP_SLOT_VM], slot_present[LDSP_SLOT_LS],
        slot_present[LDSP_SLOT_VA]};
    swr_clash = 1'b0;
    for (a = 0; a < 4; a = a + 1) begin
      for (b = a + 1; b < 4; b = b + 1) begin
        if (swr_live[a] && swr_live[b] && (swr_idx[5*a+:5] == swr_idx[5*b+:5])) swr_clash = 1'b1;
      end
    end
    vwr_clash = &vwr_live;
    for (a = 0; a < 3; a = a + 1) begin
      for (b = a + 1; b < 3; b = b + 1) begin
        if (vwr_live[a] && vwr_live[b] && (vwr_idx[4*a+:4] == vwr_idx[4*b+:4])) vwr_clash = 1'b1;
      end
    end
  end

  // LEGALITY
  wire slot_bad = (slot_present[LDSP_SLOT_SB] & sb_bad) | (slot_present[LDSP_SLOT_LS] & ls_bad) |
      (slot_present[LDSP_SLOT_VM] & vm_bad) | (slot_present[LDSP_SLOT_VA] & va_bad);
  wire illegal_d = fe_nostop_d | (|slot_dup) | slot_bad | swr_clash | vwr_clash;

  // FETCH ECC
  wire [NWORDS-1:0] word_ce;
  wire [NWORDS-1:0] word_ue;
  wire [8*NWORDS-1:0] word_syn;

  // Only the slot field of syllable 0 is taken from the corrected words, for
  // the log. The bundle itself replays or traps on any error.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LDSP_PWORD_W*NWORDS-1:0] corrected_words;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar w;
  generate
    for (w = 0; w < NWORDS; w = w + 1) begin : g_word
      wire [LDSP_PWORD_W-1:0] corrected_data;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LDSP_CHK64_W-1:0] corrected_check;
      /* verilator lint_on UNUSEDSIGNAL */

      assign corrected_words[LDSP_PWORD_W*w+:LDSP_PWORD_W] = corrected_data;

      ldsp_secded_dec #(
          .K(LDSP_PWORD_W)
      ) u_secded (
          .data_i (fe_cw_d[CW_W*w+:LDSP_PWORD_W]),
          .check_i(fe_cw_d[CW_W*w+LDSP_PWORD_W+:LDSP_CHK64_W]),
          .syn_o  (word_syn[8*w+:8]),
          .ce_o   (word_ce[w]),
          .ue_o   (word_ue[w]),
          .data_o (corrected_data),
          .check_o(corrected_check)
      );
    end
  endgenerate

  // The first failing word of the bundle is reported. Later words are never
  // looked at, which also hides their errors behind a correctable one.
  reg ecc_ce;
  reg ecc_ue;
  reg [7:0] ecc_syn;
  reg [11:0] ecc_addr;
  reg ecc_found;

  always @* begin
    ecc_ce = 1'b0;
    ecc_ue = 1'b0;
    ecc_syn = 8'd0;
    ecc_addr = 12'd0;
    ecc_found = 1'b0;
    for (word = 0; word < NWORDS; word = word + 1) begin
      if (!ecc_found && (word < fe_cw_n_d) && (word_ce[word] || word_ue[word])) begin
        ecc_found = 1'b1;
        ecc_ce = word_ce[word];
        ecc_ue = word_ue[word];
        ecc_syn = word_syn[8*word+:8];
        ecc_addr = fe_cw_addr_d[12*word+:12];
      end
    end
  end

  // A trapping bundle is passed on with every slot empty, so nothing it holds
  // can redirect, stall or touch memory before it reaches C.
  wire quiet_d = illegal_d | ecc_found;

  // The logged slot must not be the flipped bit itself.
  wire [1:0] ecc_slot_d = fe_pc_d[2] ?
      corrected_words[32+LDSP_SYL_SLOT_LO+:2] : corrected_words[LDSP_SYL_SLOT_LO+:2];
  wire [3:0] slot_live = slot_present & {4{!quiet_d}};

  // TRANSFER TARGETS
  // Branch offsets count from the bundle PC and loop ends from the PC after
  // the bundle. R then selects between these registered PCs.
  wire [14:0] seq_pc_d = fe_pc_d + {10'd0, fe_len_d, 2'b00};
  wire [14:0] target_base_d = (sb_loop || sb_loopi) ? seq_pc_d : fe_pc_d;
  wire [14:0] target_d = target_base_d + {sb_syl[LDSP_SB_IMM13_HI:0], 2'b00};

  // EVEN-BANK ROWS
  // A two-line read from an odd line takes the even bank one row on, which is
  // the PC plus one line, halved. Forming it here keeps the increment off the
  // R stage path to the program TCM address.
  localparam [14:0] LineBytes = 15'd16;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] seq_next_d = fe_pc_d + {10'd0, fe_len_d, 2'b00} + LineBytes;
  wire [14:0] target_next_d = target_base_d + {sb_syl[LDSP_SB_IMM13_HI:0], 2'b00} + LineBytes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 9:0] target_row_d = target_next_d[14:5];
  wire [ 9:0] seq_row_d = seq_next_d[14:5];

  // D TO R REGISTER
  localparam integer BUS_W = 1 + 15 + 3 + 15 + 2 + 2 + 4 * 33 + 1 + 1 + 1 + 8 + 12 + 2 +
      30 + 6 + 6 + 20 + 4 + 8 + 20 + 5 + 12 + 3 + 1 + 1 + 2;
  localparam integer TARGET_W = 10 + 10 + 15 + 15;

  // The front end stops on the full flag alone and forms its own take, so
  // neither the issue decision nor the redirect crosses decode to reach it. A
  // redirect empties D whether or not its own bundle issues in this cycle.
  reg  buffer_full_q;

  wire kill_r = sc_redirect_r | cm_squash;
  wire release_r = !dec_v_r | iss_issue_r;
  wire take_d = fe_v_d & !buffer_full_q & !kill_r;

  assign dec_full_d = buffer_full_q;

  wire [BUS_W-1:0] bus_d = {
    take_d,
    fe_pc_d,
    fe_len_d,
    fe_next_pc_d,
    fe_lpend_d,
    fe_lpback_d,
    slot_live[LDSP_SLOT_SB],
    sb_syl,
    slot_live[LDSP_SLOT_LS],
    ls_syl,
    slot_live[LDSP_SLOT_VM],
    vm_syl,
    slot_live[LDSP_SLOT_VA],
    va_syl,
    illegal_d,
    ecc_ce,
    ecc_ue,
    ecc_syn,
    ecc_addr,
    ecc_slot_d,
    srd_idx,
    srd_use & {slot_live[LDSP_SLOT_VA], {3{slot_live[LDSP_SLOT_LS]}}, {2{slot_live[LDSP_SLOT_SB]}}},
    srd_stage,
    swr_idx,
    swr_live & {4{!quiet_d}},
    swr_avail,
    vrd_idx,
    vrd_use & {slot_live[LDSP_SLOT_LS], {2{slot_live[LDSP_SLOT_VA]}}, {2{slot_live[LDSP_SLOT_VM]}}},
    vwr_idx,
    vwr_live & {3{!quiet_d}},
    acc_rd_use & slot_live[LDSP_SLOT_VM],
    acc_wr_use & slot_live[LDSP_SLOT_VM],
    vm_syl[LDSP_VM_ACC_HI:LDSP_VM_ACC_LO]
  };

  wire [TARGET_W-1:0] targets_d = {target_row_d, seq_row_d, target_d, seq_pc_d};
  wire par_d = ^{bus_d, targets_d};

  // D TO R BUFFER
  // The buffer copies D in every cycle that it is empty, so its data enable
  // is the full flag alone. It keeps the bundle that D sent while R did not
  // issue. Its parity covers the full flag as well as the bundle.
  reg [BUS_W-1:0] buffer_bus_q;
  reg [TARGET_W-1:0] buffer_target_q;
  reg buffer_par_q;

  wire buffer_full_next = !kill_r && !release_r && (buffer_full_q || take_d);
  wire buffer_par_bad = ^{buffer_full_q, buffer_bus_q, buffer_target_q, buffer_par_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_bus_q <= {BUS_W{1'b0}};
      buffer_target_q <= {TARGET_W{1'b0}};
    end else if (!buffer_full_q) begin
      buffer_bus_q <= bus_d;
      buffer_target_q <= targets_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_full_q <= 1'b0;
      buffer_par_q  <= 1'b0;
    end else begin
      buffer_full_q <= buffer_full_next;
      if (buffer_full_q) buffer_par_q <= buffer_par_q ^ buffer_full_next ^ 1'b1;
      else buffer_par_q <= par_d ^ buffer_full_next;
    end
  end

  // An empty buffer with bad parity may have lost a bundle through an upset
  // of the full flag. The error is moved into the R parity, so the bundle
  // in R next refetches at C and the lost one with it.
  wire buffer_lost = buffer_par_bad && !buffer_full_q && !cm_squash;

  // D TO R REGISTER
  // A full buffer goes to R before D. Its valid bit is cleared by a redirect
  // or squash of the same cycle, and the parity follows that change.
  wire buffer_v = buffer_bus_q[BUS_W-1];
  wire buffer_kill = buffer_v && kill_r;

  wire [BUS_W-1:0] bus_next = buffer_full_q ?
      {buffer_v && !kill_r, buffer_bus_q[BUS_W-2:0]} : bus_d;
  wire [TARGET_W-1:0] target_next = buffer_full_q ? buffer_target_q : targets_d;
  wire par_next = buffer_full_q ? (buffer_par_q ^ 1'b1 ^ buffer_kill) : par_d;

  // The targets share the parity bit of the bundle copy. Issue checks that
  // bit against the bundle fields only, so the targets' own parity is folded
  // back out of dec_par_r, and an upset in a target still shows there.
  reg [TARGET_W-1:0] target_q;
  reg [BUS_W-1:0] bus_q;
  reg dec_par_q;

  // An injected flip acts on the register as it stands in this cycle and
  // stays in it while the bundle waits in R, as an upset of the flop would.
  wire dec_par = dec_par_q ^ (ij_par_fire && ij_index == {LDSP_PAR_UNIT_BUNDLE, LDSP_PAR_STAGE_R});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_q <= {BUS_W{1'b0}};
      target_q <= {TARGET_W{1'b0}};
    end else if (release_r || cm_squash) begin
      bus_q <= bus_next;
      target_q <= target_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_par_q <= 1'b0;
    else if (release_r || cm_squash) dec_par_q <= par_next ^ buffer_lost;
    else dec_par_q <= dec_par ^ buffer_lost;
  end

  assign {
    dec_v_r,
    dec_pc_r,
    dec_len_r,
    dec_next_pc_r,
    dec_lpend_r,
    dec_lpback_r,
    dec_sb_v_r,
    dec_sb_syl_r,
    dec_ls_v_r,
    dec_ls_syl_r,
    dec_vm_v_r,
    dec_vm_syl_r,
    dec_va_v_r,
    dec_va_syl_r,
    dec_illegal_r,
    dec_ecc_ce_r,
    dec_ecc_ue_r,
    dec_ecc_syn_r,
    dec_ecc_addr_r,
    dec_ecc_slot_r,
    dec_srd_idx_r,
    dec_srd_en_r,
    dec_srd_stage_r,
    dec_swr_idx_r,
    dec_swr_en_r,
    dec_swr_avail_r,
    dec_vrd_idx_r,
    dec_vrd_en_r,
    dec_vwr_idx_r,
    dec_vwr_en_r,
    dec_acc_rd_en_r,
    dec_acc_wr_en_r,
    dec_acc_idx_r
  } = bus_q;

  assign {dec_target_row_r, dec_seq_row_r, dec_target_r, dec_seq_pc_r} = target_q;
  assign dec_par_r = dec_par ^ (^target_q);

endmodule
