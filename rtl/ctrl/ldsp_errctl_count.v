// Free-running 32-bit event counter with a synchronous clear.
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
    end else if (clear_i) begin
      count_o <= 32'd0;
    end else if (step_i) begin
      count_o <= count_o + 32'd1;
    end
  end

endmodule
