// Environment of the program TCM arbiter proof: free requesters with the port rules as assumptions.
module ldsp_ptcm_env (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_req_f1,
    input logic        fe_redirect_f1,
    input logic [10:0] fe_line_f1,
    input logic        axi_pt_req,
    input logic        axi_pt_we,
    input logic [11:0] axi_pt_addr,
    input logic [63:0] axi_pt_wdata,
    input logic [ 7:0] axi_pt_wstrb,
    input logic        rep_pt_req,
    input logic [11:0] rep_pt_addr,
    input logic [71:0] rep_pt_code,
    input logic        scr_pt_req,
    input logic [11:0] scr_pt_addr
);

  logic         pt_gnt_f1;
  logic [143:0] pt_line0_f2;
  logic [143:0] pt_line1_f2;
  logic         pt_dma_gnt;
  logic         pt_dma_rsp;
  logic [ 63:0] pt_dma_rdata;
  logic         pt_dma_ce;
  logic         pt_dma_ue;
  logic [  7:0] pt_dma_syn;
  logic         pt_poison_ev;
  logic [ 14:0] pt_poison_addr;
  logic [  7:0] pt_poison_syn;
  logic         pt_rep_gnt;
  logic         pt_scr_gnt;
  logic         pt_scr_rsp;
  logic         pt_scr_ce;
  logic         pt_scr_ue;
  logic [  7:0] pt_scr_syn;

  ldsp_ptcm u_ptcm (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_req_f1     (fe_req_f1),
      .fe_redirect_f1(fe_redirect_f1),
      .fe_line_f1    (fe_line_f1),
      .pt_gnt_f1     (pt_gnt_f1),
      .pt_line0_f2   (pt_line0_f2),
      .pt_line1_f2   (pt_line1_f2),
      .axi_pt_req    (axi_pt_req),
      .axi_pt_we     (axi_pt_we),
      .axi_pt_addr   (axi_pt_addr),
      .axi_pt_wdata  (axi_pt_wdata),
      .axi_pt_wstrb  (axi_pt_wstrb),
      .pt_dma_gnt    (pt_dma_gnt),
      .pt_dma_rsp    (pt_dma_rsp),
      .pt_dma_rdata  (pt_dma_rdata),
      .pt_dma_ce     (pt_dma_ce),
      .pt_dma_ue     (pt_dma_ue),
      .pt_dma_syn    (pt_dma_syn),
      .pt_poison_ev  (pt_poison_ev),
      .pt_poison_addr(pt_poison_addr),
      .pt_poison_syn (pt_poison_syn),
      .rep_pt_req    (rep_pt_req),
      .rep_pt_addr   (rep_pt_addr),
      .rep_pt_code   (rep_pt_code),
      .pt_rep_gnt    (pt_rep_gnt),
      .scr_pt_req    (scr_pt_req),
      .scr_pt_addr   (scr_pt_addr),
      .pt_scr_gnt    (pt_scr_gnt),
      .pt_scr_rsp    (pt_scr_rsp),
      .pt_scr_ce     (pt_scr_ce),
      .pt_scr_ue     (pt_scr_ue),
      .pt_scr_syn    (pt_scr_syn)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PORT RULES
  // A DMA beat stays until granted. A repair follows a replay, and replays are
  // at least eight cycles apart.
  ldsp_request_rule #(
      .W  (21),
      .GAP(0)
  ) u_dma_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (axi_pt_req),
      .gnt    (pt_dma_gnt),
      .payload({axi_pt_we, axi_pt_addr, axi_pt_wstrb})
  );

  ldsp_request_rule #(
      .W  (12),
      .GAP(8)
  ) u_repair_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (rep_pt_req),
      .gnt    (pt_rep_gnt),
      .payload(rep_pt_addr)
  );

  // LONGEST WAIT
  // The proof bounds the wait by the specification's limit, and this cover
  // shows the longest wait the arbiter really gives.
  c_longest_dma_wait :
  cover property (@(posedge clk) disable iff (!rst_n) u_ptcm.u_ptcm_arb_prop.dma_wait_q == 5'd3);

endmodule
