// Triplicated register with a majority vote on the output.
(* keep_hierarchy *)
module ldsp_tmr_reg #(
    parameter integer WIDTH = 1
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d_i,
    output [WIDTH-1:0] q_o
);

  // Synthesis must not merge the copies, or one upset defeats the vote. Yosys
  // honours keep on the processes, not on the registers alone.
  (* keep *)reg [WIDTH-1:0] copy0_q;
  (* keep *)reg [WIDTH-1:0] copy1_q;
  (* keep *)reg [WIDTH-1:0] copy2_q;

  // COPIES
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy0_q <= {WIDTH{1'b0}};
    else copy0_q <= d_i;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy1_q <= {WIDTH{1'b0}};
    else copy1_q <= d_i;
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy2_q <= {WIDTH{1'b0}};
    else copy2_q <= d_i;
  end

  // MAJORITY VOTE
  assign q_o = (copy0_q & copy1_q) | (copy0_q & copy2_q) | (copy1_q & copy2_q);

endmodule
