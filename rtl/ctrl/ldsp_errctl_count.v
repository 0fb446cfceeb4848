// Free-running 32-bit event counter whose clear applies before a step of the same cycle.
module ldsp_errctl_count (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear_i,
    input  wire        step_i,
    output reg  [31:0] count_o
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= 32'd0;
    end else if (clear_i || step_i) begin
      count_o <= (clear_i ? 32'd0 : count_o) + {31'd0, step_i};
    end
  end

endmodule
