`timescale 1ns / 1ps

module ldsp_scrub_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  localparam logic [11:0] SCRUB_CTRL = 12'h0a0;
  localparam logic [11:0] SCRUB_STAT = 12'h0a4;
  localparam logic [11:0] SCRUB_PASS = 12'h0a8;
  localparam logic [11:0] INJ_ARRAY = 12'h0c0;
  localparam logic [11:0] INJ_INDEX = 12'h0c4;
  localparam logic [11:0] INJ_MASK0 = 12'h0c8;
  localparam logic [11:0] INJ_MASK1 = 12'h0cc;
  localparam logic [11:0] INJ_ARM = 12'h0d0;

  localparam int DWORDS = 16384;
  localparam int PWORDS = 4096;

  // ARRAY CODES
  localparam int NONE = 0;
  localparam int PTCM = 1;
  localparam int FBUF = 2;
  localparam int PIPE = 3;
  localparam int SRF = 4;
  localparam int VRF = 5;
  localparam int ACC = 6;
  localparam int DTCM = 7;
  localparam int STBUF = 8;
  localparam int CTRL = 9;

  // APB
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // UNIT WIRING
  logic apb_scr_ctrl_we, apb_scr_pass_we;
  logic apb_inj_array_we, apb_inj_index_we, apb_inj_mask0_we, apb_inj_mask1_we, apb_inj_arm_we;
  logic [31:0] scr_ctrl, scr_stat, scr_pass;
  logic scr_dt_req, dt_scr_gnt, dt_scr_rsp, dt_scr_ce, dt_scr_ue;
  logic [3:0] scr_dt_bank;
  logic [9:0] scr_dt_row;
  logic [6:0] dt_scr_syn;
  logic scr_pt_req, pt_scr_gnt, pt_scr_rsp, pt_scr_ce, pt_scr_ue;
  logic [11:0] scr_pt_addr;
  logic [ 7:0] pt_scr_syn;
  logic [1:0] scr_ev_valid, scr_ev_ue;
  logic [31:0] scr_ev_addr;
  logic [15:0] scr_ev_syn;
  logic dec_v_r = 1'b0, iss_v_e1 = 1'b0, iss_v_e2 = 1'b0, iss_v_e3 = 1'b0, iss_v_c = 1'b0;
  logic [3:0] sc_slot_v = 4'd0, ls_slot_v = 4'd0;  // E1 to C
  logic ij_armed, ij_done;
  logic [ 3:0] ij_array;
  logic [15:0] ij_index;
  logic [71:0] ij_mask;
  logic ij_srf_fire, ij_vrf_fire, ij_acc_fire, ij_ctrl_fire, ij_sb_fire, ij_fbuf_fire;
  logic ij_par_fire;
  logic ij_dt_req, dt_ij_gnt, ij_pt_req, pt_ij_gnt;
  logic [ 3:0] ij_dt_bank;
  logic [ 9:0] ij_dt_row;
  logic [38:0] ij_dt_mask;
  logic [11:0] ij_pt_addr;
  logic [71:0] ij_pt_mask;
  logic unused_run, unused_halt;
  logic [14:0] unused_boot;
  logic [ 2:0] unused_elog_clr;
  logic [15:0] unused_cnt_clr;

  ldsp_apb u_apb (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .sync_irq        (8'd0),
      .cm_pc           (15'd0),
      .cm_halted       (1'b1),
      .cm_fatal        (1'b0),
      .cm_in_entry     (1'b0),
      .ec_err_irq      (1'b0),
      .ec_elog_info    (32'd0),
      .ec_elog_addr    (32'd0),
      .ec_elog_pc      (32'd0),
      .ec_trec_info    (32'd0),
      .ec_trec_addr    (32'd0),
      .ec_trec_pc      (32'd0),
      .ec_errcnt       (320'd0),
      .ec_cycles       (32'd0),
      .ec_bundles      (32'd0),
      .ec_macbusy      (32'd0),
      .ec_stalls       (32'd0),
      .ec_replays      (32'd0),
      .scr_ctrl        (scr_ctrl),
      .scr_stat        (scr_stat),
      .scr_pass        (scr_pass),
      .ij_armed        (ij_armed),
      .ij_array        (ij_array),
      .ij_index        (ij_index),
      .ij_mask         (ij_mask),
      .apb_run_req     (unused_run),
      .apb_halt_req    (unused_halt),
      .apb_boot        (unused_boot),
      .apb_elog_clr    (unused_elog_clr),
      .apb_cnt_clr     (unused_cnt_clr),
      .apb_scr_ctrl_we (apb_scr_ctrl_we),
      .apb_scr_pass_we (apb_scr_pass_we),
      .apb_inj_array_we(apb_inj_array_we),
      .apb_inj_index_we(apb_inj_index_we),
      .apb_inj_mask0_we(apb_inj_mask0_we),
      .apb_inj_mask1_we(apb_inj_mask1_we),
      .apb_inj_arm_we  (apb_inj_arm_we)
  );

  ldsp_scrub u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_scr_ctrl_we(apb_scr_ctrl_we),
      .apb_scr_pass_we(apb_scr_pass_we),
      .apb_wdata      (pwdata),
      .scr_ctrl       (scr_ctrl),
      .scr_stat       (scr_stat),
      .scr_pass       (scr_pass),
      .scr_dt_req     (scr_dt_req),
      .scr_dt_bank    (scr_dt_bank),
      .scr_dt_row     (scr_dt_row),
      .dt_scr_gnt     (dt_scr_gnt),
      .dt_scr_rsp     (dt_scr_rsp),
      .dt_scr_ce      (dt_scr_ce),
      .dt_scr_ue      (dt_scr_ue),
      .dt_scr_syn     (dt_scr_syn),
      .scr_pt_req     (scr_pt_req),
      .scr_pt_addr    (scr_pt_addr),
      .pt_scr_gnt     (pt_scr_gnt),
      .pt_scr_rsp     (pt_scr_rsp),
      .pt_scr_ce      (pt_scr_ce),
      .pt_scr_ue      (pt_scr_ue),
      .pt_scr_syn     (pt_scr_syn),
      .scr_ev_valid   (scr_ev_valid),
      .scr_ev_ue      (scr_ev_ue),
      .scr_ev_addr    (scr_ev_addr),
      .scr_ev_syn     (scr_ev_syn)
  );

  ldsp_inject u_inject (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_inj_array_we(apb_inj_array_we),
      .apb_inj_index_we(apb_inj_index_we),
      .apb_inj_mask0_we(apb_inj_mask0_we),
      .apb_inj_mask1_we(apb_inj_mask1_we),
      .apb_inj_arm_we  (apb_inj_arm_we),
      .apb_wdata       (pwdata),
      .dec_v_r         (dec_v_r),
      .iss_v_e1        (iss_v_e1),
      .iss_v_e2        (iss_v_e2),
      .iss_v_e3        (iss_v_e3),
      .iss_v_c         (iss_v_c),
      .sc_slot_v_e1    (sc_slot_v[0]),
      .sc_slot_v_e2    (sc_slot_v[1]),
      .sc_slot_v_e3    (sc_slot_v[2]),
      .sc_slot_v_c     (sc_slot_v[3]),
      .ls_slot_v_e1    (ls_slot_v[0]),
      .ls_slot_v_e2    (ls_slot_v[1]),
      .ls_slot_v_e3    (ls_slot_v[2]),
      .ls_slot_v_c     (ls_slot_v[3]),
      .ij_armed        (ij_armed),
      .ij_array        (ij_array),
      .ij_index        (ij_index),
      .ij_mask         (ij_mask),
      .ij_done         (ij_done),
      .ij_srf_fire     (ij_srf_fire),
      .ij_vrf_fire     (ij_vrf_fire),
      .ij_acc_fire     (ij_acc_fire),
      .ij_ctrl_fire    (ij_ctrl_fire),
      .ij_sb_fire      (ij_sb_fire),
      .ij_fbuf_fire    (ij_fbuf_fire),
      .ij_par_fire     (ij_par_fire),
      .ij_dt_req       (ij_dt_req),
      .ij_dt_bank      (ij_dt_bank),
      .ij_dt_row       (ij_dt_row),
      .ij_dt_mask      (ij_dt_mask),
      .dt_ij_gnt       (dt_ij_gnt),
      .ij_pt_req       (ij_pt_req),
      .ij_pt_addr      (ij_pt_addr),
      .ij_pt_mask      (ij_pt_mask),
      .pt_ij_gnt       (pt_ij_gnt)
  );

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR @%0t: %s", $time, text);
  endfunction

  // TCM MODELS
  // A bank is busy with a higher-ranked requester with the given chance in
  // each cycle. A scrub read returns two cycles after its grant, with the
  // finding planted for that word.
  int dt_busy_pct = 0;
  int pt_busy_pct = 0;
  int ij_busy_pct = 0;
  bit dt_busy = 1'b0;
  bit pt_busy = 1'b0;
  bit ij_busy = 1'b0;
  int dt_fault[int];  // word -> 1 correctable, 2 uncorrectable
  int pt_fault[int];

  always @(negedge clk) begin
    dt_busy = $urandom_range(99) < dt_busy_pct;
    pt_busy = $urandom_range(99) < pt_busy_pct;
    ij_busy = $urandom_range(99) < ij_busy_pct;
  end

  assign dt_scr_gnt = scr_dt_req && !dt_busy;
  assign pt_scr_gnt = scr_pt_req && !pt_busy;
  assign dt_ij_gnt  = ij_dt_req && !ij_busy;
  assign pt_ij_gnt  = ij_pt_req && !ij_busy;

  function automatic logic [6:0] dt_syndrome(int word);
    return 7'(word * 5 + 3);
  endfunction

  function automatic logic [7:0] pt_syndrome(int word);
    return 8'(word * 11 + 7);
  endfunction

  logic [1:0] dt_flight = '0;
  int dt_flight_word[2];
  logic [1:0] pt_flight = '0;
  int pt_flight_word[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_flight <= '0;
      pt_flight <= '0;
    end else begin
      dt_flight <= {dt_flight[0], dt_scr_gnt};
      dt_flight_word[0] <= {scr_dt_row, scr_dt_bank};
      dt_flight_word[1] <= dt_flight_word[0];
      pt_flight <= {pt_flight[0], pt_scr_gnt};
      pt_flight_word[0] <= scr_pt_addr;
      pt_flight_word[1] <= pt_flight_word[0];
    end
  end

  int dt_rsp_kind;
  int pt_rsp_kind;

  always_comb begin
    dt_rsp_kind = dt_fault.exists(dt_flight_word[1]) ? dt_fault[dt_flight_word[1]] : 0;
    pt_rsp_kind = pt_fault.exists(pt_flight_word[1]) ? pt_fault[pt_flight_word[1]] : 0;
  end

  assign dt_scr_rsp = dt_flight[1];
  assign dt_scr_ce  = dt_flight[1] && dt_rsp_kind == 1;
  assign dt_scr_ue  = dt_flight[1] && dt_rsp_kind == 2;
  assign dt_scr_syn = dt_flight[1] ? dt_syndrome(dt_flight_word[1]) : 7'h7f;
  assign pt_scr_rsp = pt_flight[1];
  assign pt_scr_ce  = pt_flight[1] && pt_rsp_kind == 1;
  assign pt_scr_ue  = pt_flight[1] && pt_rsp_kind == 2;
  assign pt_scr_syn = pt_flight[1] ? pt_syndrome(pt_flight_word[1]) : 8'hff;

  // REFERENCE MODEL
  // Written from the register map and the scrubber and injection rules. It
  // follows the APB bus itself and checks every output in every cycle.
  typedef struct {
    bit en;
    int pos;
    int pass;
    int since;
    bit fix;
    bit bad;
    bit ev_valid;
    bit ev_ue;
    int ev_word;
    int ev_syn;
  } walk_t;

  walk_t dw, pw;
  int interval_m = 0;
  bit armed_m = 0;
  int array_m = 0;
  int index_m = 0;
  logic [71:0] mask_m = '0;
  logic [31:0] read_expect;
  bit read_pending = 0;
  longint cycle = 0;

  // Observations for the directed checks.
  longint dt_grants[$];
  longint pt_grants[$];
  longint arm_cycle = -1;
  longint fire_cycle = -1;
  int fire_array = -1;
  bit fire_changed = 0;
  int fires_seen[16];
  int pipe_flips = 0;
  int dt_events = 0;
  int pt_events = 0;

  function automatic bit in_range(int array, int index);
    case (array)
      PTCM: return index[15] == 0 && index[2:0] == 0;
      FBUF: return index < 8;
      PIPE:
      return index < 40 && (index / 8 == 0 ? index % 8 <= 4 : index % 8 >= 1 && index % 8 <= 4);
      SRF: return index < 32;
      VRF: return index < 128;
      ACC: return index < 64;
      DTCM: return index[1:0] == 0;
      STBUF: return index < 128 && index % 16 <= 9;
      CTRL: return index <= 18;
      default: return 0;
    endcase
  endfunction

  // An SB or LS target also needs an operation in its slot.
  function automatic bit stage_valid(int index);
    int stage = index % 8;
    bit valid;
    case (stage)
      0: valid = dec_v_r;
      1: valid = iss_v_e1;
      2: valid = iss_v_e2;
      3: valid = iss_v_e3;
      default: valid = iss_v_c;
    endcase
    if (index / 8 == 1) valid &= sc_slot_v[stage-1];
    if (index / 8 == 2) valid &= ls_slot_v[stage-1];
    return valid;
  endfunction

  function automatic logic [31:0] read_model(logic [11:0] addr);
    case (addr)
      SCRUB_CTRL: return {16'(interval_m), 14'd0, pw.en, dw.en};
      SCRUB_STAT:
      return {pw.bad, dw.bad, pw.fix, dw.fix, 2'd0, 10'(pw.pos >> 2), 2'd0, 14'(dw.pos)};
      SCRUB_PASS: return {16'(pw.pass), 16'(dw.pass)};
      INJ_ARRAY: return {16'd0, mask_m[71:64], 4'd0, 4'(array_m)};
      INJ_INDEX: return {16'd0, 16'(index_m)};
      INJ_MASK0: return mask_m[31:0];
      INJ_MASK1: return mask_m[63:32];
      INJ_ARM: return {31'd0, armed_m};
      default: return 32'd0;
    endcase
  endfunction

  // One walk in one cycle: request, grant order and the finding of a result.
  task automatic check_walk(inout walk_t w, input string name, input int words, input bit req,
                            input int word, input bit gnt, input bit rsp, input int kind,
                            input int rsp_word, input int syn, input bit ev_valid, input bit ev_ue,
                            input int ev_word, input int ev_syn);
    bit want_req = w.en && w.since >= interval_m;
    if (req !== want_req)
      fail($sformatf(
           "%s request %b, expected %b (since %0d, interval %0d)",
           name,
           req,
           want_req,
           w.since,
           interval_m
           ));
    if (req && word != w.pos)
      fail($sformatf("%s requests word %0d, expected %0d", name, word, w.pos));
    if (ev_valid !== w.ev_valid)
      fail($sformatf("%s event %b, expected %b", name, ev_valid, w.ev_valid));
    else if (ev_valid && (ev_ue !== w.ev_ue || ev_word != w.ev_word || ev_syn != w.ev_syn))
      fail($sformatf(
           "%s event ue %b word %0d syn %h, expected ue %b word %0d syn %h",
           name,
           ev_ue,
           ev_word,
           ev_syn,
           w.ev_ue,
           w.ev_word,
           w.ev_syn
           ));
    w.ev_valid = rsp && kind != 0;
    w.ev_ue = kind == 2;
    w.ev_word = rsp_word;
    w.ev_syn = syn;
    if (gnt && req) begin
      w.pos = (w.pos + 1) % words;
      if (w.pos == 0) w.pass = (w.pass + 1) % 65536;
      w.since = 0;
    end else if (w.since < 65535) begin
      w.since++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw = '{default: 0};
      pw = '{default: 0};
      interval_m = 0;
      armed_m = 0;
      array_m = 0;
      index_m = 0;
      mask_m = '0;
      read_pending = 0;
    end else begin
      automatic bit bus_write = psel && penable && pwrite;
      automatic bit want_fire;
      automatic bit want_par;
      automatic bit dt_fix_now;
      automatic bit dt_bad_now;
      automatic bit pt_fix_now;
      automatic bit pt_bad_now;
      automatic bit in = in_range(array_m, index_m);
      automatic bit want_dt_req = armed_m && in && array_m == DTCM;
      automatic bit want_pt_req = armed_m && in && array_m == PTCM;
      automatic bit [5:0] want_pulses;

      // APB READS
      if (psel && penable && !pwrite && read_pending) begin
        if (prdata !== read_expect)
          fail($sformatf("read %h: %h, expected %h", paddr, prdata, read_expect));
        read_pending = 0;
      end
      if (psel && !penable && !pwrite && paddr inside {SCRUB_CTRL, SCRUB_STAT, SCRUB_PASS,
          INJ_ARRAY, INJ_INDEX, INJ_MASK0, INJ_MASK1, INJ_ARM}) begin
        read_expect  = read_model(paddr);
        read_pending = 1;
      end

      // SCRUBBER
      if (dt_scr_gnt) dt_grants.push_back(cycle);
      if (pt_scr_gnt) pt_grants.push_back(cycle);
      if (scr_ev_valid[0]) dt_events++;
      if (scr_ev_valid[1]) pt_events++;
      dt_fix_now = dt_scr_rsp && dt_rsp_kind == 1;
      dt_bad_now = dt_scr_rsp && dt_rsp_kind == 2;
      pt_fix_now = pt_scr_rsp && pt_rsp_kind == 1;
      pt_bad_now = pt_scr_rsp && pt_rsp_kind == 2;
      check_walk(dw, "data", DWORDS, scr_dt_req, {scr_dt_row, scr_dt_bank}, dt_scr_gnt, dt_scr_rsp,
                 dt_rsp_kind, dt_flight_word[1], int'(dt_scr_syn), scr_ev_valid[0], scr_ev_ue[0],
                 int'(scr_ev_addr[15:0]) / 4, int'(scr_ev_syn[7:0]));
      check_walk(pw, "program", PWORDS, scr_pt_req, int'(scr_pt_addr), pt_scr_gnt, pt_scr_rsp,
                 pt_rsp_kind, pt_flight_word[1], int'(pt_scr_syn), scr_ev_valid[1], scr_ev_ue[1],
                 int'(scr_ev_addr[31:16]) / 8, int'(scr_ev_syn[15:8]));
      if (scr_ev_valid[0] && (scr_ev_addr[1:0] != 0 || scr_ev_syn[7]))
        fail("data event address or syndrome padding");
      if (scr_ev_valid[1] && scr_ev_addr[18:16] != 0) fail("program event address not aligned");

      // INJECTION
      case (array_m)
        PIPE: want_fire = armed_m && (!in || stage_valid(index_m));
        DTCM: want_fire = armed_m && (!in || dt_ij_gnt);
        PTCM: want_fire = armed_m && (!in || pt_ij_gnt);
        default: want_fire = armed_m;
      endcase
      want_par = want_fire && in && array_m == PIPE && mask_m != 0;
      want_pulses = {
        want_fire && in && array_m == SRF,
        want_fire && in && array_m == VRF,
        want_fire && in && array_m == ACC,
        want_fire && in && array_m == CTRL,
        want_fire && in && array_m == STBUF,
        want_fire && in && array_m == FBUF
      };
      if (ij_done !== want_fire) fail($sformatf("ij_done %b, expected %b", ij_done, want_fire));
      if (ij_par_fire !== want_par)
        fail($sformatf("ij_par_fire %b, expected %b", ij_par_fire, want_par));
      if ({ij_srf_fire, ij_vrf_fire, ij_acc_fire, ij_ctrl_fire, ij_sb_fire, ij_fbuf_fire} !==
          want_pulses)
        fail($sformatf(
             "fire pulses %b, expected %b",
             {
               ij_srf_fire, ij_vrf_fire, ij_acc_fire, ij_ctrl_fire, ij_sb_fire, ij_fbuf_fire
             },
             want_pulses
             ));
      if (ij_dt_req !== want_dt_req)
        fail($sformatf("ij_dt_req %b, expected %b", ij_dt_req, want_dt_req));
      if (want_dt_req && ({ij_dt_row, ij_dt_bank} != index_m / 4 || ij_dt_mask != mask_m[38:0]))
        fail($sformatf("data TCM injection at %h mask %h", {ij_dt_row, ij_dt_bank}, ij_dt_mask));
      if (ij_pt_req !== want_pt_req)
        fail($sformatf("ij_pt_req %b, expected %b", ij_pt_req, want_pt_req));
      if (want_pt_req && (ij_pt_addr != index_m / 8 || ij_pt_mask != mask_m))
        fail($sformatf("program TCM injection at %h mask %h", ij_pt_addr, ij_pt_mask));
      if (ij_done && (ij_array != 4'(array_m) || ij_index != 16'(index_m) || ij_mask != mask_m))
        fail("injection outputs differ from the registers");
      if (want_fire) begin
        fire_cycle   = cycle;
        fire_array   = array_m;
        fire_changed = in && (array_m != PIPE || mask_m != 0);
        fires_seen[array_m]++;
        if (want_par) pipe_flips++;
      end

      // REGISTER WRITES
      // The clear of a flag goes ahead of a finding in the same cycle.
      if (bus_write && paddr == SCRUB_CTRL) begin
        dw.en = pwdata[0];
        pw.en = pwdata[1];
        interval_m = pwdata[31:16];
        dw.fix = 0;
        dw.bad = 0;
        pw.fix = 0;
        pw.bad = 0;
      end
      if (bus_write && paddr == SCRUB_PASS) begin
        // A pass that ended in this cycle was already counted above, after the clear.
        dw.pass = (dt_scr_gnt && dw.pos == 0) ? 1 : 0;
        pw.pass = (pt_scr_gnt && pw.pos == 0) ? 1 : 0;
      end
      dw.fix |= dt_fix_now;
      dw.bad |= dt_bad_now;
      pw.fix |= pt_fix_now;
      pw.bad |= pt_bad_now;
      if (want_fire) armed_m = 0;
      if (bus_write) begin
        case (paddr)
          INJ_ARRAY: begin
            array_m = pwdata[3:0];
            mask_m[71:64] = pwdata[15:8];
          end
          INJ_INDEX: index_m = pwdata[15:0];
          INJ_MASK0: mask_m[31:0] = pwdata;
          INJ_MASK1: mask_m[63:32] = pwdata;
          INJ_ARM: begin
            armed_m   = pwdata[0];
            arm_cycle = cycle;
          end
          default:   ;
        endcase
      end
      cycle++;
    end
  end

  // APB TRANSFERS
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pslverr) fail($sformatf("PSLVERR on %s %h", write ? "write" : "read", addr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data);
    apb(1'b1, addr, data);
  endtask

  task automatic read(logic [11:0] addr);
    apb(1'b0, addr, 32'd0);
  endtask

  task automatic read_all();
    read(SCRUB_CTRL);
    read(SCRUB_STAT);
    read(SCRUB_PASS);
    read(INJ_ARRAY);
    read(INJ_INDEX);
    read(INJ_MASK0);
    read(INJ_MASK1);
    read(INJ_ARM);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // STAGE VALIDS
  int stage_pct = 0;

  always @(negedge clk) begin
    dec_v_r  = $urandom_range(99) < stage_pct;
    iss_v_e1 = $urandom_range(99) < stage_pct;
    iss_v_e2 = $urandom_range(99) < stage_pct;
    iss_v_e3 = $urandom_range(99) < stage_pct;
    iss_v_c  = $urandom_range(99) < stage_pct;
    foreach (sc_slot_v[k]) sc_slot_v[k] = $urandom_range(99) < stage_pct;
    foreach (ls_slot_v[k]) ls_slot_v[k] = $urandom_range(99) < stage_pct;
  end

  // DIRECTED CHECKS
  task automatic check_spacing(longint grants[$], int from, int gap, string name);
    for (int i = from + 1; i < grants.size(); i++)
      if (grants[i] - grants[i-1] != gap) begin
        fail($sformatf(
             "%s grants %0d cycles apart, expected %0d", name, grants[i] - grants[i-1], gap));
        break;
      end
  endtask

  task automatic arm_and_wait(int array, int index, logic [71:0] mask, int limit);
    int waited = 0;
    write(INJ_ARRAY, {16'd0, mask[71:64], 4'd0, 4'(array)});
    write(INJ_INDEX, 32'(index));
    write(INJ_MASK0, mask[31:0]);
    write(INJ_MASK1, mask[63:32]);
    fire_cycle = -1;
    write(INJ_ARM, 32'd1);
    while (armed_m && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (armed_m) fail($sformatf("injection into array %0d index %h never fired", array, index));
  endtask

  // TEST LISTS
  int gaps[4] = '{1, 2, 5, 17};
  int flop_arrays[6] = '{FBUF, SRF, VRF, ACC, STBUF, CTRL};
  logic [31:0] outside[16] = '{
      32'h0001_0009,
      32'h0002_0008,
      32'h0003_0005,
      32'h0003_0008,
      32'h0003_0028,
      32'h0004_0020,
      32'h0005_0080,
      32'h0006_0040,
      32'h0007_0002,
      32'h0008_000a,
      32'h0008_0080,
      32'h0009_0013,
      32'h0000_0000,
      32'h000c_0001,
      32'h000f_0000,
      32'h0001_8000
  };
  int parity_targets[21] = '{
      0,
      1,
      2,
      3,
      4,
      9,
      10,
      11,
      12,
      17,
      18,
      19,
      20,
      25,
      26,
      27,
      28,
      33,
      34,
      35,
      36
  };
  logic [11:0] registers[8] = '{
      SCRUB_CTRL,
      SCRUB_STAT,
      SCRUB_PASS,
      INJ_ARRAY,
      INJ_INDEX,
      INJ_MASK0,
      INJ_MASK1,
      INJ_ARM
  };

  initial begin
    int first;
    int held;
    if (!$value$plusargs("seed=%d", first)) first = 1;
    void'($urandom(first));

    repeat (3) @(negedge clk);
    if (scr_dt_req || scr_pt_req || ij_armed || ij_done || scr_ev_valid != 0)
      fail("outputs active in reset");
    rst_n = 1'b1;

    // RESET VALUES
    read_all();

    // ONE WORD PER CYCLE AT INTERVAL 0
    // Both walks with no competing traffic: a data pass takes 16,384 cycles
    // and a program pass 4,096.
    write(SCRUB_CTRL, 32'h0000_0003);
    first = dt_grants.size();
    idle(DWORDS + 40);
    write(SCRUB_CTRL, 32'h0000_0000);
    check_spacing(dt_grants, first, 1, "data");
    check_spacing(pt_grants, first, 1, "program");
    if (dw.pass != 1 || pw.pass != 4)
      fail($sformatf("passes %0d and %0d after one data pass", dw.pass, pw.pass));
    read_all();

    // SPACING
    foreach (gaps[k]) begin
      automatic int gap = gaps[k];
      write(SCRUB_CTRL, {16'(gap), 16'h0003});
      first = dt_grants.size() + 1;
      held  = pt_grants.size() + 1;
      idle(40 * (gap + 1));
      write(SCRUB_CTRL, {16'(gap), 16'h0000});
      check_spacing(dt_grants, first, gap + 1, "data");
      check_spacing(pt_grants, held, gap + 1, "program");
    end

    // RE-ENABLE
    // A stopped walk keeps its position and resumes there.
    write(SCRUB_CTRL, 32'h0003_0001);
    idle(57);
    write(SCRUB_CTRL, 32'h0003_0000);
    held = dw.pos;
    idle(300);
    read(SCRUB_STAT);
    if (dw.pos != held) fail("data position moved while stopped");
    first = dt_grants.size();
    write(SCRUB_CTRL, 32'h0000_0001);
    idle(20);
    write(SCRUB_CTRL, 32'h0000_0002);
    idle(20);
    write(SCRUB_CTRL, 32'h0000_0000);
    read_all();

    // BACKPRESSURE
    dt_busy_pct = 40;
    pt_busy_pct = 70;
    write(SCRUB_CTRL, 32'h0002_0003);
    idle(3000);
    write(SCRUB_CTRL, 32'h0000_0003);
    idle(2000);
    read_all();
    dt_busy_pct = 0;
    pt_busy_pct = 0;

    // FINDINGS
    // Planted ahead of the walks, with a flag clear that meets a finding.
    for (int i = 0; i < 40; i++) begin
      dt_fault[(dw.pos+10+7*i)%DWORDS] = 1 + (i % 3 == 2);
      pt_fault[(pw.pos+10+5*i)%PWORDS] = 1 + (i % 4 == 1);
    end
    for (int i = 0; i < 30; i++) begin
      idle($urandom_range(3, 25));
      read(SCRUB_STAT);
      if (i % 4 == 0) write(SCRUB_CTRL, 32'h0000_0003);
    end
    idle(400);
    read_all();
    if (dt_events < 40 || pt_events < 40)
      fail($sformatf("%0d data and %0d program findings seen", dt_events, pt_events));

    // CLEAR MEETS FINDING
    // The write of SCRUB_CTRL is swept across the cycle in which a finding
    // returns, so in one step both fall in the same cycle.
    for (int step = 0; step < 24; step++) begin
      dt_fault[(dw.pos+DWORDS-2+step%12)%DWORDS] = 1 + step / 12;
      pt_fault[(pw.pos+PWORDS-2+step%12)%PWORDS] = 2 - step / 12;
      write(SCRUB_CTRL, 32'h0000_0003);
      idle(16);
      read(SCRUB_STAT);
    end

    // PASS CLEAR
    write(SCRUB_PASS, 32'hffff_ffff);
    read(SCRUB_PASS);
    idle(DWORDS + 100);
    read_all();

    // PASS CLEAR MEETS WRAP
    // Swept across the cycle in which the program walk wraps, so in one step
    // the clear and the end of a pass fall together and the pass counts.
    for (int step = 0; step < 6; step++) begin
      while (pw.pos != PWORDS - 6 + step) @(negedge clk);
      write(SCRUB_PASS, 32'd0);
      read(SCRUB_PASS);
    end
    write(SCRUB_CTRL, 32'h0000_0000);
    idle(5);
    read_all();

    // INJECTION INTO FLOP ARRAYS
    // Each fires in the cycle after the access phase that arms it.
    foreach (flop_arrays[k]) begin
      automatic int array = flop_arrays[k];
      automatic
      int
      index = array == STBUF ? 16 * $urandom_range(
          7
      ) + $urandom_range(
          9
      ) : array == CTRL ? $urandom_range(
          18
      ) : $urandom_range(
          7
      );
      arm_and_wait(array, index, {$urandom, $urandom, $urandom}, 5);
      if (fire_cycle != arm_cycle + 1)
        fail($sformatf("array %0d fired %0d cycles after the arm", array, fire_cycle - arm_cycle));
      read_all();
    end

    // OUT OF RANGE AND NO TARGET
    foreach (outside[k]) begin
      automatic logic [31:0] pick = outside[k];
      arm_and_wait(pick[31:16], pick[15:0], 72'h1, 5);
      if (fire_cycle != arm_cycle + 1 || fire_changed)
        fail($sformatf("outside injection %h fired after %0d cycles", pick, fire_cycle - arm_cycle
             ));
    end

    // TCM INJECTION
    // The request waits for its grant, and the injection fires at the grant.
    ij_busy_pct = 60;
    for (int i = 0; i < 20; i++) begin
      arm_and_wait(DTCM, 4 * $urandom_range(16383), 72'h1 << $urandom_range(38), 200);
      arm_and_wait(PTCM, 8 * $urandom_range(4095), 72'h3 << $urandom_range(70), 200);
    end
    read_all();
    ij_busy_pct = 0;

    // ARM MEETS FIRING
    // A waiting TCM injection is granted in the access phase of a write to
    // INJ_ARM. The injection fires, and the write then decides what is armed.
    for (int value = 0; value < 2; value++) begin
      ij_busy_pct = 100;
      write(INJ_ARRAY, DTCM);
      write(INJ_INDEX, 32'h0000_1234);
      write(INJ_ARM, 1);
      idle(4);
      held = fires_seen[DTCM];
      fork
        write(INJ_ARM, value);
        begin
          @(negedge clk);
          #1 ij_busy_pct = 0;
        end
      join
      idle(4);
      if (fires_seen[DTCM] != held + 1 + value)
        fail($sformatf(
             "write of %0d to ARM at a firing gave %0d firings", value, fires_seen[DTCM] - held));
    end

    // PARITY REGISTERS
    // A parity injection waits for a cycle in which its stage holds a bundle.
    stage_pct = 30;
    foreach (parity_targets[k])
    arm_and_wait(PIPE, parity_targets[k], 72'h1 << $urandom_range(71), 200);
    arm_and_wait(PIPE, 12, 72'h0, 200);
    if (pipe_flips != 21) fail($sformatf("%0d parity flips, expected 21", pipe_flips));

    // DISARM
    stage_pct = 0;
    held = fires_seen[PIPE];
    write(INJ_ARRAY, PIPE);
    write(INJ_INDEX, 3);
    write(INJ_MASK0, 1);
    write(INJ_ARM, 1);
    idle(10);
    read(INJ_ARM);
    write(INJ_INDEX, 4);
    read(INJ_INDEX);
    write(INJ_ARM, 0);
    read(INJ_ARM);
    stage_pct = 100;
    idle(20);
    if (fires_seen[PIPE] != held) fail("a disarmed injection fired");
    stage_pct   = 0;

    // RANDOM TRAFFIC
    // Register writes, arms and scrubber settings at random, checked by the
    // model in every cycle.
    ij_busy_pct = 30;
    dt_busy_pct = 20;
    pt_busy_pct = 20;
    stage_pct   = 20;
    for (int i = 0; i < 1500; i++) begin
      automatic logic [11:0] addr = registers[$urandom_range(7)];
      automatic logic [31:0] data = $urandom;
      if (addr == SCRUB_CTRL) data[31:20] = 0;
      if (addr == INJ_ARRAY) data[3:0] = $urandom_range(11);
      if (addr == INJ_INDEX && $urandom_range(1)) data[15:0] = $urandom_range(40);
      if (addr == SCRUB_STAT || $urandom_range(2) == 0) read(addr);
      else write(addr, data);
      if ($urandom_range(3) == 0) idle($urandom_range(1, 6));
    end
    write(INJ_ARM, 0);
    for (int a = 1; a <= 9; a++)
    if (fires_seen[a] == 0) fail($sformatf("no injection into array %0d fired", a));

    // RESET IN MID-WALK
    write(SCRUB_CTRL, 32'h0000_0003);
    write(INJ_ARRAY, DTCM);
    ij_busy_pct = 100;
    write(INJ_ARM, 1);
    idle(7);
    #2 rst_n = 1'b0;
    idle(2);
    if (scr_dt_req || scr_pt_req || ij_dt_req || ij_armed) fail("requests survive reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    ij_busy_pct = 0;
    read_all();
    write(SCRUB_CTRL, 32'h0000_0003);
    idle(50);
    read_all();

    $display("%0d data and %0d program grants, %0d and %0d findings, %0d parity flips",
             dt_grants.size(), pt_grants.size(), dt_events, pt_events, pipe_flips);
    $display("injections fired per array: %p", fires_seen);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
