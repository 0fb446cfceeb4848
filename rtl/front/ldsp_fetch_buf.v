// Fetch buffer of four program lines kept in fetch path order.
module ldsp_fetch_buf (
    input wire clk,
    input wire rst_n,

    // CAPTURE, F2
    input wire         fe_flush,
    input wire         fe_cap0,      // line0 into the tail entry
    input wire         fe_cap1,      // line1 into the entry after it
    input wire [ 10:0] fe_cap_line,  // line index of line0
    input wire [143:0] pt_line0_f2,
    input wire [143:0] pt_line1_f2,

    // HEAD, D
    input  wire [  1:0] fe_advance,    // entries released by the bundle leaving D
    output wire [  2:0] fe_occupancy,
    output wire [143:0] fe_head_code,
    output wire [ 10:0] fe_head_line,
    output wire [143:0] fe_next_code,
    output wire [ 10:0] fe_next_line
);

  localparam integer Entries = 4;
  localparam integer CodeW = 144;
  localparam integer LineW = 11;

  reg  [CodeW-1:0] code_q                                               [0:Entries-1];
  reg  [LineW-1:0] line_q                                               [0:Entries-1];
  reg  [      2:0] tail_q;
  reg  [      2:0] head_q;

  // POINTERS
  wire [      1:0] tail0 = tail_q[1:0];
  wire [      1:0] tail1 = tail_q[1:0] + 2'd1;
  wire [      1:0] head0 = head_q[1:0];
  wire [      1:0] head1 = head_q[1:0] + 2'd1;
  wire [      2:0] cap_count = {1'b0, fe_cap1 ? 2'd2 : {1'b0, fe_cap0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= 3'd0;
      head_q <= 3'd0;
    end else if (fe_flush) begin
      tail_q <= 3'd0;
      head_q <= 3'd0;
    end else begin
      tail_q <= tail_q + cap_count;
      head_q <= head_q + {1'b0, fe_advance};
    end
  end

  // LINE STORAGE
  // Data and tags are not reset, because an entry is only read after its
  // capture. A flush does not gate the write, which keeps the aligner compare
  // off the write enables, since the flushed tail pointer makes the entry dead.
  always @(posedge clk) begin
    if (fe_cap0) begin
      code_q[tail0] <= pt_line0_f2;
      line_q[tail0] <= fe_cap_line;
    end
    if (fe_cap1) begin
      code_q[tail1] <= pt_line1_f2;
      line_q[tail1] <= fe_cap_line + 11'd1;
    end
  end

  assign fe_occupancy = tail_q - head_q;
  assign fe_head_code = code_q[head0];
  assign fe_head_line = line_q[head0];
  assign fe_next_code = code_q[head1];
  assign fe_next_line = line_q[head1];

endmodule
