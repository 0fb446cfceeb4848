module ldsp_irq_bfm (
    input  logic       clk,
    output logic [7:0] irq_o
);

  longint cycle = 0;

  initial irq_o = '0;

  always @(posedge clk) cycle <= cycle + 1;

  // Lines change just after a rising edge, as an asynchronous source would in any cycle.
  task automatic set_line(input int line, input bit level);
    #1;
    irq_o[line] = level;
  endtask

  task automatic clear_all();
    #1;
    irq_o = '0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Raise a line after a delay and drop it again after a hold time, both in cycles; a hold
  // of zero leaves the line high.
  task automatic schedule(input int line, input int delay, input int hold);
    fork
      begin
        wait_cycles(delay);
        set_line(line, 1'b1);
        if (hold > 0) begin
          wait_cycles(hold);
          set_line(line, 1'b0);
        end
      end
    join_none
  endtask

endmodule
