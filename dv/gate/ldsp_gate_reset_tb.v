`timescale 1ns / 10ps

module ldsp_gate_reset_tb;

  localparam integer AXI_ID_W = 4;
  localparam integer CONTROL_BITS = 15;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer reset_cycles;
  integer idle_cycles;
  integer failures = 0;
  integer data_unknown = 0;

  always #7.8125 clk = ~clk;

  // IDLE INPUTS
  wire [AXI_ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire [AXI_ID_W-1:0] s_axi_rid;
  wire [63:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire err_irq_o;
  wire halted_o;
  wire fatal_o;

  ldsp_core u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   ({AXI_ID_W{1'b0}}),
      .s_axi_awaddr (32'h0),
      .s_axi_awlen  (8'h0),
      .s_axi_awsize (3'h0),
      .s_axi_awburst(2'h0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (64'h0),
      .s_axi_wstrb  (8'h0),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_arid   ({AXI_ID_W{1'b0}}),
      .s_axi_araddr (32'h0),
      .s_axi_arlen  (8'h0),
      .s_axi_arsize (3'h0),
      .s_axi_arburst(2'h0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (1'b1),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (12'h0),
      .pwdata       (32'h0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq_i        (8'h0),
      .halt_i       (1'b0),
      .run_i        (1'b0),
      .err_irq_o    (err_irq_o),
      .halted_o     (halted_o),
      .fatal_o      (fatal_o)
  );

  // CONTROL OUTPUTS
  wire [CONTROL_BITS-1:0] control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_bresp,
    s_axi_arready,
    s_axi_rvalid,
    s_axi_rresp,
    s_axi_rlast,
    pready,
    pslverr,
    err_irq_o,
    halted_o,
    fatal_o
  };

  function [8*16-1:0] control_name(input integer bit_index);
    case (bit_index)
      14: control_name = "s_axi_awready";
      13: control_name = "s_axi_wready";
      12: control_name = "s_axi_bvalid";
      11: control_name = "s_axi_bresp[1]";
      10: control_name = "s_axi_bresp[0]";
      9: control_name = "s_axi_arready";
      8: control_name = "s_axi_rvalid";
      7: control_name = "s_axi_rresp[1]";
      6: control_name = "s_axi_rresp[0]";
      5: control_name = "s_axi_rlast";
      4: control_name = "pready";
      3: control_name = "pslverr";
      2: control_name = "err_irq_o";
      1: control_name = "halted_o";
      default: control_name = "fatal_o";
    endcase
  endfunction

  // Outputs are sampled half a cycle after each edge, once the cell models have settled.
  integer first_unknown[0:CONTROL_BITS-1];
  integer unknown_count[0:CONTROL_BITS-1];

  task check_outputs;
    integer b;
    begin
      for (b = 0; b < CONTROL_BITS; b = b + 1) begin
        if (control[b] !== 1'b0 && control[b] !== 1'b1) begin
          if (unknown_count[b] == 0) begin
            first_unknown[b] = cycle;
            $display("gate reset: %0s is %b at cycle %0d after reset", control_name(b), control[b],
                     cycle);
          end
          unknown_count[b] = unknown_count[b] + 1;
          failures = failures + 1;
        end
      end
      if (^{s_axi_bid, s_axi_rid, s_axi_rdata, prdata} === 1'bx) data_unknown = data_unknown + 1;
    end
  endtask

  task report_outputs;
    integer b;
    begin
      for (b = CONTROL_BITS - 1; b >= 0; b = b - 1)
      if (unknown_count[b] != 0)
        $display("gate reset: %0s unknown in %0d of %0d cycles, first at cycle %0d",
                 control_name(b), unknown_count[b], idle_cycles, first_unknown[b]);
      $display("gate reset: data outputs unknown in %0d of %0d cycles, not checked", data_unknown,
               idle_cycles);
    end
  endtask

  // SEQUENCE
  initial begin : run
    integer b;
    for (b = 0; b < CONTROL_BITS; b = b + 1) unknown_count[b] = 0;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 400;
    repeat (reset_cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    while (cycle < idle_cycles) begin
      @(posedge clk);
      cycle = cycle + 1;
      @(negedge clk);
      check_outputs;
    end
    report_outputs;
    $display("gate reset: halted_o %b, err_irq_o %b, fatal_o %b at the end", halted_o, err_irq_o,
             fatal_o);
    if (failures == 0) $display("GATE RESET PASS (%0d idle cycles)", idle_cycles);
    else $display("GATE RESET FAIL (%0d unknown control samples)", failures);
    $finish;
  end

endmodule
