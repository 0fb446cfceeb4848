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
    input wire       fe_align_take,
    input wire [1:0] fe_align_step,   // levels whose count the taken bundle steps
    input wire       fe_fetch_load,
    input wire [1:0] fe_fetch_step,   // levels whose count the lines just passed step
    input wire       fe_fetch_resync, // fetch restarts from the aligner state

    // LOOP STATE
    output wire [29:0] fe_loop_start,  // LS1, LS0
    output wire [29:0] fe_loop_end,    // LE1, LE0
    output wire [25:0] fe_loop_last,   // syllable address LE - 4 of both levels
    output wire [ 1:0] fe_fetch_live,  // fetch count is not zero
    output wire [ 1:0] fe_fetch_many,  // fetch count is two or more
    output wire [ 1:0] fe_align_live,
    output wire [ 1:0] fe_align_many
);

  localparam integer PcW = 15;
  localparam integer CountW = 32;
  localparam integer StateW = CountW + 2;

  // COUNT STATE
  // Each copy keeps its count with two flags, count not zero and count two or
  // more, so a step only selects between values formed from registers.
  function automatic [StateW-1:0] count_load(input [CountW-1:0] count);
    count_load = {count[CountW-1:1] != 0, count != 0, count};
  endfunction

  function automatic [StateW-1:0] count_step(input step, input [StateW-1:0] state);
    reg [CountW-1:0] count;
    reg many;
    begin
      count = state[CountW-1:0];
      many  = state[CountW+1];
      if (step) count_step = {count > 32'd2, many, count - 32'd1};
      else count_step = count_load(count);
    end
  endfunction

  // R STAGE COUNT STEPS
  wire [1:0] issue_live;
  wire issue_many0;
  wire issue_end = iss_issue_r && !sc_taken_r;
  wire issue_back0 = dec_lpend_r[0] && issue_many0;
  wire [1:0] issue_step;

  assign issue_step[0] = issue_end && dec_lpend_r[0] && issue_live[0];
  assign issue_step[1] = issue_end && dec_lpend_r[1] && issue_live[1] && !issue_back0;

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
      reg [1:0] fetch_flag_q;  // many, live
      reg [1:0] align_flag_q;
      reg [1:0] issue_flag_q;

      wire set = sc_loop_set_r && (sc_loop_lvl_r == level);
      wire issue_set = iss_issue_r && sc_loop_r && (sc_loop_lvl_r == level);
      wire [StateW-1:0] squash_state = count_load(squash_count[CountW*level+:CountW]);
      wire [StateW-1:0] set_state = count_load(sc_loop_cnt_r);
      wire [StateW-1:0] fetch_state = {fetch_flag_q, fetch_count_q};
      wire [StateW-1:0] align_state = {align_flag_q, align_count_q};
      wire [StateW-1:0] issue_state = {issue_flag_q, issue_count_q};
      wire [StateW-1:0] align_next = count_step(fe_align_take && fe_align_step[level], align_state);
      wire [StateW-1:0] fetch_next = count_step(fe_fetch_load && fe_fetch_step[level], fetch_state);
      wire [StateW-1:0] issue_next = count_step(issue_step[level], issue_state);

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
          fetch_flag_q <= 2'b00;
          align_flag_q <= 2'b00;
        end else if (cm_squash) begin
          start_q <= squash_start[PcW*level+:PcW];
          end_q <= squash_end[PcW*level+:PcW];
          last_q <= squash_end[PcW*level+2+:PcW-2] - 13'd1;
          {fetch_flag_q, fetch_count_q} <= squash_state;
          {align_flag_q, align_count_q} <= squash_state;
        end else if (set) begin
          start_q <= sc_loop_ls_r;
          end_q <= sc_loop_le_r;
          last_q <= sc_loop_le_r[PcW-1:2] - 13'd1;
          {fetch_flag_q, fetch_count_q} <= set_state;
          {align_flag_q, align_count_q} <= set_state;
        end else if (sc_redirect_r) begin
          {fetch_flag_q, fetch_count_q} <= issue_state;
          {align_flag_q, align_count_q} <= issue_state;
        end else begin
          {align_flag_q, align_count_q} <= align_next;
          if (fe_fetch_resync) {fetch_flag_q, fetch_count_q} <= align_next;
          else {fetch_flag_q, fetch_count_q} <= fetch_next;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issue_count_q <= {CountW{1'b0}};
          issue_flag_q  <= 2'b00;
        end else if (cm_squash) begin
          {issue_flag_q, issue_count_q} <= squash_state;
        end else if (issue_set) begin
          {issue_flag_q, issue_count_q} <= set_state;
        end else begin
          {issue_flag_q, issue_count_q} <= issue_next;
        end
      end

      assign fe_loop_start[PcW*level+:PcW] = start_q;
      assign fe_loop_end[PcW*level+:PcW] = end_q;
      assign fe_loop_last[(PcW-2)*level+:PcW-2] = last_q;
      assign fe_fetch_live[level] = fetch_flag_q[0];
      assign fe_fetch_many[level] = fetch_flag_q[1];
      assign fe_align_live[level] = align_flag_q[0];
      assign fe_align_many[level] = align_flag_q[1];
      assign issue_live[level] = issue_flag_q[0];
    end
  endgenerate

  assign issue_many0 = g_level[0].issue_flag_q[1];

endmodule
