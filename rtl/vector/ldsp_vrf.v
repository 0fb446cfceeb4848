// Vector register file: sixteen 256-bit registers, SECDED per 32-bit granule.
module ldsp_vrf (
    input wire clk,
    input wire rst_n,

    // READ PORTS
    input  wire [  5*4-1:0] vrf_raddr,
    output wire [5*256-1:0] vrf_rdata,
    output wire [  5*8-1:0] vrf_rce,
    output wire [  5*8-1:0] vrf_rue,
    output wire [5*8*7-1:0] vrf_rsyn,

    // WRITE PORTS
    input wire [      1:0] vrf_we,
    input wire [  2*4-1:0] vrf_waddr,
    input wire [2*256-1:0] vrf_wdata
);

  `include "ldsp_params.vh"

  localparam integer READ_PORTS = 5;
  localparam integer WRITE_PORTS = 2;
  localparam integer CODE_W = LDSP_DWORD_W + LDSP_CHK32_W;
  localparam integer WORDS = LDSP_NVREG * LDSP_GRANULES;

  // CODE WORDS
  // Entry reg*8+granule holds {check, data}, so the index matches the error log.
  reg [CODE_W-1:0] vrf_mem_q[0:WORDS-1];

  wire [WRITE_PORTS*LDSP_GRANULES*LDSP_CHK32_W-1:0] write_check;

  integer port;
  integer granule;
  integer word;

  // Port 1 is written last, so it wins if both ports name one register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        vrf_mem_q[word] <= {CODE_W{1'b0}};
      end
    end else begin
      for (port = 0; port < WRITE_PORTS; port = port + 1) begin
        if (vrf_we[port]) begin
          for (granule = 0; granule < LDSP_GRANULES; granule = granule + 1) begin
            vrf_mem_q[{
              vrf_waddr[port*LDSP_VREG_IDX_W+:LDSP_VREG_IDX_W], granule[2:0]
            }] <= {
              write_check[(port*LDSP_GRANULES+granule)*LDSP_CHK32_W+:LDSP_CHK32_W],
              vrf_wdata[port*LDSP_VLEN+granule*LDSP_DWORD_W+:LDSP_DWORD_W]
            };
          end
        end
      end
    end
  end

  // ENCODE ON WRITE
  genvar gp;
  genvar gg;
  generate
    for (gp = 0; gp < WRITE_PORTS; gp = gp + 1) begin : g_wport
      for (gg = 0; gg < LDSP_GRANULES; gg = gg + 1) begin : g_gran
        ldsp_secded_enc #(
            .K(LDSP_DWORD_W)
        ) u_enc (
            .data_i  (vrf_wdata[gp*LDSP_VLEN+gg*LDSP_DWORD_W+:LDSP_DWORD_W]),
            .poison_i(1'b0),
            .check_o (write_check[(gp*LDSP_GRANULES+gg)*LDSP_CHK32_W+:LDSP_CHK32_W])
        );
      end
    end
  endgenerate

  // DECODE ON READ
  generate
    for (gp = 0; gp < READ_PORTS; gp = gp + 1) begin : g_rport
      for (gg = 0; gg < LDSP_GRANULES; gg = gg + 1) begin : g_gran
        wire [CODE_W-1:0] read_word;
        // The corrected check bits are not written back, because no read repairs the file.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [LDSP_CHK32_W-1:0] corrected_check;
        /* verilator lint_on UNUSEDSIGNAL */

        assign read_word = vrf_mem_q[{vrf_raddr[gp*LDSP_VREG_IDX_W+:LDSP_VREG_IDX_W], gg[2:0]}];

        ldsp_secded_dec #(
            .K(LDSP_DWORD_W)
        ) u_dec (
            .data_i (read_word[LDSP_DWORD_W-1:0]),
            .check_i(read_word[CODE_W-1:LDSP_DWORD_W]),
            .syn_o  (vrf_rsyn[(gp*LDSP_GRANULES+gg)*LDSP_CHK32_W+:LDSP_CHK32_W]),
            .ce_o   (vrf_rce[gp*LDSP_GRANULES+gg]),
            .ue_o   (vrf_rue[gp*LDSP_GRANULES+gg]),
            .data_o (vrf_rdata[gp*LDSP_VLEN+gg*LDSP_DWORD_W+:LDSP_DWORD_W]),
            .check_o(corrected_check)
        );
      end
    end
  endgenerate

endmodule
