// Loop-end prediction for one fetched program line.
module ldsp_loop_pred (
    input  wire [10:0] line,         // program line index
    input  wire [ 2:0] entry,        // syllable where the path enters the line, 4 and up past it
    input  wire [31:0] count0,
    input  wire [31:0] count1,
    input  wire [10:0] end_line0,    // line of the last syllable of loop 0
    input  wire [ 1:0] end_offset0,
    input  wire [10:0] end_line1,
    input  wire [ 1:0] end_offset1,
    output wire        back,         // the path leaves this line through a loop-back
    output wire        back_level,
    output wire [31:0] next_count0,
    output wire [31:0] next_count1
);

  // LOOP ENDS ON THE PATH
  wire hit0 = (line == end_line0) && (entry <= {1'b0, end_offset0}) && (count0 != 32'd0);
  wire hit1 = (line == end_line1) && (entry <= {1'b0, end_offset1}) && (count1 != 32'd0);
  wire many0 = (count0[31:1] != 31'd0);
  wire many1 = (count1[31:1] != 31'd0);

  // Level 1 is met first only when its end lies strictly before the level 0
  // end. At one shared address level 0 is checked first.
  wire first1 = hit1 && (!hit0 || (end_offset1 < end_offset0));

  // DECISION AND COUNTS
  wire back0 = hit0 && many0 && (!first1 || !many1);
  wire back1 = hit1 && many1 && (first1 || !many0);
  wire step0 = hit0 && (!first1 || !many1);
  wire step1 = hit1 && (first1 || !many0);

  assign back = back0 || back1;
  assign back_level = back1;
  assign next_count0 = count0 - {31'd0, step0};
  assign next_count1 = count1 - {31'd0, step1};

endmodule
