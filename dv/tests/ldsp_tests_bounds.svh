// REPLAY AND SCRUB BOUNDS UNDER TRAFFIC
// Replay cost with DMA and scrubber traffic on the replayed access's banks, repeated
// correctable program words and the program scrubber's progress under loops.

task automatic bounds_test(input string name, output bit known);
  known = 1;
  case (name)
    default: known = 0;
  endcase
endtask
