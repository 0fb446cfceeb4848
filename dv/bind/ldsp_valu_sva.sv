// Bound checks for the vector ALU result pipeline.
module ldsp_valu_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       cm_squash,
    input logic       ls_hold_e1,
    input logic       va_v_e2,
    input logic       va_vres_we_e3,
    input logic [3:0] va_vres_idx_e3,
    input logic       va_sres_we_e3,
    input logic [4:0] va_sres_idx_e3,
    input logic       va_vres_we_c,
    input logic [3:0] va_vres_idx_c,
    input logic       va_sres_we_c,
    input logic [4:0] va_sres_idx_c
);

  // ONE RESULT PER OPERATION
  a_one_result_e3 :
  assert property (@(posedge clk) disable iff (!rst_n) !(va_vres_we_e3 && va_sres_we_e3));

  a_one_result_c :
  assert property (@(posedge clk) disable iff (!rst_n) !(va_vres_we_c && va_sres_we_c));

  // C FOLLOWS E3
  a_vector_from_e3 :
  assert property (@(posedge clk) disable iff (!rst_n) va_vres_we_c |-> $past(
      va_vres_we_e3
  ) && (va_vres_idx_c == $past(
      va_vres_idx_e3
  )));

  a_scalar_from_e3 :
  assert property (@(posedge clk) disable iff (!rst_n) va_sres_we_c |-> $past(
      va_sres_we_e3
  ) && (va_sres_idx_c == $past(
      va_sres_idx_e3
  )));

  // HOLD AND SQUASH
  a_hold_leaves_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) ls_hold_e1 |=> !va_v_e2);

  a_squash_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_squash |=> !va_v_e2 && !va_vres_we_e3 && !va_sres_we_e3 && !va_vres_we_c && !va_sres_we_c);

endmodule

bind ldsp_valu ldsp_valu_sva u_valu_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cm_squash     (cm_squash),
    .ls_hold_e1    (ls_hold_e1),
    .va_v_e2       (va_v_e2),
    .va_vres_we_e3 (va_vres_we_e3),
    .va_vres_idx_e3(va_vres_idx_e3),
    .va_sres_we_e3 (va_sres_we_e3),
    .va_sres_idx_e3(va_sres_idx_e3),
    .va_vres_we_c  (va_vres_we_c),
    .va_vres_idx_c (va_vres_idx_c),
    .va_sres_we_c  (va_sres_we_c),
    .va_sres_idx_c (va_sres_idx_c)
);
