`timescale 1ns / 1ps

module ldsp_axi_tb;

  localparam int ID_W = 4;
  localparam byte ERR_NONE = 0;
  localparam byte ERR_CE_LOW = 1;
  localparam byte ERR_CE_HIGH = 2;
  localparam byte ERR_UE = 3;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] WRAP = 2'b10;
  localparam logic [3:0] ARR_PTCM = 4'd1;
  localparam logic [3:0] ARR_DTCM = 4'd7;
  localparam int KIND_NONE = 0;
  localparam int KIND_DT = 1;
  localparam int KIND_PT = 2;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI SIGNALS
  logic [ID_W-1:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = '0;
  logic [1:0] awburst = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [63:0] wdata = '0;
  logic [7:0] wstrb = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [ID_W-1:0] arid = '0;
  logic [31:0] araddr = '0;
  logic [7:0] arlen = '0;
  logic [2:0] arsize = '0;
  logic [1:0] arburst = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;

  // TCM PORTS
  logic pt_req, pt_we, pt_gnt, pt_rsp, pt_ce, pt_ue;
  logic [11:0] pt_addr;
  logic [63:0] pt_wdata, pt_rdata;
  logic [7:0] pt_wstrb, pt_syn;
  logic dt_req, dt_we, dt_gnt, dt_rsp, dt_ce, dt_ue;
  logic [12:0] dt_addr;
  logic [63:0] dt_wdata, dt_rdata;
  logic [ 7:0] dt_wstrb;
  logic [13:0] dt_syn;
  logic err_valid, err_ue;
  logic [ 3:0] err_array;
  logic [31:0] err_addr;
  logic [ 7:0] err_syn;

  ldsp_axi #(
      .AXI_ID_W(ID_W)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_rst_n   (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .axi_pt_req   (pt_req),
      .axi_pt_we    (pt_we),
      .axi_pt_addr  (pt_addr),
      .axi_pt_wdata (pt_wdata),
      .axi_pt_wstrb (pt_wstrb),
      .pt_dma_gnt   (pt_gnt),
      .pt_dma_rsp   (pt_rsp),
      .pt_dma_rdata (pt_rdata),
      .pt_dma_ce    (pt_ce),
      .pt_dma_ue    (pt_ue),
      .pt_dma_syn   (pt_syn),
      .axi_dt_req   (dt_req),
      .axi_dt_we    (dt_we),
      .axi_dt_addr  (dt_addr),
      .axi_dt_wdata (dt_wdata),
      .axi_dt_wstrb (dt_wstrb),
      .dt_dma_gnt   (dt_gnt),
      .dt_dma_rsp   (dt_rsp),
      .dt_dma_rdata (dt_rdata),
      .dt_dma_ce    (dt_ce),
      .dt_dma_ue    (dt_ue),
      .dt_dma_syn   (dt_syn),
      .axi_err_valid(err_valid),
      .axi_err_ue   (err_ue),
      .axi_err_array(err_array),
      .axi_err_addr (err_addr),
      .axi_err_syn  (err_syn)
  );

  ldsp_axi_tcm_model #(
      .ADDR_W(13),
      .SYN_W (14)
  ) u_dt_tcm (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (dt_req),
      .we   (dt_we),
      .addr (dt_addr),
      .wdata(dt_wdata),
      .wstrb(dt_wstrb),
      .gnt  (dt_gnt),
      .rsp  (dt_rsp),
      .rdata(dt_rdata),
      .ce   (dt_ce),
      .ue   (dt_ue),
      .syn  (dt_syn)
  );

  ldsp_axi_tcm_model #(
      .ADDR_W(12),
      .SYN_W (8)
  ) u_pt_tcm (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pt_req),
      .we   (pt_we),
      .addr (pt_addr),
      .wdata(pt_wdata),
      .wstrb(pt_wstrb),
      .gnt  (pt_gnt),
      .rsp  (pt_rsp),
      .rdata(pt_rdata),
      .ce   (pt_ce),
      .ue   (pt_ue),
      .syn  (pt_syn)
  );

  // BURSTS
  class burst_c;
    logic [ID_W-1:0] id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [63:0] data[$];
    logic [7:0] strb[$];
    int beat = 0;
  endclass

  // REFERENCE STATE
  logic [63:0] dt_ref[8192];
  logic [63:0] pt_ref[4096];
  byte dt_err[8192];
  byte pt_err[4096];
  burst_c rd_expect[$];
  burst_c wr_expect[$];
  int expected_events[logic [44:0]];
  int errors = 0;
  logic abort = 1'b0;
  int active = 0;

  // TRAFFIC SHAPE
  int valid_gap_max = 3;
  int rready_percent = 70;
  int bready_percent = 70;

  // MEASUREMENTS AND COVERAGE
  longint r_fire_cycles[$];
  longint w_fire_cycles[$];
  int cover_type_size[3][4];
  int cover_narrow = 0;
  int cover_unaligned = 0;
  int cover_decerr_rd = 0;
  int cover_decerr_wr = 0;
  int cover_slverr_rd = 0;
  int cover_slverr_wr = 0;
  int cover_events = 0;
  int cover_rd_beats = 0;
  int cover_wr_beats = 0;
  int cover_wrap_turn = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, text);
  endfunction

  // REFERENCE ADDRESS RULES
  function automatic int beat_bytes(burst_c b);
    return 1 << ((b.size > 3) ? 3 : b.size);
  endfunction

  function automatic logic [31:0] beat_addr(burst_c b, int index);
    int bytes = beat_bytes(b);
    longint aligned = b.addr - (b.addr % bytes);
    longint total = bytes * (int'(b.len) + 1);
    longint lower;
    longint next;
    if (b.burst == FIXED || index == 0) return b.addr;
    if (b.burst == WRAP) begin
      lower = (b.addr / total) * total;
      next  = aligned + index * bytes;
      while (next >= lower + total) next -= total;
      return next[31:0];
    end
    next = aligned + index * bytes;
    return next[31:0];
  endfunction

  function automatic logic [7:0] lane_mask(burst_c b, int index);
    logic [31:0] addr = beat_addr(b, index);
    int bytes = beat_bytes(b);
    int first = addr % 8;
    int stop = (addr % 8) - (addr % bytes) + bytes;
    logic [7:0] mask = '0;
    for (int lane = first; lane < stop; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  function automatic int region(logic [31:0] addr, output int word);
    word = 0;
    if (addr < 32'h0001_0000) begin
      word = addr[15:3];
      return KIND_DT;
    end
    if (addr >= 32'h0002_0000 && addr < 32'h0002_8000) begin
      word = addr[14:3];
      return KIND_PT;
    end
    return KIND_NONE;
  endfunction

  function automatic void expect_event(int kind, int word, byte error);
    logic [31:0] addr;
    logic [ 7:0] syn;
    logic [13:0] dt_syndrome;
    logic [ 3:0] array;
    if (kind == KIND_DT) begin
      dt_syndrome = u_dt_tcm.syndrome(word, error);
      array = ARR_DTCM;
      addr = word * 8;
      syn = {1'b0, dt_syndrome[6:0]};
      if (dt_syndrome[6:0] == 7'd0) begin
        addr += 4;
        syn = {1'b0, dt_syndrome[13:7]};
      end
    end else begin
      array = ARR_PTCM;
      addr  = word * 8;  // program address, as fetch errors log it
      syn   = u_pt_tcm.syndrome(word, error);
    end
    expected_events[{error==ERR_UE, array, addr, syn}]++;
  endfunction

  // READ DATA CHECK
  task automatic check_read_beat();
    burst_c b;
    int word;
    int kind;
    logic [31:0] addr;
    logic [63:0] expected = 64'd0;
    logic [1:0] resp = OKAY;
    byte error = ERR_NONE;
    r_fire_cycles.push_back(cycle);
    if (rd_expect.size() == 0) begin
      fail("read data with no open read burst");
      return;
    end
    b = rd_expect[0];
    addr = beat_addr(b, b.beat);
    kind = region(addr, word);
    if (kind == KIND_NONE) begin
      resp = DECERR;
      cover_decerr_rd++;
    end else begin
      error = (kind == KIND_DT) ? dt_err[word] : pt_err[word];
      expected = (kind == KIND_DT) ? dt_ref[word] : pt_ref[word];
      if (error == ERR_UE) begin
        resp = SLVERR;
        cover_slverr_rd++;
      end
      if (error != ERR_NONE) expect_event(kind, word, error);
    end
    if (rid !== b.id) fail($sformatf("RID %h, expected %h", rid, b.id));
    if (rresp !== resp) fail($sformatf("RRESP %0d at %h, expected %0d", rresp, addr, resp));
    if (resp != SLVERR && rdata !== expected)
      fail($sformatf("RDATA %h at %h, expected %h", rdata, addr, expected));
    if (rlast !== (b.beat == int'(b.len)))
      fail($sformatf("RLAST %b on beat %0d of %0d", rlast, b.beat, b.len + 1));
    cover_rd_beats++;
    b.beat++;
    if (b.beat > int'(b.len)) void'(rd_expect.pop_front());
  endtask

  always @(negedge clk) begin
    rready = ($urandom_range(99) < rready_percent);
    #1;
    if (rst_n && rvalid && rready) check_read_beat();
  end

  // WRITE RESPONSE CHECK
  // The reference memory takes a burst when its response arrives; bursts finish
  // in order, and reads never overlap words that writes in flight can touch.
  task automatic check_write_response();
    burst_c b;
    logic [1:0] worst = OKAY;
    if (wr_expect.size() == 0) begin
      fail("write response with no open write burst");
      return;
    end
    b = wr_expect.pop_front();
    for (int index = 0; index <= int'(b.len); index++) begin
      int word;
      logic [31:0] addr;
      int kind;
      logic [7:0] strobes;
      logic [63:0] merged;
      byte error;
      logic [1:0] resp;
      addr = beat_addr(b, index);
      kind = region(addr, word);
      strobes = b.strb[index] & lane_mask(b, index);
      resp = OKAY;
      cover_wr_beats++;
      if (kind == KIND_NONE) begin
        resp = DECERR;
        cover_decerr_wr++;
      end else begin
        merged = (kind == KIND_DT) ? dt_ref[word] : pt_ref[word];
        error  = (kind == KIND_DT) ? dt_err[word] : pt_err[word];
        for (int lane = 0; lane < 8; lane++)
        if (strobes[lane]) merged[8*lane+:8] = b.data[index][8*lane+:8];
        if (strobes != 8'hff && error == ERR_UE) begin
          resp = SLVERR;
          cover_slverr_wr++;
          // The program TCM logs its own poisoned writes.
          if (kind == KIND_DT) expect_event(kind, word, ERR_UE);
        end else begin
          error = ERR_NONE;
        end
        if (kind == KIND_DT) begin
          dt_ref[word] = merged;
          dt_err[word] = error;
        end else begin
          pt_ref[word] = merged;
          pt_err[word] = error;
        end
      end
      if (resp > worst) worst = resp;
    end
    if (bid !== b.id) fail($sformatf("BID %h, expected %h", bid, b.id));
    if (bresp !== worst)
      fail($sformatf("BRESP %0d for burst at %h, expected %0d", bresp, b.addr, worst));
  endtask

  always @(negedge clk) begin
    bready = ($urandom_range(99) < bready_percent);
    #1;
    if (rst_n && bvalid && bready) check_write_response();
  end

  // ERROR EVENT CHECK
  // An event can come before the beat that explains it reaches the checker, so
  // events are matched as counts when a phase ends.
  always @(negedge clk) begin
    if (rst_n && err_valid) begin
      cover_events++;
      expected_events[{err_ue, err_array, err_addr, err_syn}]--;
    end
  end

  // READY STAYS LOW IN RESET
  always @(negedge clk) begin
    if (!rst_n && (arready || awready || wready || rvalid || bvalid))
      fail("ready or valid asserted during reset");
  end

  // DRIVERS
  task automatic drive_address(burst_c b, bit write);
    repeat ($urandom_range(valid_gap_max)) @(negedge clk);
    if (abort) return;
    if (write) begin
      {awid, awaddr, awlen, awsize, awburst} = {b.id, b.addr, b.len, b.size, b.burst};
      awvalid = 1'b1;
      wr_expect.push_back(b);
    end else begin
      {arid, araddr, arlen, arsize, arburst} = {b.id, b.addr, b.len, b.size, b.burst};
      arvalid = 1'b1;
      rd_expect.push_back(b);
    end
    forever begin
      #1;
      if (abort || (write ? awready : arready)) break;
      @(negedge clk);
    end
    @(negedge clk);
    if (write) awvalid = 1'b0;
    else arvalid = 1'b0;
  endtask

  task automatic drive_w(burst_c b);
    for (int index = 0; index <= int'(b.len); index++) begin
      repeat ($urandom_range(valid_gap_max)) @(negedge clk);
      if (abort) return;
      wdata  = b.data[index];
      wstrb  = b.strb[index];
      wlast  = (index == int'(b.len));
      wvalid = 1'b1;
      forever begin
        #1;
        if (abort || wready) break;
        @(negedge clk);
      end
      if (!abort) w_fire_cycles.push_back(cycle);
      @(negedge clk);
      wvalid = 1'b0;
    end
  endtask

  // Runs both lists at once and waits for every response.
  task automatic run_bursts(burst_c reads[$], burst_c writes[$]);
    active += 3;
    fork
      begin
        foreach (reads[i]) if (!abort) drive_address(reads[i], 1'b0);
        active--;
      end
      begin
        foreach (writes[i]) if (!abort) drive_address(writes[i], 1'b1);
        active--;
      end
      begin
        foreach (writes[i]) if (!abort) drive_w(writes[i]);
        active--;
      end
    join
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      if (abort || (rd_expect.size() == 0 && wr_expect.size() == 0)) break;
      @(negedge clk);
    end
    if (!abort && (rd_expect.size() != 0 || wr_expect.size() != 0))
      fail($sformatf(
           "timeout with %0d read and %0d write bursts open", rd_expect.size(), wr_expect.size()));
  endtask

  // BURST BUILDERS
  function automatic burst_c make_burst(logic [31:0] addr, logic [1:0] burst, int size, int len);
    burst_c b = new();
    b.id    = ID_W'($urandom);
    b.addr  = addr;
    b.burst = burst;
    b.size  = 3'(size);
    b.len   = 8'(len);
    for (int index = 0; index <= len; index++) begin
      b.data.push_back({$urandom, $urandom});
      case ($urandom_range(
          3
      ))
        0: b.strb.push_back(8'(1 << $urandom_range(7)));
        1: b.strb.push_back(8'($urandom));
        default: b.strb.push_back(8'hff);
      endcase
    end
    if (burst != FIXED && addr % (1 << size) != 0) cover_unaligned++;
    return b;
  endfunction

  // Random burst inside one 4 KiB page of [base, base + bytes).
  function automatic burst_c random_burst(logic [31:0] base, int bytes);
    int size = $urandom_range(3);
    int len;
    logic [1:0] burst;
    int span;
    int page;
    int offset;
    case ($urandom_range(
        3
    ))
      0: burst = FIXED;
      1: burst = WRAP;
      default: burst = INCR;
    endcase
    case (burst)
      WRAP: len = (2 << $urandom_range(3)) - 1;
      FIXED: len = $urandom_range(7);
      default: len = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(15);
    endcase
    span   = (burst == FIXED) ? (1 << size) : (len + 1) << size;
    page   = $urandom_range(bytes / 4096 - 1);
    offset = $urandom_range((4096 - span) >> size) << size;
    if (burst == WRAP) offset = offset - (offset % span) + ($urandom_range(len) << size);
    else if ($urandom_range(3) == 0) offset += $urandom_range((1 << size) - 1);
    if (offset + span > 4096 && burst != WRAP) offset = 4096 - span;
    return make_burst(base + page * 4096 + offset, burst, size, len);
  endfunction

  function automatic burst_c unmapped_burst();
    logic [31:0] bases[4] = '{32'h0001_0000, 32'h0002_8000, 32'h8000_0000, 32'hffff_f000};
    return random_burst(bases[$urandom_range(3)], 4096);
  endfunction

  function automatic void note_cover(burst_c b);
    cover_type_size[b.burst][b.size]++;
    if (b.size < 3) cover_narrow++;
    if (b.burst == WRAP && beat_addr(b, int'(b.len)) < beat_addr(b, 0)) cover_wrap_turn++;
  endfunction

  // REFERENCE SYNC
  task automatic sync_reference();
    for (int word = 0; word < 8192; word++) begin
      dt_ref[word] = u_dt_tcm.mem[word];
      dt_err[word] = u_dt_tcm.err[word];
    end
    for (int word = 0; word < 4096; word++) begin
      pt_ref[word] = u_pt_tcm.mem[word];
      pt_err[word] = u_pt_tcm.err[word];
    end
  endtask

  task automatic inject(int kind, int word, byte error);
    if (kind == KIND_DT) begin
      u_dt_tcm.err[word] = error;
      dt_err[word] = error;
    end else begin
      u_pt_tcm.err[word] = error;
      pt_err[word] = error;
    end
  endtask

  // PHASE END CHECKS
  task automatic check_phase(string name);
    repeat (4) @(negedge clk);
    foreach (expected_events[key]) begin
      if (expected_events[key] > 0)
        fail($sformatf(
             "%s: %0d missing error events ue %b array %0d addr %h syn %h",
             name,
             expected_events[key],
             key[44],
             key[43:40],
             key[39:8],
             key[7:0]
             ));
      else if (expected_events[key] < 0)
        fail($sformatf(
             "%s: %0d unexpected error events ue %b array %0d addr %h syn %h",
             name,
             -expected_events[key],
             key[44],
             key[43:40],
             key[39:8],
             key[7:0]
             ));
    end
    expected_events.delete();
    for (int word = 0; word < 8192; word++) begin
      if (dt_err[word] != ERR_UE && u_dt_tcm.mem[word] !== dt_ref[word])
        fail($sformatf(
             "%s: DTCM word %0d holds %h, expected %h", name, word, u_dt_tcm.mem[word], dt_ref[word]
             ));
    end
    for (int word = 0; word < 4096; word++) begin
      if (pt_err[word] != ERR_UE && u_pt_tcm.mem[word] !== pt_ref[word])
        fail($sformatf(
             "%s: PTCM word %0d holds %h, expected %h", name, word, u_pt_tcm.mem[word], pt_ref[word]
             ));
    end
    $display("%s done at cycle %0d, %0d errors so far", name, cycle, errors);
  endtask

  task automatic set_grants(int percent);
    u_dt_tcm.grant_percent = percent;
    u_pt_tcm.grant_percent = percent;
  endtask

  // DIRECTED CASES
  task automatic directed_phase();
    burst_c none[$];
    burst_c one[$];
    logic [31:0] bases[2] = '{32'h0000_0000, 32'h0002_0000};
    // Narrow and unaligned single beats at every size and offset.
    foreach (bases[target]) begin
      for (int size = 0; size < 4; size++) begin
        for (int offset = 0; offset < 8; offset++) begin
          burst_c b = make_burst(bases[target] + 32'h100 + offset, INCR, size, 0);
          b.strb[0] = 8'hff;
          note_cover(b);
          one = '{b};
          run_bursts(none, one);
          b = make_burst(bases[target] + 32'h100 + offset, INCR, size, 0);
          note_cover(b);
          one = '{b};
          run_bursts(one, none);
        end
      end
    end
    // Wrapping bursts of every length and size, started mid-window.
    foreach (bases[target]) begin
      for (int size = 0; size < 4; size++) begin
        for (int len = 1; len < 16; len = 2 * len + 1) begin
          logic [31:0] start = bases[target] + 32'h400 + (((len + 1) / 2) << size);
          burst_c b = make_burst(start, WRAP, size, len);
          note_cover(b);
          one = '{b};
          run_bursts(none, one);
          b = make_burst(start, WRAP, size, len);
          note_cover(b);
          one = '{b};
          run_bursts(one, none);
        end
      end
    end
    // Fixed bursts that merge strobes into one word.
    foreach (bases[target]) begin
      burst_c b = make_burst(bases[target] + 32'h800, FIXED, 3, 7);
      for (int index = 0; index < 8; index++) b.strb[index] = 8'(1 << index);
      note_cover(b);
      one = '{b};
      run_bursts(none, one);
      b = make_burst(bases[target] + 32'h800, FIXED, 3, 3);
      note_cover(b);
      one = '{b};
      run_bursts(one, none);
    end
    // Longest bursts.
    foreach (bases[target]) begin
      burst_c b = make_burst(bases[target] + 32'h1000, INCR, 3, 255);
      note_cover(b);
      one = '{b};
      run_bursts(none, one);
      b = make_burst(bases[target] + 32'h1000, INCR, 3, 255);
      note_cover(b);
      one = '{b};
      run_bursts(one, none);
    end
    // Unmapped addresses, and a burst that runs off the end of the data TCM.
    begin
      logic [31:0] holes[5] = '{
          32'h0001_0000,
          32'h0001_fff8,
          32'h0002_8000,
          32'h8000_0000,
          32'hffff_fff8
      };
      foreach (holes[i]) begin
        burst_c b = make_burst(holes[i], INCR, 3, 0);
        note_cover(b);
        one = '{b};
        run_bursts(one, none);
        b   = make_burst(holes[i], INCR, 3, 0);
        one = '{b};
        run_bursts(none, one);
      end
      begin
        burst_c b = make_burst(32'h0000_ffe0, INCR, 3, 7);
        one = '{b};
        run_bursts(one, none);
        b   = make_burst(32'h0000_ffe0, INCR, 3, 7);
        one = '{b};
        run_bursts(none, one);
      end
    end
    // Injected errors: correctable and uncorrectable reads, partial and full writes.
    begin
      inject(KIND_DT, 16'h0300 >> 3, ERR_CE_LOW);
      inject(KIND_DT, 16'h0308 >> 3, ERR_CE_HIGH);
      inject(KIND_DT, 16'h0310 >> 3, ERR_UE);
      inject(KIND_PT, 12'h060, ERR_CE_LOW);
      inject(KIND_PT, 12'h061, ERR_UE);
      one = '{make_burst(32'h0000_0300, INCR, 3, 2)};
      run_bursts(one, none);
      one = '{make_burst(32'h0002_0300, INCR, 3, 1)};
      run_bursts(one, none);
      begin
        burst_c b = make_burst(32'h0000_0310, INCR, 3, 0);
        b.strb[0] = 8'h0f;
        one = '{b};
        run_bursts(none, one);
        b = make_burst(32'h0002_0308, INCR, 3, 0);
        b.strb[0] = 8'hf0;
        one = '{b};
        run_bursts(none, one);
        b = make_burst(32'h0002_0308, INCR, 3, 0);
        b.strb[0] = 8'hff;
        one = '{b};
        run_bursts(none, one);
        one = '{make_burst(32'h0002_0308, INCR, 3, 0)};
        run_bursts(one, none);
      end
    end
  endtask

  // RANDOM TRAFFIC
  // Writes use the low half of each TCM and reads the high half, so responses
  // never depend on the order of read and write beats.
  task automatic random_phase(int bursts);
    burst_c reads [$];
    burst_c writes[$];
    for (int word = 4096; word < 8192; word++) begin
      if ($urandom_range(49) == 0) inject(KIND_DT, word, byte'($urandom_range(1, 3)));
    end
    for (int word = 2048; word < 4096; word++) begin
      if ($urandom_range(49) == 0)
        inject(KIND_PT, word, ($urandom_range(1) == 0) ? ERR_CE_LOW : ERR_UE);
    end
    for (int word = 0; word < 4096; word++) begin
      if ($urandom_range(99) == 0) inject(KIND_DT, word, byte'($urandom_range(1, 3)));
    end
    for (int word = 0; word < 2048; word++) begin
      if ($urandom_range(99) == 0) inject(KIND_PT, word, ERR_UE);
    end
    for (int i = 0; i < bursts; i++) begin
      burst_c b;
      case ($urandom_range(
          4
      ))
        0, 1: b = random_burst(32'h0000_8000, 32'h8000);
        2, 3: b = random_burst(32'h0002_4000, 32'h4000);
        default: b = unmapped_burst();
      endcase
      note_cover(b);
      reads.push_back(b);
      case ($urandom_range(
          4
      ))
        0, 1: b = random_burst(32'h0000_0000, 32'h8000);
        2, 3: b = random_burst(32'h0002_0000, 32'h4000);
        default: b = unmapped_burst();
      endcase
      note_cover(b);
      writes.push_back(b);
    end
    run_bursts(reads, writes);
  endtask

  // THROUGHPUT
  function automatic longint span(ref longint fires[$]);
    if (fires.size() == 0) return -1;
    return fires[fires.size()-1] - fires[0];
  endfunction

  task automatic throughput_phase();
    burst_c none[$];
    burst_c reads[$];
    burst_c writes[$];
    longint read_span;
    longint write_span;
    set_grants(100);
    valid_gap_max  = 0;
    rready_percent = 100;
    bready_percent = 100;

    // One long read, then one long write.
    r_fire_cycles.delete();
    reads = '{make_burst(32'h0000_4000, INCR, 3, 255)};
    run_bursts(reads, none);
    read_span = span(r_fire_cycles);
    w_fire_cycles.delete();
    writes = '{make_burst(32'h0002_2000, INCR, 3, 255)};
    run_bursts(none, writes);
    write_span = span(w_fire_cycles);
    $display("throughput: 256-beat read in %0d cycles, 256-beat write in %0d cycles",
             read_span + 1, write_span + 1);
    if (read_span != 255 || write_span != 255) fail("long bursts do not reach one beat per cycle");

    // Reads and writes at once on different TCMs.
    r_fire_cycles.delete();
    w_fire_cycles.delete();
    reads  = '{make_burst(32'h0002_5000, INCR, 3, 255)};
    writes = '{make_burst(32'h0000_2000, INCR, 3, 255)};
    run_bursts(reads, writes);
    read_span  = span(r_fire_cycles);
    write_span = span(w_fire_cycles);
    $display("throughput: read and write on separate TCMs in %0d and %0d cycles", read_span + 1,
             write_span + 1);
    if (read_span != 255 || write_span != 255)
      fail("concurrent channels do not reach one beat per cycle");

    // Single-beat bursts back to back.
    r_fire_cycles.delete();
    reads.delete();
    for (int i = 0; i < 32; i++) reads.push_back(make_burst(32'h0000_c000 + 8 * i, INCR, 3, 0));
    w_fire_cycles.delete();
    writes.delete();
    for (int i = 0; i < 32; i++) writes.push_back(make_burst(32'h0002_1000 + 8 * i, INCR, 3, 0));
    run_bursts(reads, writes);
    read_span  = span(r_fire_cycles);
    write_span = span(w_fire_cycles);
    $display("throughput: 32 single-beat reads in %0d cycles, 32 single-beat writes in %0d cycles",
             read_span + 1, write_span + 1);
    if (read_span != 31 || write_span != 31) fail("single-beat bursts do not reach one per cycle");

    // Both channels on one TCM share it fairly.
    r_fire_cycles.delete();
    w_fire_cycles.delete();
    reads  = '{make_burst(32'h0000_9000, INCR, 3, 127)};
    writes = '{make_burst(32'h0000_1000, INCR, 3, 127)};
    run_bursts(reads, writes);
    read_span  = span(r_fire_cycles);
    write_span = span(w_fire_cycles);
    $display("throughput: read and write on one TCM in %0d and %0d cycles", read_span + 1,
             write_span + 1);
    if (read_span > 260 || write_span > 260 || read_span < 200 || write_span < 200)
      fail("one TCM is not shared evenly between the channels");

    valid_gap_max  = 3;
    rready_percent = 70;
    bready_percent = 70;
  endtask

  // RESET IN MID-BURST
  task automatic reset_phase();
    burst_c reads [$];
    burst_c writes[$];
    for (int i = 0; i < 20; i++) begin
      reads.push_back(random_burst(32'h0000_8000, 32'h8000));
      writes.push_back(random_burst(32'h0002_0000, 32'h4000));
    end
    fork
      run_bursts(reads, writes);
    join_none
    repeat ($urandom_range(40, 120)) @(posedge clk);
    #2;
    if (rd_expect.size() == 0 && wr_expect.size() == 0) fail("no burst open when reset came");
    rst_n   = 1'b0;
    abort   = 1'b1;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    wait (active == 0);
    repeat (3) @(negedge clk);
    rd_expect.delete();
    wr_expect.delete();
    expected_events.delete();
    sync_reference();

    // A read and a write offered in the first cycle after reset.
    abort = 1'b0;
    rst_n = 1'b1;
    reads = '{make_burst(32'h0000_a000, INCR, 3, 3)};
    writes = '{make_burst(32'h0002_3000, INCR, 2, 3)};
    valid_gap_max = 0;
    run_bursts(reads, writes);
    valid_gap_max = 3;
    check_phase("first transfer after reset");
  endtask

  // MAIN
  initial begin
    int bursts;
    bursts = 300;
    void'($value$plusargs("bursts=%d", bursts));
    repeat (3) @(negedge clk);
    sync_reference();
    rst_n = 1'b1;

    set_grants(60);
    directed_phase();
    check_phase("directed");

    set_grants(40);
    random_phase(bursts);
    check_phase("random, slow grants");

    set_grants(90);
    random_phase(bursts);
    check_phase("random, fast grants");

    throughput_phase();
    check_phase("throughput");

    set_grants(70);
    reset_phase();

    // COVERAGE
    for (int burst = 0; burst < 3; burst++)
    for (int size = 0; size < 4; size++)
    if (cover_type_size[burst][size] == 0)
      fail($sformatf("no burst of type %0d size %0d", burst, size));
    if (cover_narrow == 0 || cover_unaligned == 0 || cover_wrap_turn == 0)
      fail("narrow, unaligned or wrapping bursts not covered");
    if (cover_decerr_rd == 0 || cover_decerr_wr == 0 || cover_slverr_rd == 0
        || cover_slverr_wr == 0 || cover_events == 0)
      fail("error responses not covered");
    $display("covered: %0d read beats, %0d write beats, %0d DECERR, %0d SLVERR, %0d events",
             cover_rd_beats, cover_wr_beats, cover_decerr_rd + cover_decerr_wr,
             cover_slverr_rd + cover_slverr_wr, cover_events);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #50ms;
    $display("FAIL");
    $fatal(1, "watchdog expired");
  end

endmodule
