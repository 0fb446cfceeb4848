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
    input wire [2*256-1:0] vrf_wdata,

    // REPAIR, index*8+granule
    input wire       rp_vrf_req,
    input wire [6:0] rp_vrf_idx,

    // INJECTION
    input wire        ij_fire,
    input wire [15:0] ij_index,
    input wire [38:0] ij_mask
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

  // REPAIR PORT
  // The repair borrows read port 0 in the cycle after a replay, when R is
  // empty, and picks its granule from the port's eight decoders.
  wire [LDSP_VREG_IDX_W-1:0] port0_addr = rp_vrf_req ? rp_vrf_idx[6:3] :
      vrf_raddr[LDSP_VREG_IDX_W-1:0];

  // Reads return the raw data bits. Only port 0 forms the corrected granule,
  // for the repair write, and the other decoders give the flags alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [READ_PORTS*LDSP_VLEN-1:0] read_fixed;
  wire [READ_PORTS*LDSP_GRANULES*LDSP_CHK32_W-1:0] read_check;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [2:0] repair_gran = rp_vrf_idx[2:0];
  wire [LDSP_GRANULES-1:0] port0_ce = vrf_rce[LDSP_GRANULES-1:0];
  wire [LDSP_GRANULES-1:0] port0_ue = vrf_rue[LDSP_GRANULES-1:0];
  wire repair_we = rp_vrf_req && port0_ce[repair_gran] && !port0_ue[repair_gran];
  wire [CODE_W-1:0] repair_code = {
    read_check[repair_gran*LDSP_CHK32_W+:LDSP_CHK32_W],
    read_fixed[repair_gran*LDSP_DWORD_W+:LDSP_DWORD_W]
  };

  // WRITE SELECT
  // Port 1 takes precedence if both ports name one register, a commit write
  // over a repair, and an injection flips whatever is written.
  wire [WORDS-1:0] word_we;
  wire [WORDS*CODE_W-1:0] word_code;

  genvar gw;
  generate
    for (gw = 0; gw < WORDS; gw = gw + 1) begin : g_word
      localparam integer REG = gw / LDSP_GRANULES;
      localparam integer GRAN = gw % LDSP_GRANULES;
      localparam [15:0] INDEX = gw;
      wire hit0;
      wire hit1;
      wire repair;
      wire inject;
      wire [CODE_W-1:0] commit_code;
      wire [CODE_W-1:0] written;

      assign hit0 = vrf_we[0] && (vrf_waddr[0+:LDSP_VREG_IDX_W] == REG[LDSP_VREG_IDX_W-1:0]);
      assign hit1 = vrf_we[1] && (vrf_waddr[LDSP_VREG_IDX_W+:LDSP_VREG_IDX_W] == REG[LDSP_VREG_IDX_W-1:0]);
      assign repair = repair_we && (rp_vrf_idx == INDEX[6:0]);
      assign inject = ij_fire && (ij_index == INDEX);
      assign word_we[gw] = hit0 || hit1 || repair || inject;
      assign word_code[gw*CODE_W+:CODE_W] = written ^ (inject ? ij_mask : {CODE_W{1'b0}});
      assign written = (hit0 || hit1) ? commit_code : repair ? repair_code : vrf_mem_q[gw];
      assign commit_code = hit1 ? {
        write_check[(LDSP_GRANULES+GRAN)*LDSP_CHK32_W+:LDSP_CHK32_W],
        vrf_wdata[LDSP_VLEN+GRAN*LDSP_DWORD_W+:LDSP_DWORD_W]
      } : {
        write_check[GRAN*LDSP_CHK32_W+:LDSP_CHK32_W], vrf_wdata[GRAN*LDSP_DWORD_W+:LDSP_DWORD_W]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : write_words
    integer word;
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        vrf_mem_q[word] <= {CODE_W{1'b0}};
      end
    end else begin
      for (word = 0; word < WORDS; word = word + 1) begin
        if (word_we[word]) begin
          vrf_mem_q[word] <= word_code[word*CODE_W+:CODE_W];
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
  // Each port decodes its index to one select per register, and a granule is
  // an AND-OR over the sixteen registers, so no index bit steers a mux tree.
  generate
    for (gp = 0; gp < READ_PORTS; gp = gp + 1) begin : g_rport
      wire [LDSP_VREG_IDX_W-1:0] addr;
      reg [LDSP_NVREG-1:0] select;
      integer entry;

      if (gp == 0) begin : g_shared
        assign addr = port0_addr;
      end else begin : g_own
        assign addr = vrf_raddr[gp*LDSP_VREG_IDX_W+:LDSP_VREG_IDX_W];
      end

      always @* begin
        for (entry = 0; entry < LDSP_NVREG; entry = entry + 1) begin
          select[entry] = (addr == entry[LDSP_VREG_IDX_W-1:0]);
        end
      end

      for (gg = 0; gg < LDSP_GRANULES; gg = gg + 1) begin : g_gran
        reg [CODE_W-1:0] read_word;
        integer word;

        always @* begin
          read_word = {CODE_W{1'b0}};
          for (word = 0; word < LDSP_NVREG; word = word + 1) begin
            read_word = read_word | (vrf_mem_q[word*LDSP_GRANULES+gg] & {CODE_W{select[word]}});
          end
        end

        assign vrf_rdata[gp*LDSP_VLEN+gg*LDSP_DWORD_W+:LDSP_DWORD_W] = read_word[LDSP_DWORD_W-1:0];

        ldsp_secded_dec #(
            .K(LDSP_DWORD_W)
        ) u_dec (
            .data_i (read_word[LDSP_DWORD_W-1:0]),
            .check_i(read_word[CODE_W-1:LDSP_DWORD_W]),
            .syn_o  (vrf_rsyn[(gp*LDSP_GRANULES+gg)*LDSP_CHK32_W+:LDSP_CHK32_W]),
            .ce_o   (vrf_rce[gp*LDSP_GRANULES+gg]),
            .ue_o   (vrf_rue[gp*LDSP_GRANULES+gg]),
            .data_o (read_fixed[gp*LDSP_VLEN+gg*LDSP_DWORD_W+:LDSP_DWORD_W]),
            .check_o(read_check[(gp*LDSP_GRANULES+gg)*LDSP_CHK32_W+:LDSP_CHK32_W])
        );
      end
    end
  endgenerate

endmodule
