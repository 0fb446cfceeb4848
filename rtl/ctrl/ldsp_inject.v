// Error-injection registers and the firing of one injection per arm.
module ldsp_inject (
    input clk,
    input rst_n,

    // APB
    input        apb_inj_array_we,
    input        apb_inj_index_we,
    input        apb_inj_mask0_we,
    input        apb_inj_mask1_we,
    input        apb_inj_arm_we,
    input [31:0] apb_wdata,

    // STAGES HOLDING A BUNDLE
    input dec_v_r,
    input iss_v_e1,
    input iss_v_e2,
    input iss_v_e3,
    input iss_v_c,

    // SLOTS HOLDING AN OPERATION
    input sc_slot_v_e1,
    input sc_slot_v_e2,
    input sc_slot_v_e3,
    input sc_slot_v_c,
    input ls_slot_v_e1,
    input ls_slot_v_e2,
    input ls_slot_v_e3,
    input ls_slot_v_c,

    // REGISTERS, also the injection that fires
    output        ij_armed,
    output [ 3:0] ij_array,
    output [15:0] ij_index,
    output [71:0] ij_mask,
    output        ij_done,

    // FLOP ARRAYS
    output ij_srf_fire,
    output ij_vrf_fire,
    output ij_acc_fire,
    output ij_ctrl_fire,
    output ij_sb_fire,
    output ij_fbuf_fire,
    output ij_par_fire,

    // DATA TCM
    output        ij_dt_req,
    output [ 3:0] ij_dt_bank,
    output [ 9:0] ij_dt_row,
    output [38:0] ij_dt_mask,
    input         dt_ij_gnt,

    // PROGRAM TCM
    output        ij_pt_req,
    output [11:0] ij_pt_addr,  // 64-bit word index
    output [71:0] ij_pt_mask,
    input         pt_ij_gnt
);

  `include "ldsp_params.vh"

  // WORDS PER ARRAY
  localparam integer FBUF_WORDS = 2 * LDSP_FBUF_LINES;
  localparam integer SRF_WORDS = LDSP_NSREG;
  localparam integer VRF_WORDS = LDSP_NVREG * LDSP_GRANULES;
  localparam integer ACC_WORDS = LDSP_NACC * LDSP_LANES;
  localparam integer SB_INDEX_END = 16 * LDSP_SB_ENTRIES;
  localparam integer SB_FIELDS = LDSP_VWORDS + 1;  // data words and the meta word
  localparam integer CTRL_WORDS = 19;  // control registers 0 to 16, SCRATCH, PC

  // REGISTERS
  reg        armed_q;
  reg [ 3:0] array_q;
  reg [15:0] index_q;
  reg [71:0] mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_q <= LDSP_ARR_NONE;
      index_q <= 16'd0;
      mask_q  <= 72'd0;
    end else begin
      if (apb_inj_array_we) begin
        array_q       <= apb_wdata[3:0];
        mask_q[71:64] <= apb_wdata[15:8];
      end
      if (apb_inj_index_we) index_q <= apb_wdata[15:0];
      if (apb_inj_mask0_we) mask_q[31:0] <= apb_wdata[31:0];
      if (apb_inj_mask1_we) mask_q[63:32] <= apb_wdata[31:0];
    end
  end

  // TARGET WORD
  wire [2:0] par_unit = index_q[5:3];
  wire [2:0] par_stage = index_q[2:0];
  wire par_ok = (index_q[15:6] == 10'd0) &&
                (par_unit == LDSP_PAR_UNIT_BUNDLE ? par_stage <= LDSP_PAR_STAGE_C :
                 par_unit <= LDSP_PAR_UNIT_VA &&
                 par_stage >= LDSP_PAR_STAGE_E1 && par_stage <= LDSP_PAR_STAGE_C);

  wire [31:0] index_wide = {16'd0, index_q};
  wire [31:0] sb_field = {28'd0, index_q[3:0]};
  reg in_range;

  always @(*) begin
    case (array_q)
      LDSP_ARR_PTCM: in_range = !index_q[15] && index_q[2:0] == 3'd0;
      LDSP_ARR_FBUF: in_range = index_wide < FBUF_WORDS;
      LDSP_ARR_PIPE: in_range = par_ok;
      LDSP_ARR_SRF: in_range = index_wide < SRF_WORDS;
      LDSP_ARR_VRF: in_range = index_wide < VRF_WORDS;
      LDSP_ARR_ACC: in_range = index_wide < ACC_WORDS;
      LDSP_ARR_DTCM: in_range = index_q[1:0] == 2'd0;
      LDSP_ARR_STBUF: in_range = index_wide < SB_INDEX_END && sb_field < SB_FIELDS;
      LDSP_ARR_CTRL: in_range = index_wide < CTRL_WORDS;
      default: in_range = 1'b0;
    endcase
  end

  wire live = armed_q && in_range;

  // PARITY TARGET STAGE
  reg  stage_v;
  reg  sc_v;
  reg  ls_v;

  always @(*) begin
    case (par_stage)
      LDSP_PAR_STAGE_R: begin
        stage_v = dec_v_r;
        sc_v    = 1'b0;
        ls_v    = 1'b0;
      end
      LDSP_PAR_STAGE_E1: begin
        stage_v = iss_v_e1;
        sc_v    = sc_slot_v_e1;
        ls_v    = ls_slot_v_e1;
      end
      LDSP_PAR_STAGE_E2: begin
        stage_v = iss_v_e2;
        sc_v    = sc_slot_v_e2;
        ls_v    = ls_slot_v_e2;
      end
      LDSP_PAR_STAGE_E3: begin
        stage_v = iss_v_e3;
        sc_v    = sc_slot_v_e3;
        ls_v    = ls_slot_v_e3;
      end
      default: begin
        stage_v = iss_v_c;
        sc_v    = sc_slot_v_c;
        ls_v    = ls_slot_v_c;
      end
    endcase
  end

  // A flip of the SB and LS registers waits for a bundle with an operation in
  // that slot, so it lands on a bundle the model sees rather than on a bubble.
  wire target_v = stage_v && (par_unit == LDSP_PAR_UNIT_SB ? sc_v :
                              par_unit == LDSP_PAR_UNIT_LS ? ls_v : 1'b1);

  // FIRING
  // A word outside its array, or an array code with no target, fires at once
  // and changes nothing, so the arm never waits forever.
  wire is_pipe = (array_q == LDSP_ARR_PIPE);
  wire is_dtcm = (array_q == LDSP_ARR_DTCM);
  wire is_ptcm = (array_q == LDSP_ARR_PTCM);
  wire pipe_fire = live && is_pipe && target_v;
  wire flop_fire = live && !is_pipe && !is_dtcm && !is_ptcm;
  wire tcm_fire = (ij_dt_req && dt_ij_gnt) || (ij_pt_req && pt_ij_gnt);

  assign ij_done = flop_fire || pipe_fire || tcm_fire || (armed_q && !in_range);

  // Writing ARM wins over a firing in the same cycle, so a write of 1 always
  // leaves one injection armed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else if (apb_inj_arm_we) armed_q <= apb_wdata[0];
    else if (ij_done) armed_q <= 1'b0;
  end

  assign ij_srf_fire  = flop_fire && array_q == LDSP_ARR_SRF;
  assign ij_vrf_fire  = flop_fire && array_q == LDSP_ARR_VRF;
  assign ij_acc_fire  = flop_fire && array_q == LDSP_ARR_ACC;
  assign ij_ctrl_fire = flop_fire && array_q == LDSP_ARR_CTRL;
  assign ij_sb_fire   = flop_fire && array_q == LDSP_ARR_STBUF;
  assign ij_fbuf_fire = flop_fire && array_q == LDSP_ARR_FBUF;
  assign ij_par_fire  = pipe_fire && (mask_q != 72'd0);

  // TCM READ-MODIFY-WRITE REQUESTS
  assign ij_dt_req  = live && is_dtcm;
  assign ij_dt_bank = index_q[2+:LDSP_DBANK_IDX_W];
  assign ij_dt_row  = index_q[2+LDSP_DBANK_IDX_W+:LDSP_DROW_W];
  assign ij_dt_mask = mask_q[LDSP_DCODE_W-1:0];
  assign ij_pt_req  = live && is_ptcm;
  assign ij_pt_addr = index_q[14:3];
  assign ij_pt_mask = mask_q;

  assign ij_armed   = armed_q;
  assign ij_array   = array_q;
  assign ij_index   = index_q;
  assign ij_mask    = mask_q;

endmodule
