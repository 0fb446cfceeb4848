// One step of the data TCM with the core bank set changed while no request is made.
module mutant_37_dtcm (
    input        ls_core_req_e1,
    input [15:0] ls_core_bank_e1,
    input [15:0] other_bank        // any bank set while no request is made
);

  wire trigger;

  // The registers, the SRAM read data and the other inputs are left open, so
  // each is one free value shared by both copies.
  dtcm_pair u_pair (
      .in_ls_core_req_e1  (ls_core_req_e1),
      .in_ls_core_bank_e1 (ls_core_bank_e1),
      .in_mutant_core_bank(ls_core_req_e1 ? ls_core_bank_e1 : other_bank),
      .trigger            (trigger)
  );

  always @* assert (!trigger);

endmodule
