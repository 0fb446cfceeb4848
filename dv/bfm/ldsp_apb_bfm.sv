module ldsp_apb_bfm (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int errors = 0;
  string first_error = "";

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  // TRANSFER
  // Signals change just after the rising edge and the response is sampled at the edge that
  // ends the access phase. With back_to_back set, a transfer that follows another in the same
  // time step drives its setup phase at once, so no idle cycle separates the two.
  bit back_to_back = 1'b0;
  time ended_at = 0;

  task automatic setup_phase(input bit write, input logic [11:0] addr, input logic [31:0] wdata);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
  endtask

  task automatic access_phase(output logic [31:0] rdata, output bit slverr);
    @(posedge clk);
    #1;
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    slverr = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    ended_at = $time;
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit slverr);
    if (!back_to_back || $time != ended_at) begin
      @(posedge clk);
      #1;
    end
    setup_phase(write, addr, wdata);
    access_phase(rdata, slverr);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  // CHECKED ACCESSES
  task automatic fail(string text);
    $display("apb: %s", text);
    if (errors == 0) first_error = text;
    errors++;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) fail($sformatf("write %03h = %08h answered PSLVERR", addr, data));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hffff_ffff, input bit slverr_expected = 0);
    logic [31:0] data;
    bit slverr;
    read(addr, data, slverr);
    if (slverr !== slverr_expected)
      fail($sformatf("read %03h: PSLVERR expected %0b, seen %0b", addr, slverr_expected, slverr));
    if ((data & mask) !== (expected & mask))
      fail($sformatf("read %03h: expected %08h, seen %08h (mask %08h)", addr, expected, data, mask));
  endtask

endmodule
