module ldsp_fetch_tb;

  localparam int Syllables = 8192;
  localparam int Words = 4096;
  localparam int PcMask = 32'h7fff;
  localparam int ScratchWord = 3968;  // words from here up belong to the DMA checks
  localparam int ProgramTop = 32'h6000;  // scenarios are laid out below this byte address
  localparam int OpWord = 32'hb80;  // words from here to ProgramTop hold no program and see no DMA

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  // FETCH PORTS
  logic fe_v_d;
  logic [14:0] fe_pc_d;
  logic [127:0] fe_syl_d;
  logic [2:0] fe_len_d;
  logic fe_nostop_d;
  logic [215:0] fe_cw_d;
  logic [35:0] fe_cw_addr_d;
  logic [1:0] fe_cw_n_d;
  logic [14:0] fe_next_pc_d;
  logic [1:0] fe_lpback_d;
  logic [1:0] fe_lpend_d;
  logic dec_take_d;
  logic dec_full_d;
  logic sc_redirect_r;
  logic [14:0] sc_target_r;
  logic [9:0] sc_target_row_r;
  logic sc_taken_r;
  logic sc_loop_r;
  logic sc_loop_set_r;
  logic sc_loop_lvl_r;
  logic [14:0] sc_loop_ls_r;
  logic [14:0] sc_loop_le_r;
  logic [31:0] sc_loop_cnt_r;
  logic iss_issue_r;
  logic [1:0] dec_lpend_r;
  logic cm_squash = 1'b0;
  logic [14:0] cm_restart_pc = '0;
  logic [14:0] cm_ls0 = '0;
  logic [14:0] cm_le0 = '0;
  logic [31:0] cm_lc0 = '0;
  logic [14:0] cm_ls1 = '0;
  logic [14:0] cm_le1 = '0;
  logic [31:0] cm_lc1 = '0;
  logic cm_fetch_en = 1'b0;
  logic fe_req_f1;
  logic fe_redirect_f1;
  logic [10:0] fe_line_f1;
  logic [9:0] fe_row_f1;
  logic fe_seq_odd_f1;
  logic dec_v_r;
  logic dec_sb_v_r;
  logic [5:0] dec_sb_opcode_r;
  logic pt_gnt_f1;
  logic [143:0] pt_line0_f2;
  logic [143:0] pt_line1_f2;

  // DMA PORTS
  logic axi_pt_req = 1'b0;
  logic axi_pt_we = 1'b0;
  logic [11:0] axi_pt_addr = '0;
  logic [63:0] axi_pt_wdata = '0;
  logic [7:0] axi_pt_wstrb = '0;
  logic pt_dma_gnt;
  logic pt_dma_rsp;
  logic [63:0] pt_dma_rdata;
  logic pt_dma_ce;
  logic pt_dma_ue;
  logic [7:0] pt_dma_syn;
  logic pt_poison_ev;
  logic [14:0] pt_poison_addr;
  logic [7:0] pt_poison_syn;
  logic fe_replay_f1;
  logic cm_replay = 1'b0;
  logic [3:0] cm_rep_array = '0;
  logic [31:0] cm_rep_addr = '0;
  logic ij_fbuf_fire = 1'b0;
  logic [15:0] ij_index = '0;
  logic [71:0] ij_mask = '0;
  logic rp_pt_req = 1'b0;
  logic [11:0] rp_pt_addr = '0;
  logic pt_rp_gnt;
  logic ij_pt_req = 1'b0;
  logic [11:0] ij_pt_addr = '0;
  logic [71:0] ij_pt_mask = '0;
  logic pt_ij_gnt;
  logic scr_pt_req = 1'b0;
  logic [11:0] scr_pt_addr = '0;
  logic pt_scr_gnt;
  logic pt_scr_rsp;
  logic pt_scr_ce;
  logic pt_scr_ue;
  logic [7:0] pt_scr_syn;

  ldsp_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_v_d         (fe_v_d),
      .fe_pc_d        (fe_pc_d),
      .fe_syl_d       (fe_syl_d),
      .fe_len_d       (fe_len_d),
      .fe_nostop_d    (fe_nostop_d),
      .fe_cw_d        (fe_cw_d),
      .fe_cw_addr_d   (fe_cw_addr_d),
      .fe_cw_n_d      (fe_cw_n_d),
      .fe_next_pc_d   (fe_next_pc_d),
      .fe_lpback_d    (fe_lpback_d),
      .fe_lpend_d     (fe_lpend_d),
      .dec_full_d     (dec_full_d),
      .sc_redirect_r  (sc_redirect_r),
      .sc_target_r    (sc_target_r),
      .sc_target_row_r(sc_target_row_r),
      .sc_taken_r     (sc_taken_r),
      .sc_loop_r      (sc_loop_r),
      .sc_loop_set_r  (sc_loop_set_r),
      .sc_loop_lvl_r  (sc_loop_lvl_r),
      .sc_loop_ls_r   (sc_loop_ls_r),
      .sc_loop_le_r   (sc_loop_le_r),
      .sc_loop_cnt_r  (sc_loop_cnt_r),
      .iss_issue_r    (iss_issue_r),
      .dec_lpend_r    (dec_lpend_r),
      .dec_v_r        (dec_v_r),
      .dec_sb_v_r     (dec_sb_v_r),
      .dec_sb_opcode_r(dec_sb_opcode_r),
      .cm_squash      (cm_squash),
      .cm_restart_pc  (cm_restart_pc),
      .cm_ls0         (cm_ls0),
      .cm_le0         (cm_le0),
      .cm_lc0         (cm_lc0),
      .cm_ls1         (cm_ls1),
      .cm_le1         (cm_le1),
      .cm_lc1         (cm_lc1),
      .cm_fetch_en    (cm_fetch_en),
      .cm_replay      (cm_replay),
      .cm_rep_array   (cm_rep_array),
      .cm_rep_addr    (cm_rep_addr),
      .ij_fbuf_fire   (ij_fbuf_fire),
      .ij_index       (ij_index),
      .ij_mask        (ij_mask),
      .fe_req_f1      (fe_req_f1),
      .fe_redirect_f1 (fe_redirect_f1),
      .fe_replay_f1   (fe_replay_f1),
      .fe_line_f1     (fe_line_f1),
      .fe_row_f1      (fe_row_f1),
      .fe_seq_odd_f1  (fe_seq_odd_f1),
      .pt_gnt_f1      (pt_gnt_f1),
      .pt_line0_f2    (pt_line0_f2),
      .pt_line1_f2    (pt_line1_f2)
  );

  ldsp_ptcm u_ptcm (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_req_f1     (fe_req_f1),
      .fe_redirect_f1(fe_redirect_f1),
      .fe_replay_f1  (fe_replay_f1),
      .fe_line_f1    (fe_line_f1),
      .fe_row_f1     (fe_row_f1),
      .fe_seq_odd_f1 (fe_seq_odd_f1),
      .pt_gnt_f1     (pt_gnt_f1),
      .pt_line0_f2   (pt_line0_f2),
      .pt_line1_f2   (pt_line1_f2),
      .cm_replay     (cm_replay),
      .axi_pt_req    (axi_pt_req),
      .axi_pt_we     (axi_pt_we),
      .axi_pt_addr   (axi_pt_addr),
      .axi_pt_wdata  (axi_pt_wdata),
      .axi_pt_wstrb  (axi_pt_wstrb),
      .pt_dma_gnt    (pt_dma_gnt),
      .pt_dma_rsp    (pt_dma_rsp),
      .pt_dma_rdata  (pt_dma_rdata),
      .pt_dma_ce     (pt_dma_ce),
      .pt_dma_ue     (pt_dma_ue),
      .pt_dma_syn    (pt_dma_syn),
      .pt_poison_ev  (pt_poison_ev),
      .pt_poison_addr(pt_poison_addr),
      .pt_poison_syn (pt_poison_syn),
      .rp_pt_req     (rp_pt_req),
      .rp_pt_addr    (rp_pt_addr),
      .pt_rp_gnt     (pt_rp_gnt),
      .ij_pt_req     (ij_pt_req),
      .ij_pt_addr    (ij_pt_addr),
      .ij_pt_mask    (ij_pt_mask),
      .pt_ij_gnt     (pt_ij_gnt),
      .scr_pt_req    (scr_pt_req),
      .scr_pt_addr   (scr_pt_addr),
      .pt_scr_gnt    (pt_scr_gnt),
      .pt_scr_rsp    (pt_scr_rsp),
      .pt_scr_ce     (pt_scr_ce),
      .pt_scr_ue     (pt_scr_ue),
      .pt_scr_syn    (pt_scr_syn)
  );

  // ERRORS
  int errors = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // HSIAO CODE FOR 64-BIT WORDS
  // Data columns are the 8-bit values of weight 3 in increasing order, then
  // those of weight 5. Check bit i has column 1 << i.
  logic [7:0] column[64];

  initial begin
    int found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 1; value < 256; value++) begin
        if ($countones(value) == weight && found < 64) begin
          column[found] = 8'(value);
          found++;
        end
      end
    end
  end

  function automatic logic [7:0] encode(input logic [63:0] data);
    logic [7:0] check = '0;
    for (int index = 0; index < 64; index++) begin
      if (data[index]) check ^= column[index];
    end
    return check;
  endfunction

  // PROGRAM IMAGE AND BACKDOOR
  logic [31:0] image[Syllables];
  logic [63:0] scratch[Words];  // expected data of the DMA words

  task automatic poke(input int word, input logic [63:0] data, input logic [7:0] check);
    int row = word >> 2;
    case ({
      word[1], word[0]
    })
      2'b00: begin
        u_ptcm.g_bank[0].u_word0.g_1024x64.u_macro.mem[row] = data;
        u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row][7:0] = check;
      end
      2'b01: begin
        u_ptcm.g_bank[0].u_word1.g_1024x64.u_macro.mem[row] = data;
        u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row][15:8] = check;
      end
      2'b10: begin
        u_ptcm.g_bank[1].u_word0.g_1024x64.u_macro.mem[row] = data;
        u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row][7:0] = check;
      end
      default: begin
        u_ptcm.g_bank[1].u_word1.g_1024x64.u_macro.mem[row] = data;
        u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row][15:8] = check;
      end
    endcase
  endtask

  function automatic logic [71:0] peek(input int word);
    int row = word >> 2;
    logic [63:0] data;
    logic [15:0] check;
    case ({
      word[1], word[0]
    })
      2'b00: begin
        data  = u_ptcm.g_bank[0].u_word0.g_1024x64.u_macro.mem[row];
        check = u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row];
        return {check[7:0], data};
      end
      2'b01: begin
        data  = u_ptcm.g_bank[0].u_word1.g_1024x64.u_macro.mem[row];
        check = u_ptcm.g_bank[0].u_check.g_1024x16.u_macro.mem[row];
        return {check[15:8], data};
      end
      2'b10: begin
        data  = u_ptcm.g_bank[1].u_word0.g_1024x64.u_macro.mem[row];
        check = u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row];
        return {check[7:0], data};
      end
      default: begin
        data  = u_ptcm.g_bank[1].u_word1.g_1024x64.u_macro.mem[row];
        check = u_ptcm.g_bank[1].u_check.g_1024x16.u_macro.mem[row];
        return {check[15:8], data};
      end
    endcase
  endfunction

  function automatic logic [63:0] word_data(input int word);
    return {image[(2*word+1)%Syllables], image[(2*word)%Syllables]};
  endfunction

  task automatic store_word(input int word);
    logic [63:0] data = word_data(word);
    poke(word, data, encode(data));
  endtask

  // BUNDLE WRITER
  bit dirty[Words];

  task automatic emit(inout int pc, input int length);
    for (int index = 0; index < length; index++) begin
      int at = ((pc >> 2) + index) % Syllables;
      image[at] = {index == length - 1, 31'($urandom)};
      dirty[at>>1] = 1'b1;
    end
    pc = (pc + 4 * length) & PcMask;
  endtask

  task automatic flush_image();
    for (int word = 0; word < Words; word++) begin
      if (dirty[word]) begin
        store_word(word);
        scratch[word] = word_data(word);
      end
      dirty[word] = 1'b0;
    end
  endtask

  function automatic int bundle_length(input int pc);
    for (int index = 0; index < 4; index++) begin
      if (image[((pc>>2)+index)%Syllables][31]) return index + 1;
    end
    return 4;
  endfunction

  // ISA MODEL
  int model_pc;
  int model_ls[2];
  int model_le[2];
  int unsigned model_lc[2];

  task automatic model_sequential(input int pc, input int length, output int next,
                                  output logic [1:0] at_end, output logic [1:0] back);
    int finish = (pc + 4 * length) & PcMask;
    at_end[0] = (finish == model_le[0]) && (model_lc[0] >= 1);
    at_end[1] = (finish == model_le[1]) && (model_lc[1] >= 1);
    back = 2'b00;
    next = finish;
    if (at_end[0] && model_lc[0] > 1) begin
      back[0] = 1'b1;
      next = model_ls[0];
    end else if (at_end[1] && model_lc[1] > 1) begin
      back[1] = 1'b1;
      next = model_ls[1];
    end
  endtask

  // ACTIONS AT R
  // A bundle acts as a taken branch or a loop setup on a chosen visit, or on
  // every visit when the visit number is zero.
  typedef enum logic [1:0] {
    ACT_NONE,
    ACT_BRANCH,
    ACT_LOOP
  } action_kind_e;

  typedef struct packed {
    action_kind_e kind;
    logic [14:0]  target;
    logic         level;
    logic [12:0]  body;    // loop body length in syllables
    logic [31:0]  count;
  } action_t;

  action_t act_every[int];
  action_t act_visit[longint];
  int visits[int];

  function automatic action_t lookup(input int pc);
    int visit = (visits.exists(pc) ? visits[pc] : 0) + 1;
    longint key = longint'(pc) * 4096 + visit;
    action_t none = '{kind: ACT_NONE, default: '0};
    if (act_visit.exists(key)) return act_visit[key];
    if (act_every.exists(pc)) return act_every[pc];
    return none;
  endfunction

  function automatic action_t branch_to(input int target);
    return '{kind: ACT_BRANCH, target: 15'(target), default: '0};
  endfunction

  function automatic action_t loop_of(input int level, input int body, input int count);
    return '{kind: ACT_LOOP, level: level[0], body: 13'(body), count: count, default: '0};
  endfunction

  // R STAGE
  logic r_v = 1'b0;
  logic [14:0] r_pc;
  logic [2:0] r_len;
  logic [14:0] r_next;
  logic [1:0] r_lpend;
  logic [1:0] r_lpback;
  logic [127:0] r_syl;
  logic [215:0] r_cw;
  logic [35:0] r_cw_addr;
  logic [1:0] r_cw_n;
  action_t r_act;
  logic stall_q = 1'b0;
  logic hold = 1'b0;  // keeps R from issuing while the image is rewritten
  int stall_percent = 0;
  bit stall_burst = 1'b0;  // a stall lasts up to 16 cycles
  int stall_left = 0;

  wire [14:0] r_loop_start = r_pc + {10'd0, r_len, 2'b00};
  wire [14:0] r_loop_end = r_loop_start + {r_act.body, 2'b00};

  // An E1 hold stops issue but not the redirect, which leaves once per R
  // bundle as soon as its operands are ready (no stall).
  logic e1_hold = 1'b0;
  int hold_percent = 0;
  int hold_left = 0;
  logic sent_q = 1'b0;
  bit hold_seen[longint];
  longint fire_cycle = 0;  // redirect of the bundle in R
  longint last_fire = 0;  // redirect of the last issued bundle
  longint late_after_hold = 0;
  // The redirect is not held back by a squash, which fetch must give
  // priority.
  wire ready_r = r_v && !stall_q && !hold;
  wire fire_r = ready_r && (r_act.kind != ACT_NONE) && !sent_q;

  assign iss_issue_r = ready_r && !e1_hold && !cm_squash;
  // The scalar unit raises sc_redirect_r with a loop setup. Some runs leave
  // it low, which fetch must treat the same way.
  bit loop_redirects = 1'b1;

  assign sc_redirect_r = fire_r && ((r_act.kind == ACT_BRANCH) ||
      ((r_act.kind == ACT_LOOP) && loop_redirects));
  assign sc_loop_set_r = fire_r && (r_act.kind == ACT_LOOP);
  assign sc_taken_r = r_v && (r_act.kind != ACT_NONE);
  assign sc_loop_r = r_v && (r_act.kind == ACT_LOOP);
  assign sc_target_r = (r_act.kind == ACT_BRANCH) ? r_act.target :
      ((r_act.count == 0) ? r_loop_end : r_loop_start);
  assign sc_target_row_r = 10'((sc_target_r + 15'd16) >> 5);
  assign sc_loop_lvl_r = r_act.level;
  assign sc_loop_ls_r = r_loop_start;
  assign sc_loop_le_r = r_loop_end;
  assign sc_loop_cnt_r = r_act.count;
  assign dec_lpend_r = r_lpend;

  // Decode's registers name a jump or a loop setup for every transfer
  localparam logic [5:0] OpcodeJump = 6'h26;
  localparam logic [5:0] OpcodeLoop = 6'h2a;

  assign dec_v_r = r_v;
  assign dec_sb_v_r = r_v && (r_act.kind != ACT_NONE);
  assign dec_sb_opcode_r = (r_act.kind == ACT_LOOP) ? OpcodeLoop : OpcodeJump;
  // D TO R BUFFER
  // Some runs give R decode's one-bundle buffer, so D can take a bundle while
  // R holds a transfer whose redirect has not left. A directed stall holds
  // the bundle at stall_pc in R once.
  bit buffer_mode = 1'b0;
  logic buffer_v = 1'b0;
  logic [$bits(action_t)+418:0] buffer_bundle;
  int stall_pc = -1;

  wire kill_r = sc_redirect_r || sc_loop_set_r || cm_squash;
  wire release_r = !r_v || iss_issue_r;

  // Without the buffer, D holds while R neither issues nor is empty.
  assign dec_full_d = buffer_mode ? buffer_v : !release_r;
  assign dec_take_d = fe_v_d && !dec_full_d && !kill_r;

  // REPLAY STATE
  localparam logic [3:0] ArrayPtcm = 4'd1;
  localparam logic [3:0] ArrayFbuf = 4'd2;

  bit replay_mode = 1'b0;
  bit fault_pending = 1'b0;
  int fault_pc;
  int fault_word;
  logic [71:0] fault_diff;
  int dr17_bank = -1;  // a partial DMA write on this bank is granted just before the replay
  bit dma_at_replay = 1'b0;
  bit repair_early = 1'b0;
  bit replay_timing = 1'b0;
  int replay_follow = 0;
  longint replay_bubbles = 0;
  longint replay_cost_max = 0;
  longint replays_costed = 0;
  bit replay_open = 1'b0;
  int replay_gap = 4;
  longint replay_cycle = 0;
  longint replay_fetch_cycle = 0;
  longint replays = 0;
  longint replays_timed = 0;
  longint repairs = 0;
  longint dma_gnt_cycle = -1;
  bit repair_granted = 1'b0;

  // ISSUE CHECK
  // Every issued bundle is compared with the model, and in timed runs the
  // distance to the previous issue must be one cycle, or three after a
  // redirect.
  bit timed = 1'b0;
  bit first_after_squash = 1'b1;
  bit last_redirect = 1'b0;
  longint last_issue = 0;
  longint issued = 0;
  longint timed_bundles = 0;
  longint redirects_timed = 0;

  task automatic check_issue();
    int length = bundle_length(model_pc);
    int next;
    int first_word = model_pc >> 3;
    int words = (((model_pc >> 2) & 1) + length + 1) / 2;
    logic [1:0] at_end;
    logic [1:0] back;
    bit redirect = (r_act.kind != ACT_NONE);

    if (r_pc != 15'(model_pc)) begin
      fail($sformatf("issued pc %h, model expects %h", r_pc, model_pc));
      model_pc = r_pc;
      length   = bundle_length(model_pc);
    end
    if (r_len != 3'(length)) fail($sformatf("pc %h length %0d, expected %0d", r_pc, r_len, length));
    for (int index = 0; index < length; index++) begin
      if (r_syl[32*index+:32] != image[((model_pc>>2)+index)%Syllables]) begin
        fail($sformatf("pc %h syllable %0d differs", r_pc, index));
      end
    end
    if (r_cw_n != 2'(words))
      fail($sformatf("pc %h covers %0d words, expected %0d", r_pc, r_cw_n, words));
    for (int index = 0; index < words; index++) begin
      int word = (first_word + index) % Words;
      logic [63:0] data = word_data(word);
      if (r_cw_addr[12*index+:12] != 12'(word))
        fail($sformatf("pc %h word address %0d", r_pc, index));
      if (r_cw[72*index+:72] != {encode(data), data})
        fail($sformatf("pc %h code word %0d", r_pc, index));
    end

    model_sequential(model_pc, length, next, at_end, back);
    if (r_lpend != at_end)
      fail($sformatf("pc %h loop end marks %b, expected %b", r_pc, r_lpend, at_end));
    if (r_lpback != back)
      fail($sformatf("pc %h loop-back marks %b, expected %b", r_pc, r_lpback, back));
    if (r_next != 15'(next)) fail($sformatf("pc %h successor %h, expected %h", r_pc, r_next, next));

    // TIMING
    if (replay_timing) begin
      if (cycle - replay_cycle != replay_gap) begin
        fail($sformatf(
             "replayed bundle %h issued %0d cycles after the replay, expected %0d",
             r_pc,
             cycle - replay_cycle,
             replay_gap
             ));
      end
      replay_timing = 1'b0;
      replays_timed++;
      replay_follow  = 12;
      replay_bubbles = 0;
    end else if (replay_follow > 0) begin
      // Bundles after a replayed one may issue late while the repair and
      // waiting DMA beats use the banks. Those cycles add to the replay cost.
      longint gap = cycle - last_issue;
      longint want = last_redirect ? 3 : 1;
      replay_bubbles += gap - want;
      replay_follow--;
      if (replay_follow == 0) begin
        longint cost = 8 + (replay_gap - 4) + replay_bubbles;
        if (cost > replay_cost_max) replay_cost_max = cost;
        replays_costed++;
        if (cost > 12)
          fail($sformatf("replay of pc %h adds %0d cycles to the run", fault_pc, cost));
      end
    end else if (timed && !first_after_squash) begin
      // The bundle reaches R one cycle after the previous issue, or three
      // after an early redirect, and then issues in the first cycle without
      // an E1 hold.
      // After a hold a sequential bundle may come later, because fetch
      // stops reading ahead into a full buffer.
      longint want = last_redirect ? last_fire + 3 : last_issue + 1;
      bit held = 1'b0;
      if (want <= last_issue) want = last_issue + 1;
      while (want < cycle && hold_seen.exists(want) && hold_seen[want]) want++;
      for (longint at = last_issue - 16; at < cycle; at++) begin
        if (hold_seen.exists(at) && hold_seen[at]) held = 1'b1;
      end
      if (held && !last_redirect && cycle > want) begin
        late_after_hold++;
      end else if (cycle != want) begin
        fail($sformatf(
             "pc %h issued %0d cycles after the previous bundle, expected %0d",
             r_pc,
             cycle - last_issue,
             want - last_issue
             ));
      end
      timed_bundles++;
      if (last_redirect) redirects_timed++;
    end
    first_after_squash = 1'b0;
    last_issue = cycle;
    last_redirect = redirect;
    last_fire = fire_r ? cycle : fire_cycle;
    issued++;
    visits[model_pc] = (visits.exists(model_pc) ? visits[model_pc] : 0) + 1;

    // MODEL STEP
    if (r_act.kind == ACT_BRANCH) begin
      model_pc = r_act.target;
    end else if (r_act.kind == ACT_LOOP) begin
      model_ls[r_act.level] = r_loop_start;
      model_le[r_act.level] = r_loop_end;
      model_lc[r_act.level] = r_act.count;
      model_pc = (r_act.count == 0) ? r_loop_end : r_loop_start;
    end else begin
      if (at_end[0]) model_lc[0]--;
      if (at_end[1] && !back[0]) model_lc[1]--;
      model_pc = next;
    end
  endtask

  logic [$bits(action_t)+418:0] d_bundle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    hold_seen[cycle] = e1_hold;
    if (hold_seen.exists(cycle - 64)) hold_seen.delete(cycle - 64);
    if (rst_n && fire_r) fire_cycle = cycle;
    if (rst_n) begin
      if (cm_squash || iss_issue_r) sent_q <= 1'b0;
      else if (fire_r) sent_q <= 1'b1;
      if (hold_left > 0) begin
        hold_left--;
        e1_hold <= 1'b1;
      end else if ($urandom_range(0, 99) < hold_percent) begin
        hold_left = $urandom_range(0, 5);
        e1_hold <= 1'b1;
      end else begin
        e1_hold <= 1'b0;
      end
      if (iss_issue_r) begin
        if (replay_mode && bundle_fault()) fault_pending = 1'b1;
        else check_issue();
      end
      d_bundle = {
        fe_pc_d,
        fe_len_d,
        fe_next_pc_d,
        fe_lpend_d,
        fe_lpback_d,
        fe_syl_d,
        fe_cw_d,
        fe_cw_addr_d,
        fe_cw_n_d,
        lookup(int'(fe_pc_d))
      };
      if (cm_squash) begin
        r_v <= 1'b0;
        buffer_v <= 1'b0;
      end else if (release_r) begin
        if (buffer_v) begin
          r_v <= !kill_r;
          {r_pc, r_len, r_next, r_lpend, r_lpback, r_syl, r_cw, r_cw_addr, r_cw_n, r_act} <=
              buffer_bundle;
          buffer_v <= 1'b0;
        end else if (dec_take_d) begin
          r_v <= 1'b1;
          {r_pc, r_len, r_next, r_lpend, r_lpback, r_syl, r_cw, r_cw_addr, r_cw_n, r_act} <=
              d_bundle;
        end else begin
          r_v <= 1'b0;
        end
      end else if (kill_r) begin
        buffer_v <= 1'b0;
      end else if (dec_take_d) begin
        buffer_v <= 1'b1;
        buffer_bundle <= d_bundle;
      end
      if (stall_left > 0) begin
        stall_left--;
        stall_q <= 1'b1;
      end else if (dec_take_d && release_r && !buffer_v && (int'(fe_pc_d) == stall_pc)) begin
        stall_pc   = -1;
        stall_left = 2;
        stall_q <= 1'b1;
      end else if ($urandom_range(0, 99) < stall_percent) begin
        stall_left = stall_burst ? $urandom_range(0, 15) : 0;
        stall_q <= 1'b1;
      end else begin
        stall_q <= 1'b0;
      end
    end
  end

  // DMA AGENT
  int dma_percent = 0;
  typedef struct {
    longint due;
    int word;
    bit write;
    bit partial;
    logic [63:0] expect_data;
    int expect_error;  // 0 clean, 1 correctable, 2 and 3 uncorrectable, 4 rewrite pending
  } dma_beat_t;
  dma_beat_t dma_queue[$];
  int flipped[int];  // scratch word -> planted flips
  longint dma_reads = 0;
  longint dma_writes = 0;
  longint dma_poisons = 0;

  // A stream sends partial writes to one bank, or to either bank at random
  // with stream_bank 2, each beat right after the grant of the one before.
  int stream_bank = -1;

  task automatic dma_start();
    int word;
    bit scratch_word = $urandom_range(0, 1) || (stream_bank >= 0);
    if (scratch_word) word = ScratchWord + $urandom_range(0, Words - ScratchWord - 1);
    else word = (ProgramTop >> 3) + $urandom_range(0, ScratchWord - (ProgramTop >> 3) - 1);
    if (stream_bank >= 0 && stream_bank < 2) word = (word & ~2) | (2 * stream_bank);
    axi_pt_addr <= 12'(word);
    axi_pt_we <= scratch_word && ($urandom_range(0, 1) || (stream_bank >= 0));
    axi_pt_wdata <= {$urandom, $urandom};
    axi_pt_wstrb <= ($urandom_range(0, 1) && stream_bank < 0) ? 8'hff : 8'($urandom_range(1, 254));
    axi_pt_req <= 1'b1;
  endtask

  // A directed beat, set up between clock edges.
  task automatic dma_beat(input int word, input bit write, input logic [7:0] strobes,
                          input logic [63:0] data);
    while (axi_pt_req) @(negedge clk);
    axi_pt_addr = 12'(word);
    axi_pt_we = write;
    axi_pt_wdata = data;
    axi_pt_wstrb = strobes;
    axi_pt_req = 1'b1;
  endtask

  int poison_word = -1;  // checked in the cycle after its write

  always @(posedge clk) begin
    if (rst_n) begin
      if (poison_word >= 0) begin
        logic [71:0] code;
        code = peek(poison_word);
        if (code[71:64] != (encode(code[63:0]) ^ 8'h5b)) begin
          fail($sformatf("word %0d holds check %h, not the poison code", poison_word, code[71:64]));
        end
        poison_word = -1;
      end

      // The expected contents change at the grant, because later beats to
      // the same bank wait behind a read-modify-write.
      if (axi_pt_req && pt_dma_gnt) begin
        dma_beat_t beat;
        int planted;
        planted = flipped.exists(int'(axi_pt_addr)) ? flipped[int'(axi_pt_addr)] : 0;
        beat.due = cycle + 2;
        beat.word = axi_pt_addr;
        beat.write = axi_pt_we;
        beat.partial = axi_pt_we && (axi_pt_wstrb != 8'hff);
        beat.expect_error = (!axi_pt_we || beat.partial) ? planted : 0;
        beat.expect_data = scratch[axi_pt_addr];
        if (axi_pt_we) begin
          for (int index = 0; index < 8; index++) begin
            if (axi_pt_wstrb[index]) scratch[axi_pt_addr][8*index+:8] = axi_pt_wdata[8*index+:8];
          end
          if (!beat.partial || planted == 1 || planted == 4) flipped.delete(int'(axi_pt_addr));
          if (beat.partial && planted == 2) flipped[int'(axi_pt_addr)] = 3;
        end
        dma_queue.push_back(beat);
        axi_pt_req <= 1'b0;
        if (stream_bank >= 0) dma_start();
      end else if (!axi_pt_req && ($urandom_range(0, 99) < dma_percent)) begin
        dma_start();
      end

      if (pt_dma_rsp) begin
        if (dma_queue.size() == 0) begin
          fail("DMA response without a beat");
        end else begin
          dma_beat_t beat;
          beat = dma_queue.pop_front();
          if (beat.due != cycle) fail($sformatf("DMA response %0d cycles late", cycle - beat.due));
          if (!beat.write) begin
            dma_reads++;
            if (beat.expect_error < 2 && pt_dma_rdata != beat.expect_data) begin
              fail($sformatf(
                   "DMA read of word %0d returned %h, expected %h",
                   beat.word,
                   pt_dma_rdata,
                   beat.expect_data
                   ));
            end
          end else begin
            dma_writes++;
          end
          // A correctable read queues a rewrite of the word, so until a later
          // read finds it clean either answer is right.
          if (beat.expect_error == 4) begin
            if (pt_dma_ue) fail($sformatf("DMA word %0d ue after a correctable read", beat.word));
            if (!beat.write && !pt_dma_ce && flipped.exists(
                    beat.word
                ) && flipped[beat.word] == 4) begin
              flipped.delete(beat.word);
            end
          end else begin
            if (pt_dma_ce != (beat.expect_error == 1))
              fail($sformatf("DMA word %0d ce %b", beat.word, pt_dma_ce));
            if (pt_dma_ue != (beat.expect_error >= 2 && beat.expect_error != 4))
              fail($sformatf("DMA word %0d ue %b", beat.word, pt_dma_ue));
            if (!beat.write && beat.expect_error == 1 && flipped.exists(
                    beat.word
                ) && flipped[beat.word] == 1) begin
              flipped[beat.word] = 4;
            end
          end
          if (pt_poison_ev != (beat.partial && beat.expect_error >= 2 && beat.expect_error != 4))
            fail($sformatf("DMA word %0d poison event %b", beat.word, pt_poison_ev));
          if (pt_poison_ev) begin
            dma_poisons++;
            if (pt_poison_addr != 15'(beat.word * 8)) fail("poison address");
            poison_word = beat.word;
          end
        end
      end else if (pt_poison_ev) begin
        fail("poison event without a response");
      end
    end
  end

  // Flips are planted only while no beat is queued for that word.
  task automatic plant_flip(input int word, input int flips);
    logic [71:0] code = peek(word);
    for (int index = 0; index < flips; index++) code[index*7+3] ^= 1'b1;
    poke(word, code[63:0], code[71:64]);
    flipped[word] = flips;
  endtask

  // SCENARIO CONTROL
  int squash_percent = 0;
  int squashes = 0;

  // Without a PC the squash restarts at the model PC of the squash cycle. A
  // new level 0 count, when given, replaces the model count there. A replay
  // names the logged word and its array.
  task automatic squash_now(input int restart = -1, input int new_count0 = -1,
                            input int rep_word = -1, input logic [3:0] rep_array = 4'd0);
    int pc;
    pc = (restart < 0) ? model_pc : restart;
    squashes++;
    if (new_count0 >= 0 && model_lc[0] != 0) model_lc[0] = new_count0;
    cm_restart_pc = 15'(pc);
    cm_ls0 = 15'(model_ls[0]);
    cm_le0 = 15'(model_le[0]);
    cm_lc0 = model_lc[0];
    cm_ls1 = 15'(model_ls[1]);
    cm_le1 = 15'(model_le[1]);
    cm_lc1 = model_lc[1];
    model_pc = pc;
    first_after_squash = 1'b1;
    if (rep_word < 0) replay_follow = 0;
    cm_squash = 1'b1;
    cm_replay = (rep_word >= 0);
    cm_rep_array = rep_array;
    cm_rep_addr = (rep_word >= 0) ? 32'(rep_word * 8) : 32'd0;
    @(negedge clk);
    cm_squash = 1'b0;
    cm_replay = 1'b0;
  endtask

  task automatic squash_to(input int restart = -1, input int new_count0 = -1);
    @(negedge clk);
    squash_now(restart, new_count0);
  endtask

  // Issue stops when a run ends and stays stopped while the next image is
  // written, so no bundle fetched from old contents reaches the checks.
  task automatic start_at(input int pc);
    hold = 1'b1;
    @(negedge clk);
    model_ls = '{0, 0};
    model_le = '{0, 0};
    model_lc = '{0, 0};
    visits.delete();
    flush_image();
    squash_to(pc);
    hold = 1'b0;
  endtask

  // A run that goes quiet for 200 cycles is a hang.
  task automatic run_bundles(input int count);
    longint goal = issued + count;
    longint quiet = 0;
    longint seen = issued;
    while (issued < goal) begin
      @(negedge clk);
      if (issued != seen) begin
        seen  = issued;
        quiet = 0;
      end else if (++quiet > 200) begin
        fail($sformatf("no bundle for 200 cycles, model pc %h", model_pc));
        break;
      end
      if (squash_percent != 0 && $urandom_range(0, 999) < squash_percent) begin
        squash_to();
      end
    end
    hold = 1'b1;
  endtask

  // PROGRAM SHAPES
  int region = 0;

  function automatic int next_region();
    region = (region + 1) % 36;
    return 32'h0200 + region * 32'h0240;
  endfunction

  task automatic emit_random(inout int pc, input int count);
    for (int index = 0; index < count; index++) emit(pc, $urandom_range(1, 4));
  endtask

  // A zero total means no draw covered the wanted number of lines.
  task automatic draw_body(input int bundles, input int offset, input int lines,
                           output int lengths[4], output int total);
    for (int attempt = 0; attempt < 400; attempt++) begin
      total = 0;
      for (int index = 0; index < bundles; index++) begin
        lengths[index] = $urandom_range(1, 4);
        total += lengths[index];
      end
      if ((offset + total - 1) / 4 + 1 == lines) return;
    end
    total = 0;
  endtask

  // RESET STATE
  // This run comes straight out of reset with no squash, so a branch copies
  // the reset loop counts into fetch. Single-syllable bundles up to the top
  // make one of them end exactly at address 0, the reset loop end.
  task automatic test_reset_state();
    int pc = 32'h7fc0;
    for (int index = 0; index < 16; index++) emit(pc, 1);
    flush_image();
    act_every[0] = branch_to(32'h7fc0);
    run_bundles(40);
    act_every.delete();
  endtask

  // SEQUENTIAL STREAMS
  task automatic test_sequential();
    for (int shape = 0; shape < 3; shape++) begin
      for (int offset = 0; offset < 4; offset++) begin
        int base = next_region() + 4 * offset;
        int pc = base;
        for (int index = 0; index < 90; index++) begin
          emit(pc, shape == 0 ? $urandom_range(1, 4) : (shape == 1 ? 4 : 1 + (index % 4)));
        end
        start_at(base);
        run_bundles(80);
      end
    end
  endtask

  // BRANCH PENALTY
  // A branch in the middle of a stream to every target offset with every
  // target length, so that the target bundle may spill into the next line.
  task automatic test_branches();
    for (int offset = 0; offset < 4; offset++) begin
      for (int length = 1; length <= 4; length++) begin
        for (int source = 0; source < 4; source++) begin
          int base = next_region() + 4 * source;
          int pc = base;
          int branch_pc;
          int target;
          emit_random(pc, 4);
          branch_pc = pc;
          emit_random(pc, 4);
          target = ((pc + 64) & ~15) + 4 * offset;
          pc = target;
          emit(pc, length);
          emit_random(pc, 8);
          act_every.delete();
          act_visit.delete();
          act_every[branch_pc] = branch_to(target);
          start_at(base);
          run_bundles(14);
        end
      end
    end
  endtask

  // LOOPS
  // Loop body of k bundles covering n lines from every start offset, with
  // the loop setup redirecting to the start.
  task automatic build_loop(input int level, input int bundles, input int offset, input int lines,
                            input int count, output int base, output int setup_pc,
                            output int loop_start, output int loop_end, output bit ok);
    int lengths[4];
    int total;
    int pc;
    int setup_length = $urandom_range(1, 4);
    draw_body(bundles, offset, lines, lengths, total);
    ok = (total != 0);
    if (!ok) return;
    base = next_region();
    pc   = base;
    emit_random(pc, 3);
    // pad to the body offset
    while ((((pc >> 2) + setup_length) & 3) != offset) emit(pc, 1);
    setup_pc = pc;
    emit(pc, setup_length);
    loop_start = pc;
    for (int index = 0; index < bundles; index++) emit(pc, lengths[index]);
    loop_end = pc;
    emit_random(pc, 10);
    act_every[setup_pc] = loop_of(level, (loop_end - loop_start) >> 2, count);
  endtask

  int shape_seen[4][3];

  task automatic test_loops();
    int shapes = 0;
    for (int bundles = 1; bundles <= 4; bundles++) begin
      for (int lines = 1; lines <= 3; lines++) begin
        for (int offset = 0; offset < 4; offset++) begin
          for (int count = 1; count <= 3; count++) begin
            int base, setup_pc, loop_start, loop_end;
            bit ok;
            act_every.delete();
            act_visit.delete();
            build_loop((bundles + offset + count) % 2, bundles, offset, lines, count, base,
                       setup_pc, loop_start, loop_end, ok);
            if (!ok) continue;
            shapes++;
            loop_redirects = (shapes % 3 != 0);
            shape_seen[bundles-1][lines-1]++;
            start_at(base);
            run_bundles(4 + bundles * count + 8);
          end
        end
      end
    end
    loop_redirects = 1'b1;
    $display("loop shapes run: %0d", shapes);
    for (int bundles = 1; bundles <= 4; bundles++) begin
      $display("  %0d bundles over 1, 2, 3 lines: %0d %0d %0d", bundles, shape_seen[bundles-1][0],
               shape_seen[bundles-1][1], shape_seen[bundles-1][2]);
    end
  endtask

  // NESTED LOOPS
  // Level 1 holds a level 0 loop that is set up on every outer iteration.
  // The inner end either meets the outer end or lies before it.
  task automatic test_nested();
    for (int trial = 0; trial < 48; trial++) begin
      int base = next_region();
      int pc = base;
      int outer_setup, outer_start, inner_setup, inner_start, inner_end, outer_end;
      int leading = $urandom_range(0, 2);
      int inner_bundles = $urandom_range(1, 3);
      int trailing = trial % 2 ? 0 : $urandom_range(1, 2);
      int outer_count = $urandom_range(1, 3);
      int inner_count = $urandom_range(1, 3);
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 2);
      outer_setup = pc;
      emit(pc, $urandom_range(1, 4));
      outer_start = pc;
      emit_random(pc, leading);
      inner_setup = pc;
      emit(pc, $urandom_range(1, 4));
      inner_start = pc;
      emit_random(pc, inner_bundles);
      inner_end = pc;
      emit_random(pc, trailing);
      outer_end = pc;
      emit_random(pc, 8);
      act_every[outer_setup] = loop_of(1, (outer_end - outer_start) >> 2, outer_count);
      act_every[inner_setup] = loop_of(0, (inner_end - inner_start) >> 2, inner_count);
      start_at(base);
      run_bundles(2 + 1 + outer_count * (leading + 1 + inner_bundles * inner_count + trailing) + 6);
    end
  endtask

  // TRANSFERS INSIDE A LOOP BODY
  // At every body position and on every iteration: a branch out, a branch
  // back to the loop start, a loop setup of the other level ending at the
  // same address, and a branch to the bundle right after the loop end.
  task automatic test_body_transfers();
    for (int bundles = 1; bundles <= 4; bundles++) begin
      for (int position = 0; position < bundles; position++) begin
        for (int iteration = 1; iteration <= 3; iteration++) begin
          for (int kind = 0; kind < 4; kind++) begin
            int base, setup_pc, loop_start, loop_end, at;
            int lines = $urandom_range(1, 3);
            bit ok;
            act_every.delete();
            act_visit.delete();
            build_loop(0, bundles, $urandom_range(0, 3), lines, 3, base, setup_pc, loop_start,
                       loop_end, ok);
            if (!ok)
              build_loop(0, bundles, 0, (bundles + 3) / 4 + 1, 3, base, setup_pc, loop_start,
                         loop_end, ok);
            if (!ok) continue;
            at = loop_start;
            for (int index = 0; index < position; index++) at += 4 * bundle_length(at);
            case (kind)
              0: act_visit[longint'(at)*4096+iteration] = branch_to(loop_end + 16);
              1: act_visit[longint'(at)*4096+iteration] = branch_to(loop_start);
              2: begin
                int finish = at + 4 * bundle_length(at);
                // A setup in the last bundle has an empty body, so it skips instead.
                act_visit[longint'(at)*4096+iteration] =
                    loop_of(1, (loop_end - finish) >> 2, finish == loop_end ? 0 : 2);
              end
              default: act_visit[longint'(at)*4096+iteration] = branch_to(loop_end);
            endcase
            start_at(base);
            run_bundles(3 + 1 + 3 * bundles + 12);
          end
        end
      end
    end
  endtask

  // WRAP AT THE TOP OF THE PROGRAM TCM
  // Streams and loops whose bundles and bodies run from 0x7ffc on to 0x0000,
  // with one long count.
  task automatic test_wrap();
    for (int trial = 0; trial < 32; trial++) begin
      int base = 32'h7fc0 + 4 * (trial % 16);
      int pc = base;
      int setup_pc, loop_start, loop_end;
      int bundles = 1 + trial % 4;
      int count = (trial == 31) ? 37 : 1 + trial % 3;
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 2);
      setup_pc = pc;
      emit(pc, $urandom_range(1, 4));
      loop_start = pc;
      for (int index = 0; index < bundles; index++) emit(pc, trial < 16 ? 4 : $urandom_range(1, 4));
      loop_end = pc;
      emit_random(pc, 10);
      act_every[setup_pc] = loop_of(trial % 2, ((loop_end - loop_start) & PcMask) >> 2, count);
      start_at(base);
      run_bundles(3 + bundles * count + 8);
    end
  endtask

  // SQUASH SWEEP
  // A squash with reload at every cycle of a nested loop run, half of them
  // with a new inner count, and zero overhead again right after each one.
  task automatic test_squash_sweep();
    for (int delay = 1; delay <= 48; delay++) begin
      int base = next_region();
      int pc = base;
      int outer_setup, outer_start, inner_setup, inner_start, inner_end, outer_end;
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 2);
      outer_setup = pc;
      emit(pc, 2);
      outer_start = pc;
      emit(pc, 3);
      inner_setup = pc;
      emit(pc, 1);
      inner_start = pc;
      emit(pc, 4);
      emit(pc, 3);
      inner_end = pc;
      emit(pc, 2);
      outer_end = pc;
      emit_random(pc, 8);
      act_every[outer_setup] = loop_of(1, (outer_end - outer_start) >> 2, 2);
      act_every[inner_setup] = loop_of(0, (inner_end - inner_start) >> 2, 3);
      start_at(base);
      repeat (delay) @(negedge clk);
      squash_to(-1, (delay % 2 == 0) ? $urandom_range(1, 3) : -1);
      run_bundles(12);
    end
  endtask

  // STRADDLED LOOP END
  // The loop end falls inside the last body bundle, so the loop never closes
  // while fetch, which sees only lines, still predicts the loop-back.
  task automatic test_straddle();
    timed = 1'b0;
    for (int trial = 0; trial < 24; trial++) begin
      int base, setup_pc, loop_start, loop_end, last;
      bit ok;
      act_every.delete();
      act_visit.delete();
      build_loop(trial % 2, $urandom_range(1, 3), $urandom_range(0, 3), $urandom_range(1, 3), 3,
                 base, setup_pc, loop_start, loop_end, ok);
      if (!ok) continue;
      last = loop_start;
      while (last + 4 * bundle_length(last) != loop_end) last += 4 * bundle_length(last);
      if (last + 4 == loop_end) begin
        int pc = last;
        emit(pc, 2);
        loop_end = pc;
        emit_random(pc, 8);
      end
      act_every[setup_pc] = loop_of(trial % 2, (loop_end - loop_start - 4) >> 2, 3);
      start_at(base);
      run_bundles(20);
    end
    timed = 1'b1;
  endtask

  // BUNDLES WITHOUT A STOP BIT
  // A four-syllable bundle without a stop bit ends the loop body from every
  // line offset, alone or behind a one-syllable bundle, at both levels.
  task automatic emit_nostop(inout int pc);
    for (int index = 0; index < 4; index++) begin
      int at = ((pc >> 2) + index) % Syllables;
      image[at] = {1'b0, 31'($urandom)};
      dirty[at>>1] = 1'b1;
    end
    pc = (pc + 16) & PcMask;
  endtask

  task automatic test_nostop();
    int counts[3] = '{1, 2, 5};
    for (int offset = 0; offset < 4; offset++) begin
      for (int lead = 0; lead < 2; lead++) begin
        for (int level = 0; level < 2; level++) begin
          foreach (counts[index]) begin
            int base = next_region();
            int pc = base;
            int setup_pc, loop_start, loop_end;
            act_every.delete();
            act_visit.delete();
            emit_random(pc, 3);
            while ((((pc >> 2) + 1 + lead) & 3) != offset) emit(pc, 1);
            setup_pc = pc;
            emit(pc, 1);
            loop_start = pc;
            if (lead != 0) emit(pc, 1);
            emit_nostop(pc);
            loop_end = pc;
            emit_random(pc, 10);
            act_every[setup_pc] = loop_of(level, (loop_end - loop_start) >> 2, counts[index]);
            start_at(base);
            run_bundles(4 + (1 + lead) * counts[index] + 8);
          end
        end
      end
    end
  endtask

  // BACKGROUND SCRUB AND REPAIR
  // Scrub reads and repairs of clean words that no program or DMA beat uses,
  // so that they only compete for the banks.
  bit background = 1'b0;
  longint background_scrubs = 0;
  longint background_repairs = 0;

  // WAIT COUNTS
  longint redirect_refused = 0;
  longint redirect_refused_max = 0;
  longint dma_waiting = 0;
  longint dma_waiting_max = 0;

  // RANDOM MIX
  // Loops and branches with random stalls, DMA traffic, squashes with reload
  // at random points and short fetch disables.
  task automatic test_random();
    timed = 1'b0;
    stall_percent = 30;
    hold_percent = 20;
    dma_percent = 40;
    squash_percent = 20;
    background = 1'b1;
    dma_waiting_max = 0;
    for (int trial = 0; trial < 120; trial++) begin
      int base, setup_pc, loop_start, loop_end;
      bit ok;
      act_every.delete();
      act_visit.delete();
      build_loop(trial % 2, $urandom_range(1, 4), $urandom_range(0, 3), $urandom_range(1, 3),
                 $urandom_range(0, 3), base, setup_pc, loop_start, loop_end, ok);
      if (!ok) continue;
      if ($urandom_range(0, 1)) begin
        act_visit[longint'(loop_start)*4096+2] = branch_to(loop_end + 4 * $urandom_range(0, 6));
      end
      if (trial % 10 == 0) begin
        for (int index = 0; index < 4; index++) begin
          int word = ScratchWord + $urandom_range(0, Words - ScratchWord - 1);
          if (!flipped.exists(word) && !axi_pt_req && dma_queue.size() == 0)
            plant_flip(word, 1 + index % 2);
        end
      end
      stall_burst = trial % 2;
      start_at(base);
      fork
        run_bundles(30);
        begin
          repeat ($urandom_range(5, 25)) @(negedge clk);
          cm_fetch_en = 1'b0;
          repeat ($urandom_range(1, 6)) @(negedge clk);
          cm_fetch_en = 1'b1;
        end
      join
    end
    stall_percent = 0;
    hold_percent = 0;
    stall_burst = 1'b0;
    dma_percent = 0;
    squash_percent = 0;
    background = 1'b0;
    scr_pt_req = 1'b0;
    repeat (10) @(negedge clk);
    $display("background traffic: %0d scrub reads, %0d repairs, DMA beat waited at most %0d cycles",
             background_scrubs, background_repairs, dma_waiting_max);
    if (dma_waiting_max >= 16) fail($sformatf("DMA beat waited %0d cycles", dma_waiting_max));
  endtask

  // COMMIT MODEL FOR REPLAYS
  // In replay runs a bundle that reaches R with a code word other than the
  // one written is not checked. It stops issue and replays from its own PC
  // with the first differing word logged, as C does. The repair request
  // follows from the next cycle, or in some runs from the replay cycle itself.
  function automatic logic [71:0] clean_code(input int word);
    logic [63:0] data = word_data(word);
    return {encode(data), data};
  endfunction

  function automatic bit bundle_fault();
    for (int index = 0; index < int'(r_cw_n); index++) begin
      int word = int'(r_cw_addr[12*index+:12]);
      logic [71:0] diff = r_cw[72*index+:72] ^ clean_code(word);
      if (diff != 0) begin
        fault_pc   = r_pc;
        fault_word = word;
        fault_diff = diff;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (fault_pending) begin
        bit held = hold;
        logic [3:0] array;
        fault_pending = 1'b0;
        hold = 1'b1;
        replays++;
        if ($countones(fault_diff) != 1)
          fail($sformatf(
               "pc %h word %0d differs in %0d bits", fault_pc, fault_word, $countones(fault_diff)));
        // The stored word tells which array the error sat in.
        array = (peek(fault_word) == clean_code(fault_word)) ? ArrayFbuf : ArrayPtcm;
        replay_gap = 4;
        if (dr17_bank >= 0) begin
          dma_beat(ScratchWord + 8 + 2 * dr17_bank, 1'b1, 8'h0f, {$urandom, $urandom});
          dma_gnt_cycle = -1;
          while (dma_gnt_cycle < 0) @(negedge clk);
          replay_gap = 5;
        end
        if (dma_at_replay)
          dma_beat(ScratchWord + 4 * $urandom_range(0, 20) + $urandom_range(0, 3), 1'b1, 8'h3c, {
                   $urandom, $urandom});
        if (repair_early && array == ArrayPtcm) begin
          rp_pt_req  = 1'b1;
          rp_pt_addr = 12'(fault_word);
        end
        squash_now(fault_pc, -1, fault_word, array);
        if (array == ArrayPtcm) begin
          rp_pt_req  = 1'b1;
          rp_pt_addr = 12'(fault_word);
        end
        replay_timing = 1'b1;
        hold = held;
      end
    end
  end

  // The repair request is held until granted.
  always @(negedge clk) begin
    if (repair_granted) begin
      rp_pt_req = 1'b0;
      repair_granted = 1'b0;
    end
  end

  // REPLAY WINDOW CHECKS
  // From cm_replay until the replay's two-line read is granted, no DMA beat,
  // scrub read, injection or repair is granted, and that read comes at
  // t + 1, or t + 2 behind a read-modify-write granted at t - 1.
  int repair_check_word = -1;
  longint repair_check_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pt_dma_gnt) dma_gnt_cycle = cycle;
      if ((cm_replay || replay_open) && (pt_dma_gnt || pt_scr_gnt || pt_ij_gnt || pt_rp_gnt)) begin
        fail($sformatf(
             "grant to DMA %b, scrub %b, injection %b or repair %b inside the replay window",
             pt_dma_gnt,
             pt_scr_gnt,
             pt_ij_gnt,
             pt_rp_gnt
             ));
      end
      if (cm_replay) begin
        replay_cycle = cycle;
        replay_open  = 1'b1;
      end else if (replay_open && fe_req_f1 && fe_redirect_f1 && pt_gnt_f1) begin
        replay_open = 1'b0;
        replay_fetch_cycle = cycle;
        if (cycle - replay_cycle != longint'(replay_gap - 3)) begin
          fail($sformatf(
               "replay fetch granted %0d cycles after the replay, expected %0d",
               cycle - replay_cycle,
               replay_gap - 3
               ));
        end
        if (fe_line_f1 != 11'(cm_restart_pc >> 4)) fail("replay fetch of another line");
      end
      if (pt_rp_gnt && rp_pt_req) begin
        repair_granted = 1'b1;
        repairs++;
        repair_check_word  = int'(rp_pt_addr);
        repair_check_cycle = cycle + 3;
      end
      if (repair_check_word >= 0 && cycle == repair_check_cycle) begin
        if (replay_mode && peek(repair_check_word) != clean_code(repair_check_word)) begin
          fail($sformatf("word %0d not repaired", repair_check_word));
        end
        repair_check_word = -1;
      end
    end
  end

  task automatic flip_code(input int word, input logic [71:0] mask);
    logic [71:0] code = peek(word) ^ mask;
    poke(word, code[63:0], code[71:64]);
  endtask

  function automatic logic [71:0] one_bit(input int index);
    return 72'(1) << index;
  endfunction

  task automatic check_replayed(input string run, input longint count, input longint expected,
                                input int words[$]);
    if (count != expected) begin
      fail($sformatf("%s replayed %0d times, expected %0d", run, count, expected));
    end
    foreach (words[index]) begin
      if (peek(words[index]) != clean_code(words[index])) begin
        fail($sformatf("word %0d still differs after the run", words[index]));
      end
    end
  endtask

  // REPLAY OF A FETCHED WORD
  // A one-bit error in either word of a bundle that crosses a line, so the
  // replay's two-line read brings both lines. The replayed bundle issues four
  // cycles after the replay, or five when a partial DMA write holds a bank in
  // the replay cycle, because the corrected word kept from D replaces the
  // stored one. Some runs put a DMA beat or the repair request in the replay
  // cycle, which must both wait for the replay's read.
  task automatic test_replay(input bit dr17);
    replay_mode = 1'b1;
    for (int trial = 0; trial < 32; trial++) begin
      int base = next_region();
      int pc = base;
      int cross_pc;
      int cross_words;
      int word;
      longint replays_before = replays;
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 5);
      while (((pc >> 2) & 3) == 0) emit(pc, 1);
      cross_pc = pc;
      emit(pc, 4);
      cross_words = (((cross_pc >> 2) & 1) + 5) / 2;
      emit_random(pc, 12);
      flush_image();
      word = (cross_pc >> 3) + ((trial % 2) ? cross_words - 1 : 0);
      flip_code(word, one_bit($urandom_range(0, 71)));
      dma_at_replay = (trial % 3 == 1);
      repair_early = (trial % 4 >= 2);
      dr17_bank = dr17 ? (cross_pc >> 4) & 1 : -1;
      start_at(base);
      run_bundles(18);
      check_replayed($sformatf("trial %0d", trial), replays - replays_before, 1, '{word});
    end
    dr17_bank = -1;
    dma_at_replay = 1'b0;
    repair_early = 1'b0;
    replay_mode = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // CORRECTABLE WORDS CLOSE TOGETHER
  // One flipped bit in each of two or three neighbouring words, which the
  // next bundles read in turn, so D sees a younger word before the older
  // bundle replays. Each word costs one replay. The shapes are two
  // two-syllable bundles in two words, a one-syllable bundle with a
  // four-syllable one behind it that ends in a third word, and three
  // two-syllable bundles in three words.
  task automatic test_replay_pairs();
    replay_mode = 1'b1;
    for (int trial = 0; trial < 36; trial++) begin
      int shape = trial % 3;
      int base = next_region();
      int pc = base;
      int first;
      int words[$];
      longint replays_before = replays;
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 3);
      while (((pc >> 2) & (trial % 2 ? 3 : 1)) != 0) emit(pc, 1);
      first = pc >> 3;
      case (shape)
        0: begin
          emit(pc, 2);
          emit(pc, 2);
          words = '{first, first + 1};
        end
        1: begin
          emit(pc, 1);
          emit(pc, 4);
          emit(pc, 1);
          words = '{first, first + 2};
        end
        default: begin
          emit(pc, 2);
          emit(pc, 2);
          emit(pc, 2);
          words = '{first, first + 1, first + 2};
        end
      endcase
      emit_random(pc, 12);
      flush_image();
      foreach (words[index]) flip_code(words[index], one_bit($urandom_range(0, 71)));
      start_at(base);
      run_bundles(20);
      check_replayed($sformatf("pair trial %0d", trial), replays - replays_before, words.size(),
                     words);
    end
    replay_mode = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // CORRECTABLE WORD ON A WRONG PATH
  // The fall-through bundle after a branch holds a correctable word. Either
  // the branch itself holds another one, or the branch target does. The
  // wrong-path word must neither displace the older word nor keep the
  // target's word out, so each run replays once. With in_buffer the branch
  // waits in R while D takes the fall-through bundle into the D to R buffer.
  // Without it the branch redirects in its first R cycle, when D holds the
  // fall-through bundle with the buffer empty, so the aligner's take is set
  // and only the redirect keeps fetch from keeping that word.
  longint wrong_path_drops = 0;

  always @(posedge clk) begin
    if (u_fetch.align_take && u_fetch.redirect_r && !cm_squash && u_fetch.found_ce &&
        !u_fetch.keep_owned_q)
      wrong_path_drops++;
  end

  task automatic test_replay_wrong_path(input bit in_buffer);
    longint drops_before = wrong_path_drops;
    replay_mode = 1'b1;
    buffer_mode = 1'b1;
    timed = 1'b0;
    for (int trial = 0; trial < 24; trial++) begin
      int base = next_region();
      int pc = base;
      int branch_pc, branch_word, target, target_word, fault;
      longint replays_before = replays;
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 3);
      while (((pc >> 2) & 1) != 0) emit(pc, 1);
      branch_pc   = pc;
      branch_word = pc >> 3;
      emit(pc, 2);
      emit(pc, 2);
      emit_random(pc, 6);
      target = ((pc + 64) & ~15) + 8 * (trial % 2);
      target_word = target >> 3;
      pc = target;
      emit(pc, 2);
      emit_random(pc, 8);
      act_every[branch_pc] = branch_to(target);
      flush_image();
      fault = (trial % 4 < 2) ? branch_word : target_word;
      flip_code(branch_word + 1, one_bit($urandom_range(0, 71)));
      flip_code(fault, one_bit($urandom_range(0, 71)));
      stall_pc = in_buffer ? branch_pc : -1;
      start_at(base);
      run_bundles(12);
      check_replayed($sformatf("wrong-path trial %0d, buffer %0d", trial, in_buffer),
                     replays - replays_before, 1, '{fault});
      store_word(branch_word + 1);
    end
    if (!in_buffer && wrong_path_drops == drops_before) begin
      fail("no redirect met a taken bundle with a correctable word");
    end
    stall_pc = -1;
    timed = 1'b1;
    buffer_mode = 1'b0;
    replay_mode = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // REPLAY IN A LOOP BODY
  // The error sits in the last body bundle. With a count of 1 it is found on
  // the final iteration, and with larger counts the body is fetched again
  // after the replay and must come in corrected.
  task automatic test_replay_loop();
    replay_mode = 1'b1;
    for (int trial = 0; trial < 36; trial++) begin
      int base, setup_pc, loop_start, loop_end, last, word;
      int count = 1 + trial % 3;
      longint replays_before = replays;
      bit ok;
      act_every.delete();
      act_visit.delete();
      build_loop(trial % 2, 1 + (trial / 3) % 3, $urandom_range(0, 3), 1 + (trial / 9) % 3, count,
                 base, setup_pc, loop_start, loop_end, ok);
      if (!ok) continue;
      flush_image();
      last = loop_start;
      while (last + 4 * bundle_length(last) != loop_end) last += 4 * bundle_length(last);
      word = (loop_end - 4) >> 3;
      flip_code(word, one_bit($urandom_range(0, 71)));
      start_at(base);
      run_bundles(4 + 4 * count + 8);
      if (replays - replays_before != 1)
        fail($sformatf("loop trial %0d replayed %0d times", trial, replays - replays_before));
    end
    replay_mode = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // FETCH BUFFER INJECTION
  // With issue held and the buffer full, one bit of one buffered word is
  // flipped. The bundle that reads it replays from the clean program TCM.
  task automatic test_fbuf_inject();
    int seen = 0;
    replay_mode = 1'b1;
    for (int index = 0; index < 8; index++) begin
      int base = next_region() & ~15;
      int pc = base;
      longint replays_before = replays;
      logic [71:0] mask = one_bit($urandom_range(0, 71));
      act_every.delete();
      act_visit.delete();
      for (int count = 0; count < 24; count++) emit(pc, 2);
      start_at(base);
      hold = 1'b1;
      repeat (12) @(negedge clk);
      ij_index = 16'(index);
      ij_mask = mask;
      ij_fbuf_fire = 1'b1;
      @(negedge clk);
      ij_fbuf_fire = 1'b0;
      hold = 1'b0;
      run_bundles(16);
      if (replays - replays_before > 1)
        fail($sformatf("injection %0d replayed %0d times", index, replays - replays_before));
      if (replays != replays_before) begin
        seen++;
        if (fault_diff != mask)
          fail($sformatf("injection %0d flipped %h, not %h", index, fault_diff, mask));
      end
    end
    // The bundle in R is taken out of the buffer already, so a flip in its
    // words can go unseen.
    if (seen < 6) fail($sformatf("only %0d of 8 buffer injections reached decode", seen));
    replay_mode = 1'b0;
  endtask

  // PROGRAM TCM OPERATIONS
  // Issue is held so that fetch leaves the banks alone.

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic repair_word(input int word);
    rp_pt_addr = 12'(word);
    rp_pt_req  = 1'b1;
    while (rp_pt_req) @(negedge clk);
    wait_cycles(3);
  endtask

  task automatic inject_word(input int word, input logic [71:0] mask);
    longint start = cycle;
    ij_pt_addr = 12'(word);
    ij_pt_mask = mask;
    ij_pt_req  = 1'b1;
    @(posedge clk);
    while (!pt_ij_gnt) @(posedge clk);
    @(negedge clk);
    ij_pt_req = 1'b0;
    if (cycle - start > 4) fail($sformatf("injection granted after %0d cycles", cycle - start));
    wait_cycles(3);
  endtask

  bit scrub_seen;
  bit scrub_ce;
  bit scrub_ue;
  longint scrub_gnt_cycle = -1;
  logic [1:0] scrub_granted = '0;  // grants of the last two cycles, newest in bit 0

  always @(posedge clk) begin
    if (rst_n) begin
      if (pt_scr_rsp) begin
        scrub_seen = 1'b1;
        scrub_ce   = pt_scr_ce;
        scrub_ue   = pt_scr_ue;
        if (!scrub_granted[1]) fail("scrub response not two cycles after a grant");
      end
      scrub_granted = {scrub_granted[0], pt_scr_gnt};
      if (pt_scr_gnt) scrub_gnt_cycle = cycle;
    end
  end

  task automatic scrub_request(input int word);
    scrub_seen  = 1'b0;
    scr_pt_addr = 12'(word);
    scr_pt_req  = 1'b1;
    @(posedge clk);
    while (!pt_scr_gnt) @(posedge clk);
    @(negedge clk);
    scr_pt_req = 1'b0;
  endtask

  task automatic scrub_word(input int word);
    scrub_request(word);
    wait_cycles(6);
    if (!scrub_seen) fail($sformatf("no scrub response for word %0d", word));
  endtask

  task automatic test_ptcm_ops();
    int word = OpWord;
    logic [71:0] stored;
    logic [63:0] data;
    hold = 1'b1;
    wait_cycles(20);

    // Repair of a correctable, a clean and an uncorrectable word
    flip_code(word, one_bit(13));
    repair_word(word);
    if (peek(word) != clean_code(word)) fail("correctable word not repaired");
    repair_word(word);
    if (peek(word) != clean_code(word)) fail("clean word changed by a repair");
    flip_code(word, one_bit(5) | one_bit(66));
    stored = peek(word);
    repair_word(word);
    if (peek(word) != stored) fail("uncorrectable word changed by a repair");
    poke(word, word_data(word), encode(word_data(word)));

    // A repair and a DMA write on one word, in both orders
    for (int order = 0; order < 2; order++) begin
      word = OpWord + 4 + order;
      data = {$urandom, $urandom};
      flip_code(word, one_bit(40));
      if (order == 0) begin
        rp_pt_addr = 12'(word);
        rp_pt_req  = 1'b1;
        dma_beat(word, 1'b1, 8'hff, data);
      end else begin
        dma_beat(word, 1'b1, 8'hff, data);
        @(negedge clk);
        rp_pt_addr = 12'(word);
        rp_pt_req  = 1'b1;
      end
      while (rp_pt_req || axi_pt_req) @(negedge clk);
      wait_cycles(4);
      if (peek(word) != {encode(data), data})
        fail($sformatf("repair and DMA write order %0d lost the DMA data", order));
      poke(word, word_data(word), encode(word_data(word)));
      scratch[word] = word_data(word);
    end

    // A DMA read of a correctable word queues its rewrite
    word = OpWord + 8;
    flip_code(word, one_bit(70));
    flipped[word] = 1;
    dma_beat(word, 1'b0, 8'h00, 64'd0);
    wait_cycles(10);
    if (peek(word) != clean_code(word)) fail("DMA read did not rewrite the correctable word");
    flipped.delete(word);

    // Injection of one and two bits, then a DMA read that sees them
    for (int bits = 1; bits <= 2; bits++) begin
      logic [71:0] mask = (bits == 1) ? one_bit(9) : (one_bit(2) | one_bit(64));
      word = OpWord + 12 + bits;
      inject_word(word, mask);
      if (peek(word) != (clean_code(word) ^ mask))
        fail($sformatf("%0d-bit injection stored %h", bits, peek(word)));
      flipped[word] = bits;
      dma_beat(word, 1'b0, 8'h00, 64'd0);
      wait_cycles(10);
      if (bits == 1 && peek(word) != clean_code(word))
        fail("injected correctable word not rewritten after the DMA read");
      if (bits == 2 && peek(word) != (clean_code(word) ^ mask))
        fail("injected uncorrectable word changed");
      flipped.delete(word);
      poke(word, word_data(word), encode(word_data(word)));
    end

    // Scrub reads of a clean, a correctable and an uncorrectable word
    word = OpWord + 20;
    scrub_word(word);
    if (scrub_ce || scrub_ue) fail("scrub read of a clean word flagged");
    flip_code(word, one_bit(31));
    scrub_word(word);
    if (!scrub_ce || scrub_ue) fail("scrub read of a correctable word not flagged correctable");
    if (peek(word) != clean_code(word)) fail("scrubber fix did not rewrite the word");
    // A DMA write right behind a correctable scrub read is kept, because
    // the fix reads the word again and finds it clean.
    word = OpWord + 22;
    data = {$urandom, $urandom};
    flip_code(word, one_bit(50));
    scrub_request(word);
    dma_beat(word, 1'b1, 8'hff, data);
    while (axi_pt_req) @(negedge clk);
    wait_cycles(8);
    if (peek(word) != {encode(data), data}) fail("scrubber fix undid a DMA write");
    poke(word, word_data(word), encode(word_data(word)));
    scratch[word] = word_data(word);

    word = OpWord + 20;
    flip_code(word, one_bit(1) | one_bit(2));
    stored = peek(word);
    scrub_word(word);
    if (scrub_ce || !scrub_ue)
      fail("scrub read of an uncorrectable word not flagged uncorrectable");
    wait_cycles(4);
    if (peek(word) != stored) fail("scrubber changed an uncorrectable word");
    poke(word, word_data(word), encode(word_data(word)));
    hold = 1'b0;
  endtask

  // Background traffic of the random mix
  always @(negedge clk) begin
    if (background && rst_n) begin
      if (scr_pt_req && scrub_gnt_cycle == cycle - 1) begin
        scr_pt_req = 1'b0;
        background_scrubs++;
      end else if (!scr_pt_req && $urandom_range(0, 99) < 10) begin
        scr_pt_addr = 12'(OpWord + 32 + $urandom_range(0, 63));
        scr_pt_req  = 1'b1;
      end
      if (!rp_pt_req && $urandom_range(0, 99) < 3) begin
        rp_pt_addr = 12'(OpWord + 32 + $urandom_range(0, 63));
        rp_pt_req  = 1'b1;
        background_repairs++;
      end
    end
  end

  // PARTIAL DMA STREAM AGAINST REDIRECTS
  // Partial writes stream into one bank or both, each beat presented right
  // after the grant of the one before, while a program takes a branch every
  // few bundles. A redirect is refused for at most three cycles and a beat
  // waits at most 16.

  always @(posedge clk) begin
    if (rst_n) begin
      if (fe_req_f1 && fe_redirect_f1 && !pt_gnt_f1) redirect_refused++;
      else redirect_refused = 0;
      if (redirect_refused > redirect_refused_max) redirect_refused_max = redirect_refused;
      if (axi_pt_req && !pt_dma_gnt) dma_waiting++;
      else dma_waiting = 0;
      if (dma_waiting > dma_waiting_max) dma_waiting_max = dma_waiting;
    end
  end

  task automatic test_dma_stream();
    timed = 1'b0;
    redirect_refused_max = 0;
    dma_waiting_max = 0;
    for (int trial = 0; trial < 48; trial++) begin
      int base = next_region();
      int pc = base;
      int branch_pc;
      act_every.delete();
      act_visit.delete();
      emit_random(pc, 3);
      branch_pc = pc;
      emit_random(pc, 1);
      act_every[branch_pc] = branch_to(base + 4 * $urandom_range(0, 2));
      emit_random(pc, 8);
      start_at(base);
      stream_bank = trial % 3;
      @(negedge clk);
      dma_beat(ScratchWord + 2 * (trial % 2), 1'b1, 8'h01, {$urandom, $urandom});
      run_bundles(40);
      stream_bank = -1;
      while (axi_pt_req) @(negedge clk);
      wait_cycles(4);
    end
    $display(
        "partial DMA stream: redirect refused for at most %0d cycles, DMA beat waited at most %0d",
        redirect_refused_max, dma_waiting_max);
    if (redirect_refused_max > 3)
      fail($sformatf("redirect refused for %0d cycles", redirect_refused_max));
    if (redirect_refused_max == 0) fail("the DMA stream never held off a redirect");
    if (dma_waiting_max >= 16) fail($sformatf("DMA beat waited %0d cycles", dma_waiting_max));
    timed = 1'b1;
  endtask

  // COVERAGE
  longint restarts = 0;
  longint drops = 0;
  longint second_drops = 0;
  longint fetch_denied = 0;
  longint redirect_denied = 0;
  longint pair_reads = 0;
  longint early_redirects = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fetch.align_restart && !cm_squash && !sc_redirect_r) restarts++;
      if (u_fetch.drop) drops++;
      if (u_fetch.drop && u_fetch.reread_q) second_drops++;
      if (fe_req_f1 && !pt_gnt_f1) fetch_denied++;
      if (sc_redirect_r && !pt_gnt_f1) redirect_denied++;
      if (fire_r && !iss_issue_r) early_redirects++;
      if (u_fetch.line_gnt && u_fetch.req_pair && !u_fetch.restart_q) pair_reads++;
    end
  end

  // MAIN
  initial begin
    int pc = 0;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int word = 0; word < Words; word++) dirty[word] = 1'b1;
    while (pc < ProgramTop) emit(pc, $urandom_range(1, 4));
    for (int index = ProgramTop >> 2; index < Syllables; index++) image[index] = $urandom;
    #1;
    flush_image();
    for (int word = 0; word < Words; word++) scratch[word] = word_data(word);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cm_fetch_en = 1'b1;

    test_reset_state();
    $display("reset state done: errors %0d", errors);
    timed = 1'b1;
    test_sequential();
    $display("sequential done: %0d bundles timed, errors %0d", timed_bundles, errors);
    test_branches();
    $display("branches done: %0d redirects timed, errors %0d", redirects_timed, errors);
    test_loops();
    $display("loops done: %0d bundles timed, errors %0d", timed_bundles, errors);
    test_nested();
    $display("nested loops done: errors %0d", errors);
    test_body_transfers();
    $display("body transfers done: %0d redirects timed, errors %0d", redirects_timed, errors);
    hold_percent = 30;
    test_branches();
    test_nested();
    test_body_transfers();
    hold_percent = 0;
    $display(
        "transfers under E1 holds done: %0d redirects timed, %0d sent before issue, %0d late after a hold, errors %0d",
        redirects_timed, early_redirects, late_after_hold, errors);
    test_squash_sweep();
    $display("squash sweep done: errors %0d", errors);
    test_wrap();
    $display("wrap at the top done: errors %0d", errors);
    test_straddle();
    $display("straddled loop ends done: %0d aligner restarts, errors %0d", restarts, errors);
    test_nostop();
    $display("bundles without a stop bit done: %0d aligner restarts, errors %0d", restarts, errors);
    test_replay(1'b0);
    $display("replay of fetched words done: %0d replays, %0d timed, %0d repairs, errors %0d",
             replays, replays_timed, repairs, errors);
    $display("  cost of %0d replays: at most %0d cycles", replays_costed, replay_cost_max);
    test_replay(1'b1);
    $display("replay behind a held bank done: %0d replays, errors %0d", replays, errors);
    test_replay_loop();
    $display("replay in loop bodies done: %0d replays, errors %0d", replays, errors);
    $display("  cost of %0d replays: at most %0d cycles", replays_costed, replay_cost_max);
    test_replay_pairs();
    $display("correctable words close together done: %0d replays, errors %0d", replays, errors);
    test_replay_wrong_path(1'b1);
    test_replay_wrong_path(1'b0);
    $display(
        "correctable word on a wrong path done: %0d replays, %0d dropped at a redirect, errors %0d",
        replays, wrong_path_drops, errors);
    test_fbuf_inject();
    $display("fetch buffer injection done: %0d replays, errors %0d", replays, errors);
    test_ptcm_ops();
    $display("repair, injection and scrub operations done: errors %0d", errors);
    test_dma_stream();
    $display("partial DMA stream done: errors %0d", errors);
    test_random();
    $display("random mix done: %0d DMA reads, %0d writes, %0d poisoned, errors %0d", dma_reads,
             dma_writes, dma_poisons, errors);

    $display("%0d bundles issued, %0d timed, %0d redirects timed", issued, timed_bundles,
             redirects_timed);
    $display(
        "aligner restarts %0d, dropped lines %0d (%0d again), fetch reads refused %0d, redirects refused %0d, two-line loop reads %0d, squashes %0d",
        restarts, drops, second_drops, fetch_denied, redirect_denied, pair_reads, squashes);
    if (errors == 0 && issued > 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
