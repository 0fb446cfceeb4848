// Bound checks for error injection: one firing per arm and held TCM requests.
module ldsp_inject_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_inj_array_we,
    input logic        apb_inj_index_we,
    input logic        apb_inj_mask0_we,
    input logic        apb_inj_mask1_we,
    input logic        apb_inj_arm_we,
    input logic [31:0] apb_wdata,
    input logic        dec_v_r,
    input logic        iss_v_e1,
    input logic        iss_v_e2,
    input logic        iss_v_e3,
    input logic        iss_v_c,
    input logic        sc_slot_v_e1,
    input logic        sc_slot_v_e2,
    input logic        sc_slot_v_e3,
    input logic        sc_slot_v_c,
    input logic        ls_slot_v_e1,
    input logic        ls_slot_v_e2,
    input logic        ls_slot_v_e3,
    input logic        ls_slot_v_c,
    input logic        ij_armed,
    input logic [ 3:0] ij_array,
    input logic [15:0] ij_index,
    input logic        ij_done,
    input logic        ij_srf_fire,
    input logic        ij_vrf_fire,
    input logic        ij_acc_fire,
    input logic        ij_ctrl_fire,
    input logic        ij_sb_fire,
    input logic        ij_fbuf_fire,
    input logic        ij_par_fire,
    input logic        ij_dt_req,
    input logic [ 3:0] ij_dt_bank,
    input logic [ 9:0] ij_dt_row,
    input logic [38:0] ij_dt_mask,
    input logic        dt_ij_gnt,
    input logic        ij_pt_req,
    input logic [11:0] ij_pt_addr,
    input logic [71:0] ij_pt_mask,
    input logic        pt_ij_gnt
);

  wire reg_write = apb_inj_array_we | apb_inj_index_we | apb_inj_mask0_we | apb_inj_mask1_we |
                   apb_inj_arm_we;
  wire dt_fire = ij_dt_req & dt_ij_gnt;
  wire pt_fire = ij_pt_req & pt_ij_gnt;
  wire [7:0] fires = {
    ij_srf_fire, ij_vrf_fire, ij_acc_fire, ij_ctrl_fire, ij_sb_fire, ij_fbuf_fire, dt_fire, pt_fire
  };

  // Set by a firing, cleared by the next write of 1 to ARM.
  logic fired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fired <= 1'b0;
    else if (apb_inj_arm_we && apb_wdata[0]) fired <= 1'b0;
    else if (ij_done) fired <= 1'b1;
  end

  // ONE FIRING PER ARM
  a_fire_needs_arm :
  assert property (@(posedge clk) disable iff (!rst_n) ij_done |-> ij_armed && !fired);

  a_fire_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) ij_done && !apb_inj_arm_we |=> !ij_armed);

  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({fires, ij_par_fire}));

  a_target_fires_done :
  assert property (@(posedge clk) disable iff (!rst_n) (fires != 8'd0 || ij_par_fire) |-> ij_done);

  a_arm_reads_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_inj_arm_we |=> ij_armed == $past(apb_wdata[0]));

  // FLOP ARRAYS
  // An armed flop-array injection fires in the first cycle it is armed.
  a_flop_array_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ij_armed && ij_array inside {4'd2, 4'd4, 4'd5, 4'd6, 4'd8, 4'd9} |-> ij_done);

  a_no_target_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) ij_armed && ij_array >= 4'd10 |-> ij_done);

  // PARITY REGISTERS
  a_parity_in_held_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    ij_par_fire |-> (ij_index[2:0] == 3'd0 ? dec_v_r : ij_index[2:0] == 3'd1 ? iss_v_e1 :
                     ij_index[2:0] == 3'd2 ? iss_v_e2 : ij_index[2:0] == 3'd3 ? iss_v_e3 : iss_v_c));

  // An SB or LS parity register is flipped only under an operation of its
  // slot, and then at once.
  wire [2:0] par_unit = ij_index[5:3];
  wire [2:0] par_stage = ij_index[2:0];
  wire slot_target = ij_index[15:6] == 10'd0 && par_unit inside {3'd1, 3'd2} &&
                     par_stage inside {[3'd1 : 3'd4]};
  wire sc_op = par_stage == 3'd1 ? sc_slot_v_e1 : par_stage == 3'd2 ? sc_slot_v_e2 :
               par_stage == 3'd3 ? sc_slot_v_e3 : sc_slot_v_c;
  wire ls_op = par_stage == 3'd1 ? ls_slot_v_e1 : par_stage == 3'd2 ? ls_slot_v_e2 :
               par_stage == 3'd3 ? ls_slot_v_e3 : ls_slot_v_c;
  wire slot_op = par_unit == 3'd1 ? sc_op : ls_op;

  a_parity_slot_holds_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    ij_par_fire && slot_target |-> slot_op);

  a_parity_slot_fires :
  assert property (@(posedge clk) disable iff (!rst_n)
    ij_armed && ij_array == 4'd3 && slot_target && slot_op && (ij_index[2:0] == 3'd1 ? iss_v_e1 :
    ij_index[2:0] == 3'd2 ? iss_v_e2 : ij_index[2:0] == 3'd3 ? iss_v_e3 : iss_v_c) |-> ij_done);

  // TCM REQUESTS
  a_dt_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ij_dt_req && !dt_ij_gnt && !reg_write |=> ij_dt_req && $stable(
      {ij_dt_bank, ij_dt_row, ij_dt_mask}
  ));

  a_pt_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ij_pt_req && !pt_ij_gnt && !reg_write |=> ij_pt_req && $stable(
      {ij_pt_addr, ij_pt_mask}
  ));

  a_one_tcm_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(ij_dt_req && ij_pt_req));

  a_request_armed :
  assert property (@(posedge clk) disable iff (!rst_n) (ij_dt_req || ij_pt_req) |-> ij_armed);

