// Aligner that cuts the bundle at the current PC out of the fetch buffer.
module ldsp_align (
    input wire clk,
    input wire rst_n,

    // REDIRECTS
    input wire        cm_squash,
    input wire [14:0] cm_restart_pc,
    input wire        sc_redirect_r,
    input wire [14:0] sc_target_r,

    // FETCH BUFFER HEAD
    input wire [  2:0] fe_occupancy,
    input wire [143:0] fe_head_code,
    input wire [ 10:0] fe_head_line,
    input wire [143:0] fe_next_code,
    input wire [ 10:0] fe_next_line,

    // LOOP STATE
    input wire [29:0] fe_loop_start,
    input wire [29:0] fe_loop_end,
    input wire [ 1:0] fe_align_live,  // aligner count is not zero
    input wire [ 1:0] fe_align_many,  // aligner count is two or more

    // BUNDLE TO DECODE
    output wire         fe_v_d,
    output wire [ 14:0] fe_pc_d,
    output wire [127:0] fe_syl_d,
    output wire [  2:0] fe_len_d,
    output wire         fe_nostop_d,
    output wire [215:0] fe_cw_d,
    output wire [ 35:0] fe_cw_addr_d,
    output wire [  1:0] fe_cw_n_d,
    output wire [ 14:0] fe_next_pc_d,
    output wire [  1:0] fe_lpback_d,
    output wire [  1:0] fe_lpend_d,
    input  wire         dec_full_d,

    // ALIGNER STATUS
    output wire [ 1:0] fe_advance,
    output wire        fe_align_take,
    output wire [ 1:0] fe_align_step,
    output wire        fe_restart,     // the buffer holds another path than the PC needs
    output wire [10:0] fe_align_line,
    output wire [ 2:0] fe_align_entry  // last syllable of the bundle when it is known
);

  localparam integer PcW = 15;
  localparam integer LineW = 11;
  localparam integer CodeW = 72;
  localparam integer WordW = 64;

  reg [PcW-1:0] pc_q;

  wire [LineW-1:0] line = pc_q[PcW-1:4];
  wire [1:0] offset = pc_q[3:2];

  // WINDOW OF TWO LINES
  wire [CodeW-1:0] word0 = fe_head_code[CodeW-1:0];
  wire [CodeW-1:0] word1 = fe_head_code[2*CodeW-1:CodeW];
  wire [CodeW-1:0] word2 = fe_next_code[CodeW-1:0];
  wire [CodeW-1:0] word3 = fe_next_code[2*CodeW-1:CodeW];
  wire [4*WordW-1:0] window = {
    word3[WordW-1:0], word2[WordW-1:0], word1[WordW-1:0], word0[WordW-1:0]
  };

  assign fe_syl_d = window[32*offset+:128];

  // BUNDLE LENGTH
  wire [3:0] stop = {fe_syl_d[127], fe_syl_d[95], fe_syl_d[63], fe_syl_d[31]};
  wire [3:0] head_stop = {word1[63], word1[31], word0[63], word0[31]};

  // A bundle from offset 0 ends in its own line even without a stop bit,
  // because it is cut at four syllables.
  wire spill = (offset != 2'd0) && !(|(head_stop & (4'b1111 << offset)));
  reg [2:0] length;

  always @(*) begin
    casez (stop)
      4'b???1: length = 3'd1;
      4'b??10: length = 3'd2;
      4'b?100: length = 3'd3;
      default: length = 3'd4;
    endcase
  end

  wire [PcW-1:0] end_pc = pc_q + {10'd0, length, 2'b00};
  wire [2:0] span = {1'b0, offset} + length;

  // LOOP ENDS
  wire [PcW-1:0] start0 = fe_loop_start[PcW-1:0];
  wire [PcW-1:0] start1 = fe_loop_start[2*PcW-1:PcW];

  // The distance to each loop end and the count flags come from registers
  // alone, so only a small compare with the length follows the stop-bit decode.
  wire [PcW-1:0] distance0 = fe_loop_end[PcW-1:0] - pc_q;
  wire [PcW-1:0] distance1 = fe_loop_end[2*PcW-1:PcW] - pc_q;
  wire end0 = (distance0 == {10'd0, length, 2'b00}) && fe_align_live[0];
  wire end1 = (distance1 == {10'd0, length, 2'b00}) && fe_align_live[1];
  wire back0 = end0 && fe_align_many[0];
  wire back1 = !back0 && end1 && fe_align_many[1];
  wire back = back0 || back1;

  assign fe_next_pc_d = back0 ? start0 : (back1 ? start1 : end_pc);
  assign fe_lpend_d = {end1, end0};
  assign fe_lpback_d = {back1, back0};
  assign fe_align_step = {end1 && !back0, end0};

  // CODE WORDS
  wire [LineW:0] first_word = {line, offset[1]};

  assign fe_cw_d = offset[1] ? {word3, word2, word1} : {word2, word1, word0};
  assign fe_cw_addr_d = {first_word + 12'd2, first_word + 12'd1, first_word};
  assign fe_cw_n_d = span[2:1] + {1'b0, span[0]} - {1'b0, offset[1]};

  // BUFFER CHECK
  wire head_present = (fe_occupancy != 3'd0);
  wire next_present = (fe_occupancy > 3'd1);
  wire head_match = (fe_head_line == line);
  wire next_match = (fe_next_line == line + 11'd1);
  wire ready = head_present && head_match && (!spill || (next_present && next_match));

  assign fe_restart = head_present && (!head_match || (spill && next_present && !next_match));

  assign fe_v_d = ready;
  assign fe_pc_d = pc_q;
  assign fe_len_d = length;
  assign fe_nostop_d = (stop == 4'd0);

  // ADVANCE
  wire [1:0] release_count = back ? ((span > 3'd4) ? 2'd2 : 2'd1) : {1'b0, span >= 3'd4};

  // A redirect or squash of the same cycle overrides the take wherever it
  // acts, so only the buffer's full flag stops the aligner.
  assign fe_align_take = ready && !dec_full_d;
  assign fe_advance = fe_align_take ? release_count : 2'd0;
  assign fe_align_line = line;

  // Fetch restarts with loop prediction from the end of this bundle, because
  // a bundle that straddles a loop end must not loop back.
  assign fe_align_entry = (head_present && head_match) ? span - 3'd1 : {1'b0, offset};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pc_q <= {PcW{1'b0}};
    else if (cm_squash) pc_q <= cm_restart_pc;
    else if (sc_redirect_r) pc_q <= sc_target_r;
    else if (fe_align_take) pc_q <= fe_next_pc_d;
  end

endmodule
