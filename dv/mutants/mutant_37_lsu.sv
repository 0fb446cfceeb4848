// One step of the load-store unit against its row 37 mutant from any state
// whose bank sets differ only while E1 is empty.
module mutant_37_lsu (
    input        rst_n,
    input        v_e1_q,       // E1 valid of both copies
    input [15:0] gold_bank_q,
    input [15:0] gate_bank_q,
    input        hold0_q,      // copies of the E1 hold
    input        hold1_q,
    input        hold2_q
);

  wire        trigger;
  wire        gold_req;
  wire        v_e1_d;
  wire        v_e1_v;
  wire [15:0] gold_bank_d;
  wire [15:0] gate_bank_d;
  wire [15:0] gold_core_bank;
  wire [15:0] gate_core_bank;
  wire        hold0_d;
  wire        hold1_d;
  wire        hold2_d;

  // The script builds the pair from both trees. Its other inputs, the unit's
  // inputs and every other register, are left open, so each is one free value
  // shared by both copies.
  lsu_pair u_pair (
      .in_rst_n           (rst_n),
      .v_e1_q             (v_e1_q),
      .v_e1_alias_q       (v_e1_q),
      .gold_bank_q        (gold_bank_q),
      .gold_bank_alias_q  (gold_bank_q),
      .gate_bank_q        (gate_bank_q),
      .gate_bank_alias_q  (gate_bank_q),
      .hold0_q            (hold0_q),
      .hold1_q            (hold1_q),
      .hold2_q            (hold2_q),
      .trigger            (trigger),
      .gold_ls_core_req_e1(gold_req),
      .v_e1_d             (v_e1_d),
      .v_e1_v             (v_e1_v),
      .gold_bank_d        (gold_bank_d),
      .gate_bank_d        (gate_bank_d),
      .gold_core_bank     (gold_core_bank),
      .gate_core_bank     (gate_core_bank),
      .hold0_d            (hold0_d),
      .hold1_d            (hold1_d),
      .hold2_d            (hold2_d)
  );

  // STEP
  // The bank sets may differ only while E1 is empty, which reset makes true,
  // and no copy of the hold is set while E1 is empty. The step must keep
  // both, keep every other register and output alike, and show a request only
  // with equal bank sets.
  always @* begin
    assume (gold_bank_q == gate_bank_q || !v_e1_q);
    assume (!(hold0_q || hold1_q || hold2_q) || v_e1_q);
    assert (!rst_n || !(hold0_d || hold1_d || hold2_d) || v_e1_d);
    assert (!trigger);
    assert (!v_e1_v);
    assert (!rst_n || gold_bank_d == gate_bank_d || !v_e1_d);
    if (gold_req) assert (gold_core_bank == gate_core_bank);
  end

  // REACH
  always @* begin
    cover (gold_bank_q != gate_bank_q && gold_core_bank != gate_core_bank);
    cover (gold_req && gold_bank_q != 16'd0);
  end

endmodule
