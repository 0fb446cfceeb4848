// Environment of the program TCM arbiter proof: free requesters with the port rules as assumptions.
module ldsp_ptcm_env (
    input logic        clk,
    input logic        rst_n,
    input logic        own_req,       // fetch's own read, from its registers
    input logic        own_pair,
    input logic [10:0] own_line,
    input logic        claim,         // a transfer is in R
    input logic        taken,         // the late redirect from R
    input logic [10:0] target_line,
    input logic        fe_replay_f1,
    input logic        cm_replay,
    input logic        axi_pt_req,
    input logic        axi_pt_we,
    input logic [11:0] axi_pt_addr,
    input logic [63:0] axi_pt_wdata,
    input logic [ 7:0] axi_pt_wstrb,
    input logic        rp_pt_req,
    input logic [11:0] rp_pt_addr,
    input logic        ij_pt_req,
    input logic [11:0] ij_pt_addr,
    input logic [71:0] ij_pt_mask,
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
  logic         pt_fix_ev;
  logic [ 14:0] pt_poison_addr;
  logic [  7:0] pt_poison_syn;
  logic         pt_rp_gnt;
  logic         pt_ij_gnt;
  logic         pt_scr_gnt;
  logic         pt_scr_rsp;
  logic         pt_scr_ce;
  logic         pt_scr_ue;
  logic [  7:0] pt_scr_syn;

  // FETCH REQUEST
  // The request and its two-line flag are known early, from fetch's own read
  // and the transfer in R. A taken transfer only replaces the line. Fetch
  // sends the even-bank row with the line, as its own checker asserts.
  logic         fe_req_f1;
  logic         fe_redirect_f1;
  logic [ 10:0] fe_line_f1;
  logic [  9:0] fe_row_f1;
  logic         fe_seq_odd_f1;

  assign fe_req_f1 = claim || own_req;
  assign fe_redirect_f1 = claim || (own_req && own_pair);
  assign fe_line_f1 = taken ? target_line : own_line;
  assign fe_seq_odd_f1 = own_line[0];
  assign fe_row_f1 = fe_line_f1[10:1] + {9'd0, fe_line_f1[0]};

  ldsp_ptcm u_ptcm (.*);

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PORT RULES
  // Only a transfer in R can redirect.
  always_comb begin
    if (started_q && taken) assume (claim);
  end

  // A DMA beat stays until granted. The specification's bound holds under
  // core traffic without upsets: no read finds a correctable word, and there
  // is no replay, repair or injection. With UPSETS a repair follows a replay
  // and an injection an APB write, each at least eight cycles after the last
  // of its kind, replays come at least eight cycles apart, and any read may
  // find a correctable word.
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

`ifdef UPSETS
  ldsp_request_rule #(
      .W  (12),
      .GAP(8)
  ) u_repair_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (rp_pt_req),
      .gnt    (pt_rp_gnt),
      .payload(rp_pt_addr)
  );

  ldsp_request_rule #(
      .W  (84),
      .GAP(8)
  ) u_inject_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (ij_pt_req),
      .gnt    (pt_ij_gnt),
      .payload({ij_pt_addr, ij_pt_mask})
  );

  ldsp_request_rule #(
      .W  (1),
      .GAP(8)
  ) u_replay_rule (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q),
      .req    (cm_replay),
      .gnt    (cm_replay),
      .payload(1'b0)
  );
`else
  always_comb begin
    if (started_q) assume (!rp_pt_req && !ij_pt_req && !cm_replay && !u_ptcm.read_ce);
  end
`endif

  // REPLAY FETCH
  // Fetch presents the replay's two-line read from the cycle after the replay
  // until that read is granted, and marks no other read as the replay's.
  logic replay_open_q;

  always_ff @(posedge clk) begin
    if (!started_q || !rst_n) replay_open_q <= 1'b0;
    else if (cm_replay) replay_open_q <= 1'b1;
    else if (pt_gnt_f1 && fe_replay_f1) replay_open_q <= 1'b0;
  end

  always_comb begin
    if (started_q && fe_replay_f1) assume (replay_open_q && fe_req_f1 && fe_redirect_f1);
    if (started_q && rst_n && replay_open_q && !cm_replay) assume (fe_replay_f1);
  end

  // LONGEST WAIT
  // The proof bounds the wait by the specification's limit, and this cover
  // shows the longest wait the arbiter really gives.
  c_longest_dma_wait :
  cover property (@(posedge clk) disable iff (!rst_n) u_ptcm.u_ptcm_arb_prop.dma_wait_q == 5'd2);

endmodule
