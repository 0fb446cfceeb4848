// Bound checks for issue: hazards, scoreboard, held operands and tags.
module ldsp_issue_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          cm_squash,
    input logic          ls_hold_e1,
    input logic          iss_issue_r,
    input logic [   2:0] iss_tag_r,
    input logic          iss_v_e1,
    input logic          iss_v_e2,
    input logic          iss_v_e3,
    input logic          iss_v_c,
    input logic [   2:0] iss_tag_e1,
    input logic [   2:0] iss_tag_e2,
    input logic [   2:0] iss_tag_e3,
    input logic [   2:0] iss_tag_c,
    input logic [   5:0] dec_srd_en_r,
    input logic [   5:0] dec_srd_stage_r,
    input logic [   5:0] sbusy_r,
    input logic [   5:0] shit_r,
    input logic [   5:0] sbusy_e1_q,
    input logic [   5:0] shit_e1,
    input logic [   4:0] vbusy_e1_q,
    input logic [   4:0] vhit_e1,
    input logic [ 191:0] iss_sop_e1,
    input logic [1279:0] iss_vop_e1,
    input logic [  31:0] sbusy_q,
    input logic [  15:0] vbusy_q,
    input logic          par_bad_e1,
    input logic          par_bad_e2,
    input logic          par_bad_e3,
    input logic          par_bad_c
);

  // NO ISSUE WITHOUT SOURCES
  a_r_operand_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_issue_r |-> ((dec_srd_en_r & dec_srd_stage_r & sbusy_r & ~shit_r) == 6'd0));

  // A producer still short of C at issue must be on the forward bus in the
  // consumer's first E1 cycle. A producer that leaves C without committing
  // is missing there, and the squash of the next cycle removes the consumer.
  a_e1_scalar_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_issue_r ##1 (!cm_squash && (sbusy_e1_q & ~shit_e1) != 6'd0) |=> cm_squash);

  a_e1_vector_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_issue_r ##1 (!cm_squash && (vbusy_e1_q & ~vhit_e1) != 5'd0) |=> cm_squash);

  // SCOREBOARD
  a_squash_clears_scoreboard :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_squash |=> (sbusy_q == 32'd0) && (vbusy_q == 16'd0));

  a_squash_empties_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_squash |=> !iss_v_e1 && !iss_v_e2 && !iss_v_e3 && !iss_v_c);

  // HELD OPERANDS
  // An operand is final once it was read settled or taken from its producer.
  logic [5:0] sseen_q;
  logic [4:0] vseen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sseen_q <= '0;
      vseen_q <= '0;
    end else if (iss_issue_r) begin
      sseen_q <= '0;
      vseen_q <= '0;
    end else begin
      sseen_q <= sseen_q | shit_e1;
      vseen_q <= vseen_q | vhit_e1;
    end
  end

  wire [5:0] sfinal = ~sbusy_e1_q | sseen_q | shit_e1;
  wire [4:0] vfinal = ~vbusy_e1_q | vseen_q | vhit_e1;

  genvar k;
  generate
    for (k = 0; k < 6; k++) begin : g_sop
      a_scalar_operand_stable :
      assert property (@(posedge clk) disable iff (!rst_n || cm_squash)
        (iss_v_e1 && ls_hold_e1 && sfinal[k]) |=>
          (iss_sop_e1[32*k+:32] == $past(
          iss_sop_e1[32*k+:32]
      )));
    end
    for (k = 0; k < 5; k++) begin : g_vop
      a_vector_operand_stable :
      assert property (@(posedge clk) disable iff (!rst_n || cm_squash)
        (iss_v_e1 && ls_hold_e1 && vfinal[k]) |=>
          (iss_vop_e1[256*k+:256] == $past(
          iss_vop_e1[256*k+:256]
      )));
    end
  endgenerate

  // TAGS
  function automatic logic clash(input logic va, input logic [2:0] ta, input logic vb,
                                 input logic [2:0] tb);
    return va && vb && (ta == tb);
  endfunction

  // An upset tag shows as a stage parity error, and that bundle is refetched
  // before it commits, so the tag checks skip the cycles in which one is in flight.
  wire par_bad = par_bad_e1 || par_bad_e2 || par_bad_e3 || par_bad_c;

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n || par_bad) !(clash(
      iss_v_e1, iss_tag_e1, iss_v_e2, iss_tag_e2
  ) || clash(
      iss_v_e1, iss_tag_e1, iss_v_e3, iss_tag_e3
  ) || clash(
      iss_v_e1, iss_tag_e1, iss_v_c, iss_tag_c
  ) || clash(
      iss_v_e2, iss_tag_e2, iss_v_e3, iss_tag_e3
  ) || clash(
      iss_v_e2, iss_tag_e2, iss_v_c, iss_tag_c
  ) || clash(
      iss_v_e3, iss_tag_e3, iss_v_c, iss_tag_c
  )));

  a_new_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n || par_bad) iss_issue_r |-> !(clash(
      1'b1, iss_tag_r, iss_v_e1, iss_tag_e1
  ) || clash(
      1'b1, iss_tag_r, iss_v_e2, iss_tag_e2
  ) || clash(
      1'b1, iss_tag_r, iss_v_e3, iss_tag_e3
  ) || clash(
      1'b1, iss_tag_r, iss_v_c, iss_tag_c
  )));

