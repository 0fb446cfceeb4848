`timescale 1ns / 1ps

module ldsp_tmr_tb;

  // The generic netlist keeps each copy as a flat register with an escaped name, while
  // the SG13G2 netlist keeps the wrapper and so the names of the RTL.
`ifdef NETLIST
  `define VALID0 u_dut.\u_tmr_valid.copy0_q
  `define VALID1 u_dut.\u_tmr_valid.copy1_q
  `define VALID2 u_dut.\u_tmr_valid.copy2_q
  `define COMMITTED0 u_dut.\u_tmr_committed.copy0_q
  `define COMMITTED1 u_dut.\u_tmr_committed.copy1_q
  `define COMMITTED2 u_dut.\u_tmr_committed.copy2_q
`else
  `define VALID0 u_dut.u_tmr_valid.copy0_q
  `define VALID1 u_dut.u_tmr_valid.copy1_q
  `define VALID2 u_dut.u_tmr_valid.copy2_q
  `define COMMITTED0 u_dut.u_tmr_committed.copy0_q
  `define COMMITTED1 u_dut.u_tmr_committed.copy1_q
  `define COMMITTED2 u_dut.u_tmr_committed.copy2_q
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // STORE BUFFER
  logic alloc = 1'b0;
  logic [13:0] alloc_word = '0;
  logic [350:0] alloc_code = '0;
  logic full;
  logic [7:0] overlap;
  logic commit = 1'b0;
  logic squash = 1'b0;
  logic drn_req;
  logic drn_urgent;
  logic [15:0] drn_bank;
  logic [159:0] drn_row;
  logic [623:0] drn_code;
  logic [15:0] drn_part;
  logic [63:0] drn_bmask;
  logic drn_gnt = 1'b0;
  logic err_ev;
  logic err_ue;
  logic [6:0] err_syn;
  logic [2:0] err_idx;

  ldsp_stbuf u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_i         (alloc),
      .alloc_word_i    (alloc_word),
      .alloc_count_i   (4'd1),
      .alloc_first_i   (4'hf),
      .alloc_last_i    (4'hf),
      .alloc_code_i    (alloc_code),
      .full_o          (full),
      .check_word_i    (14'h0),
      .check_count_i   (4'd0),
      .pending_i       (1'b0),
      .pending_word_i  (14'h0),
      .pending_count_i (4'd0),
      .overlap_o       (overlap),
      .live_next_o     (),
      .full_next_o     (),
      .commit_i        (commit),
      .squash_i        (squash),
      .ls_drn_next_req (),
      .ls_drn_next_bank(),
      .ls_drn_next_part(),
      .ls_drn_req      (drn_req),
      .ls_drn_urgent   (drn_urgent),
      .ls_drn_bank     (drn_bank),
      .ls_drn_row      (drn_row),
      .ls_drn_code     (drn_code),
      .ls_drn_part     (drn_part),
      .ls_drn_bmask    (drn_bmask),
      .dt_drn_gnt      (drn_gnt),
      .ij_fire_i       (1'b0),
      .ij_index_i      (16'd0),
      .ij_mask_i       (39'd0),
      .err_ev_o        (err_ev),
      .err_ue_o        (err_ue),
      .err_syn_o       (err_syn),
      .err_idx_o       (err_idx)
  );

  logic [31:0] data;
  logic [ 6:0] check_bits;

  ldsp_secded_enc #(
      .K(32)
  ) u_enc (
      .data_i  (data),
      .poison_i(1'b0),
      .check_o (check_bits)
  );

  int errors = 0;
  int seed = 7;

  // UPSET
  // Flag 0 is valid, 1 is committed. The set bits of the chosen copy are cleared, which
  // drops the only entry from that copy. A cell-model flop holds its state in a UDP,
  // so on the SG13G2 netlist the copy's output is forced low for one clock instead,
  // which the voter and the next state see exactly as a flipped flop.
`ifdef SG13G2
  `define CLEAR(copy) force copy = '0
`else
  `define CLEAR(copy) copy = '0
`endif

  task automatic upset(int flag, int copy);
    case ({
      flag[0], copy[1:0]
    })
      3'b000:  `CLEAR(`VALID0);
      3'b001:  `CLEAR(`VALID1);
      3'b010:  `CLEAR(`VALID2);
      3'b100:  `CLEAR(`COMMITTED0);
      3'b101:  `CLEAR(`COMMITTED1);
      default: `CLEAR(`COMMITTED2);
    endcase
  endtask

  task automatic recover();
`ifdef SG13G2
    release `VALID0;
    release `VALID1;
    release `VALID2;
    release `COMMITTED0;
    release `COMMITTED1;
    release `COMMITTED2;
`endif
  endtask

  // ONE STORE
  // A committed one-word store waits with the grant held low, one copy of a flag is
  // cleared, and the entry must still drain exactly once with its own bank, row and code.
  task automatic run_store(int flag, int copy, logic [13:0] word);
    int drains = 0;
    data = $urandom(seed);
    #1;
    alloc_word = word;
    alloc_code = {312'h0, check_bits, data};
    alloc = 1'b1;
    @(posedge clk);
    #1 alloc = 1'b0;
    repeat (2) @(posedge clk);
    #1 commit = 1'b1;
    @(posedge clk);
    #1 commit = 1'b0;
    repeat (2) @(posedge clk);
    #1 upset(flag, copy);
    @(posedge clk);
    #1 recover();
    drn_gnt = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (drn_req && drn_gnt) begin
        drains++;
        if (drn_bank !== 16'h1 << word[3:0] || drn_row[10*word[3:0]+:10] !== word[13:4] ||
            drn_code[39*word[3:0]+:39] !== {check_bits, data} || drn_part !== 16'h0) begin
          $display("flag %0d copy %0d: drain of bank %04h row %0h code %010h, expected word %0h",
                   flag, copy, drn_bank, drn_row[10*word[3:0]+:10], drn_code[39*word[3:0]+:39],
                   word);
          errors++;
        end
      end
    end
    #1 drn_gnt = 1'b0;
    if (drains != 1) begin
      $display("flag %0d copy %0d: %0d drains, expected 1", flag, copy, drains);
      errors++;
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int flag = 0; flag < 2; flag++) begin
      for (int copy = 0; copy < 3; copy++) begin
        run_store(flag, copy, 14'(37 * (3 * flag + copy) + 5));
      end
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
