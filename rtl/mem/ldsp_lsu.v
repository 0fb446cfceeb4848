// Load-store slot from E1 to C, with the store buffer and address generator.
module ldsp_lsu (
    input clk,
    input rst_n,

    // ISSUE
    // The stop and slot bits and the operand ports of other slots are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input          dec_ls_v_r,
    input [  31:0] dec_ls_syl_r,
    input          iss_issue_r,
    input [ 191:0] iss_sop_r,
    input [ 191:0] iss_sop_e1,
    input [1279:0] iss_vop_e1,
    /* verilator lint_on UNUSEDSIGNAL */

    // COMMITTED STATE
    input [31:0] cm_am0,
    input [31:0] cm_ab0,
    input [31:0] cm_al0,
    input [31:0] cm_am1,
    input [31:0] cm_ab1,
    input [31:0] cm_al1,
    input        cm_squash,
    input        cm_commit_c,

    // PIPELINE CONTROL
    // Voted copies of one hold flop, one per consuming unit
    output ls_hold_e1,
    output ls_hold_e1_issue,
    output ls_hold_e1_scalar,
    output ls_hold_e1_vmac,
    output ls_hold_e1_valu,
    output ls_hold_e1_errctl,

    // POINTER RESULT
    output        ls_ptr_we_e1,
    output [ 4:0] ls_ptr_idx_e1,
    output [31:0] ls_ptr_data_e1,
    output        ls_ptr_we_e2,
    output [ 4:0] ls_ptr_idx_e2,
    output [31:0] ls_ptr_data_e2,
    output        ls_ptr_we_e3,
    output [ 4:0] ls_ptr_idx_e3,
    output [31:0] ls_ptr_data_e3,
    output        ls_ptr_we_c,
    output [ 4:0] ls_ptr_idx_c,
    output [31:0] ls_ptr_data_c,

    // LOAD RESULT
    output         ls_ld_we_c,
    output [  4:0] ls_ld_idx_c,
    output [ 31:0] ls_ld_data_c,
    output         ls_vld_we_c,
    output [  3:0] ls_vld_idx_c,
    output [255:0] ls_vld_data_c,

    // EXCEPTIONS AND ERRORS
    output        ls_addr_exc_c,
    output        ls_derr_ce_c,
    output        ls_derr_ue_c,
    output [15:0] ls_derr_addr_c,
    output [ 6:0] ls_derr_syn_c,
    output        ls_par_err_c,
    output [15:0] ls_read_c,

    // SLOT OCCUPANCY
    output ls_slot_v_e1,
    output ls_slot_v_e2,
    output ls_slot_v_e3,
    output ls_slot_v_c,

    // STORE TRACE
    output         ls_st_v_c,
    output [ 15:0] ls_st_addr_c,
    output [255:0] ls_st_data_c,
    output [ 31:0] ls_st_be_c,

    // CORE ACCESS
    output         ls_core_req_r,
    output [ 15:0] ls_core_bank_r,
    input          dt_core_win_r,
    output         ls_core_req_e1,
    output         ls_sb_wait_e1,
    output [ 15:0] ls_core_bank_e1,
    output [159:0] ls_core_row_e1,
    input          dt_core_gnt_e1,
    input  [623:0] dt_rdata_e2,

    // DRAIN
    output         ls_drn_next_req,
    output [ 15:0] ls_drn_next_bank,
    output [ 15:0] ls_drn_next_part,
    output         ls_drn_req,
    output         ls_drn_urgent,
    output [ 15:0] ls_drn_bank,
    output [159:0] ls_drn_row,
    output [623:0] ls_drn_code,
    output [ 15:0] ls_drn_part,
    output [ 63:0] ls_drn_bmask,
    input          dt_drn_gnt,

    // STORE BUFFER INJECTION
    input        ij_sb_fire,
    input [15:0] ij_index,
    input [38:0] ij_mask,

    // STORE BUFFER ENTRY ERROR
    output       ls_sb_err_ev,
    output       ls_sb_err_ue,
    output [6:0] ls_sb_err_syn,
    output [2:0] ls_sb_err_idx,

    // PARITY INJECTION
    input ij_par_fire
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer XLEN = LDSP_XLEN;
  localparam integer VLEN = LDSP_VLEN;
  localparam integer BANKS = LDSP_DBANKS;
  localparam integer BANK_W = LDSP_DBANK_IDX_W;
  localparam integer ROW_W = LDSP_DROW_W;
  localparam integer CODE_W = LDSP_DCODE_W;
  localparam integer WORD_W = LDSP_DWORD_W;
  localparam integer CHK_W = LDSP_CHK32_W;
  localparam integer SLOTS = LDSP_VWORDS;
  localparam integer ADDR_W = LDSP_DADDR_W;
  localparam integer ENTRIES = LDSP_SB_ENTRIES;
  localparam integer WORD_ADDR_W = ADDR_W - 2;
  localparam integer FIELD_W = LDSP_SYL_OPC_HI + 1;  // opcode and operand fields
  localparam integer OP_LO = LDSP_SYL_OPC_LO;
  localparam integer PORT_RB = 2;
  localparam integer PORT_RI = 3;
  localparam integer PORT_DATA = 4;

  // ACCESS SIZES
  localparam [1:0] SIZE_BYTE = 2'd0;
  localparam [1:0] SIZE_HALF = 2'd1;
  localparam [1:0] SIZE_WORD = 2'd2;
  localparam [1:0] SIZE_VEC = 2'd3;

  function automatic is_load;
    input [3:0] op;
    begin
      is_load = op == LDSP_LS_LB || op == LDSP_LS_LBU || op == LDSP_LS_LH ||
                op == LDSP_LS_LHU || op == LDSP_LS_LW || op == LDSP_LS_VLD;
    end
  endfunction

  function automatic is_store;
    input [3:0] op;
    begin
      is_store = op == LDSP_LS_SB || op == LDSP_LS_SH || op == LDSP_LS_SW || op == LDSP_LS_VST;
    end
  endfunction

  function automatic [1:0] access_size;
    input [3:0] op;
    begin
      case (op)
        LDSP_LS_LH, LDSP_LS_LHU, LDSP_LS_SH: access_size = SIZE_HALF;
        LDSP_LS_LW, LDSP_LS_SW: access_size = SIZE_WORD;
        LDSP_LS_VLD, LDSP_LS_VST: access_size = SIZE_VEC;
        default: access_size = SIZE_BYTE;
      endcase
    end
  endfunction

  genvar g;

  // PARITY INJECTION
  wire par_flip_e1 = ij_par_fire && ij_index[5:0] == {LDSP_PAR_UNIT_LS, LDSP_PAR_STAGE_E1};
  wire par_flip_e2 = ij_par_fire && ij_index[5:0] == {LDSP_PAR_UNIT_LS, LDSP_PAR_STAGE_E2};
  wire par_flip_e3 = ij_par_fire && ij_index[5:0] == {LDSP_PAR_UNIT_LS, LDSP_PAR_STAGE_E3};
  wire par_flip_c = ij_par_fire && ij_index[5:0] == {LDSP_PAR_UNIT_LS, LDSP_PAR_STAGE_C};

  // R ACCESS
  // The address, bank set and store-buffer overlap are formed in R on the
  // forwarded base, so E1 arbitrates from flops only.
  wire [FIELD_W-1:0] syl_r = dec_ls_syl_r[FIELD_W-1:0];
  wire [3:0] op_r = syl_r[OP_LO+:4];
  wire [1:0] mode_r = syl_r[LDSP_LS_MODE_HI:LDSP_LS_MODE_LO];
  wire [1:0] size_r = access_size(op_r);
  wire load_r = is_load(op_r);
  wire store_r = is_store(op_r);
  wire vector_r = size_r == SIZE_VEC;
  wire access_r = (load_r || store_r) && mode_r != 2'd3;

  // ADDRESS
  wire [XLEN-1:0] addr_r;
  wire [XLEN-1:0] ptr_r;

  ldsp_agu u_agu (
      .mode_i (mode_r),
      .base_i (iss_sop_r[PORT_RB*XLEN+:XLEN]),
      .index_i(iss_sop_r[PORT_RI*XLEN+:XLEN]),
      .imm_i  (syl_r[12:0]),
      .cm_am0 (cm_am0),
      .cm_ab0 (cm_ab0),
      .cm_al0 (cm_al0),
      .cm_am1 (cm_am1),
      .cm_ab1 (cm_ab1),
      .cm_al1 (cm_al1),
      .addr_o (addr_r),
      .ptr_o  (ptr_r)
  );

  // RANGE AND ALIGNMENT
  wire misaligned_r = (size_r == SIZE_HALF && addr_r[0]) ||
                      (size_r == SIZE_WORD && addr_r[1:0] != 2'b00) ||
                      (vector_r && addr_r[0]);
  wire beyond_r = addr_r[XLEN-1:ADDR_W] != {(XLEN - ADDR_W) {1'b0}} ||
                  (vector_r && &addr_r[ADDR_W-1:5] && addr_r[4:0] != 5'd0);
  wire exc_r = access_r && (misaligned_r || beyond_r);
  wire go_r = access_r && !exc_r;

  // WORD SPAN
  wire [WORD_ADDR_W-1:0] word_r = addr_r[ADDR_W-1:2];
  wire [BANK_W-1:0] bank_r = addr_r[5:2];
  wire [ROW_W-1:0] row_r = addr_r[ADDR_W-1:6];
  wire [3:0] count_r = !vector_r ? 4'd1 : addr_r[1] ? 4'd9 : 4'd8;
  wire [BANK_W-1:0] last_bank_r = bank_r + count_r[BANK_W-1:0] - 1'b1;
  wire [BANKS-1:0] span_low = (16'd1 << count_r) - 16'd1;
  // Only the upper half of the doubled span is the rotated mask.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*BANKS-1:0] span_twice = {span_low, span_low} << bank_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS-1:0] span_r = span_twice[2*BANKS-1:BANKS];

  // BYTE LANES
  reg [3:0] size_mask_r;

  always @* begin
    case (size_r)
      SIZE_BYTE: size_mask_r = 4'h1;
      SIZE_HALF: size_mask_r = 4'h3;
      default:   size_mask_r = 4'hf;
    endcase
  end

  wire [SLOTS*4-1:0] lanes_base = vector_r ? {4'h0, {(VLEN / 8) {1'b1}}} :
                                             {{(SLOTS * 4 - 4) {1'b0}}, size_mask_r};
  wire [SLOTS*4-1:0] lanes_r = lanes_base << addr_r[1:0];
  wire [3:0] first_mask_r = lanes_r[3:0];
  reg [3:0] last_mask_r;

  always @* begin
    case (count_r)
      4'd9: last_mask_r = lanes_r[8*4+:4];
      4'd8: last_mask_r = lanes_r[7*4+:4];
      default: last_mask_r = first_mask_r;
    endcase
  end

  wire first_part_r = first_mask_r != 4'hf;
  wire last_part_r = last_mask_r != 4'hf;
  wire partial_r = store_r && (first_part_r || last_part_r);
  wire [BANKS-1:0] part_banks_r = ({{(BANKS - 1) {1'b0}}, first_part_r} << bank_r) |
                                  ({{(BANKS - 1) {1'b0}}, last_part_r} << last_bank_r);
  wire [BANKS-1:0] read_r = load_r ? span_r : store_r ? part_banks_r : {BANKS{1'b0}};

  // Banks below the first one wrap into the next row.
  wire [ROW_W-1:0] next_row_r = row_r + 1'b1;
  wire [BANKS-1:0] wrap_r;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_wrap
      assign wrap_r[g] = g < bank_r;
    end
  endgenerate

  // E1 REGISTER
  reg ls_v_e1;
  reg [FIELD_W-1:0] ls_syl_e1;
  reg ls_e1_par_q;
  reg ls_exc_e1_q;  // address exception
  reg ls_go_e1_q;  // access without exception
  reg ls_read_e1_q;  // reads banks in E1
  reg ls_alloc_e1_q;  // takes a store-buffer entry
  reg [BANKS-1:0] ls_bank_set_e1;
  reg [ENTRIES-1:0] ls_overlap_e1;
  reg [ADDR_W-1:0] ls_addr_e1;
  reg [XLEN-1:0] ls_ptr_e1;
  reg [XLEN-1:0] ls_ptr_copy_e1;  // complement of ls_ptr_e1
  reg [3:0] ls_count_e1;
  reg [3:0] ls_first_mask_e1;
  reg [3:0] ls_last_mask_e1;
  reg [SLOTS*4-1:0] ls_lanes_e1;
  reg [ROW_W-1:0] ls_next_row_e1;
  reg [BANKS-1:0] ls_wrap_e1;
  reg ls_e1_fields_par_q;
  reg ls_e1_overlap_par_q;
  wire [ENTRIES-1:0] overlap_r;
  wire hold_e1;
  wire advance_e1 = !hold_e1;

  // The valid bit is inside the stage parity, so a squash of a held access
  // flips the parity bit with it.
  wire v_e1_next = cm_squash ? 1'b0 : advance_e1 ? dec_ls_v_r && iss_issue_r : ls_v_e1;

  // The E1 access fields carry parity from R, checked when the access leaves E1.
  // The pointer is registered twice and compared instead, to keep the parity tree
  // off the end of its longer adder path. The copy holds the complement so that
  // synthesis cannot merge the two registers.
  wire read_go_r = go_r && (load_r || partial_r);
  wire alloc_go_r = go_r && store_r;
  wire fields_par_r = ^{
    exc_r,
    go_r,
    read_go_r,
    alloc_go_r,
    read_r,
    addr_r[ADDR_W-1:0],
    count_r,
    first_mask_r,
    last_mask_r,
    lanes_r,
    next_row_r,
    wrap_r
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_v_e1 <= 1'b0;
      ls_exc_e1_q <= 1'b0;
      ls_go_e1_q <= 1'b0;
      ls_read_e1_q <= 1'b0;
      ls_alloc_e1_q <= 1'b0;
      ls_bank_set_e1 <= {BANKS{1'b0}};
      ls_overlap_e1 <= {ENTRIES{1'b0}};
      ls_e1_fields_par_q <= 1'b0;
      ls_e1_overlap_par_q <= 1'b0;
      ls_syl_e1 <= {FIELD_W{1'b0}};
      ls_e1_par_q <= 1'b0;
    end else begin
      ls_v_e1 <= v_e1_next;
      if (advance_e1) begin
        ls_syl_e1   <= syl_r;
        ls_e1_par_q <= ^{v_e1_next, syl_r};
      end else begin
        ls_e1_par_q <= ls_e1_par_q ^ par_flip_e1 ^ ls_v_e1 ^ v_e1_next;
      end
      if (advance_e1) begin
        ls_exc_e1_q <= exc_r;
        ls_go_e1_q <= go_r;
        ls_read_e1_q <= read_go_r;
        ls_alloc_e1_q <= alloc_go_r;
        ls_bank_set_e1 <= read_r;
        ls_overlap_e1 <= overlap_r;
        ls_e1_fields_par_q <= fields_par_r;
        ls_e1_overlap_par_q <= ^overlap_r;
      end
    end
  end

  always @(posedge clk) begin
    if (advance_e1) begin
      ls_addr_e1 <= addr_r[ADDR_W-1:0];
      ls_ptr_e1 <= ptr_r;
      ls_ptr_copy_e1 <= ~ptr_r;
      ls_count_e1 <= count_r;
      ls_first_mask_e1 <= first_mask_r;
      ls_last_mask_e1 <= last_mask_r;
      ls_lanes_e1 <= lanes_r;
      ls_next_row_e1 <= next_row_r;
      ls_wrap_e1 <= wrap_r;
    end
  end

  wire [3:0] op_e1 = ls_syl_e1[OP_LO+:4];
  wire [1:0] mode_e1 = ls_syl_e1[LDSP_LS_MODE_HI:LDSP_LS_MODE_LO];
  wire [4:0] rt_e1 = ls_syl_e1[LDSP_LS_RT_HI:LDSP_LS_RT_LO];
  wire [4:0] rb_e1 = ls_syl_e1[LDSP_LS_RB_HI:LDSP_LS_RB_LO];
  wire [WORD_ADDR_W-1:0] word_e1 = ls_addr_e1[ADDR_W-1:2];
  wire [ROW_W-1:0] row_e1 = ls_addr_e1[ADDR_W-1:6];
  wire vector_e1 = access_size(op_e1) == SIZE_VEC;
  wire exc_e1 = ls_v_e1 && ls_exc_e1_q;
  wire go_e1 = ls_v_e1 && ls_go_e1_q;
  wire post_modify_e1 = mode_e1 == LDSP_LS_MODE_PM;

  // STORE WORDS
  wire [SLOTS*WORD_W-1:0] data_base = vector_e1 ?
      {{WORD_W{1'b0}}, iss_vop_e1[PORT_DATA*VLEN+:VLEN]} :
      {{(SLOTS * WORD_W - XLEN) {1'b0}}, iss_sop_e1[PORT_DATA*XLEN+:XLEN]};
  wire [SLOTS*WORD_W-1:0] data_e1 = data_base << {ls_addr_e1[1:0], 3'd0};
  wire [SLOTS*CODE_W-1:0] code_e1;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      wire [3:0] lanes = ls_lanes_e1[g*4+:4];
      wire [WORD_W-1:0] word = data_e1[g*WORD_W+:WORD_W] &
                               {{8{lanes[3]}}, {8{lanes[2]}}, {8{lanes[1]}}, {8{lanes[0]}}};
      wire [CHK_W-1:0] check;

      ldsp_secded_enc #(
          .K(WORD_W)
      ) u_enc (
          .data_i  (word),
          .poison_i(1'b0),
          .check_o (check)
      );

      assign code_e1[g*CODE_W+:CODE_W] = {check, word};
    end
  endgenerate

  // ACCESS IN E1 NEXT CYCLE
  // The held access stays, and otherwise the one in R enters. The bank request
  // does not wait for the issue decision, so a bundle that stays in R may be
  // granted banks that it does not use. Only the hold waits for issue. A squash
  // empties R and E1, so it withdraws the request, which also keeps a halted
  // core off the banks that its drains need.
  wire stbuf_full_next;
  wire [ENTRIES-1:0] stbuf_live_next;
  wire next_v = hold_e1 ? ls_v_e1 : dec_ls_v_r && iss_issue_r;
  wire next_read = hold_e1 ? ls_read_e1_q : dec_ls_v_r && read_go_r;
  wire next_alloc = hold_e1 ? ls_alloc_e1_q : alloc_go_r;
  wire [ENTRIES-1:0] next_overlap = hold_e1 ? ls_overlap_e1 : overlap_r;
  wire overlap_block_next = next_read && |(next_overlap & stbuf_live_next);
  wire full_block_next = next_alloc && stbuf_full_next;
  wire next_blocked = overlap_block_next || full_block_next;
  wire hold_next = next_v && !cm_squash && (next_blocked || (next_read && !dt_core_win_r));

  assign ls_core_req_r  = next_read && !next_blocked && !cm_squash;
  assign ls_core_bank_r = hold_e1 ? ls_bank_set_e1 : read_r;

  // The data TCM lets older stores drain on banks kept for a replay while the
  // access waits for them.
  reg ls_sb_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ls_sb_wait_q <= 1'b0;
    else ls_sb_wait_q <= next_v && next_read && next_blocked && !cm_squash;
  end

  assign ls_sb_wait_e1 = ls_sb_wait_q;

  // HOLD COPIES
  ldsp_tmr_reg u_hold_lsu (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hold_next),
      .q_o  (hold_e1)
  );

  ldsp_tmr_reg u_hold_issue (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hold_next),
      .q_o  (ls_hold_e1_issue)
  );

  ldsp_tmr_reg u_hold_scalar (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hold_next),
      .q_o  (ls_hold_e1_scalar)
  );

  ldsp_tmr_reg u_hold_vmac (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hold_next),
      .q_o  (ls_hold_e1_vmac)
  );

  ldsp_tmr_reg u_hold_valu (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hold_next),
      .q_o  (ls_hold_e1_valu)
  );

  ldsp_tmr_reg u_hold_errctl (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hold_next),
      .q_o  (ls_hold_e1_errctl)
  );

  assign ls_hold_e1 = hold_e1;

  // BANK ACCESS IN E1
  wire needs_read_e1 = ls_v_e1 && ls_read_e1_q;

  assign ls_core_req_e1  = needs_read_e1 && !hold_e1;
  assign ls_core_bank_e1 = ls_bank_set_e1;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_row
      assign ls_core_row_e1[g*ROW_W+:ROW_W] = ls_wrap_e1[g] ? ls_next_row_e1 : row_e1;
    end
  endgenerate

  // STORE BUFFER
  wire ls_st_commit = ls_st_v_c && cm_commit_c;
  wire alloc_e1 = ls_v_e1 && ls_alloc_e1_q && advance_e1 && !cm_squash;

  ldsp_stbuf u_stbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_i         (alloc_e1),
      .alloc_word_i    (word_e1),
      .alloc_count_i   (ls_count_e1),
      .alloc_first_i   (ls_first_mask_e1),
      .alloc_last_i    (ls_last_mask_e1),
      .alloc_code_i    (code_e1),
      // E1 checks the buffer space of the next cycle instead.
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .check_word_i    (word_r),
      .check_count_i   (count_r),
      .pending_i       (ls_v_e1 && ls_alloc_e1_q),
      .pending_word_i  (word_e1),
      .pending_count_i (ls_count_e1),
      .overlap_o       (overlap_r),
      .live_next_o     (stbuf_live_next),
      .full_next_o     (stbuf_full_next),
      .commit_i        (ls_st_commit),
      .squash_i        (cm_squash),
      .ls_drn_next_req (ls_drn_next_req),
      .ls_drn_next_bank(ls_drn_next_bank),
      .ls_drn_next_part(ls_drn_next_part),
      .ls_drn_req      (ls_drn_req),
      .ls_drn_urgent   (ls_drn_urgent),
      .ls_drn_bank     (ls_drn_bank),
      .ls_drn_row      (ls_drn_row),
      .ls_drn_code     (ls_drn_code),
      .ls_drn_part     (ls_drn_part),
      .ls_drn_bmask    (ls_drn_bmask),
      .dt_drn_gnt      (dt_drn_gnt),
      .ij_fire_i       (ij_sb_fire),
      .ij_index_i      (ij_index),
      .ij_mask_i       (ij_mask),
      .err_ev_o        (ls_sb_err_ev),
      .err_ue_o        (ls_sb_err_ue),
      .err_syn_o       (ls_sb_err_syn),
      .err_idx_o       (ls_sb_err_idx)
  );

  // E1 POINTER
  wire ptr_we_e1 = go_e1 && post_modify_e1;

  assign ls_ptr_we_e1   = ptr_we_e1;
  assign ls_ptr_idx_e1  = rb_e1;
  assign ls_ptr_data_e1 = ls_ptr_e1;

  // E2 REGISTER
  reg ls_v_e2;
  reg [3:0] ls_op_e2;
  reg [4:0] ls_rt_e2;
  reg ls_exc_e2;
  reg ls_ptr_we_e2_q;
  reg [4:0] ls_ptr_idx_e2_q;
  reg [XLEN-1:0] ls_ptr_data_e2_q;
  reg [ADDR_W-1:0] ls_addr_e2;
  reg [BANKS-1:0] ls_read_e2;
  reg [VLEN-1:0] ls_st_data_e2;
  reg ls_e2_par_q;
  reg ls_par_bad_e2;
  wire take_e2 = ls_v_e1 && advance_e1 && !cm_squash;
  wire fields_par_e1 = ^{
    ls_exc_e1_q,
    ls_go_e1_q,
    ls_read_e1_q,
    ls_alloc_e1_q,
    ls_bank_set_e1,
    ls_addr_e1,
    ls_count_e1,
    ls_first_mask_e1,
    ls_last_mask_e1,
    ls_lanes_e1,
    ls_next_row_e1,
    ls_wrap_e1
  };
  wire par_bad_e1 = ^{ls_v_e1, ls_syl_e1} != (ls_e1_par_q ^ par_flip_e1) ||
                    (ls_v_e1 && (fields_par_e1 != ls_e1_fields_par_q ||
                                 ls_ptr_e1 != ~ls_ptr_copy_e1 ||
                                 ^ls_overlap_e1 != ls_e1_overlap_par_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_v_e2 <= 1'b0;
      ls_exc_e2 <= 1'b0;
      ls_ptr_we_e2_q <= 1'b0;
      ls_read_e2 <= {BANKS{1'b0}};
      ls_par_bad_e2 <= 1'b0;
      ls_op_e2 <= 4'd0;
      ls_rt_e2 <= 5'd0;
      ls_ptr_idx_e2_q <= 5'd0;
      ls_e2_par_q <= 1'b0;
    end else begin
      ls_op_e2 <= op_e1;
      ls_rt_e2 <= rt_e1;
      ls_ptr_idx_e2_q <= rb_e1;
      ls_e2_par_q <= ^{take_e2, op_e1, rt_e1, take_e2 && ptr_we_e1, rb_e1};
      ls_v_e2 <= take_e2;
      ls_exc_e2 <= take_e2 && exc_e1;
      ls_ptr_we_e2_q <= take_e2 && ptr_we_e1;
      ls_read_e2 <= take_e2 && dt_core_gnt_e1 ? ls_bank_set_e1 : {BANKS{1'b0}};
      ls_par_bad_e2 <= advance_e1 && !cm_squash && par_bad_e1;
    end
  end

  always @(posedge clk) begin
    if (take_e2) begin
      ls_ptr_data_e2_q <= ls_ptr_e1;
      ls_addr_e2 <= ls_addr_e1;
      ls_st_data_e2 <= vector_e1 ? iss_vop_e1[PORT_DATA*VLEN+:VLEN] :
                                   {{(VLEN - XLEN) {1'b0}}, iss_sop_e1[PORT_DATA*XLEN+:XLEN]};
    end
  end

  assign ls_ptr_we_e2   = ls_ptr_we_e2_q;
  assign ls_ptr_idx_e2  = ls_ptr_idx_e2_q;
  assign ls_ptr_data_e2 = ls_ptr_data_e2_q;

  // E2 DETECTION
  // The bank data arrives late in the cycle, so only the syndrome is formed here.
  wire [BANKS-1:0] ce_e2;
  wire [BANKS-1:0] ue_e2;
  wire [BANKS*CHK_W-1:0] syn_e2;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_detect
      // Correction waits for E3.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] unused_data;
      wire [ CHK_W-1:0] unused_check;
      /* verilator lint_on UNUSEDSIGNAL */

      ldsp_secded_dec #(
          .K(WORD_W)
      ) u_dec (
          .data_i (dt_rdata_e2[g*CODE_W+:WORD_W]),
          .check_i(dt_rdata_e2[g*CODE_W+WORD_W+:CHK_W]),
          .syn_o  (syn_e2[g*CHK_W+:CHK_W]),
          .ce_o   (ce_e2[g]),
          .ue_o   (ue_e2[g]),
          .data_o (unused_data),
          .check_o(unused_check)
      );
    end
  endgenerate

  // E3 REGISTER
  reg ls_v_e3;
  reg [3:0] ls_op_e3;
  reg [4:0] ls_rt_e3;
  reg ls_exc_e3;
  reg ls_ptr_we_e3_q;
  reg [4:0] ls_ptr_idx_e3_q;
  reg [XLEN-1:0] ls_ptr_data_e3_q;
  reg [ADDR_W-1:0] ls_addr_e3;
  reg [BANKS-1:0] ls_read_e3;
  reg [VLEN-1:0] ls_st_data_e3;
  reg [BANKS*CODE_W-1:0] ls_raw_e3;
  reg [BANKS-1:0] ls_ce_e3;
  reg [BANKS-1:0] ls_ue_e3;
  reg [BANKS*CHK_W-1:0] ls_syn_e3;
  reg ls_e3_par_q;
  reg ls_par_bad_e3;
  wire take_e3 = ls_v_e2 && !cm_squash;
  wire control_par_e2 = ^{ls_op_e2, ls_rt_e2, ls_ptr_we_e2_q, ls_ptr_idx_e2_q};
  wire par_bad_e2 = ^{ls_v_e2, control_par_e2} != (ls_e2_par_q ^ par_flip_e2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_v_e3 <= 1'b0;
      ls_exc_e3 <= 1'b0;
      ls_ptr_we_e3_q <= 1'b0;
      ls_read_e3 <= {BANKS{1'b0}};
      ls_par_bad_e3 <= 1'b0;
      ls_op_e3 <= 4'd0;
      ls_rt_e3 <= 5'd0;
      ls_ptr_idx_e3_q <= 5'd0;
      ls_e3_par_q <= 1'b0;
    end else begin
      ls_op_e3 <= ls_op_e2;
      ls_rt_e3 <= ls_rt_e2;
      ls_ptr_idx_e3_q <= ls_ptr_idx_e2_q;
      ls_e3_par_q <= ^{take_e3, ls_op_e2, ls_rt_e2, take_e3 && ls_ptr_we_e2_q, ls_ptr_idx_e2_q};
      ls_v_e3 <= take_e3;
      ls_exc_e3 <= take_e3 && ls_exc_e2;
      ls_ptr_we_e3_q <= take_e3 && ls_ptr_we_e2_q;
      ls_read_e3 <= take_e3 ? ls_read_e2 : {BANKS{1'b0}};
      ls_par_bad_e3 <= !cm_squash && (ls_par_bad_e2 || par_bad_e2);
    end
  end

  always @(posedge clk) begin
    if (take_e3) begin
      ls_ptr_data_e3_q <= ls_ptr_data_e2_q;
      ls_addr_e3 <= ls_addr_e2;
      ls_st_data_e3 <= ls_st_data_e2;
    end
    if (take_e3 && ls_read_e2 != {BANKS{1'b0}}) begin
      ls_raw_e3 <= dt_rdata_e2;
      ls_ce_e3  <= ce_e2;
      ls_ue_e3  <= ue_e2;
      ls_syn_e3 <= syn_e2;
    end
  end

  assign ls_ptr_we_e3   = ls_ptr_we_e3_q;
  assign ls_ptr_idx_e3  = ls_ptr_idx_e3_q;
  assign ls_ptr_data_e3 = ls_ptr_data_e3_q;

  // E3 ALIGNMENT
  wire [XLEN-1:0] scalar_e3;
  wire [VLEN-1:0] vector_e3;
  wire derr_ce_e3;
  wire derr_ue_e3;
  wire [ADDR_W-1:0] derr_addr_e3;
  wire [CHK_W-1:0] derr_syn_e3;

  ldsp_lsu_align u_align (
      .raw_i     (ls_raw_e3),
      .used_i    (ls_read_e3),
      .ce_i      (ls_ce_e3),
      .ue_i      (ls_ue_e3),
      .syn_i     (ls_syn_e3),
      .addr_i    (ls_addr_e3),
      .op_i      (ls_op_e3),
      .scalar_o  (scalar_e3),
      .vector_o  (vector_e3),
      .ce_o      (derr_ce_e3),
      .ue_o      (derr_ue_e3),
      .err_addr_o(derr_addr_e3),
      .err_syn_o (derr_syn_e3)
  );

  // C REGISTER
  reg ls_v_c;
  reg [3:0] ls_op_c;
  reg [4:0] ls_rt_c;
  reg ls_exc_c;
  reg ls_ptr_we_c_q;
  reg [4:0] ls_ptr_idx_c_q;
  reg [XLEN-1:0] ls_ptr_data_c_q;
  reg [ADDR_W-1:0] ls_addr_c;
  reg [BANKS-1:0] ls_read_c_q;
  reg [VLEN-1:0] ls_st_data_c_q;
  reg [XLEN-1:0] ls_scalar_c;
  reg [VLEN-1:0] ls_vector_c;
  reg ls_derr_ce_c_q;
  reg ls_derr_ue_c_q;
  reg [ADDR_W-1:0] ls_derr_addr_c_q;
  reg [CHK_W-1:0] ls_derr_syn_c_q;
  reg ls_c_par_q;
  reg ls_par_bad_c;
  wire take_c = ls_v_e3 && !cm_squash;
  wire control_par_e3 = ^{ls_op_e3, ls_rt_e3, ls_ptr_we_e3_q, ls_ptr_idx_e3_q};
  wire par_bad_e3 = ^{ls_v_e3, control_par_e3} != (ls_e3_par_q ^ par_flip_e3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_v_c <= 1'b0;
      ls_exc_c <= 1'b0;
      ls_ptr_we_c_q <= 1'b0;
      ls_derr_ce_c_q <= 1'b0;
      ls_derr_ue_c_q <= 1'b0;
      ls_read_c_q <= {BANKS{1'b0}};
      ls_par_bad_c <= 1'b0;
      ls_op_c <= 4'd0;
      ls_rt_c <= 5'd0;
      ls_ptr_idx_c_q <= 5'd0;
      ls_c_par_q <= 1'b0;
    end else begin
      ls_op_c <= ls_op_e3;
      ls_rt_c <= ls_rt_e3;
      ls_ptr_idx_c_q <= ls_ptr_idx_e3_q;
      ls_c_par_q <= ^{take_c, ls_op_e3, ls_rt_e3, take_c && ls_ptr_we_e3_q, ls_ptr_idx_e3_q};
      ls_v_c <= take_c;
      ls_exc_c <= take_c && ls_exc_e3;
      ls_ptr_we_c_q <= take_c && ls_ptr_we_e3_q;
      ls_derr_ce_c_q <= take_c && derr_ce_e3;
      ls_derr_ue_c_q <= take_c && derr_ue_e3;
      ls_read_c_q <= take_c ? ls_read_e3 : {BANKS{1'b0}};
      ls_par_bad_c <= !cm_squash && (ls_par_bad_e3 || par_bad_e3);
    end
  end

  always @(posedge clk) begin
    if (take_c) begin
      ls_ptr_data_c_q <= ls_ptr_data_e3_q;
      ls_addr_c <= ls_addr_e3;
      ls_st_data_c_q <= ls_st_data_e3;
      ls_scalar_c <= scalar_e3;
      ls_vector_c <= vector_e3;
      ls_derr_addr_c_q <= derr_addr_e3;
      ls_derr_syn_c_q <= derr_syn_e3;
    end
  end

  // C OUTPUTS
  wire [1:0] size_c = access_size(ls_op_c);
  wire done_c = ls_v_c && !ls_exc_c;

  assign ls_ptr_we_c = ls_ptr_we_c_q;
  assign ls_ptr_idx_c = ls_ptr_idx_c_q;
  assign ls_ptr_data_c = ls_ptr_data_c_q;

  assign ls_ld_we_c = done_c && is_load(ls_op_c) && size_c != SIZE_VEC;
  assign ls_ld_idx_c = ls_rt_c;
  assign ls_ld_data_c = ls_scalar_c;
  assign ls_vld_we_c = done_c && ls_op_c == LDSP_LS_VLD;
  assign ls_vld_idx_c = ls_rt_c[3:0];
  assign ls_vld_data_c = ls_vector_c;

  assign ls_addr_exc_c = ls_exc_c;
  assign ls_derr_ce_c = ls_derr_ce_c_q;
  assign ls_derr_ue_c = ls_derr_ue_c_q;
  assign ls_derr_addr_c = ls_derr_addr_c_q;
  assign ls_derr_syn_c = ls_derr_syn_c_q;
  assign ls_read_c = ls_read_c_q;

  assign ls_st_v_c = done_c && is_store(ls_op_c);
  assign ls_st_addr_c = ls_addr_c;
  assign ls_st_data_c = ls_st_data_c_q;
  assign ls_st_be_c = size_c == SIZE_VEC ? {(VLEN / 8) {1'b1}} :
                      {{(VLEN / 8 - 4) {1'b0}}, size_c == SIZE_WORD ? 4'hf :
                                                size_c == SIZE_HALF ? 4'h3 : 4'h1};

  // PARITY CHECK
  wire control_par_c = ^{ls_v_c, ls_op_c, ls_rt_c, ls_ptr_we_c_q, ls_ptr_idx_c_q};
  wire par_bad_now_c = control_par_c != (ls_c_par_q ^ par_flip_c);

  assign ls_par_err_c = ls_par_bad_c || par_bad_now_c;

  // SLOT OCCUPANCY
  assign ls_slot_v_e1 = ls_v_e1;
  assign ls_slot_v_e2 = ls_v_e2;
  assign ls_slot_v_e3 = ls_v_e3;
  assign ls_slot_v_c  = ls_v_c;

endmodule
