// AXI4 address channel acceptance and beat address generator.
module ldsp_axi_burst #(
    parameter integer ID_W = 4
) (
    input                 clk,
    input                 rst_n,
    input                 live_i,
    input      [ID_W-1:0] a_id_i,
    input      [    31:0] a_addr_i,
    input      [     7:0] a_len_i,
    input      [     2:0] a_size_i,
    input      [     1:0] a_burst_i,
    input                 a_valid_i,
    output                a_ready_o,
    output reg            beat_valid_o,
    output reg [    31:0] beat_addr_o,
    output reg [     1:0] beat_size_o,
    output                beat_last_o,
    output reg [ID_W-1:0] beat_id_o,
    input                 beat_take_i
);

  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_WRAP = 2'b10;

  // HELD ADDRESS
  reg             pend_valid_q;
  reg  [ID_W-1:0] pend_id_q;
  reg  [    31:0] pend_addr_q;
  reg  [     7:0] pend_len_q;
  reg  [     2:0] pend_size_q;
  reg  [     1:0] pend_burst_q;

  // ACTIVE BURST
  reg  [     7:0] beats_left_q;  // beats after the current one
  reg  [     1:0] burst_q;
  reg  [     6:0] wrap_mask_q;

  wire            accept = a_valid_i & a_ready_o;
  wire            gen_free = ~beat_valid_o | (beat_take_i & beat_last_o);
  wire            load_pend = gen_free & pend_valid_q;
  wire            load_direct = gen_free & accept;

  assign a_ready_o   = live_i & ~pend_valid_q;
  assign beat_last_o = (beats_left_q == 8'd0);

  // NEW BURST SOURCE
  wire [ID_W-1:0] new_id = pend_valid_q ? pend_id_q : a_id_i;
  wire [31:0] new_addr = pend_valid_q ? pend_addr_q : a_addr_i;
  wire [7:0] new_len = pend_valid_q ? pend_len_q : a_len_i;
  wire [2:0] new_size_raw = pend_valid_q ? pend_size_q : a_size_i;
  wire [1:0] new_burst = pend_valid_q ? pend_burst_q : a_burst_i;

  // Sizes above the 64-bit bus width are illegal; they are treated as 64-bit beats.
  wire [1:0] new_size = new_size_raw[2] ? 2'd3 : new_size_raw[1:0];
  wire [6:0] new_wrap_mask = ({3'b000, new_len[3:0]} << new_size) | ((7'd1 << new_size) - 7'd1);

  // NEXT BEAT ADDRESS
  wire [3:0] beat_bytes = 4'd1 << beat_size_o;
  wire [31:0] aligned_addr = beat_addr_o & ~{28'd0, beat_bytes - 4'd1};
  wire [31:0] incr_addr = aligned_addr + {28'd0, beat_bytes};
  wire [31:0] wrap_mask = {25'd0, wrap_mask_q};
  reg [31:0] next_addr;

  always @(*) begin
    case (burst_q)
      BURST_FIXED: next_addr = beat_addr_o;
      BURST_WRAP:  next_addr = (aligned_addr & ~wrap_mask) | (incr_addr & wrap_mask);
      default:     next_addr = incr_addr;
    endcase
  end

  // HOLD REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (load_pend) begin
      pend_valid_q <= 1'b0;
    end else if (accept && !gen_free) begin
      pend_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept && !gen_free) begin
      pend_id_q    <= a_id_i;
      pend_addr_q  <= a_addr_i;
      pend_len_q   <= a_len_i;
      pend_size_q  <= a_size_i;
      pend_burst_q <= a_burst_i;
    end
  end

  // GENERATOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_o <= 1'b0;
      beats_left_q <= 8'd0;
    end else if (load_pend || load_direct) begin
      beat_valid_o <= 1'b1;
      beats_left_q <= new_len;
    end else if (beat_take_i) begin
      beat_valid_o <= ~beat_last_o;
      beats_left_q <= beats_left_q - 8'd1;
    end
  end

  always @(posedge clk) begin
    if (load_pend || load_direct) begin
      beat_addr_o <= new_addr;
      beat_size_o <= new_size;
      beat_id_o   <= new_id;
      burst_q     <= new_burst;
      wrap_mask_q <= new_wrap_mask;
    end else if (beat_take_i) begin
      beat_addr_o <= next_addr;
    end
  end

endmodule
