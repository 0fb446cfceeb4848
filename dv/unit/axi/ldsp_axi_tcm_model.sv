module ldsp_axi_tcm_model #(
    parameter int ADDR_W = 13,
    parameter int SYN_W  = 14   // 14 for two DTCM words, 8 for one program word
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [      63:0] wdata,
    input  logic [       7:0] wstrb,
    output logic              gnt,
    output logic              rsp,
    output logic [      63:0] rdata,
    output logic              ce,
    output logic              ue,
    output logic [ SYN_W-1:0] syn
);

  localparam int WORDS = 1 << ADDR_W;

  // ERROR KINDS
  localparam byte ERR_NONE = 0;
  localparam byte ERR_CE_LOW = 1;  // low 32-bit word, or the whole program word
  localparam byte ERR_CE_HIGH = 2;  // high 32-bit word of a DTCM beat
  localparam byte ERR_UE = 3;

  logic [63:0] mem[WORDS];
  byte err[WORDS];
  int grant_percent = 100;
  int grants = 0;

  logic grant_roll;
  logic stage_valid;
  logic [63:0] stage_data;
  logic stage_ce;
  logic stage_ue;
  logic [SYN_W-1:0] stage_syn;

  assign gnt = req & grant_roll;

  // SYNDROME FOR AN INJECTED ERROR
  function automatic logic [SYN_W-1:0] syndrome(int word, byte kind);
    logic [13:0] value;
    case (kind)
      ERR_CE_LOW: value = (SYN_W == 8) ? {6'd0, word[4:0], 3'b111} : {7'd0, word[3:0], 3'b011};
      ERR_CE_HIGH: value = {word[3:0], 3'b101, 7'd0};
      ERR_UE: value = (SYN_W == 8) ? 14'h005b : 14'h0064;
      default: value = 14'd0;
    endcase
    return value[SYN_W-1:0];
  endfunction

  initial begin
    for (int word = 0; word < WORDS; word++) begin
      mem[word] = {$urandom, $urandom};
      err[word] = ERR_NONE;
    end
  end

  // ACCESS
  task automatic access ();
    int word = int'(addr);
    logic [63:0] merged = mem[word];
    logic partial = (wstrb != 8'hff);
    byte kind = err[word];
    stage_data = 64'd0;
    stage_ce   = 1'b0;
    stage_ue   = 1'b0;
    stage_syn  = '0;
    grants++;
    if (we) begin
      for (int lane = 0; lane < 8; lane++) if (wstrb[lane]) merged[8*lane+:8] = wdata[8*lane+:8];
      mem[word] = merged;
      if (partial && kind != ERR_NONE) begin
        stage_ce  = (kind != ERR_UE);
        stage_ue  = (kind == ERR_UE);
        stage_syn = syndrome(word, kind);
      end
      if (!partial || kind != ERR_UE) err[word] = ERR_NONE;
    end else begin
      stage_data = mem[word] ^ ((kind == ERR_UE) ? 64'd1 : 64'd0);
      stage_ce   = (kind == ERR_CE_LOW || kind == ERR_CE_HIGH);
      stage_ue   = (kind == ERR_UE);
      stage_syn  = syndrome(word, kind);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_roll  <= 1'b1;
      stage_valid <= 1'b0;
      rsp         <= 1'b0;
      rdata       <= 64'd0;
      ce          <= 1'b0;
      ue          <= 1'b0;
      syn         <= '0;
    end else begin
      // The response registers take the stage before access() refills it.
      rsp         <= stage_valid;
      rdata       <= stage_valid ? stage_data : 64'd0;
      ce          <= stage_valid & stage_ce;
      ue          <= stage_valid & stage_ue;
      syn         <= stage_valid ? stage_syn : '0;
      grant_roll  <= ($urandom_range(99) < grant_percent);
      stage_valid <= req & gnt;
      if (req && gnt) access ();
    end
  end

endmodule
