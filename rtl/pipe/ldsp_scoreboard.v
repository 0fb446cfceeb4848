// Youngest in-flight producer of every scalar and vector register.
module ldsp_scoreboard (
    input clk,
    input rst_n,

    // ISSUE AND RETIRE
    input       iss_issue_r,
    input [2:0] iss_tag_r,
    input       iss_v_c,
    input [2:0] iss_tag_c,
    input       cm_squash,

    // WRITES OF THE ISSUING BUNDLE
    input [19:0] dec_swr_idx_r,
    input [ 3:0] dec_swr_en_r,
    input [ 7:0] dec_swr_avail_r,
    input [11:0] dec_vwr_idx_r,
    input [ 2:0] dec_vwr_en_r,

    // SCALAR LOOKUP
    input  [29:0] dec_srd_idx_r,
    output [ 5:0] iss_sbusy_r,
    output [17:0] iss_stag_r,
    output [11:0] iss_sport_r,
    output [11:0] iss_savail_r,

    // VECTOR LOOKUP
    input  [19:0] dec_vrd_idx_r,
    output [ 4:0] iss_vbusy_r,
    output [14:0] iss_vtag_r,
    output [ 9:0] iss_vport_r,
    output [ 9:0] iss_vavail_r
);

  `include "ldsp_params.vh"

  localparam integer NSWR = 4;
  localparam integer NVWR = 3;
  localparam integer NSRD = 6;
  localparam integer NVRD = 5;

  // Vector availability follows from the source: the vector ALU result is in
  // E3, a vector load and a read-out are in C.
  localparam [4*2-1:0] VWR_AVAIL = {LDSP_AVAIL_C, LDSP_AVAIL_C, LDSP_AVAIL_C, LDSP_AVAIL_E3};

  // SCALAR ENTRIES
  reg [LDSP_NSREG-1:0] sbusy_q;
  reg [2:0] stag_q[0:LDSP_NSREG-1];
  reg [1:0] sport_q[0:LDSP_NSREG-1];
  reg [1:0] savail_q[0:LDSP_NSREG-1];

  genvar g;
  generate
    for (g = 0; g < LDSP_NSREG; g = g + 1) begin : g_sreg
      reg           write_hit;
      reg     [1:0] write_port;
      reg     [1:0] write_avail;
      integer       p;

      always @* begin
        write_hit   = 1'b0;
        write_port  = 2'd0;
        write_avail = LDSP_AVAIL_E2;
        for (p = 0; p < NSWR; p = p + 1) begin
          if (dec_swr_en_r[p] && (dec_swr_idx_r[5*p+:5] == g)) begin
            write_hit   = 1'b1;
            write_port  = p[1:0];
            write_avail = dec_swr_avail_r[2*p+:2];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sbusy_q[g]  <= 1'b0;
          stag_q[g]   <= 3'd0;
          sport_q[g]  <= 2'd0;
          savail_q[g] <= LDSP_AVAIL_E2;
        end else if (cm_squash) begin
          sbusy_q[g] <= 1'b0;
        end else if (iss_issue_r && write_hit) begin
          sbusy_q[g]  <= 1'b1;
          stag_q[g]   <= iss_tag_r;
          sport_q[g]  <= write_port;
          savail_q[g] <= write_avail;
        end else if (iss_v_c && (iss_tag_c == stag_q[g])) begin
          sbusy_q[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // VECTOR ENTRIES
  reg [LDSP_NVREG-1:0] vbusy_q;
  reg [2:0] vtag_q[0:LDSP_NVREG-1];
  reg [1:0] vport_q[0:LDSP_NVREG-1];

  generate
    for (g = 0; g < LDSP_NVREG; g = g + 1) begin : g_vreg
      reg           write_hit;
      reg     [1:0] write_port;
      integer       p;

      always @* begin
        write_hit  = 1'b0;
        write_port = 2'd0;
        for (p = 0; p < NVWR; p = p + 1) begin
          if (dec_vwr_en_r[p] && (dec_vwr_idx_r[4*p+:4] == g)) begin
            write_hit  = 1'b1;
            write_port = p[1:0];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vbusy_q[g] <= 1'b0;
          vtag_q[g]  <= 3'd0;
          vport_q[g] <= 2'd0;
        end else if (cm_squash) begin
          vbusy_q[g] <= 1'b0;
        end else if (iss_issue_r && write_hit) begin
          vbusy_q[g] <= 1'b1;
          vtag_q[g]  <= iss_tag_r;
          vport_q[g] <= write_port;
        end else if (iss_v_c && (iss_tag_c == vtag_q[g])) begin
          vbusy_q[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // LOOKUP
  generate
    for (g = 0; g < NSRD; g = g + 1) begin : g_slook
      wire [4:0] idx = dec_srd_idx_r[5*g+:5];
      assign iss_sbusy_r[g] = sbusy_q[idx];
      assign iss_stag_r[3*g+:3] = stag_q[idx];
      assign iss_sport_r[2*g+:2] = sport_q[idx];
      assign iss_savail_r[2*g+:2] = savail_q[idx];
    end

    for (g = 0; g < NVRD; g = g + 1) begin : g_vlook
      wire [3:0] idx = dec_vrd_idx_r[4*g+:4];
      wire [1:0] port = vport_q[idx];
      assign iss_vbusy_r[g] = vbusy_q[idx];
      assign iss_vtag_r[3*g+:3] = vtag_q[idx];
      assign iss_vport_r[2*g+:2] = port;
      assign iss_vavail_r[2*g+:2] = VWR_AVAIL[2*port+:2];
    end
  endgenerate

endmodule
