module ldsp_axi_sva #(
    parameter int AXI_ID_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [AXI_ID_W-1:0] s_axi_awid,
    input logic [        31:0] s_axi_awaddr,
    input logic [         7:0] s_axi_awlen,
    input logic [         2:0] s_axi_awsize,
    input logic [         1:0] s_axi_awburst,
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic [        63:0] s_axi_wdata,
    input logic [         7:0] s_axi_wstrb,
    input logic                s_axi_wlast,
    input logic                s_axi_wvalid,
    input logic                s_axi_wready,
    input logic [AXI_ID_W-1:0] s_axi_bid,
    input logic [         1:0] s_axi_bresp,
    input logic                s_axi_bvalid,
    input logic                s_axi_bready,
    input logic [AXI_ID_W-1:0] s_axi_arid,
    input logic [        31:0] s_axi_araddr,
    input logic [         7:0] s_axi_arlen,
    input logic [         2:0] s_axi_arsize,
    input logic [         1:0] s_axi_arburst,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [AXI_ID_W-1:0] s_axi_rid,
    input logic [        63:0] s_axi_rdata,
    input logic [         1:0] s_axi_rresp,
    input logic                s_axi_rlast,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,
    input logic                axi_pt_req,
    input logic                axi_pt_we,
    input logic [        11:0] axi_pt_addr,
    input logic [        63:0] axi_pt_wdata,
    input logic [         7:0] axi_pt_wstrb,
    input logic                pt_dma_gnt,
    input logic                pt_dma_rsp,
    input logic                axi_dt_req,
    input logic                axi_dt_we,
    input logic [        12:0] axi_dt_addr,
    input logic [        63:0] axi_dt_wdata,
    input logic [         7:0] axi_dt_wstrb,
    input logic                dt_dma_gnt,
    input logic                dt_dma_rsp,
    input logic                rd_pt_q2,
    input logic                rd_dt_q2,
    input logic                wr_pt_q2,
    input logic                wr_dt_q2
);

  wire ar_fire = s_axi_arvalid & s_axi_arready;
  wire aw_fire = s_axi_awvalid & s_axi_awready;
  wire w_fire = s_axi_wvalid & s_axi_wready;
  wire r_fire = s_axi_rvalid & s_axi_rready;
  wire b_fire = s_axi_bvalid & s_axi_bready;

  // VALID HELD UNTIL READY, PAYLOAD STABLE
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
      && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // QUIET DURING RESET
  // A reset held from time zero has no falling edge, so the flops are only cleared by the
  // first clock edge inside it. Check from the second reset cycle on.
  logic reset_seen_q = 1'b0;
  always @(posedge clk) reset_seen_q <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n && reset_seen_q |-> !s_axi_arready && !s_axi_awready && !s_axi_wready
      && !s_axi_rvalid && !s_axi_bvalid);

  // READ BURST TRACKING
  logic [7:0] ar_len_q[$];
  logic [AXI_ID_W-1:0] ar_id_q[$];
  logic [8:0] r_beat;
  logic r_open;
  logic [7:0] r_len_head;
  logic [AXI_ID_W-1:0] r_id_head;

  always_comb begin
    r_open     = (ar_len_q.size() != 0);
    r_len_head = r_open ? ar_len_q[0] : 8'd0;
    r_id_head  = r_open ? ar_id_q[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_len_q.delete();
      ar_id_q.delete();
      r_beat <= '0;
    end else begin
      if (ar_fire) begin
        ar_len_q.push_back(s_axi_arlen);
        ar_id_q.push_back(s_axi_arid);
      end
      if (r_fire && r_open) begin
        if (r_beat == {1'b0, r_len_head}) begin
          void'(ar_len_q.pop_front());
          void'(ar_id_q.pop_front());
          r_beat <= '0;
        end else begin
          r_beat <= r_beat + 9'd1;
        end
      end
    end
  end

  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> r_open);

  a_rlast_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && r_open |-> s_axi_rlast == (r_beat == {1'b0, r_len_head}));

  a_rid_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && r_open |-> s_axi_rid == r_id_head);

  // WRITE BURST TRACKING
  // Burst k may answer only after all of its data beats, which can come before
  // its address.
  logic [31:0] w_end_q[$];
  logic [AXI_ID_W-1:0] aw_id_q[$];
  logic [31:0] w_beats;
  logic [31:0] aw_beats;
  logic b_open;
  logic b_data_done;

  logic [AXI_ID_W-1:0] b_id_head;

  always_comb begin
    b_open      = (w_end_q.size() != 0);
    b_data_done = b_open && (w_beats >= w_end_q[0]);
    b_id_head   = b_open ? aw_id_q[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_end_q.delete();
      aw_id_q.delete();
      w_beats  <= '0;
      aw_beats <= '0;
    end else begin
      if (aw_fire) begin
        w_end_q.push_back(aw_beats + 32'(s_axi_awlen) + 32'd1);
        aw_id_q.push_back(s_axi_awid);
        aw_beats <= aw_beats + 32'(s_axi_awlen) + 32'd1;
      end
      if (w_fire) w_beats <= w_beats + 32'd1;
      if (b_fire && b_open) begin
        void'(w_end_q.pop_front());
        void'(aw_id_q.pop_front());
      end
    end
  end

  a_one_b_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_data_done);

  a_bid_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && b_open |-> s_axi_bid == b_id_head);

  // TCM REQUESTS
  // A refused beat stays on the port unchanged, so its wait is counted from
  // the cycle it was first presented.
  a_pt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pt_req && !pt_dma_gnt |=> axi_pt_req && $stable(
      {axi_pt_we, axi_pt_addr}
  ) && (!axi_pt_we || $stable(
      {axi_pt_wdata, axi_pt_wstrb}
  )));

  a_dt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_dt_req && !dt_dma_gnt |=> axi_dt_req && $stable(
      {axi_dt_we, axi_dt_addr}
  ) && (!axi_dt_we || $stable(
      {axi_dt_wdata, axi_dt_wstrb}
  )));

  // TCM RESPONSES
  a_pt_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_pt_q2 && wr_pt_q2) && ((rd_pt_q2 || wr_pt_q2) == pt_dma_rsp));

  a_dt_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_dt_q2 && wr_dt_q2) && ((rd_dt_q2 || wr_dt_q2) == dt_dma_rsp));

  a_pt_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) axi_pt_req && pt_dma_gnt |-> ##2 pt_dma_rsp);

  a_dt_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) axi_dt_req && dt_dma_gnt |-> ##2 dt_dma_rsp);

