// Two-beat queue that presents DMA beats to a TCM port and retires them on a registered grant.
module ldsp_axi_beatq #(
    parameter integer W = 8
) (
    input          clk,
    input          rst_n,
    // FROM THE BURST GENERATOR
    input          push_i,
    input  [W-1:0] data_i,
    output         space_o,
    // TO THE PORT
    output         valid_o,
    output [W-1:0] beat_o,
    input          take_i,   // the presented beat is granted in this cycle
    // RETIRING BEAT
    output         ack_o,    // the beat granted in the cycle before
    output [W-1:0] acked_o
);

  reg  [  1:0] count_q;
  reg          ack_q;
  reg  [W-1:0] slot0_q;
  reg  [W-1:0] slot1_q;

  // The granted beat leaves in the cycle after its grant, and the beat behind it
  // is presented in that same cycle. The grant thus reaches only the ack flop.
  wire [  1:0] kept = count_q - {1'b0, ack_q};

  assign space_o = (kept != 2'd2);
  assign valid_o = ack_q ? (count_q == 2'd2) : (count_q != 2'd0);
  assign beat_o  = ack_q ? slot1_q : slot0_q;
  assign ack_o   = ack_q;
  assign acked_o = slot0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 2'd0;
      ack_q   <= 1'b0;
    end else begin
      count_q <= kept + {1'b0, push_i};
      ack_q   <= take_i && valid_o;
    end
  end

  always @(posedge clk) begin
    if (kept == 2'd0) slot0_q <= data_i;
    else if (ack_q) slot0_q <= slot1_q;
    if (kept == 2'd1) slot1_q <= data_i;
  end

endmodule
