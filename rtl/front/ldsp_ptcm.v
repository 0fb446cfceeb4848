// Program TCM of two line banks with fetch, DMA, repair, injection and scrub arbitration.
module ldsp_ptcm (
    input wire clk,
    input wire rst_n,

    // FETCH
    input  wire         fe_req_f1,
    input  wire         fe_redirect_f1,  // line and line + 1 in one cycle
    input  wire         fe_replay_f1,    // the two-line read restarts a replay
    input  wire [ 10:0] fe_line_f1,
    input  wire [  9:0] fe_row_f1,       // even-bank row
    input  wire         fe_seq_odd_f1,   // fe_line_f1[0] of a one-line read, early
    output wire         pt_gnt_f1,
    output wire [143:0] pt_line0_f2,
    output wire [143:0] pt_line1_f2,

    // COMMIT
    input wire cm_replay,

    // DMA
    input  wire        axi_pt_req,
    input  wire        axi_pt_we,
    input  wire [11:0] axi_pt_addr,   // 64-bit word index
    input  wire [63:0] axi_pt_wdata,
    input  wire [ 7:0] axi_pt_wstrb,
    output wire        pt_dma_gnt,
    output wire        pt_dma_rsp,
    output wire [63:0] pt_dma_rdata,
    output wire        pt_dma_ce,
    output wire        pt_dma_ue,
    output wire [ 7:0] pt_dma_syn,

    // READ-MODIFY-WRITE EVENTS OF PARTIAL DMA WRITES
    output wire        pt_poison_ev,    // read uncorrectable, word poisoned
    output wire        pt_fix_ev,       // read correctable, word corrected
    output wire [14:0] pt_poison_addr,  // byte address
    output wire [ 7:0] pt_poison_syn,

    // REPAIR
    input  wire        rp_pt_req,
    input  wire [11:0] rp_pt_addr,
    output wire        pt_rp_gnt,

    // INJECTION
    input  wire        ij_pt_req,
    input  wire [11:0] ij_pt_addr,
    input  wire [71:0] ij_pt_mask,
    output wire        pt_ij_gnt,

    // SCRUB READS
    input  wire        scr_pt_req,
    input  wire [11:0] scr_pt_addr,
    output wire        pt_scr_gnt,
    output wire        pt_scr_rsp,
    output wire        pt_scr_ce,
    output wire        pt_scr_ue,
    output wire [ 7:0] pt_scr_syn
);

  `include "ldsp_params.vh"

  localparam integer RowW = 10;
  localparam integer WordW = LDSP_PWORD_W;
  localparam integer CheckW = LDSP_CHK64_W;
  localparam integer CodeW = LDSP_PCODE_W;
  localparam integer AddrW = 12;
  localparam integer QueueDepth = 3;
  localparam integer QueueCountW = 2;
  localparam [3:0] AgeLimit = 4'd8;  // DMA wait before it outranks repair clients and injections
  localparam [5:0] ScrubAged = 6'd15;  // walk wait before it outranks a fresh DMA beat
  localparam [5:0] ScrubLate = 6'd63;  // walk wait before it outranks fetch

  // OPERATIONS IN THE RESPONSE PIPE
  localparam [2:0] OpDma = 3'd0;
  localparam [2:0] OpDmaWrite = 3'd1;
  localparam [2:0] OpDmaMerge = 3'd2;
  localparam [2:0] OpScrub = 3'd3;
  localparam [2:0] OpRepair = 3'd4;
  localparam [2:0] OpInject = 3'd5;

  // DMA AGE
  // A beat that keeps losing climbs above sequential fetch and then above a
  // plain redirect. After AgeLimit cycles of waiting it is overdue and ranks
  // below only a held write, the replay's fetch and the sequencer's repair.
  reg [1:0] dma_lost_q;
  reg [3:0] dma_age_q;
  wire dma_part = axi_pt_we && (axi_pt_wstrb != 8'hff);
  wire dma_read = !axi_pt_we || dma_part;
  wire dma_old = dma_lost_q[1];
  wire dma_aged = dma_lost_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_lost_q <= 2'd0;
    else if (pt_dma_gnt || !axi_pt_req) dma_lost_q <= 2'd0;
    else if (!dma_old) dma_lost_q <= dma_lost_q + 2'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_age_q <= 4'd0;
    else if (pt_dma_gnt || !axi_pt_req) dma_age_q <= 4'd0;
    else if (dma_age_q != AgeLimit) dma_age_q <= dma_age_q + 4'd1;
  end

  wire       dma_due = axi_pt_req && (dma_age_q == AgeLimit);

  // REDIRECT AGE
  // A two-line read that has been refused three times ranks above every DMA
  // beat, so a stream of partial DMA writes cannot hold it off.
  // Fetch raises the replay flag only with a two-line request, so the replay
  // rank is taken from the flag alone.
  reg  [1:0] redirect_wait_q;
  wire       pair_req = fe_req_f1 && fe_redirect_f1;
  wire       replay_req = fe_replay_f1;
  wire       redirect_aged = (redirect_wait_q == 2'd3);
  wire       aged_req = pair_req && !fe_replay_f1 && redirect_aged;
  wire       plain_req = pair_req && !fe_replay_f1 && !redirect_aged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) redirect_wait_q <= 2'd0;
    else if (!pair_req || fe_replay_f1 || pt_gnt_f1) redirect_wait_q <= 2'd0;
    else if (!redirect_aged) redirect_wait_q <= redirect_wait_q + 2'd1;
  end

  // SCRUB AGE
  reg [5:0] scr_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scr_age_q <= 6'd0;
    else if (pt_scr_gnt || !scr_pt_req) scr_age_q <= 6'd0;
    else if (scr_age_q != ScrubLate) scr_age_q <= scr_age_q + 6'd1;
  end

  wire             scr_aged = (scr_age_q >= ScrubAged);
  wire             scr_late = (scr_age_q == ScrubLate);

  // RESPONSE PIPE
  // Stage 1 is the cycle after the grant. Stage 2 holds the raw code word and
  // returns the response, and a read-modify-write writes its bank from there.
  // Only one operation other than fetch enters the pipe per cycle.
  reg              s1_v_q;
  reg  [      2:0] s1_op_q;
  reg  [AddrW-1:0] s1_addr_q;
  reg  [CodeW-1:0] s1_data_q;  // DMA strobes and data, or the injection mask
  reg              s2_v_q;
  reg  [      2:0] s2_op_q;
  reg  [AddrW-1:0] s2_addr_q;
  reg  [CodeW-1:0] s2_data_q;
  reg  [CodeW-1:0] s2_code_q;

  wire             s1_holds = s1_v_q && (s1_op_q >= OpDmaMerge) && (s1_op_q != OpScrub);
  wire             s2_holds = s2_v_q && (s2_op_q >= OpDmaMerge) && (s2_op_q != OpScrub);
  wire [      1:0] hold;
  reg  [      1:0] pair_after_q;  // two-line reads granted one and two cycles ago
  wire [      1:0] rmw_write;
  wire             s2_write;

  assign hold[0]   = (s1_holds && !s1_addr_q[1]) || (s2_holds && !s2_addr_q[1]);
  assign hold[1]   = (s1_holds && s1_addr_q[1]) || (s2_holds && s2_addr_q[1]);
  assign rmw_write = {2{s2_write}} & {s2_addr_q[1], !s2_addr_q[1]};

  // MERGE AND RE-ENCODE
  wire [ WordW-1:0] read_data;
  wire [CheckW-1:0] read_syn;
  wire              read_ce;
  wire              read_ue;
  wire [CheckW-1:0] read_check_unused;
  wire [ WordW-1:0] merge_data;
  wire [CheckW-1:0] merge_check;
  wire [CheckW-1:0] dma_check;
  wire [ WordW-1:0] s2_wdata = s2_data_q[WordW-1:0];
  wire [       7:0] s2_wstrb = s2_data_q[CodeW-1:WordW];

  ldsp_secded_dec #(
      .K(WordW)
  ) u_dec (
      .data_i (s2_code_q[WordW-1:0]),
      .check_i(s2_code_q[CodeW-1:WordW]),
      .syn_o  (read_syn),
      .ce_o   (read_ce),
      .ue_o   (read_ue),
      .data_o (read_data),
      .check_o(read_check_unused)
  );

  // A repair carries no strobes, so it writes the corrected word.
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_merge
      assign merge_data[8*byte_index+:8] = (s2_op_q == OpDmaMerge && s2_wstrb[byte_index]) ?
          s2_wdata[8*byte_index+:8] : read_data[8*byte_index+:8];
    end
  endgenerate

  ldsp_secded_enc #(
      .K(WordW)
  ) u_merge_enc (
      .data_i  (merge_data),
      .poison_i(read_ue),
      .check_o (merge_check)
  );

  ldsp_secded_enc #(
      .K(WordW)
  ) u_dma_enc (
      .data_i  (axi_pt_wdata),
      .poison_i(1'b0),
      .check_o (dma_check)
  );

  // A repair writes only when its own read is correctable. An injection
  // writes the raw word with the masked bits flipped.
  wire s2_inject = (s2_op_q == OpInject);

  assign s2_write = s2_v_q && ((s2_op_q == OpDmaMerge) || s2_inject ||
      ((s2_op_q == OpRepair) && read_ce));

  wire [CodeW-1:0] s2_write_code = s2_inject ? (s2_code_q ^ s2_data_q) : {merge_check, merge_data};

  // REPAIR CLIENTS
  // Correctable words found by DMA reads and scrub reads queue here. A DMA
  // read is granted only while the rewrite queue has room for its finding and
  // for those of the DMA reads still in the pipe. The scrubber waits for an
  // empty fix queue, so its two reads in the pipe always fit.
  wire s2_dma_read = s2_v_q && (s2_op_q == OpDma);
  wire s2_scrub = s2_v_q && (s2_op_q == OpScrub);
  wire rewrite_empty;
  wire fix_empty;
  wire [AddrW-1:0] rewrite_addr;
  wire [AddrW-1:0] fix_addr;
  wire rewrite_pop;
  wire fix_pop;
  wire [QueueCountW-1:0] rewrite_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rewrite_full;
  wire fix_full;
  wire [QueueCountW-1:0] fix_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ldsp_fifo #(
      .WIDTH(AddrW),
      .DEPTH(QueueDepth)
  ) u_rewrite (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (s2_dma_read && read_ce),
      .data_i (s2_addr_q),
      .pop_i  (rewrite_pop),
      .data_o (rewrite_addr),
      .empty_o(rewrite_empty),
      .full_o (rewrite_full),
      .count_o(rewrite_count)
  );

  ldsp_fifo #(
      .WIDTH(AddrW),
      .DEPTH(QueueDepth)
  ) u_fix (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (s2_scrub && read_ce),
      .data_i (s2_addr_q),
      .pop_i  (fix_pop),
      .data_o (fix_addr),
      .empty_o(fix_empty),
      .full_o (fix_full),
      .count_o(fix_count)
  );

  wire s1_dma_read = s1_v_q && (s1_op_q == OpDma);
  wire [QueueCountW:0] rewrite_due = {1'b0, rewrite_count} + {2'd0, s1_dma_read} +
      {2'd0, s2_dma_read};
  wire rewrite_room = (rewrite_due < QueueDepth[QueueCountW:0]);

  wire rep_req = rp_pt_req || !rewrite_empty || !fix_empty;
  wire [AddrW-1:0] rep_addr = rp_pt_req ? rp_pt_addr : (!rewrite_empty ? rewrite_addr : fix_addr);

  // BANK ARBITRATION
  // Order per bank: held read-modify-write, replay redirect, the repair
  // sequencer's repair, overdue DMA, the repair clients of DMA rewrites and
  // scrub fixes, injection, redirect refused three times, DMA lost twice,
  // a walk read that has waited ScrubLate cycles, redirect, DMA lost once,
  // sequential fetch, a walk read that has waited ScrubAged cycles on a bank
  // that fetch leaves idle, DMA, and a walk read on a bank that fetch and DMA
  // leave idle. A two-line read needs both banks and keeps DMA ranked below it
  // off both while it waits.
  // Only one operation other than fetch is granted per cycle. From cm_replay
  // until the replay's lines are read, only that read and a held write use
  // the banks, so the replay never waits behind a new read-modify-write.
  wire replay_block = cm_replay || replay_req;
  wire [1:0] rep_hit = {2{rep_req && !replay_block}} & {rep_addr[1], !rep_addr[1]};
  wire [1:0] inj_hit = {2{ij_pt_req && !replay_block}} & {ij_pt_addr[1], !ij_pt_addr[1]};
  wire dma_ok = axi_pt_req && !replay_block && (axi_pt_we || rewrite_room);
  wire [1:0] dma_bank = {axi_pt_addr[1], !axi_pt_addr[1]};
  wire [1:0] dma_hit = {2{dma_ok}} & dma_bank;
  // Fetch asks for a two-line read whenever the bundle in R holds a
  // transfer, so a redirect from R is granted before it resolves. Only the
  // line and row carry the redirect, and they steer the fetch rows alone.
  wire [1:0] seq_hit = {2{fe_req_f1 && !fe_redirect_f1}} & {fe_seq_odd_f1, !fe_seq_odd_f1};
  wire scr_ok = scr_pt_req && !replay_block && fix_empty;
  wire [1:0] scr_hit = {2{scr_ok}} & {scr_pt_addr[1], !scr_pt_addr[1]};

  // An overdue beat keeps both banks from new injections and repair-client
  // writes, because one on the other bank would delay the replay fetch that
  // ranks above the beat. An overdue read that waits for room in the rewrite
  // queue lets the rewrites through, since it needs one of them done first.
  wire due_keep = dma_due && (dma_ok || replay_block);
  wire [1:0] due_hit = {2{dma_due}} & dma_hit;
  wire port_gnt = rp_pt_req && ((rep_hit & ~hold) != 2'b00);
  wire [1:0] due_gnt = due_hit & ~hold & {2{!port_gnt}};
  wire [1:0] rep_gnt = rep_hit & ~hold & {2{rp_pt_req || !due_keep}};
  wire [1:0] inj_gnt = inj_hit & ~hold & ~rep_hit & {2{rep_gnt == 2'b00 && !dma_due}};
  wire slow_busy = (rep_gnt | inj_gnt | due_gnt) != 2'b00;
  wire [1:0] side_free = ~hold & ~rep_hit & ~inj_hit & {2{!slow_busy}};

  // A late walk takes its bank from a fetch read and from a beat that has
  // lost once. It yields to the replay's read, a redirect refused three times,
  // a beat that has lost twice, which keeps the DMA bound, and the two
  // one-line reads after a two-line read, which hold the target of a taken
  // transfer. The grant restarts the wait, so fetch loses at most one read in
  // 64 cycles. Below fetch, an aged walk takes an idle bank from a beat that
  // has not lost.
  wire dma_lost = axi_pt_req && (dma_aged || dma_old || dma_due);
  wire [1:0] fetch_need = {2{pair_req}} | seq_hit;
  wire seq_kept = (pair_after_q != 2'b00) && (seq_hit != 2'b00);
  wire scr_late_ok = scr_late && !aged_req && !seq_kept && !(axi_pt_req && (dma_old || dma_due));
  wire scr_idle_ok = !axi_pt_req || (scr_aged && !dma_lost);
  wire [1:0] scr_late_gnt = scr_hit & side_free & {2{scr_late_ok}};
  wire [1:0] scr_idle_gnt = scr_hit & side_free & ~fetch_need & {2{scr_idle_ok}};
  wire [1:0] scr_gnt = scr_late_gnt | scr_idle_gnt;
  wire walk_first = (scr_late_gnt != 2'b00);
  wire [1:0] dma_free = dma_hit & side_free & {2{!dma_due && (scr_gnt == 2'b00)}};

  // A read-modify-write needs its bank only to read and to write. Fetch may
  // read the bank in the cycle between, since a read cannot land between the
  // two, so a repair or a partial DMA write costs fetch two bank cycles.
  wire [1:0] write_hold = {2{s2_holds}} & {s2_addr_q[1], !s2_addr_q[1]};

  // Claims by the ranks above each fetch class
  wire [1:0] top_claim = write_hold | rep_gnt | inj_gnt | due_gnt;
  wire [1:0] old_claim = top_claim | (dma_free & {2{dma_old}});
  wire [1:0] aged_claim = old_claim | (dma_free & {2{dma_aged}});

  wire replay_gnt = replay_req && (write_hold == 2'b00);
  wire aged_gnt = aged_req && (top_claim == 2'b00);
  wire plain_gnt = plain_req && (old_claim == 2'b00) && !walk_first;
  wire pair_gnt = replay_gnt || aged_gnt || plain_gnt;

  wire [1:0] dma_gnt = due_gnt | (dma_free & ({2{dma_old && !aged_req}} |
      ({2{!pair_req}} & ({2{dma_aged}} | ~seq_hit))));
  wire [1:0] seq_gnt = seq_hit & ~aged_claim & ~scr_late_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_after_q <= 2'b00;
    else pair_after_q <= {pair_after_q[0], pair_gnt};
  end

  assign pt_gnt_f1  = pair_gnt || (seq_gnt != 2'b00);
  assign pt_dma_gnt = (dma_gnt != 2'b00);
  assign pt_scr_gnt = (scr_gnt != 2'b00);
  assign pt_ij_gnt  = (inj_gnt != 2'b00);

  wire rep_any = (rep_gnt != 2'b00);

  assign pt_rp_gnt   = rep_any && rp_pt_req;
  assign rewrite_pop = rep_any && !rp_pt_req && !rewrite_empty;
  assign fix_pop     = rep_any && !rp_pt_req && rewrite_empty;

  // BANK ADDRESSES
  // Fetch supplies the even-bank row, which is line + 1 when a two-line read
  // starts on an odd line, so no increment sits before the address pins.
  wire [RowW-1:0] fetch_row_even = fe_row_f1;
  wire [RowW-1:0] fetch_row_odd = fe_line_f1[10:1];
  wire [2*RowW-1:0] fetch_row = {fetch_row_odd, fetch_row_even};

  wire [4*CodeW-1:0] bank_rdata;
  reg line_swap_f2;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg [RowW-1:0] other_row;
      reg write_word;
      reg [WordW-1:0] write_data;
      reg [CheckW-1:0] write_check;

      // Every requester other than fetch is resolved before the fetch grant,
      // so the late redirect only steers the last mux.
      wire fetch_owns = pair_gnt || seq_gnt[bank];
      wire [RowW-1:0] row = fetch_owns ? fetch_row[RowW*bank+:RowW] : other_row;

      always @(*) begin
        if (rmw_write[bank]) other_row = s2_addr_q[AddrW-1:2];
        else if (rep_hit[bank] && rp_pt_req) other_row = rep_addr[AddrW-1:2];
        else if (due_hit[bank]) other_row = axi_pt_addr[AddrW-1:2];
        else if (rep_hit[bank]) other_row = rep_addr[AddrW-1:2];
        else if (inj_hit[bank]) other_row = ij_pt_addr[AddrW-1:2];
        else if (scr_gnt[bank]) other_row = scr_pt_addr[AddrW-1:2];
        else if (dma_hit[bank]) other_row = axi_pt_addr[AddrW-1:2];
        else other_row = scr_pt_addr[AddrW-1:2];
      end

      // WRITE SOURCE
      always @(*) begin
        if (rmw_write[bank]) begin
          write_word  = s2_addr_q[0];
          write_data  = s2_write_code[WordW-1:0];
          write_check = s2_write_code[CodeW-1:WordW];
        end else begin
          write_word  = axi_pt_addr[0];
          write_data  = axi_pt_wdata;
          write_check = dma_check;
        end
      end

      wire read = fetch_owns || rep_gnt[bank] || inj_gnt[bank] || (dma_gnt[bank] && dma_read) ||
          scr_gnt[bank];
      wire write = rmw_write[bank] || (dma_gnt[bank] && !dma_read);
      wire [WordW-1:0] word0_rdata;
      wire [WordW-1:0] word1_rdata;
      wire [2*CheckW-1:0] check_rdata;

      ldsp_sram_1p #(
          .DEPTH(LDSP_PBANK_ROWS),
          .WIDTH(WordW)
      ) u_word0 (
          .clk    (clk),
          .en_i   (read || (write && !write_word)),
          .we_i   (write),
          .addr_i (row),
          .wdata_i(write_data),
          .bmask_i({WordW{1'b1}}),
          .rdata_o(word0_rdata)
      );

      ldsp_sram_1p #(
          .DEPTH(LDSP_PBANK_ROWS),
          .WIDTH(WordW)
      ) u_word1 (
          .clk    (clk),
          .en_i   (read || (write && write_word)),
          .we_i   (write),
          .addr_i (row),
          .wdata_i(write_data),
          .bmask_i({WordW{1'b1}}),
          .rdata_o(word1_rdata)
      );

      ldsp_sram_1p #(
          .DEPTH(LDSP_PBANK_ROWS),
          .WIDTH(2 * CheckW)
      ) u_check (
          .clk    (clk),
          .en_i   (read || write),
          .we_i   (write),
          .addr_i (row),
          .wdata_i({write_check, write_check}),
          .bmask_i(write_word ? 16'hff00 : 16'h00ff),
          .rdata_o(check_rdata)
      );

      assign bank_rdata[2*CodeW*bank+:2*CodeW] = {
        check_rdata[2*CheckW-1:CheckW], word1_rdata, check_rdata[CheckW-1:0], word0_rdata
      };
    end
  endgenerate

  // FETCH DATA, F2
  wire [2*CodeW-1:0] even_line = bank_rdata[2*CodeW-1:0];
  wire [2*CodeW-1:0] odd_line = bank_rdata[4*CodeW-1:2*CodeW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_swap_f2 <= 1'b0;
    else if (pt_gnt_f1) line_swap_f2 <= fe_line_f1[0];
  end

  assign pt_line0_f2 = line_swap_f2 ? odd_line : even_line;
  assign pt_line1_f2 = line_swap_f2 ? even_line : odd_line;

  // RESPONSE PIPE REGISTERS
  wire slow_gnt = pt_dma_gnt || pt_scr_gnt || rep_any || pt_ij_gnt;
  reg [2:0] gnt_op;
  reg [AddrW-1:0] gnt_addr;
  reg [CodeW-1:0] gnt_data;

  always @(*) begin
    if (rep_any) begin
      gnt_op   = OpRepair;
      gnt_addr = rep_addr;
      gnt_data = {CodeW{1'b0}};
    end else if (pt_ij_gnt) begin
      gnt_op   = OpInject;
      gnt_addr = ij_pt_addr;
      gnt_data = ij_pt_mask;
    end else if (pt_dma_gnt) begin
      gnt_op   = !axi_pt_we ? OpDma : (dma_part ? OpDmaMerge : OpDmaWrite);
      gnt_addr = axi_pt_addr;
      gnt_data = {axi_pt_wstrb, axi_pt_wdata};
    end else begin
      gnt_op   = OpScrub;
      gnt_addr = scr_pt_addr;
      gnt_data = {CodeW{1'b0}};
    end
  end

  wire [2*CodeW-1:0] s1_line = s1_addr_q[1] ? odd_line : even_line;
  wire [  CodeW-1:0] s1_code = s1_addr_q[0] ? s1_line[2*CodeW-1:CodeW] : s1_line[CodeW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v_q  <= 1'b0;
      s1_op_q <= OpDma;
      s2_v_q  <= 1'b0;
      s2_op_q <= OpDma;
    end else begin
      s1_v_q  <= slow_gnt;
      s1_op_q <= gnt_op;
      s2_v_q  <= s1_v_q;
      s2_op_q <= s1_op_q;
    end
  end

  // Stage 1 data loads every cycle and is qualified by s1_v_q, which keeps
  // the grant off the wide enables.
  always @(posedge clk) begin
    s1_addr_q <= gnt_addr;
    s1_data_q <= gnt_data;
    if (s1_v_q) begin
      s2_addr_q <= s1_addr_q;
      s2_data_q <= s1_data_q;
      s2_code_q <= s1_code;
    end
  end

  // RESPONSES
  wire s2_dma = s2_v_q && (s2_op_q <= OpDmaMerge);
  wire s2_read = s2_v_q && (s2_op_q != OpDmaWrite);

  assign pt_dma_rsp = s2_dma;
  assign pt_dma_rdata = read_data;
  assign pt_dma_ce = s2_dma && s2_read && read_ce;
  assign pt_dma_ue = s2_dma && s2_read && read_ue;
  assign pt_dma_syn = s2_read ? read_syn : {CheckW{1'b0}};

  // MERGE EVENTS
  // Only one merge is in stage 2 at a time, so the two events share the
  // address and syndrome and never come in the same cycle.
  assign pt_poison_ev = s2_v_q && (s2_op_q == OpDmaMerge) && read_ue;
  assign pt_fix_ev = s2_v_q && (s2_op_q == OpDmaMerge) && read_ce;
  assign pt_poison_addr = {s2_addr_q, 3'b000};
  assign pt_poison_syn = read_syn;

  assign pt_scr_rsp = s2_scrub;
  assign pt_scr_ce = s2_scrub && read_ce;
  assign pt_scr_ue = s2_scrub && read_ue;
  assign pt_scr_syn = read_syn;

endmodule
