// Picks the first failing register read of the R bundle for the error log.
module ldsp_read_err (
    // SCALAR READS
    input      [ 5:0] dec_srd_en_r,
    input      [29:0] dec_srd_idx_r,
    input      [ 5:0] iss_sbusy_r,
    input      [ 5:0] srf_rce,
    input      [ 5:0] srf_rue,
    input      [41:0] srf_rsyn,
    output reg        iss_serr_ce_r,
    output reg        iss_serr_ue_r,
    output reg [ 4:0] iss_serr_idx_r,
    output reg [ 6:0] iss_serr_syn_r,
    output reg [ 1:0] iss_serr_slot_r,

    // VECTOR READS
    input      [  4:0] dec_vrd_en_r,
    input      [ 19:0] dec_vrd_idx_r,
    input      [  4:0] iss_vbusy_r,
    input      [ 39:0] vrf_rce,
    input      [ 39:0] vrf_rue,
    input      [279:0] vrf_rsyn,
    output reg         iss_verr_ce_r,
    output reg         iss_verr_ue_r,
    output reg [  3:0] iss_verr_idx_r,
    output reg [  2:0] iss_verr_gran_r,
    output reg [  6:0] iss_verr_syn_r,
    output reg [  1:0] iss_verr_slot_r
);

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  localparam integer NSRD = 6;
  localparam integer NVRD = 5;
  localparam integer GRAN = LDSP_GRANULES;
  localparam integer CHK_W = LDSP_CHK32_W;

  // Slot of each read port, for the error log.
  localparam [2*NSRD-1:0] SRD_SLOT = {
    LDSP_SLOT_VA, LDSP_SLOT_LS, LDSP_SLOT_LS, LDSP_SLOT_LS, LDSP_SLOT_SB, LDSP_SLOT_SB
  };
  localparam [2*NVRD-1:0] VRD_SLOT = {
    LDSP_SLOT_LS, LDSP_SLOT_VA, LDSP_SLOT_VA, LDSP_SLOT_VM, LDSP_SLOT_VM
  };

  integer k;
  integer port;
  integer g;
  reg found;

  // A read with an older producer in flight is always replaced by a forward,
  // so only reads of settled registers are checked.
  always @* begin
    iss_serr_ce_r = 1'b0;
    iss_serr_ue_r = 1'b0;
    iss_serr_idx_r = 5'd0;
    iss_serr_syn_r = 7'd0;
    iss_serr_slot_r = 2'd0;
    found = 1'b0;
    for (k = 0; k < NSRD; k = k + 1) begin
      if (!found && dec_srd_en_r[k] && !iss_sbusy_r[k] && (srf_rce[k] || srf_rue[k])) begin
        found = 1'b1;
        iss_serr_ce_r = srf_rce[k];
        iss_serr_ue_r = srf_rue[k];
        iss_serr_idx_r = dec_srd_idx_r[5*k+:5];
        iss_serr_syn_r = srf_rsyn[CHK_W*k+:CHK_W];
        iss_serr_slot_r = SRD_SLOT[2*k+:2];
      end
    end
  end

  reg vfound;

  always @* begin
    iss_verr_ce_r = 1'b0;
    iss_verr_ue_r = 1'b0;
    iss_verr_idx_r = 4'd0;
    iss_verr_gran_r = 3'd0;
    iss_verr_syn_r = 7'd0;
    iss_verr_slot_r = 2'd0;
    vfound = 1'b0;
    for (port = 0; port < NVRD; port = port + 1) begin
      for (g = 0; g < GRAN; g = g + 1) begin
        if (!vfound && dec_vrd_en_r[port] && !iss_vbusy_r[port] &&
            (vrf_rce[GRAN*port+g] || vrf_rue[GRAN*port+g])) begin
          vfound = 1'b1;
          iss_verr_ce_r = vrf_rce[GRAN*port+g];
          iss_verr_ue_r = vrf_rue[GRAN*port+g];
          iss_verr_idx_r = dec_vrd_idx_r[4*port+:4];
          iss_verr_gran_r = g[2:0];
          iss_verr_syn_r = vrf_rsyn[CHK_W*(GRAN*port+g)+:CHK_W];
          iss_verr_slot_r = VRD_SLOT[2*port+:2];
        end
      end
    end
  end

endmodule
