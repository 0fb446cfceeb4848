// AXI4 read channel: burst issue to the TCM ports and in-order read data return.
module ldsp_axi_rd #(
    parameter integer ID_W = 4
) (
    input                 clk,
    input                 rst_n,
    input                 live_i,
    // READ ADDRESS AND DATA
    input      [ID_W-1:0] s_axi_arid,
    input      [    31:0] s_axi_araddr,
    input      [     7:0] s_axi_arlen,
    input      [     2:0] s_axi_arsize,
    input      [     1:0] s_axi_arburst,
    input                 s_axi_arvalid,
    output                s_axi_arready,
    output     [ID_W-1:0] s_axi_rid,
    output     [    63:0] s_axi_rdata,
    output     [     1:0] s_axi_rresp,
    output                s_axi_rlast,
    output                s_axi_rvalid,
    input                 s_axi_rready,
    // PORT REQUEST
    output                rd_req_dt,
    output                rd_req_pt,
    output     [    15:3] rd_word,
    input                 rd_gnt,         // the presented beat is granted
    // PORT RESPONSE
    input      [    63:0] dt_dma_rdata,
    input                 dt_dma_ue,
    input      [    63:0] pt_dma_rdata,
    input                 pt_dma_ue,
    output reg            rd_dt_q2,       // response now on the DTCM port is ours
    output reg            rd_pt_q2,
    output reg [    17:3] rd_word_q2
);

  `include "ldsp_params.vh"

  localparam integer RFIFO_DEPTH = 4;
  localparam integer RFIFO_W = ID_W + 64 + 2 + 1;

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
      .a_id_i      (s_axi_arid),
      .a_addr_i    (s_axi_araddr),
      .a_len_i     (s_axi_arlen),
      .a_size_i    (s_axi_arsize),
      .a_burst_i   (s_axi_arburst),
      .a_valid_i   (s_axi_arvalid),
      .a_ready_o   (s_axi_arready),
      .beat_valid_o(beat_valid),
      .beat_addr_o (beat_addr),
      .beat_size_o (beat_size),
      .beat_last_o (beat_last),
      .beat_id_o   (beat_id),
      .beat_take_i (beat_take)
  );

  // ADDRESS DECODE
  wire hit_dt = (beat_addr[31:16] == LDSP_AXI_DTCM_BASE[31:16]);
  wire hit_pt = (beat_addr[31:15] == LDSP_AXI_PTCM_BASE[31:15]);

  // BEAT QUEUE
  // Fields are {data TCM, program TCM, last, ID, word}.
  localparam integer BEAT_W = 2 + 1 + ID_W + 15;

  wire              queue_space;
  wire              pres_valid;
  wire [BEAT_W-1:0] pres_beat;
  wire              take;
  wire              ack;
  wire [BEAT_W-1:0] acked_beat;

  assign beat_take = beat_valid & queue_space;

  ldsp_axi_beatq #(
      .W(BEAT_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (beat_take),
      .data_i ({hit_dt, hit_pt, beat_last, beat_id, beat_addr[17:3]}),
      .space_o(queue_space),
      .valid_o(pres_valid),
      .beat_o (pres_beat),
      .take_i (take),
      .ack_o  (ack),
      .acked_o(acked_beat)
  );

  wire       pres_dt = pres_beat[BEAT_W-1];
  wire       pres_pt = pres_beat[BEAT_W-2];
  wire       pres_none = ~pres_dt & ~pres_pt;

  // ISSUE
  // A beat issues only when the response FIFO has room for it and for every beat
  // still in flight, so RREADY back-pressure never drops data. A beat outside
  // both TCMs needs no grant.
  reg        valid_q2;
  wire [2:0] fifo_count;
  wire [3:0] occupancy = {1'b0, fifo_count} + {3'd0, ack} + {3'd0, valid_q2};
  wire       room = (occupancy < RFIFO_DEPTH[3:0]);
  wire       issue_ok = pres_valid & room;

  assign rd_req_dt = issue_ok & pres_dt;
  assign rd_req_pt = issue_ok & pres_pt;
  assign rd_word   = pres_beat[12:0];
  assign take      = issue_ok & (pres_none | rd_gnt);

  // RESPONSE PIPELINE
  // The TCM answers two cycles after the grant, one after the beat retires.
  reg            last_q2;
  reg [ID_W-1:0] id_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      rd_dt_q2 <= 1'b0;
      rd_pt_q2 <= 1'b0;
    end else begin
      valid_q2 <= ack;
      rd_dt_q2 <= ack & acked_beat[BEAT_W-1];
      rd_pt_q2 <= ack & acked_beat[BEAT_W-2];
    end
  end

  always @(posedge clk) begin
    {last_q2, id_q2, rd_word_q2} <= acked_beat[BEAT_W-3:0];
  end

  // READ DATA FIFO
  reg  [       63:0] rsp_data;
  reg  [        1:0] rsp_resp;
  wire               fifo_empty;
  wire               fifo_full;
  wire [RFIFO_W-1:0] fifo_head;

  always @(*) begin
    rsp_data = 64'd0;
    rsp_resp = LDSP_RESP_DECERR;
    if (rd_dt_q2) begin
      rsp_data = dt_dma_rdata;
      rsp_resp = dt_dma_ue ? LDSP_RESP_SLVERR : LDSP_RESP_OKAY;
    end else if (rd_pt_q2) begin
      rsp_data = pt_dma_rdata;
      rsp_resp = pt_dma_ue ? LDSP_RESP_SLVERR : LDSP_RESP_OKAY;
    end
  end

  ldsp_fifo #(
      .WIDTH(RFIFO_W),
      .DEPTH(RFIFO_DEPTH)
  ) u_rfifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (valid_q2),
      .data_i ({id_q2, rsp_data, rsp_resp, last_q2}),
      .pop_i  (s_axi_rready & s_axi_rvalid),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .count_o(fifo_count)
  );

  wire [1:0] head_resp;
  wire       head_last;

  // Response and last are forced low while the FIFO is empty, because its storage has
  // no reset and a netlist must leave reset with every control output known.
  assign s_axi_rvalid = live_i & ~fifo_empty;
  assign {s_axi_rid, s_axi_rdata, head_resp, head_last} = fifo_head;
  assign s_axi_rresp = head_resp & {2{s_axi_rvalid}};
  assign s_axi_rlast = head_last & s_axi_rvalid;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_rd = &{1'b0, fifo_full, beat_size, beat_addr[2:0], pres_beat[BEAT_W-3:13]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
