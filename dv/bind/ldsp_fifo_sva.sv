module ldsp_fifo_sva #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_i,
    input logic                       pop_i,
    input logic                       empty_o,
    input logic                       full_o,
    input logic [$clog2(DEPTH+1)-1:0] count_o
);

  // OVERFLOW AND UNDERFLOW
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o);

  // COUNT
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_o) <= DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == $past(
      count_o
  ) + ($past(
      push_i
  ) ? 1 : 0) - ($past(
      pop_i
  ) ? 1 : 0) || !$past(
      rst_n
  ));

endmodule

bind ldsp_fifo ldsp_fifo_sva #(
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .push_i (push_i),
    .pop_i  (pop_i),
    .empty_o(empty_o),
    .full_o (full_o),
    .count_o(count_o)
);