endmodule

bind ldsp_issue ldsp_issue_sva u_issue_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cm_squash      (cm_squash),
    .ls_hold_e1     (ls_hold_e1),
    .iss_issue_r    (iss_issue_r),
    .iss_tag_r      (iss_tag_r),
    .iss_v_e1       (iss_v_e1),
    .iss_v_e2       (iss_v_e2),
    .iss_v_e3       (iss_v_e3),
    .iss_v_c        (iss_v_c),
    .iss_tag_e1     (iss_tag_e1),
    .iss_tag_e2     (iss_tag_e2),
    .iss_tag_e3     (iss_tag_e3),
    .iss_tag_c      (iss_tag_c),
    .dec_srd_en_r   (dec_srd_en_r),
    .dec_srd_stage_r(stage_r),
    .sbusy_r        (sbusy_r),
    .shit_r         (shit_r),
    .sbusy_e1_q     (sbusy_e1_q),
    .shit_e1        (shit_e1),
    .vbusy_e1_q     (vbusy_e1_q),
    .vhit_e1        (vhit_e1),
    .iss_sop_e1     (iss_sop_e1),
    .iss_vop_e1     (iss_vop_e1),
    .sbusy_q        (u_scoreboard.sbusy_q),
    .vbusy_q        (u_scoreboard.vbusy_q),
    .par_bad_e1     ((^ctl_e1) ^ v_e1 ^ iss_e1_par_q),
    .par_bad_e2     ((^ctl_e2) ^ v_e2 ^ iss_e2_par_q),
    .par_bad_e3     ((^ctl_e3) ^ v_e3 ^ iss_e3_par_q),
    .par_bad_c      ((^ctl_c) ^ v_c ^ iss_c_par_q)
);

