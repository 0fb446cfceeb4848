// AXI4 slave giving DMA access to the program and data TCMs.
module ldsp_axi #(
    parameter integer AXI_ID_W = 4
) (
    input                     clk,
    input                     rst_n,
    input                     port_rst_n,      // low at once with the rst_n pin
    // AXI4 SLAVE
    input      [AXI_ID_W-1:0] s_axi_awid,
    input      [        31:0] s_axi_awaddr,
    input      [         7:0] s_axi_awlen,
    input      [         2:0] s_axi_awsize,
    input      [         1:0] s_axi_awburst,
    input                     s_axi_awvalid,
    output                    s_axi_awready,
    input      [        63:0] s_axi_wdata,
    input      [         7:0] s_axi_wstrb,
    input                     s_axi_wlast,
    input                     s_axi_wvalid,
    output                    s_axi_wready,
    output     [AXI_ID_W-1:0] s_axi_bid,
    output     [         1:0] s_axi_bresp,
    output                    s_axi_bvalid,
    input                     s_axi_bready,
    input      [AXI_ID_W-1:0] s_axi_arid,
    input      [        31:0] s_axi_araddr,
    input      [         7:0] s_axi_arlen,
    input      [         2:0] s_axi_arsize,
    input      [         1:0] s_axi_arburst,
    input                     s_axi_arvalid,
    output                    s_axi_arready,
    output     [AXI_ID_W-1:0] s_axi_rid,
    output     [        63:0] s_axi_rdata,
    output     [         1:0] s_axi_rresp,
    output                    s_axi_rlast,
    output                    s_axi_rvalid,
    input                     s_axi_rready,
    // PROGRAM TCM
    output                    axi_pt_req,
    output                    axi_pt_we,
    output     [        11:0] axi_pt_addr,
    output     [        63:0] axi_pt_wdata,
    output     [         7:0] axi_pt_wstrb,
    input                     pt_dma_gnt,
    input                     pt_dma_rsp,
    input      [        63:0] pt_dma_rdata,
    input                     pt_dma_ce,
    input                     pt_dma_ue,
    input      [         7:0] pt_dma_syn,
    // DATA TCM
    output                    axi_dt_req,
    output                    axi_dt_we,
    output     [        12:0] axi_dt_addr,
    output     [        63:0] axi_dt_wdata,
    output     [         7:0] axi_dt_wstrb,
    input                     dt_dma_gnt,
    input                     dt_dma_rsp,
    input      [        63:0] dt_dma_rdata,
    input                     dt_dma_ce,
    input                     dt_dma_ue,
    input      [        13:0] dt_dma_syn,
    // ERROR EVENTS
    output reg                axi_err_valid,
    output reg                axi_err_ue,
    output reg [         3:0] axi_err_array,
    output reg [        31:0] axi_err_addr,
    output reg [         7:0] axi_err_syn,
    output reg                axi_err2_valid,  // second word of a data TCM read beat
    output reg                axi_err2_ue,
    output reg [        31:0] axi_err2_addr,
    output reg [         6:0] axi_err2_syn
);

  `include "ldsp_params.vh"

  // EVENT FIELDS
  localparam integer EV_SYN_LO = 0;
  localparam integer EV_ADDR_LO = 8;
  localparam integer EV_ADDR_W = 18;  // byte addresses of both TCMs fit below 0x40000
  localparam integer EV_ARRAY_LO = EV_ADDR_LO + EV_ADDR_W;
  localparam integer EV_UE = EV_ARRAY_LO + 4;
  localparam integer EVENT_W = EV_UE + 1;
  localparam integer EFIFO_DEPTH = 4;

  // PORT OPEN
  // This flop gates every ready and valid output, so the handshakes inside
  // the port are the ones that the master sees. It clears as soon as rst_n
  // falls and sets at the first edge after the core reset ends.
  reg live_q;

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // READ CHANNEL
  wire        rd_req_dt;
  wire        rd_req_pt;
  wire [15:3] rd_word;
  wire        rd_gnt;
  wire        rd_dt_q2;
  wire        rd_pt_q2;
  wire [17:3] rd_word_q2;

  ldsp_axi_rd #(
      .ID_W(AXI_ID_W)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .live_i       (live_q),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .rd_req_dt    (rd_req_dt),
      .rd_req_pt    (rd_req_pt),
      .rd_word      (rd_word),
      .rd_gnt       (rd_gnt),
      .dt_dma_rdata (dt_dma_rdata),
      .dt_dma_ue    (dt_dma_ue),
      .pt_dma_rdata (pt_dma_rdata),
      .pt_dma_ue    (pt_dma_ue),
      .rd_dt_q2     (rd_dt_q2),
      .rd_pt_q2     (rd_pt_q2),
      .rd_word_q2   (rd_word_q2)
  );

  // WRITE CHANNEL
  wire        wr_room;
  wire        wr_req_dt;
  wire        wr_req_pt;
  wire [15:3] wr_word;
  wire [63:0] wr_wdata;
  wire [ 7:0] wr_wstrb;
  wire        wr_gnt;
  wire        wr_dt_q1;
  wire        wr_dt_q2;
  wire [17:3] wr_word_q2;

  ldsp_axi_wr #(
      .ID_W(AXI_ID_W)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .live_i       (live_q),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .wr_room      (wr_room),
      .wr_req_dt    (wr_req_dt),
      .wr_req_pt    (wr_req_pt),
      .wr_word      (wr_word),
      .wr_wdata     (wr_wdata),
      .wr_wstrb     (wr_wstrb),
      .wr_gnt       (wr_gnt),
      .dt_dma_ue    (dt_dma_ue),
      .pt_dma_ue    (pt_dma_ue),
      .wr_dt_q1     (wr_dt_q1),
      .wr_dt_q2     (wr_dt_q2),
      .wr_word_q2   (wr_word_q2)
  );

  // PORT ARBITRATION
  // When both channels want one port, the channel not served last time wins. A
  // beat that is refused keeps the port until its grant, so that the other
  // channel never restarts its wait. The grants reach only flops here and in
  // the beat queues, which retire a beat in the cycle after its grant.
  reg  dt_rd_first_q;
  reg  pt_rd_first_q;
  reg  dt_wait_q;
  reg  pt_wait_q;
  reg  dt_wait_rd_q;
  reg  pt_wait_rd_q;
  wire dt_rd_turn = dt_wait_q ? dt_wait_rd_q : (~wr_req_dt | dt_rd_first_q);
  wire pt_rd_turn = pt_wait_q ? pt_wait_rd_q : (~wr_req_pt | pt_rd_first_q);
  wire dt_pick_rd = rd_req_dt & dt_rd_turn;
  wire pt_pick_rd = rd_req_pt & pt_rd_turn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_rd_first_q <= 1'b0;
      pt_rd_first_q <= 1'b0;
      dt_wait_q     <= 1'b0;
      pt_wait_q     <= 1'b0;
      dt_wait_rd_q  <= 1'b0;
      pt_wait_rd_q  <= 1'b0;
    end else begin
      if (axi_dt_req && dt_dma_gnt) dt_rd_first_q <= ~dt_pick_rd;
      if (axi_pt_req && pt_dma_gnt) pt_rd_first_q <= ~pt_pick_rd;
      dt_wait_q    <= axi_dt_req & ~dt_dma_gnt;
      pt_wait_q    <= axi_pt_req & ~pt_dma_gnt;
      dt_wait_rd_q <= dt_pick_rd;
      pt_wait_rd_q <= pt_pick_rd;
    end
  end

  assign axi_dt_req = rd_req_dt | wr_req_dt;
  assign axi_dt_we = ~dt_pick_rd;
  assign axi_dt_addr = dt_pick_rd ? rd_word[15:3] : wr_word[15:3];
  assign axi_dt_wdata = wr_wdata;
  assign axi_dt_wstrb = wr_wstrb;

  assign axi_pt_req = rd_req_pt | wr_req_pt;
  assign axi_pt_we = ~pt_pick_rd;
  assign axi_pt_addr = pt_pick_rd ? rd_word[14:3] : wr_word[14:3];
  assign axi_pt_wdata = wr_wdata;
  assign axi_pt_wstrb = wr_wstrb;

  assign rd_gnt = (dt_pick_rd & dt_dma_gnt) | (pt_pick_rd & pt_dma_gnt);
  assign wr_gnt = (wr_req_dt & ~dt_pick_rd & dt_dma_gnt) | (wr_req_pt & ~pt_pick_rd & pt_dma_gnt);

  // ERROR EVENTS
  // Fields are {ue, array, byte address [17:0], syndrome}. A DTCM beat reports the
  // first of its two 32-bit words that shows a non-zero syndrome. A PTCM event
  // carries the program address, as fetch errors do, not the AXI address.
  function [EVENT_W-1:0] dma_event;
    input is_dt;
    input ue;
    input [17:3] word;
    input [13:0] dt_syn;
    input [7:0] pt_syn;
    reg high_word;
    begin
      high_word = (dt_syn[6:0] == 7'd0);
      if (is_dt) begin
        dma_event = {
          ue, LDSP_ARR_DTCM, word, high_word, 2'b00, 1'b0, high_word ? dt_syn[13:7] : dt_syn[6:0]
        };
      end else begin
        dma_event = {ue, LDSP_ARR_PTCM, 3'b000, word[14:3], 3'b000, pt_syn};
      end
    end
  endfunction

  wire [EVENT_W-1:0] rd_event = dma_event(
      rd_dt_q2, rd_dt_q2 ? dt_dma_ue : pt_dma_ue, rd_word_q2, dt_dma_syn, pt_dma_syn
  );
  wire [EVENT_W-1:0] wr_event = dma_event(1'b1, 1'b1, wr_word_q2, dt_dma_syn, pt_dma_syn);
  wire rd_event_valid = (rd_dt_q2 & (dt_dma_ce | dt_dma_ue)) | (rd_pt_q2 & (pt_dma_ce | pt_dma_ue));

  // SECOND READ WORD
  // A data TCM read beat whose two words both fail reports the high word in its own slot, so
  // that both count. The slot needs each word's class, which the bank reports only as a pair.
  function syndrome_correctable;
    input [6:0] syn;
    reg [2:0] weight;
    integer bit_index;
    begin
      weight = 3'd0;
      for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1)
      weight = weight + {2'b00, syn[bit_index]};
      syndrome_correctable = (weight == 3'd1) ||
          ((weight == 3'd3) && (syn != 7'h64) && (syn != 7'h68) && (syn != 7'h70));
    end
  endfunction

  wire rd_both = rd_dt_q2 && (dt_dma_syn[6:0] != 7'd0) && (dt_dma_syn[13:7] != 7'd0);
  wire rd_low_ue = !syndrome_correctable(dt_dma_syn[6:0]);
  wire rd_high_ue = !syndrome_correctable(dt_dma_syn[13:7]);
  wire wr_event_valid = wr_dt_q2 & dt_dma_ue;

  // Read events go out at once. Write events wait in a FIFO, and DTCM writes stop
  // while the FIFO could not take every one still in flight. A poisoned program
  // TCM write is logged by the program TCM itself, so it gets no event here.
  wire [EVENT_W-1:0] efifo_head;
  wire efifo_empty;
  wire efifo_full;
  wire [2:0] efifo_count;
  wire efifo_pop = ~rd_event_valid & ~efifo_empty;
  wire [3:0] wr_pending = {1'b0, efifo_count} + {3'd0, wr_dt_q1} + {3'd0, wr_dt_q2};

  assign wr_room = (wr_pending < EFIFO_DEPTH[3:0]);

  ldsp_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EFIFO_DEPTH)
  ) u_efifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (wr_event_valid),
      .data_i (wr_event),
      .pop_i  (efifo_pop),
      .data_o (efifo_head),
      .empty_o(efifo_empty),
      .full_o (efifo_full),
      .count_o(efifo_count)
  );

  wire [EVENT_W-1:0] out_event = rd_event_valid ? rd_event : efifo_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_err_valid <= 1'b0;
      axi_err_ue    <= 1'b0;
      axi_err_array <= LDSP_ARR_NONE;
      axi_err_addr  <= 32'd0;
      axi_err_syn   <= 8'd0;
      axi_err2_valid <= 1'b0;
      axi_err2_ue    <= 1'b0;
      axi_err2_addr  <= 32'd0;
      axi_err2_syn   <= 7'd0;
    end else begin
      axi_err_valid <= rd_event_valid | ~efifo_empty;
      axi_err_ue    <= (rd_event_valid && rd_both) ? rd_low_ue : out_event[EV_UE];
      axi_err_array <= out_event[EV_ARRAY_LO+:4];
      axi_err_addr  <= {{(32 - EV_ADDR_W) {1'b0}}, out_event[EV_ADDR_LO+:EV_ADDR_W]};
      axi_err_syn   <= out_event[EV_SYN_LO+:8];
      axi_err2_valid <= rd_event_valid && rd_both;
      axi_err2_ue    <= rd_high_ue;
      axi_err2_addr  <= {{(32 - EV_ADDR_W) {1'b0}}, rd_word_q2[17:3], 3'b100};
      axi_err2_syn   <= dt_dma_syn[13:7];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire unused_axi = &{1'b0, pt_dma_rsp, dt_dma_rsp, efifo_full};
  // verilator lint_on UNUSEDSIGNAL

endmodule
