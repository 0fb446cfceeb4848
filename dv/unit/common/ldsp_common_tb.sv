`timescale 1ns / 1ps

module ldsp_common_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic done  [4];
  int   errors[4];

  ldsp_sram_check #(
      .WIDTH(64)
  ) u_check64 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ldsp_sram_check #(
      .WIDTH(32)
  ) u_check32 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ldsp_sram_check #(
      .WIDTH(16)
  ) u_check16 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ldsp_sram_check #(
      .WIDTH(8)
  ) u_check8 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // SYNCHRONIZER
  logic [5:0] sync_in = '0;
  logic [5:0] sync_out;
  logic [5:0] sync_previous;
  int sync_errors = 0;

  ldsp_sync #(
      .WIDTH      (6),
      .RESET_VALUE(6'b101001)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (sync_in),
      .q_o  (sync_out)
  );

  initial begin
    @(negedge clk);
    if (sync_out !== 6'b101001) begin
      sync_errors++;
      $display("synchronizer reset value %b", sync_out);
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 500; cycle++) begin
      // A value driven at one falling edge is on the output two rising edges later.
      sync_previous = sync_in;
      sync_in = 6'($urandom);
      @(negedge clk);
      if (cycle >= 1 && sync_out !== sync_previous) begin
        sync_errors++;
        if (sync_errors < 10) $display("synchronizer out %b, expected %b", sync_out, sync_previous);
      end
    end
  end

  initial begin
    int total;
    wait (done[0] === 1'b1 && done[1] === 1'b1 && done[2] === 1'b1 && done[3] === 1'b1);
    repeat (4) @(negedge clk);
    total = errors[0] + errors[1] + errors[2] + errors[3] + sync_errors;
    if (total == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", total);
    end
  end

endmodule
