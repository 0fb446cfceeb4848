// One scrubber walk over the words of a TCM, with its pass count and findings.
module ldsp_scrub_walk #(
    parameter integer POS_W = 14,
    parameter integer SYN_W = 7
) (
    input clk,
    input rst_n,

    // SETTINGS
    input        walk_en,
    input [15:0] walk_interval,
    input        walk_pass_clr,
    input        walk_flag_clr,

    // READ REQUEST
    output             walk_req,
    output [POS_W-1:0] walk_pos,
    input              walk_gnt,

    // READ RESULT
    input             walk_rsp,
    input             walk_ce,
    input             walk_ue,
    input [SYN_W-1:0] walk_syn,

    // STATUS
    output [15:0] walk_pass,
    output        walk_fix,
    output        walk_bad,

    // FINDING
    output             walk_ev_valid,
    output             walk_ev_ue,
    output [POS_W-1:0] walk_ev_pos,
    output [SYN_W-1:0] walk_ev_syn
);

  // POSITION AND SPACING
  reg  [POS_W-1:0] pos_q;
  reg  [     15:0] wait_q;  // cycles since the last grant, held at the maximum
  reg  [     15:0] pass_q;
  wire             due = (wait_q >= walk_interval);
  wire             wrap = walk_gnt && (pos_q == {POS_W{1'b1}});

  assign walk_req = walk_en && due;
  assign walk_pos = pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q  <= {POS_W{1'b0}};
      wait_q <= 16'd0;
    end else if (walk_gnt) begin
      pos_q  <= pos_q + {{(POS_W - 1) {1'b0}}, 1'b1};
      wait_q <= 16'd0;
    end else if (wait_q != 16'hffff) begin
      wait_q <= wait_q + 16'd1;
    end
  end

  // A clear from APB goes first, so a pass that ends in the same cycle counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_q <= 16'd0;
    else if (walk_pass_clr || wrap) pass_q <= (walk_pass_clr ? 16'd0 : pass_q) + {15'd0, wrap};
  end

  assign walk_pass = pass_q;

  // WORD IN FLIGHT
  // The result returns two cycles after the grant, and a walk is granted at
  // most once per cycle, so a two-deep copy of the position names the word.
  reg [POS_W-1:0] flight1_q;
  reg [POS_W-1:0] flight2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight1_q <= {POS_W{1'b0}};
      flight2_q <= {POS_W{1'b0}};
    end else begin
      flight1_q <= pos_q;
      flight2_q <= flight1_q;
    end
  end

  // FINDINGS
  wire found_fix = walk_rsp && walk_ce && !walk_ue;
  wire found_bad = walk_rsp && walk_ue;

  reg ev_valid_q;
  reg ev_ue_q;
  reg [POS_W-1:0] ev_pos_q;
  reg [SYN_W-1:0] ev_syn_q;
  reg fix_q;
  reg bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_ue_q    <= 1'b0;
      ev_pos_q   <= {POS_W{1'b0}};
      ev_syn_q   <= {SYN_W{1'b0}};
      fix_q      <= 1'b0;
      bad_q      <= 1'b0;
    end else begin
      ev_valid_q <= found_fix || found_bad;
      ev_ue_q    <= found_bad;
      ev_pos_q   <= flight2_q;
      ev_syn_q   <= walk_syn;
      fix_q      <= (fix_q && !walk_flag_clr) || found_fix;
      bad_q      <= (bad_q && !walk_flag_clr) || found_bad;
    end
  end

  assign walk_fix      = fix_q;
  assign walk_bad      = bad_q;
  assign walk_ev_valid = ev_valid_q;
  assign walk_ev_ue    = ev_ue_q;
  assign walk_ev_pos   = ev_pos_q;
  assign walk_ev_syn   = ev_syn_q;

endmodule
