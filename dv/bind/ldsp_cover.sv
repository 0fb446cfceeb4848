// Cover points of the test plan, sampled from the core and its arbiters.
module ldsp_cover (
    input logic         clk,
    input logic         rst_n,
    // D and R
    input logic         fe_v_d,
    input logic         dec_take_d,
    input logic [127:0] fe_syl_d,
    input logic [  2:0] fe_len_d,
    input logic         iss_issue_r,
    input logic         dec_v_r,
    input logic [  1:0] dec_lpend_r,
    input logic         dec_sb_v_r,
    input logic [ 31:0] dec_sb_syl_r,
    input logic         dec_ls_v_r,
    input logic [ 31:0] dec_ls_syl_r,
    input logic         dec_vm_v_r,
    input logic [ 31:0] dec_vm_syl_r,
    input logic         dec_va_v_r,
    input logic [ 31:0] dec_va_syl_r,
    input logic [ 29:0] dec_srd_idx_r,
    input logic [  5:0] dec_srd_en_r,
    input logic [ 19:0] dec_swr_idx_r,
    input logic [  3:0] dec_swr_en_r,
    input logic [ 19:0] dec_vrd_idx_r,
    input logic [  4:0] dec_vrd_en_r,
    input logic [ 11:0] dec_vwr_idx_r,
    input logic [  2:0] dec_vwr_en_r,
    // E1 holds
    input logic         ls_hold_e1,
    input logic         overlap_block_next,
    input logic         full_block_next,
    input logic         bank_lost_next,
    input logic         ls_core_req_e1,
    input logic         dt_core_gnt_e1,
    // Accumulator forwarding
    input logic         acc_read_e2,
    input logic         producer_e3_e2,
    input logic         producer_c_e2,
    input logic         accumulate_e3,
    input logic         forward_c_e3,
    // Commit
    input logic         cm_commit_c,
    input logic         cm_squash,
    input logic         back0,
    input logic         back1,
    input logic         end0,
    input logic         end1,
    input logic         sc_taken_c,
    input logic         sc_loop_set_c,
    input logic [ 31:0] sc_loop_cnt_c,
    input logic         cm_trc_trap,
    input logic         cm_trc_irq,
    input logic [ 31:0] cm_trc_cause,
    input logic         cm_fatal_ev,
    input logic         take_halt,
    input logic         sync_halt,
    input logic         apb_halt_req,
    input logic         sc_halt_c,
    // Store buffer
    input logic         stbuf_full,
    input logic         ls_drn_req,
    input logic         ls_drn_urgent,
    input logic         dt_drn_gnt,
    // AXI
    input logic         awvalid,
    input logic         awready,
    input logic [  1:0] awburst,
    input logic [  2:0] awsize,
    input logic         arvalid,
    input logic         arready,
    input logic [  1:0] arburst,
    input logic [  2:0] arsize,
    input logic         wvalid,
    input logic         wready,
    input logic [  7:0] wstrb,
    input logic         bvalid,
    input logic         bready,
    input logic [  1:0] bresp,
    input logic         rvalid,
    input logic         rready,
    input logic [  1:0] rresp,
    // Error log
    input logic         dt_poison_ev,
    input logic         pt_poison_ev,
    input logic         axi_err_valid,
    input logic         axi_err_ue,
    input logic         axi_dt_we,
    input logic         elog_overflow,
    input logic         trec_overflow,
    input logic [319:0] ec_errcnt
);

  // BUNDLES
  logic [3:0] slot_set;
  logic [1:0] slot_at[4];
  logic [3:0] slot_seen;

  assign slot_set = {dec_va_v_r, dec_vm_v_r, dec_ls_v_r, dec_sb_v_r};

  always_comb begin
    slot_seen = 4'd0;
    for (int position = 0; position < 4; position++) begin
      slot_at[position] = fe_syl_d[32*position+29+:2];
      if (position < 32'(fe_len_d)) slot_seen[slot_at[position]] = 1'b1;
    end
  end

  covergroup cg_bundle @(posedge clk iff (rst_n && iss_issue_r));
    cp_slot_set: coverpoint slot_set {bins set[] = {[1 : 15]};}
  endgroup

  covergroup cg_slot_order with function sample (int slot, int position);
    cp_slot: coverpoint slot {bins slot[] = {[0 : 3]};}
    cp_position: coverpoint position {bins position[] = {[0 : 3]};}
    x_slot_position: cross cp_slot, cp_position;
  endgroup

  // OPCODES
  wire [5:0] sb_opcode = dec_sb_syl_r[28:23];
  wire [1:0] ls_mode = dec_ls_syl_r[28:27];
  wire [3:0] ls_opcode = dec_ls_syl_r[26:23];
  wire [5:0] vm_opcode = dec_vm_syl_r[28:23];
  wire [5:0] va_opcode = dec_va_syl_r[28:23];

  covergroup cg_opcode_sb @(posedge clk iff (rst_n && iss_issue_r && dec_sb_v_r));
    cp_opcode: coverpoint sb_opcode {
      bins alu[] = {[6'h00 : 6'h0d]};
      bins immediate[] = {[6'h10 : 6'h1a]};
      bins transfer[] = {[6'h20 : 6'h2b]};
      bins control[] = {6'h30, 6'h31, 6'h38, 6'h39, 6'h3a};
    }
  endgroup

  covergroup cg_opcode_ls @(posedge clk iff (rst_n && iss_issue_r && dec_ls_v_r && ls_opcode != 4'h0));
    cp_mode: coverpoint ls_mode {bins mode[] = {[0 : 2]};}
    cp_opcode: coverpoint ls_opcode {bins access[] = {[4'h1 : 4'h6], [4'h9 : 4'hc]};}
    x_mode_opcode: cross cp_mode, cp_opcode;
  endgroup

  covergroup cg_opcode_vm @(posedge clk iff (rst_n && iss_issue_r && dec_vm_v_r));
    cp_opcode: coverpoint vm_opcode {bins opcode[] = {[6'h00 : 6'h0b]};}
  endgroup

  covergroup cg_opcode_va @(posedge clk iff (rst_n && iss_issue_r && dec_va_v_r));
    cp_opcode: coverpoint va_opcode {
      bins arithmetic[] = {[6'h00 : 6'h0c]};
      bins compare[] = {[6'h10 : 6'h12], 6'h14};
      bins lanes[] = {[6'h18 : 6'h1a], [6'h1c : 6'h20]};
    }
  endgroup

  // PRODUCER AND CONSUMER PAIRS
  // Producers: scalar SB, LS load, LS pointer, VA; vector VA, LS load, VM read-out.
  // Consumers: scalar reads 0-1 SB, 2-4 LS, 5 VA; vector reads 0-1 VM, 2-3 VA, 4 LS.
  covergroup cg_scalar_pair with function sample (int producer, int consumer, int distance);
    cp_producer: coverpoint producer {bins producer[] = {[0 : 3]};}
    cp_consumer: coverpoint consumer {bins consumer[] = {[0 : 2]};}
    cp_distance: coverpoint distance {bins distance[] = {[1 : 3]};}
    x_pair: cross cp_producer, cp_consumer, cp_distance;
  endgroup

  covergroup cg_vector_pair with function sample (int producer, int consumer, int distance);
    cp_producer: coverpoint producer {bins producer[] = {[0 : 2]};}
    cp_consumer: coverpoint consumer {bins consumer[] = {[0 : 2]};}
    cp_distance: coverpoint distance {bins distance[] = {[1 : 3]};}
    x_pair: cross cp_producer, cp_consumer, cp_distance;
  endgroup

  // Last writer of each register, by issue number
  logic [ 7:0] issued_q;
  logic [ 1:0] scalar_writer_q[32];
  logic [ 7:0] scalar_when_q  [32];
  logic [31:0] scalar_known_q;
  logic [ 1:0] vector_writer_q[16];
  logic [ 7:0] vector_when_q  [16];
  logic [15:0] vector_known_q;

  function automatic int scalar_consumer(int port);
    return port < 2 ? 0 : (port < 5 ? 1 : 2);
  endfunction

  function automatic int vector_consumer(int port);
    return port < 2 ? 2 : (port < 4 ? 0 : 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 8'd0;
      scalar_known_q <= 32'd0;
      vector_known_q <= 16'd0;
    end else if (iss_issue_r) begin
      issued_q <= issued_q + 8'd1;
      for (int port = 0; port < 4; port++) begin
        if (dec_swr_en_r[port]) begin
          scalar_known_q[dec_swr_idx_r[5*port+:5]]  <= 1'b1;
          scalar_writer_q[dec_swr_idx_r[5*port+:5]] <= 2'(port);
          scalar_when_q[dec_swr_idx_r[5*port+:5]]   <= issued_q;
        end
      end
      for (int port = 0; port < 3; port++) begin
        if (dec_vwr_en_r[port]) begin
          vector_known_q[dec_vwr_idx_r[4*port+:4]]  <= 1'b1;
          vector_writer_q[dec_vwr_idx_r[4*port+:4]] <= 2'(port);
          vector_when_q[dec_vwr_idx_r[4*port+:4]]   <= issued_q;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && iss_issue_r) begin
      for (int port = 0; port < 6; port++) begin
        automatic logic [4:0] index = dec_srd_idx_r[5*port+:5];
        automatic int distance = int'(8'(issued_q - scalar_when_q[index]));
        if (dec_srd_en_r[port] && scalar_known_q[index] && index != 5'd0)
          cg_scalar_pair_i.sample(int'(scalar_writer_q[index]), scalar_consumer(port), distance);
      end
      for (int port = 0; port < 5; port++) begin
        automatic logic [3:0] index = dec_vrd_idx_r[4*port+:4];
        automatic int distance = int'(8'(issued_q - vector_when_q[index]));
        if (dec_vrd_en_r[port] && vector_known_q[index])
          cg_vector_pair_i.sample(int'(vector_writer_q[index]), vector_consumer(port), distance);
      end
    end
    if (rst_n && fe_v_d && dec_take_d) begin
      for (int position = 0; position < 4; position++) begin
        if (position < 32'(fe_len_d)) cg_slot_order_i.sample(int'(slot_at[position]), position);
      end
    end
  end

  // E1 HOLDS
  // The reasons are decided in the cycle before the hold, so they are registered here.
  logic overlap_block_e1;
  logic full_block_e1;
  logic bank_denied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_block_e1 <= 1'b0;
      full_block_e1 <= 1'b0;
      bank_denied <= 1'b0;
    end else begin
      overlap_block_e1 <= overlap_block_next;
      full_block_e1 <= full_block_next;
      bank_denied <= bank_lost_next;
    end
  end

  covergroup cg_hold @(posedge clk iff (rst_n && ls_hold_e1));
    cp_overlap: coverpoint overlap_block_e1 {bins hold = {1'b1};}
    cp_full: coverpoint full_block_e1 {bins hold = {1'b1};}
    cp_bank: coverpoint bank_denied {bins hold = {1'b1};}
  endgroup

  // ACCUMULATOR FORWARDING
  covergroup cg_acc_forward @(posedge clk iff rst_n);
    cp_e2_read: coverpoint {
      producer_e3_e2, producer_c_e2
    } iff (acc_read_e2) {
      bins file = {2'b00}; bins from_c = {2'b01}; bins from_e3 = {2'b10, 2'b11};
    }
    cp_e3_accumulate: coverpoint forward_c_e3 iff (accumulate_e3) {
      bins operand = {1'b0}; bins from_c = {1'b1};
    }
  endgroup

  // LOOPS
  wire loop_end_in_flight = dec_v_r && (dec_lpend_r != 2'b00);

  covergroup cg_loop @(posedge clk iff rst_n);
    cp_back0: coverpoint cm_commit_c && back0 {bins taken = {1'b1};}
    cp_back1: coverpoint cm_commit_c && back1 {bins taken = {1'b1};}
    cp_both_end: coverpoint cm_commit_c && end0 && end1 {bins hit = {1'b1};}
    cp_branch_at_end: coverpoint cm_commit_c && sc_taken_c && (end0 || end1) {bins hit = {1'b1};}
    cp_count_zero: coverpoint cm_commit_c && sc_loop_set_c && sc_loop_cnt_c == 32'd0 {
      bins hit = {1'b1};
    }
    cp_squash_loop_end: coverpoint cm_squash && loop_end_in_flight {bins hit = {1'b1};}
  endgroup

  // TRAPS, INTERRUPTS, HALT
  covergroup cg_trap @(posedge clk iff rst_n);
    cp_cause: coverpoint cm_trc_cause[4:0] iff (cm_trc_trap) {bins cause[] = {[1 : 4]};}
    cp_irq_line: coverpoint cm_trc_cause[2:0] iff (cm_trc_irq) {bins line[] = {[0 : 7]};}
    cp_fatal: coverpoint cm_fatal_ev {bins hit = {1'b1};}
    cp_halt_pin: coverpoint take_halt && sync_halt {bins hit = {1'b1};}
    cp_halt_register: coverpoint take_halt && apb_halt_req {bins hit = {1'b1};}
    cp_halt_instruction: coverpoint cm_commit_c && sc_halt_c {bins hit = {1'b1};}
  endgroup

  // STORE BUFFER
  covergroup cg_store_buffer @(posedge clk iff rst_n);
    cp_full: coverpoint stbuf_full {bins hit = {1'b1};}
    cp_promoted_full: coverpoint ls_drn_req && ls_drn_urgent && stbuf_full {bins hit = {1'b1};}
    cp_promoted_age: coverpoint ls_drn_req && ls_drn_urgent && !stbuf_full {bins hit = {1'b1};}
    cp_promoted_granted: coverpoint dt_drn_gnt && ls_drn_urgent {bins hit = {1'b1};}
  endgroup

  // AXI
  covergroup cg_axi @(posedge clk iff rst_n);
    cp_aw_burst: coverpoint awburst iff (awvalid && awready) {bins burst[] = {[0 : 2]};}
    cp_aw_size: coverpoint awsize iff (awvalid && awready) {bins size[] = {[0 : 3]};}
    x_aw: cross cp_aw_burst, cp_aw_size;
    cp_ar_burst: coverpoint arburst iff (arvalid && arready) {bins burst[] = {[0 : 2]};}
    cp_ar_size: coverpoint arsize iff (arvalid && arready) {bins size[] = {[0 : 3]};}
    x_ar: cross cp_ar_burst, cp_ar_size;
    cp_partial_low: coverpoint wstrb[3:0] != 4'h0 && wstrb[3:0] != 4'hf iff (wvalid && wready) {
      bins hit = {1'b1};
    }
    cp_partial_high: coverpoint wstrb[7:4] != 4'h0 && wstrb[7:4] != 4'hf iff (wvalid && wready) {
      bins hit = {1'b1};
    }
    cp_bresp: coverpoint bresp iff (bvalid && bready) {
      bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};
    }
    cp_rresp: coverpoint rresp iff (rvalid && rready) {
      bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};
    }
  endgroup

  // ERROR LOG
  logic counter_saturated;

  always_comb begin
    counter_saturated = 1'b0;
    for (int array = 0; array < 10; array++) begin
      if (ec_errcnt[32*array+:32] == 32'hffff_ffff) counter_saturated = 1'b1;
    end
  end

  covergroup cg_error_log @(posedge clk iff rst_n);
    cp_poison_drain: coverpoint dt_poison_ev {bins hit = {1'b1};}
    cp_poison_program_dma: coverpoint pt_poison_ev {bins hit = {1'b1};}
    cp_poison_data_dma: coverpoint axi_err_valid && axi_err_ue && axi_dt_we {bins hit = {1'b1};}
    cp_elog_overflow: coverpoint elog_overflow {bins hit = {1'b1};}
    cp_trec_overflow: coverpoint trec_overflow {bins hit = {1'b1};}
    cp_counter_saturated: coverpoint counter_saturated {bins hit = {1'b1};}
  endgroup

  cg_bundle cg_bundle_i = new;
  cg_slot_order cg_slot_order_i = new;
  cg_opcode_sb cg_opcode_sb_i = new;
  cg_opcode_ls cg_opcode_ls_i = new;
  cg_opcode_vm cg_opcode_vm_i = new;
  cg_opcode_va cg_opcode_va_i = new;
  cg_scalar_pair cg_scalar_pair_i = new;
  cg_vector_pair cg_vector_pair_i = new;
  cg_hold cg_hold_i = new;
  cg_acc_forward cg_acc_forward_i = new;
  cg_loop cg_loop_i = new;
  cg_trap cg_trap_i = new;
  cg_store_buffer cg_store_buffer_i = new;
  cg_axi cg_axi_i = new;
  cg_error_log cg_error_log_i = new;

endmodule

// Forward sources at each consumer of one forward bus, with the E1 hold.
module ldsp_cover_forward #(
    parameter int NSRC  = 9,
    parameter int NCON  = 6,
    parameter int IDX_W = 5,
    parameter int KIND  = 0   // 0 scalar in R, 1 scalar in E1, 2 vector in E1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  hold,
    input logic [      NSRC-1:0] src_v,
    input logic [    3*NSRC-1:0] src_tag,
    input logic [    2*NSRC-1:0] src_port,
    input logic [      NSRC-1:0] src_we,
    input logic [IDX_W*NSRC-1:0] src_idx,
    input logic [      NCON-1:0] con_busy,
    input logic [      NCON-1:0] con_use,
    input logic [    3*NCON-1:0] con_tag,
    input logic [    2*NCON-1:0] con_port,
    input logic [IDX_W*NCON-1:0] con_idx
);

  // Every instance samples one kind, and bins merge by name across instances.
  // Sources 0 to 8 are SB E2, E3, C, load C, pointer E2, E3, C, VA E3, C. The R bus adds
  // source 9, the post-modified pointer in E1. Scalar ports 2 and 3 are the load-store base
  // and index, which the address generator consumes in R.
  covergroup cg_forward with function sample (int kind, int source, int consumer, bit held);
    cp_scalar_r: coverpoint source iff (kind == 0) {bins source[] = {[0 : 9]};}
    cp_address_r: coverpoint consumer iff (kind == 0) {bins base = {2}; bins index = {3};}
    x_address_r: cross cp_scalar_r, cp_address_r;
    cp_scalar_e1: coverpoint source iff (kind == 1) {bins source[] = {[0 : 8]};}
    cp_scalar_e1_held: coverpoint source iff (kind == 1 && held) {bins source[] = {[0 : 8]};}
    cp_scalar_consumer: coverpoint consumer iff (kind == 1) {bins consumer[] = {[0 : 5]};}
    cp_operand_e1: coverpoint consumer iff (kind == 1) {
      bins sb_first = {0}; bins sb_second = {1}; bins store_data = {4}; bins va = {5};
    }
    x_scalar_e1: cross cp_scalar_e1, cp_operand_e1;
    // A base or index producer was on the R bus when its consumer issued, so by E1 it has
    // moved on at least one stage and never sits in SB E2, load C or VA E3.
    cp_address_e1_source: coverpoint source iff (kind == 1 && (consumer == 2 || consumer == 3)) {
      bins sb_e3 = {1};
      bins sb_c = {2};
      bins pointer_e2 = {4};
      bins pointer_e3 = {5};
      bins pointer_c = {6};
      bins va_c = {8};
    }
    cp_address_e1: coverpoint consumer iff (kind == 1) {bins base = {2}; bins index = {3};}
    x_address_e1: cross cp_address_e1_source, cp_address_e1;
    cp_vector_e1: coverpoint source iff (kind == 2) {bins source[] = {[0 : 3]};}
    cp_vector_e1_held: coverpoint source iff (kind == 2 && held) {bins source[] = {[0 : 3]};}
    cp_vector_consumer: coverpoint consumer iff (kind == 2) {bins consumer[] = {[0 : 4]};}
    x_vector_e1: cross cp_vector_e1, cp_vector_consumer;
  endgroup

  cg_forward cg_forward_i = new;

  // The last matching source wins, as in the forward mux. An R consumer counts only in the
  // cycle it issues, and only for a port its bundle reads, because the scoreboard looks up
  // every port's index field.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int consumer = 0; consumer < NCON; consumer++) begin
        automatic int source = -1;
        for (int stage = 0; stage < NSRC; stage++) begin
          if (con_busy[consumer] && con_use[consumer] && src_v[stage] && src_we[stage] &&
              src_tag[3*stage+:3] == con_tag[3*consumer+:3] &&
              src_port[2*stage+:2] == con_port[2*consumer+:2] &&
              src_idx[IDX_W*stage+:IDX_W] == con_idx[IDX_W*consumer+:IDX_W])
            source = stage;
        end
        if (source >= 0) cg_forward_i.sample(KIND, source, consumer, hold);
      end
    end
  end

endmodule

// Requesters winning each data TCM bank and requesters meeting on one bank.
module ldsp_cover_dtcm (
    input logic        clk,
    input logic        rst_n,
    input logic        core_req,
    input logic [15:0] core_bank,
    input logic        core_gnt,
    input logic        drn_req,
    input logic        drn_urgent,
    input logic [15:0] drn_bank,
    input logic        drn_gnt,
    input logic        dma_req,
    input logic        dma_lost,
    input logic [15:0] dma_mask,
    input logic        dma_gnt,
    input logic        rep_req,
    input logic [15:0] rep_mask,
    input logic        rep_gnt,
    input logic [15:0] dfix_win,
    input logic [15:0] sfix_win,
    input logic        ij_req,
    input logic [15:0] ij_mask,
    input logic        ij_gnt,
    input logic        scr_req,
    input logic [15:0] scr_mask,
    input logic        scr_gnt,
    input logic [15:0] hold
);

  wire [15:0] core = core_req ? core_bank : 16'd0;
  wire [15:0] drain = drn_req ? drn_bank : 16'd0;
  wire [15:0] dma = dma_req ? dma_mask : 16'd0;
  wire [15:0] repair = rep_req ? rep_mask : 16'd0;
  wire [15:0] inject = ij_req ? ij_mask : 16'd0;
  wire [15:0] scrub = scr_req ? scr_mask : 16'd0;

  covergroup cg_dtcm_arbiter @(posedge clk iff rst_n);
    cp_win_core: coverpoint core_gnt {bins hit = {1'b1};}
    cp_win_drain: coverpoint drn_gnt && !drn_urgent {bins hit = {1'b1};}
    cp_win_urgent_drain: coverpoint drn_gnt && drn_urgent {bins hit = {1'b1};}
    cp_win_dma: coverpoint dma_gnt && !dma_lost {bins hit = {1'b1};}
    cp_win_dma_retry: coverpoint dma_gnt && dma_lost {bins hit = {1'b1};}
    cp_win_repair: coverpoint rep_gnt {bins hit = {1'b1};}
    cp_win_dma_rewrite: coverpoint dfix_win != 16'd0 {bins hit = {1'b1};}
    cp_win_scrub_fix: coverpoint sfix_win != 16'd0 {bins hit = {1'b1};}
    cp_win_inject: coverpoint ij_gnt {bins hit = {1'b1};}
    cp_win_scrub: coverpoint scr_gnt {bins hit = {1'b1};}
    cp_core_inject: coverpoint (core & inject) != 0 {bins hit = {1'b1};}
    cp_drain_inject: coverpoint (drain & inject) != 0 {bins hit = {1'b1};}
    cp_dma_inject: coverpoint (dma & inject) != 0 {bins hit = {1'b1};}
    cp_inject_hold: coverpoint (inject & hold) != 0 {bins hit = {1'b1};}
    cp_core_drain: coverpoint (core & drain) != 0 {bins hit = {1'b1};}
    cp_core_dma: coverpoint (core & dma) != 0 {bins hit = {1'b1};}
    // No core and repair pair: the repair of a replayed bundle's word is granted by t + 3,
    // and E1 stays empty from the squash at t until the replayed bundle arrives at t + 5.
    cp_core_scrub: coverpoint (core & scrub) != 0 {
      bins hit = {1'b1};
    }
    cp_core_hold: coverpoint (core & hold) != 0 {bins hit = {1'b1};}
    cp_drain_dma: coverpoint (drain & dma) != 0 {bins hit = {1'b1};}
    cp_drain_repair: coverpoint (drain & repair) != 0 {bins hit = {1'b1};}
    cp_drain_scrub: coverpoint (drain & scrub) != 0 {bins hit = {1'b1};}
    cp_drain_hold: coverpoint (drain & hold) != 0 {bins hit = {1'b1};}
    cp_dma_repair: coverpoint (dma & repair) != 0 {bins hit = {1'b1};}
    cp_dma_scrub: coverpoint (dma & scrub) != 0 {bins hit = {1'b1};}
    cp_dma_hold: coverpoint (dma & hold) != 0 {bins hit = {1'b1};}
    cp_repair_scrub: coverpoint (repair & scrub) != 0 {bins hit = {1'b1};}
    cp_repair_hold: coverpoint (repair & hold) != 0 {bins hit = {1'b1};}
    cp_scrub_hold: coverpoint (scrub & hold) != 0 {bins hit = {1'b1};}
  endgroup

  cg_dtcm_arbiter cg_dtcm_arbiter_i = new;

endmodule

// Requesters winning each program TCM line bank and requesters meeting on one bank.
module ldsp_cover_ptcm (
    input logic       clk,
    input logic       rst_n,
    input logic       redirect_req,
    input logic       redirect_gnt,
    input logic [1:0] seq_hit,
    input logic [1:0] seq_gnt,
    input logic [1:0] dma_hit,
    input logic [1:0] dma_gnt,
    input logic       dma_aged,
    input logic       dma_old,
    input logic [1:0] rep_hit,
    input logic [1:0] rep_gnt,
    input logic [1:0] inj_hit,
    input logic [1:0] inj_gnt,
    input logic [1:0] scr_hit,
    input logic [1:0] scr_gnt,
    input logic [1:0] rmw_write,
    input logic [1:0] hold
);

  wire [1:0] redirect = {2{redirect_req}};

  covergroup cg_ptcm_arbiter @(posedge clk iff rst_n);
    cp_win_redirect: coverpoint redirect_gnt {bins hit = {1'b1};}
    cp_win_sequential: coverpoint seq_gnt != 2'b00 {bins hit = {1'b1};}
    cp_win_dma: coverpoint dma_gnt != 2'b00 && !dma_aged && !dma_old {bins hit = {1'b1};}
    cp_win_dma_aged: coverpoint dma_gnt != 2'b00 && dma_aged {bins hit = {1'b1};}
    cp_win_dma_old: coverpoint dma_gnt != 2'b00 && dma_old {bins hit = {1'b1};}
    cp_win_repair: coverpoint rep_gnt != 2'b00 {bins hit = {1'b1};}
    cp_win_inject: coverpoint inj_gnt != 2'b00 {bins hit = {1'b1};}
    cp_win_scrub: coverpoint scr_gnt != 2'b00 {bins hit = {1'b1};}
    cp_redirect_inject: coverpoint (redirect & inj_hit) != 0 {bins hit = {1'b1};}
    cp_sequential_inject: coverpoint (seq_hit & inj_hit) != 0 {bins hit = {1'b1};}
    cp_dma_inject: coverpoint (dma_hit & inj_hit) != 0 {bins hit = {1'b1};}
    cp_inject_hold: coverpoint (inj_hit & hold) != 0 {bins hit = {1'b1};}
    cp_rmw_write: coverpoint rmw_write != 2'b00 {bins hit = {1'b1};}
    cp_redirect_dma: coverpoint (redirect & dma_hit) != 0 {bins hit = {1'b1};}
    cp_redirect_repair: coverpoint (redirect & rep_hit) != 0 {bins hit = {1'b1};}
    cp_redirect_hold: coverpoint (redirect & hold) != 0 {bins hit = {1'b1};}
    cp_sequential_dma: coverpoint (seq_hit & dma_hit) != 0 {bins hit = {1'b1};}
    cp_sequential_repair: coverpoint (seq_hit & rep_hit) != 0 {bins hit = {1'b1};}
    cp_sequential_hold: coverpoint (seq_hit & hold) != 0 {bins hit = {1'b1};}
    cp_dma_repair: coverpoint (dma_hit & rep_hit) != 0 {bins hit = {1'b1};}
    cp_dma_hold: coverpoint (dma_hit & hold) != 0 {bins hit = {1'b1};}
    cp_repair_hold: coverpoint (rep_hit & hold) != 0 {bins hit = {1'b1};}
    // The walk waits for an empty fix queue, so a held bank in front of it is a partial DMA
    // write or an injection.
    cp_scrub_hold: coverpoint (scr_hit & hold) != 0 {
      bins hit = {1'b1};
    }
  endgroup

  cg_ptcm_arbiter cg_ptcm_arbiter_i = new;

endmodule

bind ldsp_core ldsp_cover u_cover (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .fe_v_d            (fe_v_d),
    .dec_take_d        (u_decode.take_d),
    .fe_syl_d          (fe_syl_d),
    .fe_len_d          (fe_len_d),
    .iss_issue_r       (iss_issue_r),
    .dec_v_r           (dec_v_r),
    .dec_lpend_r       (dec_lpend_r),
    .dec_sb_v_r        (dec_sb_v_r),
    .dec_sb_syl_r      (dec_sb_syl_r),
    .dec_ls_v_r        (dec_ls_v_r),
    .dec_ls_syl_r      (dec_ls_syl_r),
    .dec_vm_v_r        (dec_vm_v_r),
    .dec_vm_syl_r      (dec_vm_syl_r),
    .dec_va_v_r        (dec_va_v_r),
    .dec_va_syl_r      (dec_va_syl_r),
    .dec_srd_idx_r     (dec_srd_idx_r),
    .dec_srd_en_r      (dec_srd_en_r),
    .dec_swr_idx_r     (dec_swr_idx_r),
    .dec_swr_en_r      (dec_swr_en_r),
    .dec_vrd_idx_r     (dec_vrd_idx_r),
    .dec_vrd_en_r      (dec_vrd_en_r),
    .dec_vwr_idx_r     (dec_vwr_idx_r),
    .dec_vwr_en_r      (dec_vwr_en_r),
    .ls_hold_e1        (ls_hold_e1),
    .overlap_block_next(u_lsu.overlap_block_next),
    .full_block_next   (u_lsu.full_block_next),
    .bank_lost_next    (u_lsu.next_read && !u_lsu.next_blocked && !u_lsu.dt_core_win_r),
    .ls_core_req_e1    (ls_core_req_e1),
    .dt_core_gnt_e1    (dt_core_gnt_e1),
    .acc_read_e2       (iss_v_e2 && u_vmac.vm_v_e2 && u_vmac.vm_ctl_e2[1]),
    .producer_e3_e2    (u_vmac.producer_e3_e2),
    .producer_c_e2     (u_vmac.producer_c_e2),
    .accumulate_e3     (iss_v_e3 && u_vmac.vm_v_e3 && u_vmac.vm_ctl_e3[1]),
    .forward_c_e3      (u_vmac.forward_c_e3),
    .cm_commit_c       (cm_commit_c),
    .cm_squash         (cm_squash),
    .back0             (u_commit.back0),
    .back1             (u_commit.back1),
    .end0              (u_commit.end0),
    .end1              (u_commit.end1),
    .sc_taken_c        (sc_taken_c),
    .sc_loop_set_c     (sc_loop_set_c),
    .sc_loop_cnt_c     (sc_loop_cnt_c),
    .cm_trc_trap       (cm_trc_trap),
    .cm_trc_irq        (cm_trc_irq),
    .cm_trc_cause      (cm_trc_cause),
    .cm_fatal_ev       (cm_fatal_ev),
    .take_halt         (u_commit.take_halt),
    .sync_halt         (sync_halt),
    .apb_halt_req      (apb_halt_req),
    .sc_halt_c         (sc_halt_c),
    .stbuf_full        (u_lsu.u_stbuf.full_o),
    .ls_drn_req        (ls_drn_req),
    .ls_drn_urgent     (ls_drn_urgent),
    .dt_drn_gnt        (dt_drn_gnt),
    .awvalid           (s_axi_awvalid),
    .awready           (s_axi_awready),
    .awburst           (s_axi_awburst),
    .awsize            (s_axi_awsize),
    .arvalid           (s_axi_arvalid),
    .arready           (s_axi_arready),
    .arburst           (s_axi_arburst),
    .arsize            (s_axi_arsize),
    .wvalid            (s_axi_wvalid),
    .wready            (s_axi_wready),
    .wstrb             (s_axi_wstrb),
    .bvalid            (s_axi_bvalid),
    .bready            (s_axi_bready),
    .bresp             (s_axi_bresp),
    .rvalid            (s_axi_rvalid),
    .rready            (s_axi_rready),
    .rresp             (s_axi_rresp),
    .dt_poison_ev      (|(dt_rmw_ev[1:0] & dt_rmw_ue[1:0])),
    .pt_poison_ev      (u_ptcm.pt_poison_ev),
    .axi_err_valid     (axi_err_valid),
    .axi_err_ue        (axi_err_ue),
    .axi_dt_we         (axi_dt_we),
    .elog_overflow     (u_errctl.elog_overflow_q),
    .trec_overflow     (u_errctl.trec_overflow_q),
    .ec_errcnt         (ec_errcnt)
);

bind ldsp_issue ldsp_cover_forward #(
    .NSRC (10),
    .NCON (6),
    .IDX_W(5),
    .KIND (0)
) u_cover_scalar_r (
    .clk     (clk),
    .rst_n   (rst_n),
    .hold    (ls_hold_e1),
    .src_v   (u_sfwd_r.src_v),
    .src_tag (u_sfwd_r.src_tag),
    .src_port(u_sfwd_r.src_port),
    .src_we  (u_sfwd_r.src_we),
    .src_idx (u_sfwd_r.src_idx),
    .con_busy(u_sfwd_r.con_busy),
    .con_use (dec_srd_en_r & {6{iss_issue_r}}),
    .con_tag (u_sfwd_r.con_tag),
    .con_port(u_sfwd_r.con_port),
    .con_idx (u_sfwd_r.con_idx)
);

bind ldsp_issue ldsp_cover_forward #(
    .NSRC (9),
    .NCON (6),
    .IDX_W(5),
    .KIND (1)
) u_cover_scalar_e1 (
    .clk     (clk),
    .rst_n   (rst_n),
    .hold    (ls_hold_e1),
    .src_v   (u_sfwd_e1.src_v),
    .src_tag (u_sfwd_e1.src_tag),
    .src_port(u_sfwd_e1.src_port),
    .src_we  (u_sfwd_e1.src_we),
    .src_idx (u_sfwd_e1.src_idx),
    .con_busy(u_sfwd_e1.con_busy),
    .con_use ({6{1'b1}}),
    .con_tag (u_sfwd_e1.con_tag),
    .con_port(u_sfwd_e1.con_port),
    .con_idx (u_sfwd_e1.con_idx)
);

bind ldsp_issue ldsp_cover_forward #(
    .NSRC (4),
    .NCON (5),
    .IDX_W(4),
    .KIND (2)
) u_cover_vector_e1 (
    .clk     (clk),
    .rst_n   (rst_n),
    .hold    (ls_hold_e1),
    .src_v   (u_vfwd_e1.src_v),
    .src_tag (u_vfwd_e1.src_tag),
    .src_port(u_vfwd_e1.src_port),
    .src_we  (u_vfwd_e1.src_we),
    .src_idx (u_vfwd_e1.src_idx),
    .con_busy(u_vfwd_e1.con_busy),
    .con_use ({5{1'b1}}),
    .con_tag (u_vfwd_e1.con_tag),
    .con_port(u_vfwd_e1.con_port),
    .con_idx (u_vfwd_e1.con_idx)
);

bind ldsp_dtcm ldsp_cover_dtcm u_cover_dtcm (
    .clk       (clk),
    .rst_n     (rst_n),
    .core_req  (ls_core_req_e1),
    .core_bank (ls_core_bank_e1),
    .core_gnt  (dt_core_gnt_e1),
    .drn_req   (ls_drn_req),
    .drn_urgent(ls_drn_urgent),
    .drn_bank  (ls_drn_bank),
    .drn_gnt   (dt_drn_gnt),
    .dma_req   (axi_dt_req),
    .dma_lost  (dma_lost_q),
    .dma_mask  (dma_mask),
    .dma_gnt   (dt_dma_gnt),
    .rep_req   (rp_dt_req),
    .rep_mask  (rep_mask),
    .rep_gnt   (dt_rp_gnt),
    .dfix_win  (dfix_win),
    .sfix_win  (sfix_win),
    .ij_req    (ij_dt_req),
    .ij_mask   (ij_mask),
    .ij_gnt    (dt_ij_gnt),
    .scr_req   (scr_dt_req),
    .scr_mask  (scr_mask),
    .scr_gnt   (dt_scr_gnt),
    .hold      (rmw_hold)
);

bind ldsp_ptcm ldsp_cover_ptcm u_cover_ptcm (
    .clk         (clk),
    .rst_n       (rst_n),
    .redirect_req(pair_req),
    .redirect_gnt(pair_gnt),
    .seq_hit     (seq_hit),
    .seq_gnt     (seq_gnt),
    .dma_hit     (dma_hit),
    .dma_gnt     (dma_gnt),
    .dma_aged    (dma_aged),
    .dma_old     (dma_old),
    .rep_hit     (rep_hit),
    .rep_gnt     (rep_gnt),
    .inj_hit     (inj_hit),
    .inj_gnt     (inj_gnt),
    .scr_hit     (scr_hit),
    .scr_gnt     (scr_gnt),
    .rmw_write   (rmw_write),
    .hold        (hold)
);