endmodule

bind ldsp_inject ldsp_inject_sva u_inject_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_inj_array_we(apb_inj_array_we),
    .apb_inj_index_we(apb_inj_index_we),
    .apb_inj_mask0_we(apb_inj_mask0_we),
    .apb_inj_mask1_we(apb_inj_mask1_we),
    .apb_inj_arm_we  (apb_inj_arm_we),
    .apb_wdata       (apb_wdata),
    .dec_v_r         (dec_v_r),
    .iss_v_e1        (iss_v_e1),
    .iss_v_e2        (iss_v_e2),
    .iss_v_e3        (iss_v_e3),
    .iss_v_c         (iss_v_c),
    .sc_slot_v_e1    (sc_slot_v_e1),
    .sc_slot_v_e2    (sc_slot_v_e2),
    .sc_slot_v_e3    (sc_slot_v_e3),
    .sc_slot_v_c     (sc_slot_v_c),
    .ls_slot_v_e1    (ls_slot_v_e1),
    .ls_slot_v_e2    (ls_slot_v_e2),
    .ls_slot_v_e3    (ls_slot_v_e3),
    .ls_slot_v_c     (ls_slot_v_c),
    .ij_armed        (ij_armed),
    .ij_array        (ij_array),
    .ij_index        (ij_index),
    .ij_done         (ij_done),
    .ij_srf_fire     (ij_srf_fire),
    .ij_vrf_fire     (ij_vrf_fire),
    .ij_acc_fire     (ij_acc_fire),
    .ij_ctrl_fire    (ij_ctrl_fire),
    .ij_sb_fire      (ij_sb_fire),
    .ij_fbuf_fire    (ij_fbuf_fire),
    .ij_par_fire     (ij_par_fire),
    .ij_dt_req       (ij_dt_req),
    .ij_dt_bank      (ij_dt_bank),
    .ij_dt_row       (ij_dt_row),
    .ij_dt_mask      (ij_dt_mask),
    .dt_ij_gnt       (dt_ij_gnt),
    .ij_pt_req       (ij_pt_req),
    .ij_pt_addr      (ij_pt_addr),
    .ij_pt_mask      (ij_pt_mask),
    .pt_ij_gnt       (pt_ij_gnt)
);
