// Environment of the data TCM arbiter proof: free requesters with the port rules as assumptions.
module ldsp_dtcm_env (
    input logic         clk,
    input logic         rst_n,
    input logic         ls_core_req_e1,
    input logic [ 15:0] ls_core_bank_e1,
    input logic [159:0] ls_core_row_e1,
    input logic         ls_drn_req,
    input logic         ls_drn_urgent,
    input logic [ 15:0] ls_drn_bank,
    input logic [159:0] ls_drn_row,
    input logic [623:0] ls_drn_code,
    input logic [ 15:0] ls_drn_part,
    input logic [ 63:0] ls_drn_bmask,
    input logic         axi_dt_req,
    input logic         axi_dt_we,
    input logic [ 12:0] axi_dt_addr,
    input logic [ 63:0] axi_dt_wdata,
    input logic [  7:0] axi_dt_wstrb,
    input logic         rep_req,
    input logic [  3:0] rep_bank,
    input logic [  9:0] rep_row,
    input logic [ 38:0] rep_code,
    input logic         scr_req,
    input logic [  3:0] scr_bank,
    input logic [  9:0] scr_row
);

  logic         dt_core_gnt_e1;
  logic [623:0] dt_rdata_e2;
  logic         dt_drn_gnt;
  logic         dt_poison_ev;
  logic [ 15:0] dt_poison_addr;
  logic [  6:0] dt_poison_syn;
  logic         dt_dma_gnt;
  logic         dt_dma_rsp;
  logic [ 63:0] dt_dma_rdata;
  logic         dt_dma_ce;
  logic         dt_dma_ue;
  logic [ 13:0] dt_dma_syn;
  logic         dt_rep_gnt;
  logic         dt_scr_gnt;

  ldsp_dtcm u_dtcm (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_core_req_e1 (ls_core_req_e1),
      .ls_core_bank_e1(ls_core_bank_e1),
      .ls_core_row_e1 (ls_core_row_e1),
      .dt_core_gnt_e1 (dt_core_gnt_e1),
      .dt_rdata_e2    (dt_rdata_e2),
      .ls_drn_req     (ls_drn_req),
      .ls_drn_urgent  (ls_drn_urgent),
      .ls_drn_bank    (ls_drn_bank),
      .ls_drn_row     (ls_drn_row),
      .ls_drn_code    (ls_drn_code),
      .ls_drn_part    (ls_drn_part),
      .ls_drn_bmask   (ls_drn_bmask),
      .dt_drn_gnt     (dt_drn_gnt),
      .dt_poison_ev   (dt_poison_ev),
      .dt_poison_addr (dt_poison_addr),
      .dt_poison_syn  (dt_poison_syn),
      .axi_dt_req     (axi_dt_req),
      .axi_dt_we      (axi_dt_we),
      .axi_dt_addr    (axi_dt_addr),
      .axi_dt_wdata   (axi_dt_wdata),
      .axi_dt_wstrb   (axi_dt_wstrb),
      .dt_dma_gnt     (dt_dma_gnt),
      .dt_dma_rsp     (dt_dma_rsp),
      .dt_dma_rdata   (dt_dma_rdata),
      .dt_dma_ce      (dt_dma_ce),
      .dt_dma_ue      (dt_dma_ue),
      .dt_dma_syn     (dt_dma_syn),
      .rep_req        (rep_req),
      .rep_bank       (rep_bank),
      .rep_row        (rep_row),
      .rep_code       (rep_code),
      .dt_rep_gnt     (dt_rep_gnt),
      .scr_req        (scr_req),
      .scr_bank       (scr_bank),
      .scr_row        (scr_row)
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
      .W  (22),
      .GAP(0)
  ) u_dma_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (axi_dt_req),
      .gnt    (dt_dma_gnt),
      .payload({axi_dt_we, axi_dt_addr, axi_dt_wstrb})
  );

  ldsp_request_rule #(
      .W  (14),
      .GAP(8)
  ) u_repair_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (rep_req),
      .gnt    (dt_rep_gnt),
      .payload({rep_bank, rep_row})
  );

  // LONGEST WAIT
  // The proof bounds the wait by the specification's limit, and this cover
  // shows the longest wait the arbiter really gives.
  c_longest_dma_wait :
  cover property (@(posedge clk) disable iff (!rst_n) u_dtcm.u_dtcm_arb_prop.dma_wait_q == 5'd4);

endmodule
