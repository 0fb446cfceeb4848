// Loop start, end and the fetch, aligner and R stage copies of the loop counts.
module ldsp_loop_ctl (
    input wire clk,
    input wire rst_n,

    // SQUASH WITH COMMITTED LOOP STATE
    input wire        cm_squash,
    input wire [14:0] cm_ls0,
    input wire [14:0] cm_le0,
    input wire [31:0] cm_lc0,
    input wire [14:0] cm_ls1,
    input wire [14:0] cm_le1,
    input wire [31:0] cm_lc1,

    // R STAGE
    input wire        sc_redirect_r,
    input wire        sc_taken_r,
    input wire        sc_loop_r,
    input wire        sc_loop_set_r,
    input wire        sc_loop_lvl_r,
    input wire [14:0] sc_loop_ls_r,
    input wire [14:0] sc_loop_le_r,
    input wire [31:0] sc_loop_cnt_r,
    input wire        iss_issue_r,
    input wire [ 1:0] dec_lpend_r,

    // ALIGNER AND FETCH UPDATES
    input wire        fe_align_take,
    input wire [ 1:0] fe_align_step,   // levels whose count the taken bundle steps
    input wire        fe_fetch_load,
    input wire [63:0] fe_fetch_next,   // fetch counts after the lines just passed
    input wire        fe_fetch_resync, // fetch restarts from the aligner state

    // LOOP STATE
    output wire [29:0] fe_loop_start,   // LS1, LS0
    output wire [29:0] fe_loop_end,     // LE1, LE0
    output wire [25:0] fe_loop_last,    // syllable address LE - 4 of both levels
    output wire [63:0] fe_fetch_count,
    output wire [63:0] fe_align_count
);

  localparam integer PcW = 15;
  localparam integer CountW = 32;

  // R STAGE COUNT STEPS
  wire [CountW-1:0] issue_count0;
  wire [CountW-1:0] issue_count1;
  wire issue_end = iss_issue_r && !sc_taken_r;
  wire issue_back0 = dec_lpend_r[0] && (issue_count0[CountW-1:1] != 0);
  wire [1:0] issue_step;

  assign issue_step[0] = issue_end && dec_lpend_r[0] && (issue_count0 != 0);
  assign issue_step[1] = issue_end && dec_lpend_r[1] && (issue_count1 != 0) && !issue_back0;

  wire [PcW*2-1:0] squash_start = {cm_ls1, cm_ls0};
  wire [PcW*2-1:0] squash_end = {cm_le1, cm_le0};
  wire [CountW*2-1:0] squash_count = {cm_lc1, cm_lc0};

  // PER LEVEL STATE
  genvar level;
  generate
    for (level = 0; level < 2; level = level + 1) begin : g_level
      reg [PcW-1:0] start_q;
      reg [PcW-1:0] end_q;
      reg [PcW-1:2] last_q;
      reg [CountW-1:0] fetch_count_q;
      reg [CountW-1:0] align_count_q;
      reg [CountW-1:0] issue_count_q;

      wire set = sc_loop_set_r && (sc_loop_lvl_r == level);
      wire issue_set = iss_issue_r && sc_loop_r && (sc_loop_lvl_r == level);
      wire [CountW-1:0] align_next = align_count_q - {31'd0, fe_align_take && fe_align_step[level]};

      // The redirect may leave R before its bundle issues. Fetch and the
      // aligner then take the new loop or the R count at once, and the R
      // count itself waits for the issue.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_q <= {PcW{1'b0}};
          end_q <= {PcW{1'b0}};
          last_q <= {(PcW - 2) {1'b0}};
          fetch_count_q <= {CountW{1'b0}};
          align_count_q <= {CountW{1'b0}};
        end else if (cm_squash) begin
          start_q <= squash_start[PcW*level+:PcW];
          end_q <= squash_end[PcW*level+:PcW];
          last_q <= squash_end[PcW*level+2+:PcW-2] - 13'd1;
          fetch_count_q <= squash_count[CountW*level+:CountW];
          align_count_q <= squash_count[CountW*level+:CountW];
        end else if (set) begin
          start_q <= sc_loop_ls_r;
          end_q <= sc_loop_le_r;
          last_q <= sc_loop_le_r[PcW-1:2] - 13'd1;
          fetch_count_q <= sc_loop_cnt_r;
          align_count_q <= sc_loop_cnt_r;
        end else if (sc_redirect_r) begin
          fetch_count_q <= issue_count_q;
          align_count_q <= issue_count_q;
        end else begin
          align_count_q <= align_next;
          if (fe_fetch_resync) fetch_count_q <= align_next;
          else if (fe_fetch_load) fetch_count_q <= fe_fetch_next[CountW*level+:CountW];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issue_count_q <= {CountW{1'b0}};
        end else if (cm_squash) begin
          issue_count_q <= squash_count[CountW*level+:CountW];
        end else if (issue_set) begin
          issue_count_q <= sc_loop_cnt_r;
        end else begin
          issue_count_q <= issue_count_q - {31'd0, issue_step[level]};
        end
      end

      assign fe_loop_start[PcW*level+:PcW] = start_q;
      assign fe_loop_end[PcW*level+:PcW] = end_q;
      assign fe_loop_last[(PcW-2)*level+:PcW-2] = last_q;
      assign fe_fetch_count[CountW*level+:CountW] = fetch_count_q;
      assign fe_align_count[CountW*level+:CountW] = align_count_q;
    end
  endgenerate

  assign issue_count0 = g_level[0].issue_count_q;
  assign issue_count1 = g_level[1].issue_count_q;

endmodule
