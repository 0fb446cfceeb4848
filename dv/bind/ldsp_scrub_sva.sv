// Bound checks for one scrubber walk: spacing, order, pass count and findings.
module ldsp_scrub_sva #(
    parameter int POS_W = 14
) (
    input logic             clk,
    input logic             rst_n,
    input logic             walk_en,
    input logic [     15:0] walk_interval,
    input logic             walk_pass_clr,
    input logic             walk_req,
    input logic [POS_W-1:0] walk_pos,
    input logic             walk_gnt,
    input logic             walk_rsp,
    input logic             walk_ce,
    input logic             walk_ue,
    input logic [     15:0] walk_pass,
    input logic             walk_ev_valid
);

  // Cycles since the last grant, counted here from the ports alone.
  logic [16:0] since;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since <= '0;
    else if (walk_gnt) since <= '0;
    else if (since != 17'h1_ffff) since <= since + 17'd1;
  end

  // REQUEST
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) walk_gnt |-> walk_req);

  a_request_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req |-> walk_en);

  a_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req |-> since >= {1'b0, walk_interval});

  a_request_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_en && since >= {1'b0, walk_interval} |-> walk_req);

  // POSITION
  // Within a pass the position only ever steps up by one, at a grant.
  a_position_steps_at_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_gnt |=> walk_pos == $past(walk_pos) + POS_W'(1));

  a_position_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_gnt |=> $stable(walk_pos));

  a_pass_counts_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    !walk_pass_clr |=> walk_pass == $past(walk_pass) + 16'($past(walk_gnt && (&walk_pos))));

  a_pass_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_pass_clr |=> walk_pass == 16'($past(walk_gnt && (&walk_pos))));

  // RESULTS
  a_result_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp |-> $past(walk_gnt, 2));

  a_finding_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_ev_valid |-> $past(walk_rsp && (walk_ce || walk_ue)));

  a_every_finding_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_rsp && (walk_ce || walk_ue) |=> walk_ev_valid);

endmodule

bind ldsp_scrub_walk ldsp_scrub_sva #(
    .POS_W(POS_W)
) u_scrub_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .walk_en      (walk_en),
    .walk_interval(walk_interval),
    .walk_pass_clr(walk_pass_clr),
    .walk_req     (walk_req),
    .walk_pos     (walk_pos),
    .walk_gnt     (walk_gnt),
    .walk_rsp     (walk_rsp),
    .walk_ce      (walk_ce),
    .walk_ue      (walk_ue),
    .walk_pass    (walk_pass),
    .walk_ev_valid(walk_ev_valid)
);
