// Two-flop synchronizer for asynchronous inputs.
module ldsp_sync #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input                  clk,
    input                  rst_n,
    input      [WIDTH-1:0] d_i,
    output reg [WIDTH-1:0] q_o
);

  reg [WIDTH-1:0] meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= RESET_VALUE;
      q_o    <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      q_o    <= meta_q;
    end
  end

endmodule
