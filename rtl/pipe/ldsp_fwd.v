// Operand forwarding by producer tag and write port.
module ldsp_fwd #(
    parameter integer W = 32,  // operand width
    parameter integer IDX_W = 5,  // register index width
    parameter integer NSRC = 9,  // stage registers on the forward bus
    parameter integer NCON = 6  // consumers
) (
    // FORWARD BUS
    input [      NSRC-1:0] src_v,     // the source stage holds a bundle
    input [    3*NSRC-1:0] src_tag,
    input [    2*NSRC-1:0] src_port,
    input [      NSRC-1:0] src_we,
    input [IDX_W*NSRC-1:0] src_idx,
    input [    W*NSRC-1:0] src_data,

    // CONSUMERS
    input      [      NCON-1:0] con_busy,  // an older producer is in flight
    input      [    3*NCON-1:0] con_tag,
    input      [    2*NCON-1:0] con_port,
    input      [IDX_W*NCON-1:0] con_idx,
    input      [    W*NCON-1:0] con_base,
    output reg [      NCON-1:0] con_hit,
    output reg [    W*NCON-1:0] con_data
);

  integer c;
  integer s;
  reg match;

  always @* begin
    con_hit  = {NCON{1'b0}};
    con_data = con_base;
    for (c = 0; c < NCON; c = c + 1) begin
      for (s = 0; s < NSRC; s = s + 1) begin
        match = con_busy[c] && src_v[s] && src_we[s] && (src_tag[3*s+:3] == con_tag[3*c+:3]) &&
            (src_port[2*s+:2] == con_port[2*c+:2]) &&
            (src_idx[IDX_W*s+:IDX_W] == con_idx[IDX_W*c+:IDX_W]);
        if (match) begin
          con_hit[c] = 1'b1;
          con_data[W*c+:W] = src_data[W*s+:W];
        end
      end
    end
  end

endmodule
