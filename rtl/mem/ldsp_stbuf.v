// Store buffer of encoded words, committed in order and drained to the data TCM.
module ldsp_stbuf (
    input clk,
    input rst_n,

    // ALLOCATE IN E1
    input          alloc_i,
    input  [ 13:0] alloc_word_i,
    input  [  3:0] alloc_count_i,
    input  [  3:0] alloc_first_i,
    input  [  3:0] alloc_last_i,
    input  [350:0] alloc_code_i,
    output         full_o,

    // OVERLAP CHECK IN R
    input  [13:0] check_word_i,
    input  [ 3:0] check_count_i,
    input         pending_i,        // store in E1 that allocates when it advances
    input  [13:0] pending_word_i,
    input  [ 3:0] pending_count_i,
    output [ 7:0] overlap_o,

    // ENTRIES IN THE NEXT CYCLE
    output [7:0] live_next_o,
    output       full_next_o,

    // COMMIT AND SQUASH
    input commit_i,
    input squash_i,

    // DRAIN REQUEST FOR THE NEXT CYCLE
    output        ls_drn_next_req,
    output [15:0] ls_drn_next_bank,
    output [15:0] ls_drn_next_part,

    // DRAIN IN THIS CYCLE
    output         ls_drn_req,
    output         ls_drn_urgent,
    output [ 15:0] ls_drn_bank,
    output [159:0] ls_drn_row,
    output [623:0] ls_drn_code,
    output [ 15:0] ls_drn_part,
    output [ 63:0] ls_drn_bmask,
    input          dt_drn_gnt,

    // INJECTION
    input        ij_fire_i,
    input [15:0] ij_index_i,
    input [38:0] ij_mask_i,

    // ENTRY ERROR AT DRAIN
    output       err_ev_o,
    output       err_ue_o,
    output [6:0] err_syn_o,
    output [2:0] err_idx_o
);

  `include "ldsp_params.vh"

  localparam integer ENTRIES = LDSP_SB_ENTRIES;
  localparam integer INDEX_W = $clog2(ENTRIES);
  localparam integer PTR_W = INDEX_W + 1;
  localparam integer SLOTS = LDSP_VWORDS;
  localparam integer CODE_W = LDSP_DCODE_W;
  localparam integer WORD_ADDR_W = LDSP_DADDR_W - 2;
  localparam integer META_W = LDSP_DWORD_W;
  localparam integer META_CODE_W = META_W + LDSP_CHK32_W;
  localparam [3:0] WAIT_LIMIT = 4'd8;  // committed head waits this long before urgent

  // META FIELDS
  localparam integer META_WORD_LO = 0;
  localparam integer META_COUNT_LO = WORD_ADDR_W;
  localparam integer META_FIRST_LO = META_COUNT_LO + 4;
  localparam integer META_LAST_LO = META_FIRST_LO + 4;
  localparam integer META_USED = META_LAST_LO + 4;
  localparam [3:0] META_FIELD = 4'd9;  // injection field of the meta word

  // HEAD REGISTER FIELDS
  localparam integer HEAD_BANK_LO = 2 * LDSP_DBANKS;
  localparam integer HEAD_ROW_LO = HEAD_BANK_LO + LDSP_DBANK_IDX_W;
  localparam integer HEAD_NEXT_ROW_LO = HEAD_ROW_LO + LDSP_DROW_W;
  localparam integer HEAD_COUNT_LO = HEAD_NEXT_ROW_LO + LDSP_DROW_W;
  localparam integer HEAD_FIRST_LO = HEAD_COUNT_LO + 4;
  localparam integer HEAD_LAST_LO = HEAD_FIRST_LO + 4;
  localparam integer HEAD_SYN_LO = HEAD_LAST_LO + 4;
  localparam integer HEAD_UE = HEAD_SYN_LO + LDSP_CHK32_W;
  localparam integer HEAD_CE = HEAD_UE + 1;
  localparam integer HEAD_W = HEAD_CE + 1;
  localparam integer HEAD_CHK_W = 8;

  integer i;
  integer entry;
  integer word;
  genvar g;
  genvar f;

  // CONTROL STATE, TRIPLICATED
  wire [  PTR_W-1:0] tail_ptr;
  wire [  PTR_W-1:0] commit_ptr;
  wire [  PTR_W-1:0] head_ptr;
  wire [ENTRIES-1:0] valid;
  wire [ENTRIES-1:0] committed;
  reg  [  PTR_W-1:0] tail_next;
  reg  [  PTR_W-1:0] commit_next;
  reg  [  PTR_W-1:0] head_next;
  reg  [ENTRIES-1:0] valid_next;
  reg  [ENTRIES-1:0] committed_next;

  ldsp_tmr_reg #(
      .WIDTH(3 * PTR_W)
  ) u_tmr_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  ({tail_next, commit_next, head_next}),
      .q_o  ({tail_ptr, commit_ptr, head_ptr})
  );

  ldsp_tmr_reg #(
      .WIDTH(ENTRIES)
  ) u_tmr_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (valid_next),
      .q_o  (valid)
  );

  ldsp_tmr_reg #(
      .WIDTH(ENTRIES)
  ) u_tmr_committed (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (committed_next),
      .q_o  (committed)
  );

  wire [INDEX_W-1:0] tail_index = tail_ptr[INDEX_W-1:0];
  wire [INDEX_W-1:0] commit_index = commit_ptr[INDEX_W-1:0];
  wire [INDEX_W-1:0] head_index = head_ptr[INDEX_W-1:0];

  assign full_o = (tail_index == head_index) && (tail_ptr[INDEX_W] != head_ptr[INDEX_W]);

  // ENTRY STORAGE
  reg [META_CODE_W-1:0] meta_q[0:ENTRIES-1];
  reg [SLOTS*CODE_W-1:0] code_q[0:ENTRIES-1];
  wire alloc = alloc_i && !squash_i && !full_o;
  wire [META_W-1:0] alloc_meta = {
    {(META_W - META_USED) {1'b0}}, alloc_last_i, alloc_first_i, alloc_count_i, alloc_word_i
  };
  wire [LDSP_CHK32_W-1:0] alloc_check;

  ldsp_secded_enc #(
      .K(META_W)
  ) u_meta_enc (
      .data_i  (alloc_meta),
      .poison_i(1'b0),
      .check_o (alloc_check)
  );

  // An injection flips stored bits after the allocation of the same cycle.
  wire [ENTRIES-1:0] entry_touch;
  wire [ENTRIES-1:0] entry_written;
  wire [ENTRIES*META_CODE_W-1:0] meta_flip;
  wire [ENTRIES*SLOTS*CODE_W-1:0] code_flip;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_inject
      wire inject = ij_fire_i && ij_index_i[15:4] == g;

      for (f = 0; f < SLOTS; f = f + 1) begin : g_field
        assign code_flip[(g*SLOTS+f)*CODE_W+:CODE_W] = inject && ij_index_i[3:0] == f ?
            ij_mask_i : {CODE_W{1'b0}};
      end

      assign meta_flip[g*META_CODE_W+:META_CODE_W] = inject && ij_index_i[3:0] == META_FIELD ?
          ij_mask_i : {META_CODE_W{1'b0}};
      assign entry_written[g] = alloc && tail_index == g;
      assign entry_touch[g] = entry_written[g] || inject;
    end
  endgenerate

  reg [META_CODE_W-1:0] meta_next[0:ENTRIES-1];
  integer next_entry;

  always @* begin
    for (next_entry = 0; next_entry < ENTRIES; next_entry = next_entry + 1) begin
      meta_next[next_entry] = (entry_written[next_entry] ? {alloc_check, alloc_meta} :
                               meta_q[next_entry]) ^
          meta_flip[next_entry*META_CODE_W+:META_CODE_W];
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (entry_touch[entry]) begin
        meta_q[entry] <= meta_next[entry];
        code_q[entry] <= (entry_written[entry] ? alloc_code_i : code_q[entry]) ^
            code_flip[entry*SLOTS*CODE_W+:SLOTS*CODE_W];
      end
    end
  end

  // OVERLAP CHECK
  // An entry whose address code is damaged overlaps every access until it
  // drains, because its word range cannot be trusted. The entry that the store
  // in E1 takes when it advances is checked against that store's own address.
  wire [WORD_ADDR_W-1:0] check_end = check_word_i + {{(WORD_ADDR_W - 4) {1'b0}}, check_count_i} - 1'b1;
  wire [WORD_ADDR_W-1:0] pending_end = pending_word_i +
      {{(WORD_ADDR_W - 4) {1'b0}}, pending_count_i} - 1'b1;
  wire pending_hit = pending_i && check_word_i <= pending_end && pending_word_i <= check_end;
  wire [ENTRIES-1:0] entry_hit;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      wire [META_W-1:0] meta = meta_q[g][META_W-1:0];
      wire [LDSP_CHK32_W-1:0] check;
      wire [WORD_ADDR_W-1:0] start = meta[META_WORD_LO+:WORD_ADDR_W];
      wire [WORD_ADDR_W-1:0] last = start + {{(WORD_ADDR_W - 4) {1'b0}}, meta[META_COUNT_LO+:4]} - 1'b1;
      wire damaged = check != meta_q[g][META_CODE_W-1:META_W];

      ldsp_secded_enc #(
          .K(META_W)
      ) u_check_enc (
          .data_i  (meta),
          .poison_i(1'b0),
          .check_o (check)
      );

      assign entry_hit[g] = (valid[g] && (damaged || (check_word_i <= last && start <= check_end))) ||
                            (pending_hit && tail_index == g);
    end
  endgenerate

  assign overlap_o = entry_hit;

  // HEAD REGISTERS
  // Slot 0 holds the corrected address fields of the entry that is the head in
  // this cycle and slot 1 those of the entry behind it, so a drain in this cycle
  // still lets the next entry request its banks for the next cycle. Both are
  // reloaded every cycle from the entry words as they will be stored, so an
  // injection into an entry reaches them too. Their own check bits stop a
  // request from an upset slot, which the next reload then corrects.
  wire [INDEX_W-1:0] head_next_index;
  wire [HEAD_W-1:0] slot_fields[0:1];
  wire [1:0] slot_ok;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_head
      wire [INDEX_W-1:0] index = head_next_index + g[INDEX_W-1:0];
      wire [META_CODE_W-1:0] code = meta_next[index];
      // The spare meta bits are always zero.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [META_W-1:0] meta;
      wire [LDSP_CHK32_W-1:0] unused_check;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LDSP_CHK32_W-1:0] syn;
      wire ce;
      wire ue;

      ldsp_secded_dec #(
          .K(META_W)
      ) u_dec (
          .data_i (code[META_W-1:0]),
          .check_i(code[META_CODE_W-1:META_W]),
          .syn_o  (syn),
          .ce_o   (ce),
          .ue_o   (ue),
          .data_o (meta),
          .check_o(unused_check)
      );

      wire [WORD_ADDR_W-1:0] start_word = meta[META_WORD_LO+:WORD_ADDR_W];
      wire [3:0] count = meta[META_COUNT_LO+:4];
      wire [3:0] first = meta[META_FIRST_LO+:4];
      wire [3:0] last = meta[META_LAST_LO+:4];
      wire [LDSP_DBANK_IDX_W-1:0] bank = start_word[LDSP_DBANK_IDX_W-1:0];
      wire [LDSP_DROW_W-1:0] row = start_word[WORD_ADDR_W-1:LDSP_DBANK_IDX_W];
      wire [LDSP_DBANKS-1:0] bank_set;
      wire [LDSP_DBANKS-1:0] part_set;

      for (f = 0; f < LDSP_DBANKS; f = f + 1) begin : g_bank
        wire [LDSP_DBANK_IDX_W-1:0] slot = f[LDSP_DBANK_IDX_W-1:0] - bank;
        wire in_span = slot < count;
        wire [3:0] bmask = slot == 4'd0 ? first : slot == count - 4'd1 ? last : 4'hf;

        assign bank_set[f] = in_span;
        assign part_set[f] = in_span && bmask != 4'hf;
      end

      wire [HEAD_W-1:0] fields = {
        ce, ue, syn, last, first, count, row + 1'b1, row, bank, part_set, bank_set
      };
      wire [HEAD_CHK_W-1:0] check;
      wire [HEAD_CHK_W-1:0] recheck;
      reg [HEAD_W-1:0] fields_q;
      reg [HEAD_CHK_W-1:0] check_q;

      ldsp_secded_enc #(
          .K(HEAD_W)
      ) u_enc (
          .data_i  (fields),
          .poison_i(1'b0),
          .check_o (check)
      );

      always @(posedge clk) begin
        fields_q <= fields;
        check_q  <= check;
      end

      ldsp_secded_enc #(
          .K(HEAD_W)
      ) u_check (
          .data_i  (fields_q),
          .poison_i(1'b0),
          .check_o (recheck)
      );

      assign slot_fields[g] = fields_q;
      assign slot_ok[g] = recheck == check_q;
    end
  endgenerate

  // Head fields in this cycle
  wire [HEAD_W-1:0] head_fields = slot_fields[0];
  wire [LDSP_DBANKS-1:0] head_bank_set = head_fields[0+:LDSP_DBANKS];
  wire [LDSP_DBANKS-1:0] head_part_set = head_fields[LDSP_DBANKS+:LDSP_DBANKS];
  wire [LDSP_DBANK_IDX_W-1:0] head_bank = head_fields[HEAD_BANK_LO+:LDSP_DBANK_IDX_W];
  wire [LDSP_DROW_W-1:0] head_row = head_fields[HEAD_ROW_LO+:LDSP_DROW_W];
  wire [LDSP_DROW_W-1:0] head_next_row = head_fields[HEAD_NEXT_ROW_LO+:LDSP_DROW_W];
  wire [3:0] head_count = head_fields[HEAD_COUNT_LO+:4];
  wire [3:0] head_first = head_fields[HEAD_FIRST_LO+:4];
  wire [3:0] head_last = head_fields[HEAD_LAST_LO+:4];
  wire [LDSP_CHK32_W-1:0] head_syn = head_fields[HEAD_SYN_LO+:LDSP_CHK32_W];
  wire head_ue = head_fields[HEAD_UE];
  wire head_ce = head_fields[HEAD_CE];
  wire head_ready = valid[head_index] && committed[head_index] && slot_ok[0];

  // HEAD DATA CORRECTION
  // Each data word goes to the bank corrected. An uncorrectable one gets the
  // poison check bits encode(data) XOR P, so a full word is written as poison
  // and the bank merge poisons a partial one.
  wire [SLOTS*CODE_W-1:0] head_code = code_q[head_index];
  wire [LDSP_CHK32_W-1:0] poison_check;
  wire [SLOTS*CODE_W-1:0] fixed_code;
  wire [SLOTS-1:0] word_ce;
  wire [SLOTS-1:0] word_ue;
  wire [SLOTS*LDSP_CHK32_W-1:0] word_syn;

  ldsp_secded_enc #(
      .K(LDSP_DWORD_W)
  ) u_poison (
      .data_i  ({LDSP_DWORD_W{1'b0}}),
      .poison_i(1'b1),
      .check_o (poison_check)
  );

  generate
    for (f = 0; f < SLOTS; f = f + 1) begin : g_word
      wire [CODE_W-1:0] raw = head_code[f*CODE_W+:CODE_W];
      wire [LDSP_DWORD_W-1:0] data;
      wire [LDSP_CHK32_W-1:0] check;
      wire [LDSP_CHK32_W-1:0] syn;
      wire ce;
      wire ue;
      wire in_span = f < head_count;

      ldsp_secded_dec #(
          .K(LDSP_DWORD_W)
      ) u_dec (
          .data_i (raw[LDSP_DWORD_W-1:0]),
          .check_i(raw[CODE_W-1:LDSP_DWORD_W]),
          .syn_o  (syn),
          .ce_o   (ce),
          .ue_o   (ue),
          .data_o (data),
          .check_o(check)
      );

      assign fixed_code[f*CODE_W+:CODE_W] = ue ?
          {raw[CODE_W-1:LDSP_DWORD_W] ^ syn ^ poison_check, raw[LDSP_DWORD_W-1:0]} : {check, data};
      assign word_ce[f] = in_span && ce;
      assign word_ue[f] = in_span && ue;
      assign word_syn[f*LDSP_CHK32_W+:LDSP_CHK32_W] = syn;
    end
  endgenerate

  // First failing word of the span
  // An uncorrectable word is reported ahead of a correctable one, so the
  // syndrome agrees with the event's class.
  reg [LDSP_CHK32_W-1:0] ue_syn;
  reg [LDSP_CHK32_W-1:0] ce_syn;

  always @* begin
    ue_syn = {LDSP_CHK32_W{1'b0}};
    ce_syn = {LDSP_CHK32_W{1'b0}};
    for (word = SLOTS - 1; word >= 0; word = word - 1) begin
      if (word_ue[word]) ue_syn = word_syn[word*LDSP_CHK32_W+:LDSP_CHK32_W];
      if (word_ce[word]) ce_syn = word_syn[word*LDSP_CHK32_W+:LDSP_CHK32_W];
    end
  end

  wire [LDSP_CHK32_W-1:0] data_syn = (|word_ue) ? ue_syn : ce_syn;

  // DRAIN IN THIS CYCLE
  // The head drains only with the banks that it asked for in the cycle before,
  // because the grant was decided on them. An entry whose address cannot be
  // corrected is dropped without a write, and one event covers the whole
  // entry. Its syndrome is that of the first word of the event's class, the
  // meta word ahead of the data words.
  reg  [ LDSP_DBANKS-1:0] asked_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) asked_bank_q <= {LDSP_DBANKS{1'b0}};
    else asked_bank_q <= ls_drn_next_bank;
  end

  wire drop = head_ready && head_ue;
  wire drained = drop || (ls_drn_req && dt_drn_gnt);
  wire meta_error = head_ce || head_ue;
  wire data_error = |word_ce || |word_ue;

  assign ls_drn_req = head_ready && !head_ue && head_bank_set == asked_bank_q;
  assign err_ev_o   = head_ready && (meta_error || data_error) && drained;
  assign err_ue_o   = head_ue || |word_ue;
  assign err_syn_o  = (head_ue || (head_ce && !(|word_ue))) ? head_syn : data_syn;
  assign err_idx_o  = head_index;

  // BANK MAPPING
  generate
    for (g = 0; g < LDSP_DBANKS; g = g + 1) begin : g_bank
      wire [LDSP_DBANK_IDX_W-1:0] slot = g[LDSP_DBANK_IDX_W-1:0] - head_bank;
      wire is_first = slot == 4'd0;
      wire is_last = slot == head_count - 4'd1;
      wire [3:0] bmask = is_first ? head_first : is_last ? head_last : 4'hf;
      reg [CODE_W-1:0] code;
      integer k;

      always @* begin
        code = {CODE_W{1'b0}};
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (slot == k[LDSP_DBANK_IDX_W-1:0]) code = fixed_code[k*CODE_W+:CODE_W];
        end
      end

      assign ls_drn_bank[g] = head_bank_set[g];
      assign ls_drn_row[g*LDSP_DROW_W+:LDSP_DROW_W] = g < head_bank ? head_next_row : head_row;
      assign ls_drn_code[g*CODE_W+:CODE_W] = code;
      assign ls_drn_part[g] = head_part_set[g];
      assign ls_drn_bmask[g*4+:4] = bmask;
    end
  endgenerate

  // DRAIN REQUEST FOR THE NEXT CYCLE
  // Slot 1 stands for the head of the next cycle when the present head leaves.
  wire [INDEX_W-1:0] next_index = drained ? head_index + 1'b1 : head_index;
  wire [HEAD_W-1:0] next_fields = drained ? slot_fields[1] : slot_fields[0];
  wire next_ok = drained ? slot_ok[1] : slot_ok[0];

  assign ls_drn_next_req = valid[next_index] && committed[next_index] && next_ok &&
                           !next_fields[HEAD_UE];
  assign ls_drn_next_bank = ls_drn_next_req ? next_fields[0+:LDSP_DBANKS] : {LDSP_DBANKS{1'b0}};
  assign ls_drn_next_part = next_fields[LDSP_DBANKS+:LDSP_DBANKS];

  // URGENCY
  reg [3:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 4'd0;
    end else if (!head_ready || drained) begin
      wait_q <= 4'd0;
    end else if (wait_q != WAIT_LIMIT) begin
      wait_q <= wait_q + 4'd1;
    end
  end

  assign ls_drn_urgent = full_o || wait_q == WAIT_LIMIT;

  // ENTRIES IN THE NEXT CYCLE
  // A squash empties E1, so these leave it out.
  wire [PTR_W-1:0] tail_step = tail_ptr + {{INDEX_W{1'b0}}, alloc};
  reg [ENTRIES-1:0] live_next;
  integer live_entry;

  always @* begin
    live_next = valid;
    for (live_entry = 0; live_entry < ENTRIES; live_entry = live_entry + 1) begin
      if (alloc && tail_index == live_entry[INDEX_W-1:0]) live_next[live_entry] = 1'b1;
      if (drained && head_index == live_entry[INDEX_W-1:0]) live_next[live_entry] = 1'b0;
    end
  end

  assign live_next_o = live_next;
  assign full_next_o = tail_step[INDEX_W-1:0] == head_next[INDEX_W-1:0] &&
                       tail_step[INDEX_W] != head_next[INDEX_W];
  assign head_next_index = head_next[INDEX_W-1:0];

  // NEXT STATE
  always @* begin
    tail_next = tail_ptr + {{INDEX_W{1'b0}}, alloc};
    commit_next = commit_ptr + {{INDEX_W{1'b0}}, commit_i};
    head_next = head_ptr + {{INDEX_W{1'b0}}, drained};
    valid_next = valid;
    committed_next = committed;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc && tail_index == i[INDEX_W-1:0]) valid_next[i] = 1'b1;
      if (commit_i && commit_index == i[INDEX_W-1:0]) committed_next[i] = 1'b1;
      if (drained && head_index == i[INDEX_W-1:0]) begin
        valid_next[i] = 1'b0;
        committed_next[i] = 1'b0;
      end
    end
    if (squash_i) begin
      valid_next = valid_next & committed_next;
      tail_next  = commit_next;
    end
  end

endmodule
