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

    // SUBSTITUTION OF A KEPT CORRECTED WORD
    input wire        fe_sub_line0,  // line0 holds the kept word
    input wire        fe_sub_line1,
    input wire        fe_sub_word,
    input wire [71:0] fe_sub_raw,
    input wire [71:0] fe_sub_fixed,

    // INJECTION
    input wire        ij_fbuf_fire,
    input wire [15:0] ij_index,      // entry * 2 + word
    input wire [71:0] ij_mask,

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
  localparam integer WordCodeW = 72;

  reg  [      2:0] tail_q;
  reg  [      2:0] head_q;
  wire [CodeW-1:0] entry_code                                           [0:Entries-1];
  wire [LineW-1:0] entry_line                                           [0:Entries-1];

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

  // SUBSTITUTION
  // The program TCM data arrives late in F2, so only an equality compare
  // with the kept raw word and one mux stand between it and the buffer.
  wire [1:0] sub_line = {fe_sub_line1, fe_sub_line0};
  wire [CodeW-1:0] raw_line[0:1];
  wire [1:0] sub_hit[0:1];

  assign raw_line[0] = pt_line0_f2;
  assign raw_line[1] = pt_line1_f2;

  genvar side;
  genvar word;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      for (word = 0; word < 2; word = word + 1) begin : g_word
        assign sub_hit[side][word] = sub_line[side] && (fe_sub_word == word) &&
            (raw_line[side][WordCodeW*word+:WordCodeW] == fe_sub_raw);
      end
    end
  endgenerate

  // LINE STORAGE
  // Data and tags are not reset, because an entry is only read after its
  // capture. A flush does not gate the write, which keeps the aligner compare
  // off the write enables, since the flushed tail pointer makes the entry dead.
  // An injection flips the stored word after a capture of the same cycle.
  genvar entry;
  generate
    for (entry = 0; entry < Entries; entry = entry + 1) begin : g_entry
      reg  [CodeW-1:0] code_q;
      reg  [LineW-1:0] line_q;
      wire             cap0_here = fe_cap0 && (tail0 == entry);
      wire             cap1_here = fe_cap1 && (tail1 == entry);
      wire             flip_entry = ij_fbuf_fire && (ij_index[15:1] == entry);
      wire [CodeW-1:0] next_code;

      for (word = 0; word < 2; word = word + 1) begin : g_word
        wire flip_here = flip_entry && (ij_index[0] == word);
        wire [WordCodeW-1:0] flip = flip_here ? ij_mask : {WordCodeW{1'b0}};
        wire [WordCodeW-1:0] raw = cap0_here ? raw_line[0][WordCodeW*word+:WordCodeW] :
            raw_line[1][WordCodeW*word+:WordCodeW];
        wire hit = cap0_here ? sub_hit[0][word] : sub_hit[1][word];
        wire [WordCodeW-1:0] stored = code_q[WordCodeW*word+:WordCodeW];

        assign next_code[WordCodeW*word+:WordCodeW] = !(cap0_here || cap1_here) ? (stored ^ flip) :
            (hit ? (fe_sub_fixed ^ flip) : (raw ^ flip));
      end

      always @(posedge clk) begin
        if (cap0_here || cap1_here || flip_entry) code_q <= next_code;
        if (cap0_here) line_q <= fe_cap_line;
        else if (cap1_here) line_q <= fe_cap_line + 11'd1;
      end

      assign entry_code[entry] = code_q;
      assign entry_line[entry] = line_q;
    end
  endgenerate

  assign fe_occupancy = tail_q - head_q;
  assign fe_head_code = entry_code[head0];
  assign fe_head_line = entry_line[head0];
  assign fe_next_code = entry_code[head1];
  assign fe_next_line = entry_line[head1];

endmodule