endmodule

bind ldsp_axi ldsp_axi_sva #(
    .AXI_ID_W(AXI_ID_W)
) u_axi_sva (
    .clk          (clk),
    .rst_n        (port_rst_n),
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
    .axi_pt_req   (axi_pt_req),
    .axi_pt_we    (axi_pt_we),
    .axi_pt_addr  (axi_pt_addr),
    .axi_pt_wdata (axi_pt_wdata),
    .axi_pt_wstrb (axi_pt_wstrb),
    .pt_dma_gnt   (pt_dma_gnt),
    .pt_dma_rsp   (pt_dma_rsp),
    .axi_dt_req   (axi_dt_req),
    .axi_dt_we    (axi_dt_we),
    .axi_dt_addr  (axi_dt_addr),
    .axi_dt_wdata (axi_dt_wdata),
    .axi_dt_wstrb (axi_dt_wstrb),
    .dt_dma_gnt   (dt_dma_gnt),
    .dt_dma_rsp   (dt_dma_rsp),
    .rd_pt_q2     (u_rd.rd_pt_q2),
    .rd_dt_q2     (u_rd.rd_dt_q2),
    .wr_pt_q2     (u_wr.wr_pt_q2),
    .wr_dt_q2     (u_wr.wr_dt_q2)
);