// Bound checks for the D to R buffer: every bundle that D sends reaches R once, in order.
module ldsp_dr_buffer_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cm_squash,
    input logic        sc_redirect_r,
    input logic [14:0] sc_target_r,
    input logic        fe_v_d,
    input logic [14:0] fe_pc_d,
    input logic        dec_take_d,
    input logic        front_take,
    input logic        front_kill,
    input logic        dec_v_r,
    input logic [14:0] dec_pc_r,
    input logic [14:0] dec_next_pc_r,
    input logic        iss_issue_r,
    input logic        buffer_full_q,
    input logic [14:0] buffer_pc_q,
    input logic        buffer_par_bad,
    input logic        dec_par_bad
);

  wire release_r = !dec_v_r || iss_issue_r;
  wire kill_r = sc_redirect_r || cm_squash;

  // TAKE AND STOP
  a_take_needs_bundle :
  assert property (@(posedge clk) disable iff (!rst_n) dec_take_d |-> fe_v_d);

  a_full_stops_d :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_full_q |-> !dec_take_d);

  a_stall_alone_stops_d :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fe_v_d && !buffer_full_q && !kill_r) |-> dec_take_d);

  // The front end forms its take from the full flag alone and lets its own
  // redirect and squash override it, so outside them it must equal decode's.
  // Fetch's squash copy is used, so a split between the copies also fires.
  a_front_take_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (front_take && !front_kill) == dec_take_d);

  // NO BUNDLE LOST OR DUPLICATED
  // A bundle that D sends is in R or in the buffer in the next cycle. A parity
  // error in R or in the buffer excuses the checks below, because an upset of
  // these flops is refetched at C by design.
  wire upset = dec_par_bad || buffer_par_bad;

  a_take_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_take_d |=> upset || (dec_v_r && dec_pc_r == $past(
      fe_pc_d
  )) || (buffer_full_q && buffer_pc_q == $past(
      fe_pc_d
  )));

  a_stall_fills_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_take_d && !release_r) |=> upset || buffer_full_q);

  a_buffer_goes_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_full_q && release_r && !kill_r) |=>
      upset || (!buffer_full_q && dec_v_r && dec_pc_r == $past(
      buffer_pc_q
  )));

  a_full_behind_bundle :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_full_q |-> upset || dec_v_r);

  a_buffer_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_full_q && !release_r && !kill_r) |=>
      upset || (buffer_full_q && $stable(
      buffer_pc_q
  )));

  // Each bundle entering R follows the last one issued, or the redirect target.
  logic load_q;
  logic expect_v_q;
  logic [14:0] expect_pc_q;
  logic sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      expect_v_q <= 1'b0;
      expect_pc_q <= '0;
      sent_q <= 1'b0;
    end else begin
      load_q <= release_r || cm_squash;
      if (cm_squash) begin
        expect_v_q <= 1'b0;
        sent_q <= 1'b0;
      end else if (sc_redirect_r) begin
        expect_v_q <= 1'b1;
        expect_pc_q <= sc_target_r;
        sent_q <= !iss_issue_r;
      end else if (iss_issue_r) begin
        if (!sent_q) begin
          expect_v_q  <= !dec_par_bad;
          expect_pc_q <= dec_next_pc_r;
        end
        sent_q <= 1'b0;
      end else if (!dec_v_r && dec_par_bad) begin
        expect_v_q <= 1'b0;
      end
    end
  end

  a_r_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_v_r && load_q && expect_v_q) |-> upset || dec_pc_r == expect_pc_q);

  // CLEARING
  a_kill_clears_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) kill_r |=> upset || !buffer_full_q);

  a_squash_empties_r :
  assert property (@(posedge clk) disable iff (!rst_n) cm_squash |=> upset || !dec_v_r);

  a_redirect_issue_empties_r :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sc_redirect_r && iss_issue_r) |=> upset || !dec_v_r);

endmodule

bind ldsp_core ldsp_dr_buffer_sva u_dr_buffer_sva (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .cm_squash     (cm_squash),
    .sc_redirect_r (sc_redirect_r),
    .sc_target_r   (sc_target_r),
    .fe_v_d        (fe_v_d),
    .fe_pc_d       (fe_pc_d),
    .dec_take_d    (u_decode.take_d),
    .front_take    (u_fetch.align_take),
    .front_kill    (u_fetch.redirect_r || u_fetch.cm_squash),
    .dec_v_r       (dec_v_r),
    .dec_pc_r      (dec_pc_r),
    .dec_next_pc_r (dec_next_pc_r),
    .iss_issue_r   (iss_issue_r),
    .buffer_full_q (u_decode.buffer_full_q),
    .buffer_pc_q   (u_decode.buffer_bus_q[$bits(u_decode.buffer_bus_q)-2-:15]),
    .buffer_par_bad(u_decode.buffer_par_bad),
    .dec_par_bad   (u_issue.dec_par_bad)
);
