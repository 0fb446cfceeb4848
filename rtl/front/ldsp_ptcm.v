// Program TCM of two line banks with fetch, DMA, repair and scrub arbitration.
module ldsp_ptcm (
    input wire clk,
    input wire rst_n,

    // FETCH
    input  wire         fe_req_f1,
    input  wire         fe_redirect_f1,  // line and line + 1 in one cycle
    input  wire [ 10:0] fe_line_f1,
    output wire         pt_gnt_f1,
    output wire [143:0] pt_line0_f2,
    output wire [143:0] pt_line1_f2,

    // DMA
    input  wire        axi_pt_req,
    input  wire        axi_pt_we,
    input  wire [11:0] axi_pt_addr,   // 64-bit word index
    input  wire [63:0] axi_pt_wdata,
    input  wire [ 7:0] axi_pt_wstrb,
    output wire        pt_dma_gnt,
    output wire        pt_dma_rsp,
    output wire [63:0] pt_dma_rdata,
    output wire        pt_dma_ce,
    output wire        pt_dma_ue,
    output wire [ 7:0] pt_dma_syn,

    // POISONED READ-MODIFY-WRITE
    output wire        pt_poison_ev,
    output wire [14:0] pt_poison_addr,  // byte address
    output wire [ 7:0] pt_poison_syn,

    // REPAIR, WHOLE CODE WORDS
    input  wire        rep_pt_req,
    input  wire [11:0] rep_pt_addr,
    input  wire [71:0] rep_pt_code,
    output wire        pt_rep_gnt,

    // SCRUB READS
    input  wire        scr_pt_req,
    input  wire [11:0] scr_pt_addr,
    output wire        pt_scr_gnt,
    output wire        pt_scr_rsp,
    output wire        pt_scr_ce,
    output wire        pt_scr_ue,
    output wire [ 7:0] pt_scr_syn
);

  `include "ldsp_params.vh"

  localparam integer RowW = 10;
  localparam integer WordW = LDSP_PWORD_W;
  localparam integer CheckW = LDSP_CHK64_W;
  localparam integer CodeW = LDSP_PCODE_W;
  localparam integer AddrW = 12;

  // DMA AGE
  // A beat that keeps losing climbs above sequential fetch and then above a
  // redirect, so fetch alone can hold a DMA beat back for two cycles at most.
  reg [1:0] dma_lost_q;
  wire dma_part = axi_pt_we && (axi_pt_wstrb != 8'hff);
  wire dma_old = dma_lost_q[1];
  wire dma_aged = dma_lost_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_lost_q <= 2'd0;
    else if (pt_dma_gnt || !axi_pt_req) dma_lost_q <= 2'd0;
    else if (!dma_old) dma_lost_q <= dma_lost_q + 2'd1;
  end

  // RESPONSE PIPE
  // Stage 1 is the cycle after the grant. Stage 2 holds the raw code word and
  // returns the response, and a partial write writes its bank from there.
  reg              s1_v_q;
  reg              s1_scrub_q;
  reg              s1_we_q;
  reg              s1_part_q;
  reg  [AddrW-1:0] s1_addr_q;
  reg  [WordW-1:0] s1_wdata_q;
  reg  [      7:0] s1_wstrb_q;
  reg              s2_v_q;
  reg              s2_scrub_q;
  reg              s2_we_q;
  reg              s2_part_q;
  reg  [AddrW-1:0] s2_addr_q;
  reg  [WordW-1:0] s2_wdata_q;
  reg  [      7:0] s2_wstrb_q;
  reg  [CodeW-1:0] s2_code_q;

  wire [      1:0] hold;
  wire [      1:0] rmw_write;

  assign hold[0] = (s1_v_q && s1_part_q && !s1_addr_q[1]) || (s2_v_q && s2_part_q && !s2_addr_q[1]);
  assign hold[1] = (s1_v_q && s1_part_q && s1_addr_q[1]) || (s2_v_q && s2_part_q && s2_addr_q[1]);
  assign rmw_write[0] = s2_v_q && s2_part_q && !s2_addr_q[1];
  assign rmw_write[1] = s2_v_q && s2_part_q && s2_addr_q[1];

  // MERGE AND RE-ENCODE
  wire [ WordW-1:0] read_data;
  wire [CheckW-1:0] read_syn;
  wire              read_ce;
  wire              read_ue;
  wire [CheckW-1:0] read_check_unused;
  wire [ WordW-1:0] merge_data;
  wire [CheckW-1:0] merge_check;
  wire [CheckW-1:0] dma_check;

  ldsp_secded_dec #(
      .K(WordW)
  ) u_dec (
      .data_i (s2_code_q[WordW-1:0]),
      .check_i(s2_code_q[CodeW-1:WordW]),
      .syn_o  (read_syn),
      .ce_o   (read_ce),
      .ue_o   (read_ue),
      .data_o (read_data),
      .check_o(read_check_unused)
  );

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_merge
      assign merge_data[8*byte_index+:8] = s2_wstrb_q[byte_index] ?
          s2_wdata_q[8*byte_index+:8] : read_data[8*byte_index+:8];
    end
  endgenerate

  ldsp_secded_enc #(
      .K(WordW)
  ) u_merge_enc (
      .data_i  (merge_data),
      .poison_i(read_ue),
      .check_o (merge_check)
  );

  ldsp_secded_enc #(
      .K(WordW)
  ) u_dma_enc (
      .data_i  (axi_pt_wdata),
      .poison_i(1'b0),
      .check_o (dma_check)
  );

  // BANK ARBITRATION
  // Order per bank: held read-modify-write, repair, DMA lost twice, redirect,
  // DMA lost once, sequential fetch, DMA, scrub. A redirect needs both banks.
  wire [1:0] rep_hit = {rep_pt_req && rep_pt_addr[1], rep_pt_req && !rep_pt_addr[1]};
  wire [1:0] dma_hit = {axi_pt_req && axi_pt_addr[1], axi_pt_req && !axi_pt_addr[1]};
  wire [1:0] seq_hit = {2{fe_req_f1 && !fe_redirect_f1}} & {fe_line_f1[0], !fe_line_f1[0]};
  wire [1:0] scr_hit = {scr_pt_req && scr_pt_addr[1], scr_pt_req && !scr_pt_addr[1]};
  wire [1:0] top_busy = hold | rep_hit | (dma_hit & {2{dma_old}});
  wire redirect_req = fe_req_f1 && fe_redirect_f1;
  wire redirect_gnt = redirect_req && (top_busy == 2'b00);

  wire [1:0] rep_gnt = rep_hit & ~hold;
  wire [1:0] dma_gnt = dma_hit & ~hold & ~rep_hit &
      ({2{dma_old}} | ({2{!redirect_req}} & ({2{dma_aged}} | ~seq_hit)));
  wire [1:0] seq_gnt = seq_hit & ~top_busy & ~(dma_hit &{2{dma_aged}});
  wire [1:0] scr_gnt = scr_hit & ~hold & ~rep_hit & {2{!axi_pt_req && !fe_req_f1}};

  assign pt_gnt_f1  = redirect_gnt || (seq_gnt != 2'b00);
  assign pt_dma_gnt = (dma_gnt != 2'b00);
  assign pt_rep_gnt = (rep_gnt != 2'b00);
  assign pt_scr_gnt = (scr_gnt != 2'b00);

  // BANK ADDRESSES
  // The even bank reads line + 1 when a redirect starts on an odd line.
  wire [RowW-1:0] fetch_row_even = fe_line_f1[10:1] + {9'd0, fe_line_f1[0]};
  wire [RowW-1:0] fetch_row_odd = fe_line_f1[10:1];
  wire [2*RowW-1:0] fetch_row = {fetch_row_odd, fetch_row_even};
  wire dma_read = !axi_pt_we || dma_part;

  wire [4*CodeW-1:0] bank_rdata;
  reg line_swap_f2;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg [RowW-1:0] early_row;
      reg [RowW-1:0] late_row;
      reg write_word;
      reg [WordW-1:0] write_data;
      reg [CheckW-1:0] write_check;

      // Requesters that outrank a redirect are resolved from state and the
      // DMA age, so sc_redirect_r only steers the last mux.
      wire early = rmw_write[bank] || rep_hit[bank] || (dma_hit[bank] && dma_old);
      wire [RowW-1:0] row = early ? early_row :
          (fe_redirect_f1 ? fetch_row[RowW*bank+:RowW] : late_row);

      always @(*) begin
        if (rmw_write[bank]) early_row = s2_addr_q[AddrW-1:2];
        else if (rep_hit[bank]) early_row = rep_pt_addr[AddrW-1:2];
        else early_row = axi_pt_addr[AddrW-1:2];
      end

      always @(*) begin
        if (dma_hit[bank] && dma_aged) late_row = axi_pt_addr[AddrW-1:2];
        else if (seq_hit[bank]) late_row = fetch_row[RowW*bank+:RowW];
        else if (dma_hit[bank]) late_row = axi_pt_addr[AddrW-1:2];
        else late_row = scr_pt_addr[AddrW-1:2];
      end

      // WRITE SOURCE
      always @(*) begin
        if (rmw_write[bank]) begin
          write_word  = s2_addr_q[0];
          write_data  = merge_data;
          write_check = merge_check;
        end else if (rep_hit[bank]) begin
          write_word  = rep_pt_addr[0];
          write_data  = rep_pt_code[WordW-1:0];
          write_check = rep_pt_code[CodeW-1:WordW];
        end else begin
          write_word  = axi_pt_addr[0];
          write_data  = axi_pt_wdata;
          write_check = dma_check;
        end
      end

      wire read = redirect_gnt || seq_gnt[bank] || (dma_gnt[bank] && dma_read) || scr_gnt[bank];
      wire write = rmw_write[bank] || rep_gnt[bank] || (dma_gnt[bank] && !dma_read);
      wire [WordW-1:0] word0_rdata;
      wire [WordW-1:0] word1_rdata;
      wire [2*CheckW-1:0] check_rdata;

      ldsp_sram_1p #(
          .DEPTH(LDSP_PBANK_ROWS),
          .WIDTH(WordW)
      ) u_word0 (
          .clk    (clk),
          .en_i   (read || (write && !write_word)),
          .we_i   (write),
          .addr_i (row),
          .wdata_i(write_data),
          .bmask_i({WordW{1'b1}}),
          .rdata_o(word0_rdata)
      );

      ldsp_sram_1p #(
          .DEPTH(LDSP_PBANK_ROWS),
          .WIDTH(WordW)
      ) u_word1 (
          .clk    (clk),
          .en_i   (read || (write && write_word)),
          .we_i   (write),
          .addr_i (row),
          .wdata_i(write_data),
          .bmask_i({WordW{1'b1}}),
          .rdata_o(word1_rdata)
      );

      ldsp_sram_1p #(
          .DEPTH(LDSP_PBANK_ROWS),
          .WIDTH(2 * CheckW)
      ) u_check (
          .clk    (clk),
          .en_i   (read || write),
          .we_i   (write),
          .addr_i (row),
          .wdata_i({write_check, write_check}),
          .bmask_i(write_word ? 16'hff00 : 16'h00ff),
          .rdata_o(check_rdata)
      );

      assign bank_rdata[2*CodeW*bank+:2*CodeW] = {
        check_rdata[2*CheckW-1:CheckW], word1_rdata, check_rdata[CheckW-1:0], word0_rdata
      };
    end
  endgenerate

  // FETCH DATA, F2
  wire [2*CodeW-1:0] even_line = bank_rdata[2*CodeW-1:0];
  wire [2*CodeW-1:0] odd_line = bank_rdata[4*CodeW-1:2*CodeW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_swap_f2 <= 1'b0;
    else if (pt_gnt_f1) line_swap_f2 <= fe_line_f1[0];
  end

  assign pt_line0_f2 = line_swap_f2 ? odd_line : even_line;
  assign pt_line1_f2 = line_swap_f2 ? even_line : odd_line;

  // RESPONSE PIPE REGISTERS
  wire dma_any = pt_dma_gnt || pt_scr_gnt;
  wire [2*CodeW-1:0] s1_line = s1_addr_q[1] ? odd_line : even_line;
  wire [CodeW-1:0] s1_code = s1_addr_q[0] ? s1_line[2*CodeW-1:CodeW] : s1_line[CodeW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v_q <= 1'b0;
      s1_scrub_q <= 1'b0;
      s1_we_q <= 1'b0;
      s1_part_q <= 1'b0;
      s2_v_q <= 1'b0;
      s2_scrub_q <= 1'b0;
      s2_we_q <= 1'b0;
      s2_part_q <= 1'b0;
    end else begin
      s1_v_q <= dma_any;
      s1_scrub_q <= pt_scr_gnt;
      s1_we_q <= pt_dma_gnt && axi_pt_we;
      s1_part_q <= pt_dma_gnt && dma_part;
      s2_v_q <= s1_v_q;
      s2_scrub_q <= s1_scrub_q;
      s2_we_q <= s1_we_q;
      s2_part_q <= s1_part_q;
    end
  end

  // Stage 1 data loads every cycle and is qualified by s1_v_q, which keeps
  // the grant off a wide enable. A scrub read is granted only without a DMA
  // request, so the request picks the address.
  always @(posedge clk) begin
    s1_addr_q  <= axi_pt_req ? axi_pt_addr : scr_pt_addr;
    s1_wdata_q <= axi_pt_wdata;
    s1_wstrb_q <= axi_pt_wstrb;
    if (s1_v_q) begin
      s2_addr_q  <= s1_addr_q;
      s2_wdata_q <= s1_wdata_q;
      s2_wstrb_q <= s1_wstrb_q;
      s2_code_q  <= s1_code;
    end
  end

  // RESPONSES
  wire s2_read = s2_v_q && (!s2_we_q || s2_part_q);

  assign pt_dma_rsp = s2_v_q && !s2_scrub_q;
  assign pt_dma_rdata = read_data;
  assign pt_dma_ce = s2_read && !s2_scrub_q && read_ce;
  assign pt_dma_ue = s2_read && !s2_scrub_q && read_ue;
  assign pt_dma_syn = s2_read ? read_syn : {CheckW{1'b0}};

  assign pt_poison_ev = (rmw_write != 2'b00) && read_ue;
  assign pt_poison_addr = {s2_addr_q, 3'b000};
  assign pt_poison_syn = read_syn;

  assign pt_scr_rsp = s2_v_q && s2_scrub_q;
  assign pt_scr_ce = pt_scr_rsp && read_ce;
  assign pt_scr_ue = pt_scr_rsp && read_ue;
  assign pt_scr_syn = read_syn;

endmodule
