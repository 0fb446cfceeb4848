// Synchronous FIFO with a registered occupancy count.
module ldsp_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input                            clk,
    input                            rst_n,
    input                            push_i,
    input      [          WIDTH-1:0] data_i,
    input                            pop_i,
    output     [          WIDTH-1:0] data_o,
    output                           empty_o,
    output                           full_o,
    output reg [$clog2(DEPTH+1)-1:0] count_o
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;

  wire do_push = push_i & ~full_o;
  wire do_pop = pop_i & ~empty_o;

  assign empty_o = (count_o == {COUNT_W{1'b0}});
  assign full_o  = (count_o == FULL);
  assign data_o  = mem_q[rd_ptr_q];

  // POINTERS AND COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_o  <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      if (do_pop) rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      if (do_push && !do_pop) count_o <= count_o + 1'b1;
      else if (do_pop && !do_push) count_o <= count_o - 1'b1;
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (do_push) mem_q[wr_ptr_q] <= data_i;
  end

endmodule
