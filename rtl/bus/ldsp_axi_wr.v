// AXI4 write channel: burst issue to the TCM ports and one write response per burst.
module ldsp_axi_wr #(
    parameter integer ID_W = 4
) (
    input                 clk,
    input                 rst_n,
    input                 live_i,
    // WRITE ADDRESS, DATA AND RESPONSE
    input      [ID_W-1:0] s_axi_awid,
    input      [    31:0] s_axi_awaddr,
    input      [     7:0] s_axi_awlen,
    input      [     2:0] s_axi_awsize,
    input      [     1:0] s_axi_awburst,
    input                 s_axi_awvalid,
    output                s_axi_awready,
    input      [    63:0] s_axi_wdata,
    input      [     7:0] s_axi_wstrb,
    input                 s_axi_wlast,
    input                 s_axi_wvalid,
    output                s_axi_wready,
    output     [ID_W-1:0] s_axi_bid,
    output     [     1:0] s_axi_bresp,
    output                s_axi_bvalid,
    input                 s_axi_bready,
    // PORT REQUEST
    input                 wr_room,        // error log can take one more DTCM write event
    output                wr_req_dt,
    output                wr_req_pt,
    output     [    15:3] wr_word,
    output     [    63:0] wr_wdata,
    output     [     7:0] wr_wstrb,
    input                 wr_gnt,         // the presented beat is granted
    // PORT RESPONSE
    input                 dt_dma_ue,
    input                 pt_dma_ue,
    output                wr_dt_q1,
    output reg            wr_dt_q2,       // response now on the DTCM port is ours
    output reg [    17:3] wr_word_q2
);

  `include "ldsp_params.vh"

  localparam integer WFIFO_DEPTH = 2;
  localparam integer BFIFO_DEPTH = 4;

  // BEAT GENERATOR
  wire            beat_valid;
  wire [    31:0] beat_addr;
  wire [     1:0] beat_size;
  wire            beat_last;
  wire [ID_W-1:0] beat_id;
  wire            beat_take;

  ldsp_axi_burst #(
      .ID_W(ID_W)
  ) u_burst (
      .clk         (clk),
      .rst_n       (rst_n),
      .live_i      (live_i),
      .a_id_i      (s_axi_awid),
      .a_addr_i    (s_axi_awaddr),
      .a_len_i     (s_axi_awlen),
      .a_size_i    (s_axi_awsize),
      .a_burst_i   (s_axi_awburst),
      .a_valid_i   (s_axi_awvalid),
      .a_ready_o   (s_axi_awready),
      .beat_valid_o(beat_valid),
      .beat_addr_o (beat_addr),
      .beat_size_o (beat_size),
      .beat_last_o (beat_last),
      .beat_id_o   (beat_id),
      .beat_take_i (beat_take)
  );

  // WRITE DATA FIFO
  wire        wfifo_empty;
  wire        wfifo_full;
  wire [ 1:0] wfifo_count;
  wire [63:0] data_head;
  wire [ 7:0] strb_head;

  assign s_axi_wready = live_i & ~wfifo_full;

  ldsp_fifo #(
      .WIDTH(72),
      .DEPTH(WFIFO_DEPTH)
  ) u_wfifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (s_axi_wvalid & s_axi_wready),
      .data_i ({s_axi_wstrb, s_axi_wdata}),
      .pop_i  (beat_take),
      .data_o ({strb_head, data_head}),
      .empty_o(wfifo_empty),
      .full_o (wfifo_full),
      .count_o(wfifo_count)
  );

  // BYTE LANES OF THE BEAT
  wire [3:0] beat_bytes = 4'd1 << beat_size;
  wire [3:0] lane_low = {1'b0, beat_addr[2:0]};
  wire [3:0] lane_end = {1'b0, beat_addr[2:0] & ~(beat_bytes[2:0] - 3'd1)} + beat_bytes;
  reg  [7:0] lane_mask;
  integer    lane;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_mask[lane] = (lane[3:0] >= lane_low) && (lane[3:0] < lane_end);
    end
  end

  // ADDRESS DECODE
  wire hit_dt = (beat_addr[31:16] == LDSP_AXI_DTCM_BASE[31:16]);
  wire hit_pt = (beat_addr[31:15] == LDSP_AXI_PTCM_BASE[31:15]);

  // BEAT QUEUE
  // Fields are {data TCM, program TCM, last, ID, word, strobes, data}.
  localparam integer BEAT_W = 2 + 1 + ID_W + 15 + 8 + 64;
  localparam integer WORD_LO = 72;

  wire              queue_space;
  wire              pres_valid;
  wire [BEAT_W-1:0] pres_beat;
  wire              take;
  wire              ack;
  wire [BEAT_W-1:0] acked_beat;

  assign beat_take = beat_valid & ~wfifo_empty & queue_space;

  wire [BEAT_W-1:0] new_beat = {
    hit_dt, hit_pt, beat_last, beat_id, beat_addr[17:3], strb_head & lane_mask, data_head
  };

  ldsp_axi_beatq #(
      .W(BEAT_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (beat_take),
      .data_i (new_beat),
      .space_o(queue_space),
      .valid_o(pres_valid),
      .beat_o (pres_beat),
      .take_i (take),
      .ack_o  (ack),
      .acked_o(acked_beat)
  );

  wire pres_dt = pres_beat[BEAT_W-1];
  wire pres_pt = pres_beat[BEAT_W-2];
  wire pres_last = pres_beat[BEAT_W-3];
  wire pres_none = ~pres_dt & ~pres_pt;
  wire acked_dt = acked_beat[BEAT_W-1];
  wire acked_pt = acked_beat[BEAT_W-2];
  wire acked_last = acked_beat[BEAT_W-3];

  // ISSUE
  // The last beat of a burst issues only when the response FIFO has room for its
  // response and for every other last beat in flight. A beat outside both TCMs
  // needs no grant.
  reg valid_q2;
  reg last_q2;
  wire bfifo_empty;
  wire bfifo_full;
  wire [2:0] bfifo_count;
  wire [3:0] b_occupancy = {1'b0, bfifo_count} + {3'd0, ack & acked_last}
                         + {3'd0, valid_q2 & last_q2};
  wire b_room = ~pres_last | (b_occupancy < BFIFO_DEPTH[3:0]);
  wire issue_ok = pres_valid & b_room;

  assign wr_req_dt = issue_ok & pres_dt & wr_room;
  assign wr_req_pt = issue_ok & pres_pt;
  assign wr_word   = pres_beat[WORD_LO+:13];
  assign wr_wdata  = pres_beat[63:0];
  assign wr_wstrb  = pres_beat[71:64];
  assign take      = issue_ok & (pres_none | wr_gnt);
  assign wr_dt_q1  = ack & acked_dt;

  // RESPONSE PIPELINE
  // The TCM answers two cycles after the grant, one after the beat retires.
  reg            wr_pt_q2;
  reg [ID_W-1:0] id_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      wr_dt_q2 <= 1'b0;
      wr_pt_q2 <= 1'b0;
      last_q2  <= 1'b0;
    end else begin
      valid_q2 <= ack;
      wr_dt_q2 <= ack & acked_dt;
      wr_pt_q2 <= ack & acked_pt;
      last_q2  <= ack & acked_last;
    end
  end

  always @(posedge clk) begin
    id_q2      <= acked_beat[WORD_LO+15+:ID_W];
    wr_word_q2 <= acked_beat[WORD_LO+:15];
  end

  // BURST RESPONSE
  // The codes are ordered OKAY < SLVERR < DECERR, so the worst beat is the largest.
  reg  [1:0] beat_resp;
  reg  [1:0] burst_resp_q;
  wire [1:0] worst_resp = (beat_resp > burst_resp_q) ? beat_resp : burst_resp_q;

  always @(*) begin
    if (wr_dt_q2) beat_resp = dt_dma_ue ? LDSP_RESP_SLVERR : LDSP_RESP_OKAY;
    else if (wr_pt_q2) beat_resp = pt_dma_ue ? LDSP_RESP_SLVERR : LDSP_RESP_OKAY;
    else beat_resp = LDSP_RESP_DECERR;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_resp_q <= LDSP_RESP_OKAY;
    end else if (valid_q2) begin
      burst_resp_q <= last_q2 ? LDSP_RESP_OKAY : worst_resp;
    end
  end

  wire [1:0] head_bresp;

  ldsp_fifo #(
      .WIDTH(ID_W + 2),
      .DEPTH(BFIFO_DEPTH)
  ) u_bfifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (valid_q2 & last_q2),
      .data_i ({id_q2, worst_resp}),
      .pop_i  (s_axi_bready & s_axi_bvalid),
      .data_o ({s_axi_bid, head_bresp}),
      .empty_o(bfifo_empty),
      .full_o (bfifo_full),
      .count_o(bfifo_count)
  );

  // Forced low while empty, as on the read channel.
  assign s_axi_bvalid = live_i & ~bfifo_empty;
  assign s_axi_bresp  = head_bresp & {2{s_axi_bvalid}};

  // verilator lint_off UNUSEDSIGNAL
  wire unused_wr = &{1'b0, s_axi_wlast, bfifo_full, wfifo_count, pres_beat[BEAT_W-4:WORD_LO+13],
                     acked_beat[WORD_LO-1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
