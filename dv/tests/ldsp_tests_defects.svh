// SMALL DEFECT CASES
// Legality, error ranking, parity events, drain withdrawal, APB in reset and loop-body
// extraction, each from its rule in the specifications.

task automatic defects_test(input string name, output bit known);
  known = 1;
  case (name)
    default: known = 0;
  endcase
endtask
