// Loop-end prediction for one fetched program line.
module ldsp_loop_pred (
    input  wire [10:0] line,         // program line index
    input  wire [ 2:0] entry,        // syllable where the path enters the line, 4 and up past it
    input  wire [ 1:0] live,         // per level, count is not zero
    input  wire [ 1:0] many,         // per level, count is two or more
    input  wire [10:0] end_line0,    // line of the last syllable of loop 0
    input  wire [ 1:0] end_offset0,
    input  wire [10:0] end_line1,    // line of the last syllable of loop 1
    input  wire [ 1:0] end_offset1,
    output wire        back,         // the path leaves this line through a loop-back
    output wire        back_level,
    output wire [ 1:0] step          // levels whose count this line steps
);

  // LOOP ENDS ON THE PATH
  wire hit0 = (line == end_line0) && (entry <= {1'b0, end_offset0}) && live[0];
  wire hit1 = (line == end_line1) && (entry <= {1'b0, end_offset1}) && live[1];

  // Level 1 is met first only when its end lies strictly before the level 0
  // end. At one shared address level 0 is checked first.
  wire first1 = hit1 && (!hit0 || (end_offset1 < end_offset0));

  // DECISION AND STEPS
  wire back0 = hit0 && many[0] && (!first1 || !many[1]);
  wire back1 = hit1 && many[1] && (first1 || !many[0]);

  assign step[0] = hit0 && (!first1 || !many[1]);
  assign step[1] = hit1 && (first1 || !many[0]);
  assign back = back0 || back1;
  assign back_level = back1;

endmodule
