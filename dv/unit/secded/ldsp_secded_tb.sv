module ldsp_secded_tb;

  logic done32;
  logic done40;
  logic done64;
  int   errors32;
  int   errors40;
  int   errors64;

  ldsp_secded_check #(
      .K(32)
  ) u_check32 (
      .done  (done32),
      .errors(errors32)
  );

  ldsp_secded_check #(
      .K(40)
  ) u_check40 (
      .done  (done40),
      .errors(errors40)
  );

  ldsp_secded_check #(
      .K(64)
  ) u_check64 (
      .done  (done64),
      .errors(errors64)
  );

  initial begin
    wait (done32 === 1'b1 && done40 === 1'b1 && done64 === 1'b1);
    if (errors32 + errors40 + errors64 == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "secded codec mismatches");
    end
  end

endmodule
