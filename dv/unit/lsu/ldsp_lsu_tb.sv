// Self-checking testbench for the load-store unit with the data TCM.
`timescale 1ns / 1ps
`default_nettype none

module ldsp_lsu_tb;

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam int CORE_TOP = 32'h8000;  // core accesses stay below, DMA above
  localparam int DMA_WAIT_LIMIT = 16;
  localparam int WORDS = 16384;
  localparam logic [6:0] POISON = 7'h64;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT SIGNALS
  logic          dec_ls_v_r;
  logic [  31:0] dec_ls_syl_r;
  logic          iss_issue_r;
  logic [ 191:0] iss_sop_r;
  logic [ 191:0] iss_sop_e1;
  logic [1279:0] iss_vop_e1;
  logic [  31:0] cm_am0;
  logic [  31:0] cm_ab0;
  logic [  31:0] cm_al0;
  logic [  31:0] cm_am1;
  logic [  31:0] cm_ab1;
  logic [  31:0] cm_al1;
  logic          cm_squash;
  logic          cm_commit_c;
  logic          ls_hold_e1;
  logic          ls_ptr_we_e1;
  logic [   4:0] ls_ptr_idx_e1;
  logic [  31:0] ls_ptr_data_e1;
  logic          ls_ptr_we_e2;
  logic [   4:0] ls_ptr_idx_e2;
  logic [  31:0] ls_ptr_data_e2;
  logic          ls_ptr_we_e3;
  logic [   4:0] ls_ptr_idx_e3;
  logic [  31:0] ls_ptr_data_e3;
  logic          ls_ptr_we_c;
  logic [   4:0] ls_ptr_idx_c;
  logic [  31:0] ls_ptr_data_c;
  logic          ls_ld_we_c;
  logic [   4:0] ls_ld_idx_c;
  logic [  31:0] ls_ld_data_c;
  logic          ls_vld_we_c;
  logic [   3:0] ls_vld_idx_c;
  logic [ 255:0] ls_vld_data_c;
  logic          ls_addr_exc_c;
  logic          ls_derr_ce_c;
  logic          ls_derr_ue_c;
  logic [  15:0] ls_derr_addr_c;
  logic [   6:0] ls_derr_syn_c;
  logic          ls_par_err_c;
  logic          ls_st_v_c;
  logic [  15:0] ls_st_addr_c;
  logic [ 255:0] ls_st_data_c;
  logic [  31:0] ls_st_be_c;
  logic          ls_hold_e1_issue;
  logic          ls_hold_e1_scalar;
  logic          ls_hold_e1_vmac;
  logic          ls_hold_e1_valu;
  logic          ls_hold_e1_errctl;
  logic          ls_core_req_r;
  logic [  15:0] ls_core_bank_r;
  logic          dt_core_win_r;
  logic          ls_drn_next_req;
  logic [  15:0] ls_drn_next_bank;
  logic [  15:0] ls_drn_next_part;
  logic          ls_core_req_e1;
  logic          ls_sb_wait_e1;
  logic [  15:0] ls_core_bank_e1;
  logic [ 159:0] ls_core_row_e1;
  logic          dt_core_gnt_e1;
  logic [ 623:0] dt_rdata_e2;
  logic          ls_drn_req;
  logic          ls_drn_urgent;
  logic [  15:0] ls_drn_bank;
  logic [ 159:0] ls_drn_row;
  logic [ 623:0] ls_drn_code;
  logic [  15:0] ls_drn_part;
  logic [  63:0] ls_drn_bmask;
  logic          dt_drn_gnt;
  logic          ls_sb_err_ev;
  logic          ls_sb_err_ue;
  logic [   6:0] ls_sb_err_syn;
  logic [   2:0] ls_sb_err_idx;
  logic [   3:0] dt_rmw_ev;
  logic [   3:0] dt_rmw_ue;
  logic [  63:0] dt_rmw_addr;
  logic [  27:0] dt_rmw_syn;
  logic          axi_dt_req;
  logic          axi_dt_we;
  logic [  12:0] axi_dt_addr;
  logic [  63:0] axi_dt_wdata;
  logic [   7:0] axi_dt_wstrb;
  logic          dt_dma_gnt;
  logic          dt_dma_rsp;
  logic [  63:0] dt_dma_rdata;
  logic          dt_dma_ce;
  logic          dt_dma_ue;
  logic [  13:0] dt_dma_syn;
  logic          ij_sb_fire = 1'b0;
  logic [  15:0] ij_index = '0;
  logic [  38:0] ij_mask = '0;
  logic          rp_dt_req = 1'b0;
  logic [   3:0] rp_dt_bank = '0;
  logic [   9:0] rp_dt_row = '0;
  logic          dt_rp_gnt;
  logic          ij_dt_req = 1'b0;
  logic [   3:0] ij_dt_bank = '0;
  logic [   9:0] ij_dt_row = '0;
  logic [  38:0] ij_dt_mask = '0;
  logic          dt_ij_gnt;
  logic          scr_dt_req = 1'b0;
  logic [   3:0] scr_dt_bank = '0;
  logic [   9:0] scr_dt_row = '0;
  logic          dt_scr_gnt;
  logic          dt_scr_rsp;
  logic          dt_scr_ce;
  logic          dt_scr_ue;
  logic [   6:0] dt_scr_syn;

  ldsp_lsu u_lsu (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_ls_v_r       (dec_ls_v_r),
      .dec_ls_syl_r     (dec_ls_syl_r),
      .iss_issue_r      (iss_issue_r),
      .iss_sop_r        (iss_sop_r),
      .iss_sop_e1       (iss_sop_e1),
      .iss_vop_e1       (iss_vop_e1),
      .cm_am0           (cm_am0),
      .cm_ab0           (cm_ab0),
      .cm_al0           (cm_al0),
      .cm_am1           (cm_am1),
      .cm_ab1           (cm_ab1),
      .cm_al1           (cm_al1),
      .cm_squash        (cm_squash),
      .cm_commit_c      (cm_commit_c),
      .ls_hold_e1       (ls_hold_e1),
      .ls_hold_e1_issue (ls_hold_e1_issue),
      .ls_hold_e1_scalar(ls_hold_e1_scalar),
      .ls_hold_e1_vmac  (ls_hold_e1_vmac),
      .ls_hold_e1_valu  (ls_hold_e1_valu),
      .ls_hold_e1_errctl(ls_hold_e1_errctl),
      .ls_ptr_we_e1     (ls_ptr_we_e1),
      .ls_ptr_idx_e1    (ls_ptr_idx_e1),
      .ls_ptr_data_e1   (ls_ptr_data_e1),
      .ls_ptr_we_e2     (ls_ptr_we_e2),
      .ls_ptr_idx_e2    (ls_ptr_idx_e2),
      .ls_ptr_data_e2   (ls_ptr_data_e2),
      .ls_ptr_we_e3     (ls_ptr_we_e3),
      .ls_ptr_idx_e3    (ls_ptr_idx_e3),
      .ls_ptr_data_e3   (ls_ptr_data_e3),
      .ls_ptr_we_c      (ls_ptr_we_c),
      .ls_ptr_idx_c     (ls_ptr_idx_c),
      .ls_ptr_data_c    (ls_ptr_data_c),
      .ls_ld_we_c       (ls_ld_we_c),
      .ls_ld_idx_c      (ls_ld_idx_c),
      .ls_ld_data_c     (ls_ld_data_c),
      .ls_vld_we_c      (ls_vld_we_c),
      .ls_vld_idx_c     (ls_vld_idx_c),
      .ls_vld_data_c    (ls_vld_data_c),
      .ls_addr_exc_c    (ls_addr_exc_c),
      .ls_derr_ce_c     (ls_derr_ce_c),
      .ls_derr_ue_c     (ls_derr_ue_c),
      .ls_derr_addr_c   (ls_derr_addr_c),
      .ls_derr_syn_c    (ls_derr_syn_c),
      .ls_par_err_c     (ls_par_err_c),
      // Only commit uses the banks read in C.
      /* verilator lint_off PINCONNECTEMPTY */
      .ls_read_c        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .ls_st_v_c        (ls_st_v_c),
      .ls_st_addr_c     (ls_st_addr_c),
      .ls_st_data_c     (ls_st_data_c),
      .ls_st_be_c       (ls_st_be_c),
      .ls_core_req_r    (ls_core_req_r),
      .ls_core_bank_r   (ls_core_bank_r),
      .dt_core_win_r    (dt_core_win_r),
      .ls_core_req_e1   (ls_core_req_e1),
      .ls_sb_wait_e1    (ls_sb_wait_e1),
      .ls_core_bank_e1  (ls_core_bank_e1),
      .ls_core_row_e1   (ls_core_row_e1),
      .dt_core_gnt_e1   (dt_core_gnt_e1),
      .dt_rdata_e2      (dt_rdata_e2),
      .ls_drn_next_req  (ls_drn_next_req),
      .ls_drn_next_bank (ls_drn_next_bank),
      .ls_drn_next_part (ls_drn_next_part),
      .ls_drn_req       (ls_drn_req),
      .ls_drn_urgent    (ls_drn_urgent),
      .ls_drn_bank      (ls_drn_bank),
      .ls_drn_row       (ls_drn_row),
      .ls_drn_code      (ls_drn_code),
      .ls_drn_part      (ls_drn_part),
      .ls_drn_bmask     (ls_drn_bmask),
      .dt_drn_gnt       (dt_drn_gnt),
      .ij_sb_fire       (ij_sb_fire),
      .ij_index         (ij_index),
      .ij_mask          (ij_mask),
      .ls_sb_err_ev     (ls_sb_err_ev),
      .ls_sb_err_ue     (ls_sb_err_ue),
      .ls_sb_err_syn    (ls_sb_err_syn),
      .ls_sb_err_idx    (ls_sb_err_idx),
      .ij_par_fire      (1'b0)
  );

  ldsp_dtcm u_dtcm (
      .clk             (clk),
      .rst_n           (rst_n),
      .ls_core_req_r   (ls_core_req_r),
      .ls_core_bank_r  (ls_core_bank_r),
      .dt_core_win_r   (dt_core_win_r),
      .ls_core_req_e1  (ls_core_req_e1),
      .ls_sb_wait_e1   (ls_sb_wait_e1),
      .ls_core_bank_e1 (ls_core_bank_e1),
      .ls_core_row_e1  (ls_core_row_e1),
      .dt_core_gnt_e1  (dt_core_gnt_e1),
      .dt_rdata_e2     (dt_rdata_e2),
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
      .dt_rmw_ev       (dt_rmw_ev),
      .dt_rmw_ue       (dt_rmw_ue),
      .dt_rmw_addr     (dt_rmw_addr),
      .dt_rmw_syn      (dt_rmw_syn),
      .axi_dt_req      (axi_dt_req),
      .axi_dt_we       (axi_dt_we),
      .axi_dt_addr     (axi_dt_addr),
      .axi_dt_wdata    (axi_dt_wdata),
      .axi_dt_wstrb    (axi_dt_wstrb),
      .dt_dma_gnt      (dt_dma_gnt),
      .dt_dma_rsp      (dt_dma_rsp),
      .dt_dma_rdata    (dt_dma_rdata),
      .dt_dma_ce       (dt_dma_ce),
      .dt_dma_ue       (dt_dma_ue),
      .dt_dma_syn      (dt_dma_syn),
      .rp_dt_req       (rp_dt_req),
      .rp_dt_bank      (rp_dt_bank),
      .rp_dt_row       (rp_dt_row),
      .dt_rp_gnt       (dt_rp_gnt),
      .ij_dt_req       (ij_dt_req),
      .ij_dt_bank      (ij_dt_bank),
      .ij_dt_row       (ij_dt_row),
      .ij_dt_mask      (ij_dt_mask),
      .dt_ij_gnt       (dt_ij_gnt),
      .scr_dt_req      (scr_dt_req),
      .scr_dt_bank     (scr_dt_bank),
      .scr_dt_row      (scr_dt_row),
      .dt_scr_gnt      (dt_scr_gnt),
      .dt_scr_rsp      (dt_scr_rsp),
      .dt_scr_ce       (dt_scr_ce),
      .dt_scr_ue       (dt_scr_ue),
      .dt_scr_syn      (dt_scr_syn),
      .cm_replay       (1'b0),
      .cm_rep_bank     (16'd0)
  );

  // ERROR COUNT
  int errors = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endtask

  // REFERENCE SECDED
  localparam logic [6:0] COLUMN[32] = '{
      7'h07,
      7'h0b,
      7'h0d,
      7'h0e,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1a,
      7'h1c,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2a,
      7'h2c,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4a,
      7'h4c,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62
  };

  function automatic logic [6:0] ref_check(input logic [31:0] data);
    logic [6:0] check = '0;
    for (int j = 0; j < 32; j++) if (data[j]) check ^= COLUMN[j];
    return check;
  endfunction

  function automatic logic [38:0] ref_encode(input logic [31:0] data);
    return {ref_check(data), data};
  endfunction

  // 0 clean, 1 correctable, 2 uncorrectable
  function automatic int ref_class(input logic [38:0] code);
    logic [6:0] syn = ref_check(code[31:0]) ^ code[38:32];
    if (syn == 0) return 0;
    for (int j = 0; j < 32; j++) if (syn == COLUMN[j]) return 1;
    for (int j = 0; j < 7; j++) if (syn == 7'(1 << j)) return 1;
    return 2;
  endfunction

  function automatic logic [6:0] ref_syndrome(input logic [38:0] code);
    return ref_check(code[31:0]) ^ code[38:32];
  endfunction

  // BACKDOOR
  // A hierarchical name needs a constant bank index, so each bank is spelled out.
  `define LDSP_DATA(n) u_dtcm.g_bank[n].u_bank.u_data.g_1024x32.u_macro.mem
  `define LDSP_CHECK(n) u_dtcm.g_bank[n].u_bank.u_check.g_1024x8.u_macro.mem
  `define LDSP_PUT(n) \
    if (bank == n) begin \
      `LDSP_DATA(n)[row] = code[31:0]; \
      `LDSP_CHECK(n)[row] = {1'b0, code[38:32]}; \
    end
  `define LDSP_GET(n) if (bank == n) code = {`LDSP_CHECK(n)[row][6:0], `LDSP_DATA(n)[row]}

  task automatic bd_write(input int word, input logic [38:0] code);
    int row = word >> 4;
    int bank = word & 15;
    `LDSP_PUT(0);
    `LDSP_PUT(1);
    `LDSP_PUT(2);
    `LDSP_PUT(3);
    `LDSP_PUT(4);
    `LDSP_PUT(5);
    `LDSP_PUT(6);
    `LDSP_PUT(7);
    `LDSP_PUT(8);
    `LDSP_PUT(9);
    `LDSP_PUT(10);
    `LDSP_PUT(11);
    `LDSP_PUT(12);
    `LDSP_PUT(13);
    `LDSP_PUT(14);
    `LDSP_PUT(15);
  endtask

  function automatic logic [38:0] bd_read(input int word);
    int row = word >> 4;
    int bank = word & 15;
    logic [38:0] code = '0;
    `LDSP_GET(0);
    `LDSP_GET(1);
    `LDSP_GET(2);
    `LDSP_GET(3);
    `LDSP_GET(4);
    `LDSP_GET(5);
    `LDSP_GET(6);
    `LDSP_GET(7);
    `LDSP_GET(8);
    `LDSP_GET(9);
    `LDSP_GET(10);
    `LDSP_GET(11);
    `LDSP_GET(12);
    `LDSP_GET(13);
    `LDSP_GET(14);
    `LDSP_GET(15);
    return code;
  endfunction

  `undef LDSP_PUT
  `undef LDSP_GET
  `undef LDSP_DATA
  `undef LDSP_CHECK

  // MEMORY MODEL
  // Word state: 0 clean, 1 one flipped bit, 2 uncorrectable.
  logic [7:0] model[65536];
  int word_state[WORDS];

  function automatic logic [31:0] model_word(input int word);
    return {model[word*4+3], model[word*4+2], model[word*4+1], model[word*4]};
  endfunction

  task automatic init_memory();
    for (int word = 0; word < WORDS; word++) begin
      logic [31:0] data = $urandom;
      for (int b = 0; b < 4; b++) model[word*4+b] = data[b*8+:8];
      bd_write(word, ref_encode(data));
      word_state[word] = 0;
    end
  endtask

  task automatic inject_flip(input int word, input int bit_index);
    logic [38:0] code = bd_read(word);
    code[bit_index] = ~code[bit_index];
    bd_write(word, code);
    word_state[word] = word_state[word] == 0 ? 1 : 2;
  endtask

  task automatic inject_poison(input int word);
    bd_write(word, {ref_check(model_word(word)) ^ POISON, model_word(word)});
    word_state[word] = 2;
  endtask

  // OPERATIONS
  typedef struct {
    logic [3:0]   op;
    logic [1:0]   mode;
    logic [4:0]   rt;
    logic [4:0]   rb;
    logic [12:0]  low;           // imm13, or ri index, or agu and increment
    logic [31:0]  base;
    logic [31:0]  index;
    logic [255:0] data;
    bit           trap;          // commit refuses the bundle
    bit           squash_after;  // commit, then squash younger bundles
    bit           force_commit;  // commit in spite of a data error
    logic [31:0]  expect_ptr;
    bit           check_ptr;
    int           par_stage;     // stage whose parity bit is flipped, 1 E1 to 4 C
    int           id;
  } op_t;

  op_t pending[$];
  int next_id = 0;
  int bubble_percent = 20;
  int trap_percent = 0;
  int squash_percent = 0;

  function automatic bit op_is_load(input logic [3:0] op);
    return op inside {LDSP_LS_LB, LDSP_LS_LBU, LDSP_LS_LH, LDSP_LS_LHU, LDSP_LS_LW, LDSP_LS_VLD};
  endfunction

  function automatic bit op_is_store(input logic [3:0] op);
    return op inside {LDSP_LS_SB, LDSP_LS_SH, LDSP_LS_SW, LDSP_LS_VST};
  endfunction

  function automatic int op_bytes(input logic [3:0] op);
    case (op)
      LDSP_LS_LH, LDSP_LS_LHU, LDSP_LS_SH: return 2;
      LDSP_LS_LW, LDSP_LS_SW: return 4;
      LDSP_LS_VLD, LDSP_LS_VST: return 32;
      default: return 1;
    endcase
  endfunction

  function automatic logic [31:0] op_addr(input op_t o);
    case (o.mode)
      LDSP_LS_MODE_OFF: return o.base + {{19{o.low[12]}}, o.low};
      LDSP_LS_MODE_IDX: return o.base + o.index;
      default: return o.base;
    endcase
  endfunction

  function automatic bit op_exc(input op_t o);
    logic [31:0] addr = op_addr(o);
    int size = op_bytes(o.op);
    if (addr[31:16] != 0) return 1;
    if (addr + size > 32'h10000) return 1;
    if (size == 32) return addr[0];
    return (addr % size) != 0;
  endfunction

  function automatic logic [31:0] op_syllable(input op_t o);
    return {1'b1, LDSP_SLOT_LS, o.mode, o.op, o.rt, o.rb, o.low};
  endfunction

  task automatic push(input op_t o);
    o.id = next_id++;
    pending.push_back(o);
  endtask

  function automatic op_t make_op(input logic [3:0] op, input logic [31:0] addr,
                                  input logic [255:0] data);
    op_t o;
    o = '{default: '0};
    o.op = op;
    o.mode = LDSP_LS_MODE_OFF;
    o.rt = op == LDSP_LS_VLD || op == LDSP_LS_VST ? 5'($urandom_range(0, 15)) :
        5'($urandom_range(1, 31));
    o.rb = 5'($urandom_range(0, 31));
    o.low = 13'($signed($urandom_range(0, 200)) - 100);
    o.base = addr - {{19{o.low[12]}}, o.low};
    o.data = data;
    return o;
  endfunction

  function automatic logic [255:0] random_data();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // AGU REFERENCE
  function automatic logic [31:0] ref_ptr(input logic [31:0] p, input logic [12:0] low);
    logic [31:0] am = low[12] ? cm_am1 : cm_am0;
    logic [31:0] ab = low[12] ? cm_ab1 : cm_ab0;
    logic [31:0] al = low[12] ? cm_al1 : cm_al0;
    logic [31:0] inc = {{20{low[11]}}, low[11:0]};
    logic [31:0] q = p + inc;
    case (am[1:0])
      LDSP_AGU_CIRC: begin
        if ({1'b0, q} >= {1'b0, ab} + {1'b0, al}) q = q - al;
        else if (q < ab) q = q + al;
        return q;
      end
      LDSP_AGU_BITREV: begin
        int n = am[7:4];
        logic [31:0] rp = 0, ri = 0, rs = 0, sum;
        for (int k = 0; k < n; k++) begin
          rp[k] = p[n-1-k];
          ri[k] = inc[n-1-k];
        end
        sum = (rp + ri) & ((32'd1 << n) - 1);
        for (int k = 0; k < n; k++) rs[k] = sum[n-1-k];
        return (p & ~((32'd1 << n) - 1)) | rs;
      end
      default: return q;
    endcase
  endfunction

  // PIPELINE MIRROR
  // The testbench plays issue and commit. It follows the advance rules and
  // decides at C whether the bundle commits.
  bit r_v, e1_v, e2_v, e3_v, c_v;
  op_t r_op, e1_op, e2_op, e3_op, c_op;
  bit c_commit, c_squash;
  int committed_count = 0;
  int trapped_count = 0;
  int load_count = 0;
  int hold_cycles = 0;

  assign dec_ls_v_r   = r_v;
  assign dec_ls_syl_r = op_syllable(r_op);
  assign iss_issue_r  = r_v;

  // The base and index are read in R, the store data in E1.
  always_comb begin
    iss_sop_r = '0;
    iss_sop_e1 = '0;
    iss_vop_e1 = '0;
    iss_sop_r[2*32+:32] = r_op.base;
    iss_sop_r[3*32+:32] = r_op.index;
    iss_sop_e1[4*32+:32] = e1_op.data[31:0];
    iss_vop_e1[4*256+:256] = e1_op.data;
  end

  // Expected data error of an access: the first uncorrectable word in access
  // order, else the first correctable one.
  function automatic void expect_derr(input op_t o, output bit ce, output bit ue,
                                      output logic [15:0] addr, output logic [6:0] syn);
    logic [31:0] a = op_addr(o);
    int size = op_bytes(o.op);
    int first = a >> 2;
    int last = (a + size - 1) >> 2;
    int first_ce = -1;
    int first_ue = -1;
    int w_logged;
    ce   = 0;
    ue   = 0;
    addr = 0;
    syn  = 0;
    for (int w = first; w <= last; w++) begin
      bit used = 1;
      if (op_is_store(o.op)) begin
        int lo = w * 4 < a ? a - w * 4 : 0;
        int hi = w * 4 + 3 > a + size - 1 ? a + size - 1 - w * 4 : 3;
        used = !(lo == 0 && hi == 3);
      end
      if (used && word_state[w] == 1 && first_ce < 0) first_ce = w;
      if (used && word_state[w] > 1 && first_ue < 0) first_ue = w;
    end
    ce = first_ce >= 0;
    ue = first_ue >= 0;
    w_logged = ue ? first_ue : first_ce;
    if (ce || ue) begin
      addr = 16'(w_logged * 4);
      syn  = ref_syndrome(bd_read(w_logged));
    end
  endfunction

  // The commit decision is made when the bundle enters C, after older stores
  // have updated the model.
  task automatic decide(input op_t o, output bit commit, output bit squash);
    bit ce, ue;
    logic [15:0] addr;
    logic [ 6:0] syn;
    expect_derr(o, ce, ue, addr, syn);
    if (o.par_stage != 0) commit = 0;
    else if (op_exc(o)) commit = 0;
    else if (o.force_commit) commit = 1;
    else commit = !(ce || ue) && !o.trap;
    squash = !commit || o.squash_after;
  endtask

  assign cm_commit_c = c_commit;
  assign cm_squash   = c_squash;

  // C CHECKS
  task automatic check_c();
    bit ce, ue, exc;
    logic [15:0] addr;
    logic [6:0] syn;
    logic [31:0] a = op_addr(c_op);
    int size = op_bytes(c_op.op);
    exc = op_exc(c_op);
    if (ls_addr_exc_c !== exc)
      fail($sformatf("op %0d addr %h: exception %0d, expected %0d", c_op.id, a, ls_addr_exc_c, exc
           ));
    if (ls_par_err_c !== (c_op.par_stage != 0))
      fail($sformatf(
           "op %0d: parity error %0d, flipped in stage %0d", c_op.id, ls_par_err_c, c_op.par_stage
           ));
    if (c_op.mode == LDSP_LS_MODE_PM) begin
      if (ls_ptr_we_c !== !exc || (!exc && (ls_ptr_idx_c !== c_op.rb)))
        fail($sformatf("op %0d: pointer write %0d idx %0d", c_op.id, ls_ptr_we_c, ls_ptr_idx_c));
      if (!exc && ls_ptr_data_c !== ref_ptr(c_op.base, c_op.low))
        fail($sformatf(
             "op %0d: pointer %h, expected %h", c_op.id, ls_ptr_data_c, ref_ptr(c_op.base, c_op.low)
             ));
      if (c_op.check_ptr && ls_ptr_data_c !== c_op.expect_ptr)
        fail($sformatf(
             "op %0d: pointer %h, sequence expects %h", c_op.id, ls_ptr_data_c, c_op.expect_ptr));
    end else if (ls_ptr_we_c) begin
      fail($sformatf("op %0d: pointer write without post-modify", c_op.id));
    end
    if (exc) begin
      if (ls_ld_we_c || ls_vld_we_c || ls_st_v_c || ls_derr_ce_c || ls_derr_ue_c)
        fail($sformatf("op %0d: trapping access has results", c_op.id));
      return;
    end
    expect_derr(c_op, ce, ue, addr, syn);
    if (ls_derr_ce_c !== ce || ls_derr_ue_c !== ue)
      fail($sformatf(
           "op %0d addr %h: derr ce %0d ue %0d, expected %0d %0d",
           c_op.id,
           a,
           ls_derr_ce_c,
           ls_derr_ue_c,
           ce,
           ue
           ));
    else if ((ce || ue) && (ls_derr_addr_c !== addr || ls_derr_syn_c !== syn))
      fail($sformatf(
           "op %0d: derr addr %h syn %h, expected %h %h",
           c_op.id,
           ls_derr_addr_c,
           ls_derr_syn_c,
           addr,
           syn
           ));
    if (op_is_load(c_op.op)) begin
      load_count++;
      if (c_op.op == LDSP_LS_VLD) begin
        if (!ls_vld_we_c || ls_ld_we_c || ls_vld_idx_c !== c_op.rt[3:0])
          fail($sformatf("op %0d: vector load write enables", c_op.id));
        for (int b = 0; b < 32; b++) begin
          if (word_state[(a+b)>>2] != 2 && ls_vld_data_c[b*8+:8] !== model[a+b]) begin
            fail($sformatf(
                 "op %0d VLD %h: byte %0d is %h, expected %h",
                 c_op.id,
                 a,
                 b,
                 ls_vld_data_c[b*8+:8],
                 model[a+b]
                 ));
            break;
          end
        end
      end else begin
        logic [31:0] expect_value = 0;
        for (int b = 0; b < size; b++) expect_value[b*8+:8] = model[a+b];
        if (c_op.op == LDSP_LS_LB) expect_value = {{24{expect_value[7]}}, expect_value[7:0]};
        if (c_op.op == LDSP_LS_LH) expect_value = {{16{expect_value[15]}}, expect_value[15:0]};
        if (!ls_ld_we_c || ls_vld_we_c || ls_ld_idx_c !== c_op.rt)
          fail($sformatf("op %0d: scalar load write enables", c_op.id));
        if (word_state[a>>2] != 2 && ls_ld_data_c !== expect_value)
          fail($sformatf(
               "op %0d load %h size %0d: %h, expected %h",
               c_op.id,
               a,
               size,
               ls_ld_data_c,
               expect_value
               ));
      end
    end else begin
      logic [ 31:0] be = size == 32 ? 32'hffff_ffff : (32'd1 << size) - 1;
      logic [255:0] data_mask = '0;
      for (int b = 0; b < size; b++) data_mask[b*8+:8] = 8'hff;
      if (!ls_st_v_c || ls_ld_we_c || ls_vld_we_c)
        fail($sformatf("op %0d: store without trace", c_op.id));
      if (ls_st_addr_c !== a[15:0] || ls_st_be_c !== be ||
          (ls_st_data_c & data_mask) !== (c_op.data & data_mask))
        fail($sformatf("op %0d: store trace %h %h", c_op.id, ls_st_addr_c, ls_st_be_c));
    end
  endtask

  // Apply a committed store to the model.
  int expect_poison[$];
  int expect_fix[$];

  task automatic apply_store(input op_t o);
    logic [31:0] a = op_addr(o);
    int size = op_bytes(o.op);
    int first = a >> 2;
    int last = (a + size - 1) >> 2;
    for (int b = 0; b < size; b++) model[a+b] = o.data[b*8+:8];
    for (int w = first; w <= last; w++) begin
      bit full = w * 4 >= a && w * 4 + 3 <= a + size - 1;
      if (full) word_state[w] = 0;
      else if (word_state[w] == 1) begin
        expect_fix.push_back(w * 4);
        word_state[w] = 0;
      end else if (word_state[w] == 2) expect_poison.push_back(w * 4);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_v <= 0;
      e1_v <= 0;
      e2_v <= 0;
      e3_v <= 0;
      c_v <= 0;
      c_commit <= 0;
      c_squash <= 0;
    end else begin
      if (c_v) begin
        check_c();
        if (c_commit) begin
          committed_count++;
          if (op_is_store(c_op.op)) apply_store(c_op);
        end else begin
          trapped_count++;
        end
      end
      if (ls_hold_e1) hold_cycles++;
      if (e1_v && e1_op.mode == LDSP_LS_MODE_PM && !op_exc(
              e1_op
          ) && (!ls_ptr_we_e1 || ls_ptr_idx_e1 !== e1_op.rb || ls_ptr_data_e1 !== ref_ptr(
              e1_op.base, e1_op.low
          )))
        fail($sformatf(
             "op %0d: E1 pointer %0d %0d %h", e1_op.id, ls_ptr_we_e1, ls_ptr_idx_e1, ls_ptr_data_e1
             ));
      else if (e1_v && (e1_op.mode != LDSP_LS_MODE_PM || op_exc(e1_op)) && ls_ptr_we_e1)
        fail($sformatf("op %0d: E1 pointer write without post-modify", e1_op.id));

      c_v  <= e3_v && !cm_squash;
      c_op <= e3_op;
      if (e3_v && !cm_squash) begin
        bit commit, squash;
        decide(e3_op, commit, squash);
        c_commit <= commit;
        c_squash <= squash;
      end else begin
        c_commit <= 0;
        c_squash <= 0;
      end
      e3_v  <= e2_v && !cm_squash;
      e3_op <= e2_op;
      if (!ls_hold_e1) begin
        e2_v  <= e1_v && !cm_squash;
        e2_op <= e1_op;
        e1_v  <= r_v && !cm_squash;
        e1_op <= r_op;
        r_v   <= 0;
        if (!cm_squash && pending.size() != 0 && $urandom_range(0, 99) >= bubble_percent) begin
          op_t o;
          o = pending.pop_front();
          o.trap = $urandom_range(0, 99) < trap_percent;
          o.squash_after = !o.trap && $urandom_range(0, 99) < squash_percent;
          r_op <= o;
          r_v  <= 1;
        end
      end else begin
        e2_v <= 0;
        if (cm_squash) begin
          e1_v <= 0;
          r_v  <= 0;
        end
      end
      if (cm_squash && ls_hold_e1) r_v <= 0;
    end
  end

  // Block until every queued operation has left C and the buffer is empty.
  task automatic drain_all();
    int guard = 0;
    while ((pending.size() != 0 || r_v || e1_v || e2_v || e3_v || c_v) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    guard = 0;
    while ((ls_drn_req || u_lsu.u_stbuf.valid != 0) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    if (guard >= 1000) fail("store buffer never drained");
  endtask

  // DMA AGENT
  // DMA works above CORE_TOP so the model needs no ordering against the core.
  bit dma_enable = 0;
  int dma_wait = 0;
  int dma_max_wait = 0;
  int dma_beats = 0;
  int dma_ue_expect[$];
  logic [63:0] dma_read_expect[$];
  bit dma_read_expect_ue[$];
  bit dma_pending_read[$];

  typedef struct {
    bit          we;
    logic [12:0] addr;
    logic [63:0] wdata;
    logic [7:0]  wstrb;
  } beat_t;
  beat_t dma_directed[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_dt_req <= 0;
      axi_dt_we <= 0;
      axi_dt_addr <= 0;
      axi_dt_wdata <= 0;
      axi_dt_wstrb <= 0;
      dma_wait <= 0;
    end else begin
      if (axi_dt_req && dt_dma_gnt) begin
        int word;
        word = axi_dt_addr * 2;
        dma_beats++;
        if (dma_wait > dma_max_wait) dma_max_wait = dma_wait;
        if (dma_wait > DMA_WAIT_LIMIT) fail($sformatf("DMA beat waited %0d cycles", dma_wait));
        if (axi_dt_we) begin
          bit ue;
          ue = 0;
          for (int w = 0; w < 2; w++) begin
            logic [3:0] strobe;
            strobe = axi_dt_wstrb[w*4+:4];
            if (strobe == 4'hf) word_state[word+w] = 0;
            else if (strobe != 0) begin
              if (word_state[word+w] == 2) ue = 1;
              else word_state[word+w] = 0;
            end
            for (int b = 0; b < 4; b++)
            if (strobe[b]) model[(word+w)*4+b] = axi_dt_wdata[w*32+b*8+:8];
          end
          dma_pending_read.push_back(0);
          dma_read_expect.push_back('0);
          dma_read_expect_ue.push_back(ue);
        end else begin
          dma_pending_read.push_back(1);
          dma_read_expect.push_back({model_word(word + 1), model_word(word)});
          dma_read_expect_ue.push_back(word_state[word] == 2 || word_state[word+1] == 2);
        end
        axi_dt_req <= 0;
        dma_wait   <= 0;
      end else if (axi_dt_req) begin
        dma_wait <= dma_wait + 1;
      end
      if ((!axi_dt_req || dt_dma_gnt) && dma_directed.size() != 0) begin
        beat_t beat;
        beat = dma_directed.pop_front();
        axi_dt_req <= 1;
        axi_dt_we <= beat.we;
        axi_dt_addr <= beat.addr;
        axi_dt_wdata <= beat.wdata;
        axi_dt_wstrb <= beat.wstrb;
      end else if ((!axi_dt_req || dt_dma_gnt) && dma_enable && $urandom_range(0, 99) < 40) begin
        axi_dt_req <= 1;
        axi_dt_we <= $urandom_range(0, 1);
        axi_dt_addr <= 13'($urandom_range(CORE_TOP / 8, 8191));
        axi_dt_wdata <= {$urandom, $urandom};
        case ($urandom_range(
            0, 3
        ))
          0: axi_dt_wstrb <= 8'hff;
          1: axi_dt_wstrb <= 8'h0f;
          default: axi_dt_wstrb <= 8'($urandom);
        endcase
      end
      if (dt_dma_rsp) begin
        if (dma_pending_read.size() == 0) begin
          fail("DMA response without a beat");
        end else begin
          bit is_read;
          logic [63:0] expect_data;
          bit expect_ue;
          is_read = dma_pending_read.pop_front();
          expect_data = dma_read_expect.pop_front();
          expect_ue = dma_read_expect_ue.pop_front();
          if (dt_dma_ue !== expect_ue)
            fail($sformatf("DMA ue %0d, expected %0d", dt_dma_ue, expect_ue));
          else if (is_read && !expect_ue && dt_dma_rdata !== expect_data)
            fail($sformatf("DMA read %h, expected %h", dt_dma_rdata, expect_data));
        end
      end
    end
  end

  // COVERAGE
  int cover_full = 0;
  int cover_overlap = 0;
  int cover_urgent = 0;
  int cover_dma_retry = 0;
  int cover_nine_banks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_lsu.next_v && u_lsu.full_block_next) cover_full++;
      if (u_lsu.next_v && u_lsu.overlap_block_next) cover_overlap++;
      if (ls_drn_urgent && dt_drn_gnt) cover_urgent++;
      if (axi_dt_req && u_dtcm.dma_lost_q) cover_dma_retry++;
      if (ls_core_req_e1 && dt_core_gnt_e1 && $countones(ls_core_bank_e1) == 9) cover_nine_banks++;
    end
  end

  // A committed entry turns urgent after eight cycles, so loads cannot starve it.
  int drain_wait = 0;
  int drain_max_wait = 0;

  always @(posedge clk) begin
    if (!rst_n || !ls_drn_req || dt_drn_gnt) drain_wait <= 0;
    else drain_wait <= drain_wait + 1;
    if (drain_wait > drain_max_wait) drain_max_wait = drain_wait;
  end

  task automatic check_coverage();
    $display(
        "cycles held full %0d, held overlap %0d, urgent drains %0d, DMA retries %0d, nine-bank reads %0d",
        cover_full, cover_overlap, cover_urgent, cover_dma_retry, cover_nine_banks);
    $display("longest drain wait %0d cycles", drain_max_wait);
    if (drain_max_wait > 16) fail("a committed store waited too long to drain");
    if (cover_full == 0) fail("buffer never full");
    if (cover_overlap == 0) fail("no overlap hold");
    if (cover_urgent == 0) fail("no urgent drain");
    if (cover_dma_retry == 0) fail("no DMA retry");
    if (cover_nine_banks == 0) fail("no nine-bank read");
  endtask

  // TRACE
  bit trace_on = 0;

  always @(posedge clk) begin
    if (trace_on && rst_n)
      $display(
          "%0t r %0d/%0d e1 %0d/%0d(%0d) e2 %0d e3 %0d c %0d/%0d(%0d) hold %0d req %h gnt %0d st %0d cm %0d sq %0d drn %0d/%0d",
          $time,
          r_v,
          r_op.id,
          e1_v,
          e1_op.id,
          u_lsu.ls_v_e1,
          e2_v,
          e3_v,
          c_v,
          c_op.id,
          u_lsu.ls_v_c,
          ls_hold_e1,
          ls_core_bank_e1,
          dt_core_gnt_e1,
          ls_st_v_c,
          cm_commit_c,
          cm_squash,
          ls_drn_req,
          dt_drn_gnt
      );
  end

  // DRAIN EVENTS
  task automatic take_expected(ref int expected[$], input int address, input string what);
    int found[$];
    found = expected.find_first_index(a) with (a == address);
    if (found.size() == 0) fail($sformatf("unexpected %s at %h", what, address));
    else expected.delete(found[0]);
  endtask

  int poison_events = 0;
  int fix_events = 0;
  int sb_events = 0;
  typedef struct {
    bit         ue;
    logic [2:0] index;
    logic [6:0] syn;
  } sb_event_t;
  sb_event_t sb_expect[$];

  always @(posedge clk) begin
    // The two partial words of one drain may be reported in either slot.
    for (int slot = 0; slot < 2; slot++) begin
      if (rst_n && dt_rmw_ev[slot] && dt_rmw_ue[slot]) begin
        poison_events++;
        take_expected(expect_poison, int'(dt_rmw_addr[slot*16+:16]), "poison");
      end
      if (rst_n && dt_rmw_ev[slot] && !dt_rmw_ue[slot]) begin
        fix_events++;
        take_expected(expect_fix, int'(dt_rmw_addr[slot*16+:16]), "drain correction");
      end
    end
    if (rst_n && dt_rmw_ev[1:0] == 2'b10) fail("second drain slot used alone");
    if (rst_n && ls_sb_err_ev) begin
      sb_events++;
      if (sb_expect.size() == 0) begin
        fail($sformatf("store buffer error at entry %0d without an upset", ls_sb_err_idx));
      end else begin
        sb_event_t e;
        e = sb_expect.pop_front();
        if (ls_sb_err_ue !== e.ue || ls_sb_err_idx !== e.index || ls_sb_err_syn !== e.syn)
          fail($sformatf(
               "store buffer error ue %0d entry %0d syn %h, expected %0d %0d %h",
               ls_sb_err_ue,
               ls_sb_err_idx,
               ls_sb_err_syn,
               e.ue,
               e.index,
               e.syn
               ));
      end
    end
  end

  // PARITY UPSETS
  bit par_flipped[int];

  always @(negedge clk) begin
    if (rst_n) begin
      if (e1_v && e1_op.par_stage == 1 && !par_flipped.exists(e1_op.id)) begin
        u_lsu.ls_e1_par_q ^= 1'b1;
        par_flipped[e1_op.id] = 1;
      end
      if (e2_v && e2_op.par_stage == 2 && !par_flipped.exists(e2_op.id)) begin
        u_lsu.ls_e2_par_q ^= 1'b1;
        par_flipped[e2_op.id] = 1;
      end
      if (e3_v && e3_op.par_stage == 3 && !par_flipped.exists(e3_op.id)) begin
        u_lsu.ls_e3_par_q ^= 1'b1;
        par_flipped[e3_op.id] = 1;
      end
      if (c_v && c_op.par_stage == 4 && !par_flipped.exists(c_op.id)) begin
        u_lsu.ls_c_par_q ^= 1'b1;
        par_flipped[c_op.id] = 1;
      end
    end
  end

  // CONTROL UPSETS
  // One copy of a voted register is flipped now and then. The vote must hide it.
  bit upset_enable = 0;
  int upsets = 0;

  always @(negedge clk) begin
    if (rst_n && upset_enable && $urandom_range(0, 99) < 5) begin
      int pick;
      pick = $urandom_range(0, 8);
      upsets++;
      case (pick)
        0: u_lsu.u_stbuf.u_tmr_valid.copy0_q[$urandom_range(0, 7)] ^= 1'b1;
        1: u_lsu.u_stbuf.u_tmr_valid.copy1_q[$urandom_range(0, 7)] ^= 1'b1;
        2: u_lsu.u_stbuf.u_tmr_valid.copy2_q[$urandom_range(0, 7)] ^= 1'b1;
        3: u_lsu.u_stbuf.u_tmr_committed.copy0_q[$urandom_range(0, 7)] ^= 1'b1;
        4: u_lsu.u_stbuf.u_tmr_committed.copy1_q[$urandom_range(0, 7)] ^= 1'b1;
        5: u_lsu.u_stbuf.u_tmr_committed.copy2_q[$urandom_range(0, 7)] ^= 1'b1;
        6: u_lsu.u_stbuf.u_tmr_ptr.copy0_q[$urandom_range(0, 11)] ^= 1'b1;
        7: u_lsu.u_stbuf.u_tmr_ptr.copy1_q[$urandom_range(0, 11)] ^= 1'b1;
        default: u_lsu.u_stbuf.u_tmr_ptr.copy2_q[$urandom_range(0, 11)] ^= 1'b1;
      endcase
    end
  end

  // BANK WRITES
  logic [15:0] bank_we;
  int bank_writes[16];

  for (genvar b = 0; b < 16; b++) begin : g_bank_we
    assign bank_we[b] = u_dtcm.g_bank[b].u_bank.u_data.en_i && u_dtcm.g_bank[b].u_bank.u_data.we_i;
  end

  int fix_writes = 0;

  always @(posedge clk) begin
    for (int b = 0; b < 16; b++) if (rst_n && bank_we[b]) bank_writes[b]++;
    fix_writes += $countones(u_dtcm.dfix_now | u_dtcm.sfix_now);
  end

  // REQUEST PORTS
  // Each request is raised after a falling edge and dropped after the rising
  // edge that takes its grant.
  task automatic request_repair(input int word);
    @(negedge clk);
    rp_dt_req  = 1'b1;
    rp_dt_bank = 4'(word);
    rp_dt_row  = 10'(word >> 4);
    #1;
    while (!dt_rp_gnt) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 rp_dt_req = 1'b0;
  endtask

  task automatic request_injection(input int word, input logic [38:0] mask);
    @(negedge clk);
    ij_dt_req  = 1'b1;
    ij_dt_bank = 4'(word);
    ij_dt_row  = 10'(word >> 4);
    ij_dt_mask = mask;
    #1;
    while (!dt_ij_gnt) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 ij_dt_req = 1'b0;
  endtask

  // Scrubber reads are checked two cycles after each grant.
  typedef struct {
    int word;
    int cls;
    logic [6:0] syn;
  } scrub_t;
  scrub_t scrub_expect[$];
  int scrub_responses = 0;

  task automatic request_scrub(input int word);
    @(negedge clk);
    scr_dt_req  = 1'b1;
    scr_dt_bank = 4'(word);
    scr_dt_row  = 10'(word >> 4);
    #1;
    while (!dt_scr_gnt) begin
      @(negedge clk);
      #1;
    end
    scrub_expect.push_back('{word, ref_class(bd_read(word)), ref_syndrome(bd_read(word))});
    @(posedge clk);
    #1 scr_dt_req = 1'b0;
  endtask

  logic [1:0] scr_granted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scr_granted <= '0;
    else scr_granted <= {scr_granted[0], dt_scr_gnt};
  end

  always @(posedge clk) begin
    if (rst_n && dt_scr_rsp !== scr_granted[1])
      fail("scrub response not two cycles after its grant");
    if (rst_n && dt_scr_rsp) begin
      scrub_responses++;
      if (scrub_expect.size() == 0) begin
        fail("scrub response without a read");
      end else begin
        scrub_t e;
        e = scrub_expect.pop_front();
        if (dt_scr_ce !== (e.cls == 1) || dt_scr_ue !== (e.cls == 2) ||
            (e.cls != 0 && dt_scr_syn !== e.syn))
          fail($sformatf(
               "scrub of word %h: ce %0d ue %0d syn %h, expected class %0d syn %h",
               e.word * 4,
               dt_scr_ce,
               dt_scr_ue,
               dt_scr_syn,
               e.cls,
               e.syn
               ));
      end
    end
  end

  // Store-buffer injection for one cycle
  task automatic inject_entry(input int entry, input int field, input logic [38:0] mask);
    ij_sb_fire = 1'b1;
    ij_index   = 16'(entry * 16 + field);
    ij_mask    = mask;
    @(negedge clk);
    ij_sb_fire = 1'b0;
  endtask

  // Model words saved around an entry the buffer is expected to drop
  logic [7:0] saved_bytes[int];
  int saved_state[int];

  task automatic save_words(input int first, input int count);
    saved_bytes.delete();
    saved_state.delete();
    for (int w = first; w < first + count; w++) begin
      saved_state[w] = word_state[w];
      for (int b = 0; b < 4; b++) saved_bytes[w*4+b] = model[w*4+b];
    end
  endtask

  task automatic restore_words();
    foreach (saved_state[w]) word_state[w] = saved_state[w];
    foreach (saved_bytes[a]) model[a] = saved_bytes[a];
  endtask

  // SEQUENCES
  `include "ldsp_lsu_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    cm_am0 = 0;
    cm_ab0 = 0;
    cm_al0 = 0;
    cm_am1 = 0;
    cm_ab1 = 0;
    cm_al1 = 0;
    rst_n  = 0;
    repeat (3) @(posedge clk);
    init_memory();
    #1 rst_n = 1;
    run_tests();
    drain_all();
    check_memory();
    $display("ops committed %0d trapped %0d loads %0d hold cycles %0d", committed_count,
             trapped_count, load_count, hold_cycles);
    $display("DMA beats %0d, longest wait %0d cycles", dma_beats, dma_max_wait);
    $display("scrubber reads %0d, repair slot writes %0d", scrub_responses, fix_writes);
    check_coverage();
    $display("control upsets %0d, store buffer errors %0d, drain corrections %0d", upsets,
             sb_events, fix_events);
    if (sb_expect.size() != 0) fail($sformatf("%0d store buffer errors missing", sb_expect.size()));
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

  // Compare the whole array with the model after everything drained.
  task automatic check_memory();
    int bad = 0;
    for (int w = 0; w < WORDS; w++) begin
      logic [38:0] code = bd_read(w);
      int cls = ref_class(code);
      int expect_class = word_state[w];
      if (cls != expect_class && !(expect_class == 1 && cls == 0)) begin
        if (bad < 5) fail($sformatf("word %h class %0d, expected %0d", w * 4, cls, expect_class));
        bad++;
      end else if (cls == 0 && code[31:0] !== model_word(w)) begin
        if (bad < 5)
          fail($sformatf("word %h is %h, expected %h", w * 4, code[31:0], model_word(w)));
        bad++;
      end
    end
  endtask

  initial begin
    #50ms;
    $display("FAIL (timeout)");
    $finish;
  end

endmodule

`default_nettype wire
