// Picks the failing register read of the R bundle that the error log reports.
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

  // SCALAR PORT SELECT
  // A read with an older producer in flight is always replaced by a forward,
  // so only reads of settled registers are checked. An uncorrectable port
  // ranks first, and both searches run side by side to keep the R path short.
  wire [NSRD-1:0] scheck = dec_srd_en_r & ~iss_sbusy_r;
  wire [NSRD-1:0] sfail_ue = scheck & srf_rue;
  wire [NSRD-1:0] sfail_ce = scheck & srf_rce;
  reg [2:0] sport_ue;
  reg [2:0] sport_ce;

  always @* begin
    sport_ue = 3'd0;
    sport_ce = 3'd0;
    for (k = NSRD - 1; k >= 0; k = k - 1) begin
      if (sfail_ue[k]) sport_ue = k[2:0];
      if (sfail_ce[k]) sport_ce = k[2:0];
    end
  end

  wire [2:0] sport = (|sfail_ue) ? sport_ue : sport_ce;

  always @* begin
    iss_serr_ce_r   = 1'b0;
    iss_serr_ue_r   = 1'b0;
    iss_serr_idx_r  = 5'd0;
    iss_serr_syn_r  = 7'd0;
    iss_serr_slot_r = 2'd0;
    if (|{sfail_ue, sfail_ce}) begin
      iss_serr_ce_r   = !(|sfail_ue);
      iss_serr_ue_r   = |sfail_ue;
      iss_serr_idx_r  = dec_srd_idx_r[5*sport+:5];
      iss_serr_syn_r  = srf_rsyn[CHK_W*sport+:CHK_W];
      iss_serr_slot_r = SRD_SLOT[2*sport+:2];
    end
  end

  // VECTOR GRANULE SELECT
  // Ports are searched in order and granules in order within a port.
  integer port;
  integer g;
  integer read;
  reg [NVRD*GRAN-1:0] vcheck;

  always @* begin
    for (port = 0; port < NVRD; port = port + 1) begin
      for (g = 0; g < GRAN; g = g + 1) begin
        vcheck[GRAN*port+g] = dec_vrd_en_r[port] && !iss_vbusy_r[port];
      end
    end
  end

  wire [NVRD*GRAN-1:0] vfail_ue = vcheck & vrf_rue;
  wire [NVRD*GRAN-1:0] vfail_ce = vcheck & vrf_rce;
  reg [5:0] vread_ue;
  reg [5:0] vread_ce;

  always @* begin
    vread_ue = 6'd0;
    vread_ce = 6'd0;
    for (read = NVRD * GRAN - 1; read >= 0; read = read - 1) begin
      if (vfail_ue[read]) vread_ue = read[5:0];
      if (vfail_ce[read]) vread_ce = read[5:0];
    end
  end

  wire [5:0] vread = (|vfail_ue) ? vread_ue : vread_ce;
  wire [2:0] vport = vread[5:3];

  always @* begin
    iss_verr_ce_r   = 1'b0;
    iss_verr_ue_r   = 1'b0;
    iss_verr_idx_r  = 4'd0;
    iss_verr_gran_r = 3'd0;
    iss_verr_syn_r  = 7'd0;
    iss_verr_slot_r = 2'd0;
    if (|{vfail_ue, vfail_ce}) begin
      iss_verr_ce_r   = !(|vfail_ue);
      iss_verr_ue_r   = |vfail_ue;
      iss_verr_idx_r  = dec_vrd_idx_r[4*vport+:4];
      iss_verr_gran_r = vread[2:0];
      iss_verr_syn_r  = vrf_rsyn[CHK_W*vread+:CHK_W];
      iss_verr_slot_r = VRD_SLOT[2*vport+:2];
    end
  end

endmodule
