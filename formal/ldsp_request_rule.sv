// Port rule of one requester in the arbiter proofs: held until granted, optionally spaced.
module ldsp_request_rule #(
    parameter int W = 8,
    parameter int GAP = 0  // cycles from a grant to the next new request, 0 for none
) (
    input logic         clk,
    input logic         rst_n,
    input logic         started,
    input logic         req,
    input logic         gnt,
    input logic [W-1:0] payload
);

  logic         pending_q;
  logic [W-1:0] payload_q;
  logic [  4:0] gap_q;

  always_ff @(posedge clk) begin
    pending_q <= rst_n && req && !gnt;
    payload_q <= payload;
    if (!started || !rst_n) gap_q <= 5'(GAP);
    else if (gnt) gap_q <= 5'd0;
    else if (gap_q != 5'd31) gap_q <= gap_q + 5'd1;
  end

  always_comb begin
    if (started && rst_n && pending_q) assume (req && payload == payload_q);
    if (started && req && !pending_q) assume (gap_q >= 5'(GAP));
  end

endmodule
