// E1 syllable register of a vector slot, with even parity.
module ldsp_vslot_e1 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        slot_v_r,
    input  wire [28:0] slot_syl_r,     // opcode and operand fields
    input  wire        iss_issue_r,
    input  wire        ls_hold_e1,
    input  wire        cm_squash,
    input  wire        slot_par_flip,  // injected upset of the parity flop
    output reg         slot_v_e1,
    output reg  [28:0] slot_syl_e1,
    output wire        slot_perr_e1    // stored parity disagrees with the register
);

  reg  slot_e1_par_q;
  wire slot_e1_par = slot_e1_par_q ^ slot_par_flip;

  // The register keeps its syllable on a squash, so only the parity is
  // recomputed for the cleared valid bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_v_e1     <= 1'b0;
      slot_syl_e1   <= 29'd0;
      slot_e1_par_q <= 1'b0;
    end else if (cm_squash) begin
      slot_v_e1     <= 1'b0;
      slot_e1_par_q <= ^slot_syl_e1;
    end else if (!ls_hold_e1) begin
      slot_v_e1     <= slot_v_r & iss_issue_r;
      slot_syl_e1   <= slot_syl_r;
      slot_e1_par_q <= ^{slot_v_r & iss_issue_r, slot_syl_r};
    end else begin
      slot_e1_par_q <= slot_e1_par;
    end
  end

  assign slot_perr_e1 = ^{slot_v_e1, slot_syl_e1, slot_e1_par};

endmodule
