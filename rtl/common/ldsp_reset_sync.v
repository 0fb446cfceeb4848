// Reset synchronizer that moves both edges of the core reset onto clk.
module ldsp_reset_sync (
    input  clk,
    input  rst_n,
    output core_rst_n_o,
    output port_rst_n_o
);

  // The two flops take no reset, so the core reset asserts as well as
  // releases at a rising edge of clk and the clock must run while rst_n is
  // low. A flop that rst_n cleared at once could change a TCM macro input
  // inside its setup window.
  reg meta_q;
  reg sync_q;

  always @(posedge clk) begin
    meta_q <= rst_n;
    sync_q <= meta_q;
  end

  assign core_rst_n_o = sync_q;

  // The port reset asserts with rst_n and releases with the core reset, so a
  // port stops at once and opens only when the logic behind it runs.
  assign port_rst_n_o = rst_n & sync_q;

endmodule
