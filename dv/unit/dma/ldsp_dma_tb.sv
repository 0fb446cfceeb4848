`timescale 1ns / 1ps

module ldsp_dma_tb;

  localparam int ID_W = 4;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] WRAP = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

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
  logic [3:0] err_array;
  logic [31:0] err_addr;
  logic [7:0] err_syn;

  // COMPETING TRAFFIC
  logic fe_req = 1'b0;
  logic fe_redirect = 1'b0;
  logic [10:0] fe_line = '0;
  logic core_req = 1'b0;
  logic [15:0] core_bank = '0;
  logic [159:0] core_row = '0;
  logic core_win;
  logic core_req_e1 = 1'b0;
  logic [15:0] core_bank_e1 = '0;
  logic pt_poison_ev;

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

  ldsp_ptcm u_ptcm (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_req_f1     (fe_req),
      .fe_redirect_f1(fe_redirect),
      .fe_replay_f1  (1'b0),
      .fe_line_f1    (fe_line),
      .fe_row_f1     (fe_line[10:1] + {9'd0, fe_line[0]}),
      .fe_seq_odd_f1 (fe_line[0]),
      .pt_gnt_f1     (),
      .pt_line0_f2   (),
      .pt_line1_f2   (),
      .cm_replay     (1'b0),
      .axi_pt_req    (pt_req),
      .axi_pt_we     (pt_we),
      .axi_pt_addr   (pt_addr),
      .axi_pt_wdata  (pt_wdata),
      .axi_pt_wstrb  (pt_wstrb),
      .pt_dma_gnt    (pt_gnt),
      .pt_dma_rsp    (pt_rsp),
      .pt_dma_rdata  (pt_rdata),
      .pt_dma_ce     (pt_ce),
      .pt_dma_ue     (pt_ue),
      .pt_dma_syn    (pt_syn),
      .pt_poison_ev  (pt_poison_ev),
      .pt_poison_addr(),
      .pt_poison_syn (),
      .rp_pt_req     (1'b0),
      .rp_pt_addr    (12'd0),
      .pt_rp_gnt     (),
      .ij_pt_req     (1'b0),
      .ij_pt_addr    (12'd0),
      .ij_pt_mask    (72'd0),
      .pt_ij_gnt     (),
      .scr_pt_req    (1'b0),
      .scr_pt_addr   (12'd0),
      .pt_scr_gnt    (),
      .pt_scr_rsp    (),
      .pt_scr_ce     (),
      .pt_scr_ue     (),
      .pt_scr_syn    ()
  );

  ldsp_dtcm u_dtcm (
      .clk             (clk),
      .rst_n           (rst_n),
      .ls_core_req_r   (core_req),
      .ls_core_bank_r  (core_bank),
      .dt_core_win_r   (core_win),
      .ls_core_req_e1  (core_req_e1),
      .ls_sb_wait_e1   (1'b0),
      .ls_core_bank_e1 (core_bank_e1),
      .ls_core_row_e1  (core_row),
      .dt_core_gnt_e1  (),
      .dt_rdata_e2     (),
      .ls_drn_next_req (1'b0),
      .ls_drn_next_bank(16'd0),
      .ls_drn_next_part(16'd0),
      .ls_drn_req      (1'b0),
      .ls_drn_urgent   (1'b0),
      .ls_drn_bank     (16'd0),
      .ls_drn_row      (160'd0),
      .ls_drn_code     (624'd0),
      .ls_drn_part     (16'd0),
      .ls_drn_bmask    (64'd0),
      .dt_drn_gnt      (),
      .dt_rmw_ev       (),
      .dt_rmw_ue       (),
      .dt_rmw_addr     (),
      .dt_rmw_syn      (),
      .axi_dt_req      (dt_req),
      .axi_dt_we       (dt_we),
      .axi_dt_addr     (dt_addr),
      .axi_dt_wdata    (dt_wdata),
      .axi_dt_wstrb    (dt_wstrb),
      .dt_dma_gnt      (dt_gnt),
      .dt_dma_rsp      (dt_rsp),
      .dt_dma_rdata    (dt_rdata),
      .dt_dma_ce       (dt_ce),
      .dt_dma_ue       (dt_ue),
      .dt_dma_syn      (dt_syn),
      .rp_dt_req       (1'b0),
      .rp_dt_bank      (4'd0),
      .rp_dt_row       (10'd0),
      .dt_rp_gnt       (),
      .ij_dt_req       (1'b0),
      .ij_dt_bank      (4'd0),
      .ij_dt_row       (10'd0),
      .ij_dt_mask      (39'd0),
      .dt_ij_gnt       (),
      .scr_dt_req      (1'b0),
      .scr_dt_bank     (4'd0),
      .scr_dt_row      (10'd0),
      .dt_scr_gnt      (),
      .dt_scr_rsp      (),
      .dt_scr_ce       (),
      .dt_scr_ue       (),
      .dt_scr_syn      (),
      .cm_replay       (1'b0),
      .cm_rep_bank     (16'd0)
  );

  int errors = 0;
  logic [7:0] ref_bytes[logic [31:0]];
  logic [44:0] events[$];
  int poison_events = 0;
  int busy_percent = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0t: %s", $time, text);
  endfunction

  // Fetch and core reads compete for the TCM banks at random. A core read asks for its
  // banks a cycle before it reads them, as the load-store unit does from R, and reads
  // them only when it won.
  always @(posedge clk) begin
    core_req_e1  <= core_req && core_win;
    core_bank_e1 <= core_bank;
  end

  always @(negedge clk) begin
    fe_req      = ($urandom_range(99) < busy_percent);
    fe_redirect = fe_req && $urandom_range(1);  // fetch never redirects without a request
    fe_line     = 11'($urandom);
    core_req    = ($urandom_range(99) < busy_percent);
    core_bank   = 16'($urandom);
    core_row    = {5{$urandom}};
  end

  always @(negedge clk) begin
    if (rst_n && err_valid) events.push_back({err_ue, err_array, err_addr, err_syn});
    if (rst_n && pt_poison_ev) poison_events++;
  end

  // REFERENCE ADDRESSING
  function automatic logic [31:0] beat_addr(logic [31:0] addr, logic [1:0] burst, int size, int len,
                                            int index);
    longint bytes = 1 << size;
    longint aligned = addr - (addr % bytes);
    longint total = bytes * (len + 1);
    longint lower = (addr / total) * total;
    longint next = aligned + index * bytes;
    if (burst == FIXED || index == 0) return addr;
    if (burst == WRAP) while (next >= lower + total) next -= total;
    return next[31:0];
  endfunction

  function automatic bit mapped(logic [31:0] addr);
    return addr < 32'h0001_0000 || (addr >= 32'h0002_0000 && addr < 32'h0002_8000);
  endfunction

  // BUS TASKS
  localparam int CHANNEL_AW = 0;
  localparam int CHANNEL_W = 1;
  localparam int CHANNEL_AR = 2;

  task automatic handshake(int channel);
    case (channel)
      CHANNEL_AW: awvalid = 1'b1;
      CHANNEL_W: wvalid = 1'b1;
      default: arvalid = 1'b1;
    endcase
    forever begin
      #1;
      if (channel == CHANNEL_AW ? awready : channel == CHANNEL_W ? wready : arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    case (channel)
      CHANNEL_AW: awvalid = 1'b0;
      CHANNEL_W: wvalid = 1'b0;
      default: arvalid = 1'b0;
    endcase
  endtask

  task automatic write_burst(logic [31:0] addr, logic [1:0] burst, int size, int len,
                             logic [63:0] data[$], logic [7:0] strb[$], logic [1:0] expected);
    logic [ID_W-1:0] id = ID_W'($urandom);
    {awid, awaddr, awburst, awsize, awlen} = {id, addr, burst, 3'(size), 8'(len)};
    fork
      handshake(CHANNEL_AW);
      for (int index = 0; index <= len; index++) begin
        {wdata, wstrb, wlast} = {data[index], strb[index], index == len};
        handshake(CHANNEL_W);
      end
    join
    bready = 1'b1;
    forever begin
      #1;
      if (bvalid) break;
      @(negedge clk);
    end
    if (bid !== id || bresp !== expected)
      fail($sformatf(
           "write at %h: BID %h BRESP %0d, expected %h %0d", addr, bid, bresp, id, expected));
    @(negedge clk);
    bready = 1'b0;

    // REFERENCE UPDATE
    for (int index = 0; index <= len; index++) begin
      logic [31:0] beat = beat_addr(addr, burst, size, len, index);
      logic [31:0] word = beat & ~32'd7;
      int first = beat % 8;
      int stop = (beat % 8) - (beat % (1 << size)) + (1 << size);
      for (int lane = first; lane < stop; lane++)
      if (strb[index][lane] && mapped(word)) ref_bytes[word+lane] = data[index][8*lane+:8];
    end
  endtask

  task automatic read_burst(logic [31:0] addr, logic [1:0] burst, int size, int len,
                            logic [1:0] expected);
    logic [ID_W-1:0] id = ID_W'($urandom);
    {arid, araddr, arburst, arsize, arlen} = {id, addr, burst, 3'(size), 8'(len)};
    handshake(CHANNEL_AR);
    for (int index = 0; index <= len; index++) begin
      logic [31:0] word = beat_addr(addr, burst, size, len, index) & ~32'd7;
      logic [63:0] reference = '0;
      rready = ($urandom_range(3) != 0);
      forever begin
        #1;
        if (rvalid && rready) break;
        @(negedge clk);
        rready = ($urandom_range(3) != 0);
      end
      for (int lane = 0; lane < 8; lane++)
      if (mapped(word)) reference[8*lane+:8] = ref_bytes[word+lane];
      if (rid !== id || rresp !== expected || rlast !== (index == len))
        fail($sformatf(
             "read at %h beat %0d: RID %h RRESP %0d RLAST %b", addr, index, rid, rresp, rlast));
      else if (expected == OKAY && rdata !== reference)
        fail($sformatf("read of word %h: %h, expected %h", word, rdata, reference));
      @(negedge clk);
      rready = 1'b0;
    end
  endtask

  function automatic void random_beats(int len, bit full, ref logic [63:0] data[$],
                                       ref logic [7:0] strb[$]);
    data.delete();
    strb.delete();
    for (int index = 0; index <= len; index++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(full ? 8'hff : 8'($urandom));
    end
  endfunction

  task automatic expect_event(logic ue, logic [3:0] array, logic [31:0] addr, logic [7:0] syn);
    logic [44:0] key = {ue, array, addr, syn};
    repeat (4) @(negedge clk);
    if (events.size() != 1 || events[0] !== key)
      fail(
          $sformatf(
          "%0d events, first %h, expected %h", events.size(), events.size() ? events[0] : 45'd0, key
          ));
    events.delete();
  endtask

  initial begin
    logic [63:0] data[$];
    logic [ 7:0] strb[$];
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // FILL BOTH TCMS
    for (int block = 0; block < 32; block++) begin
      random_beats(255, 1'b1, data, strb);
      write_burst(32'h0000_0000 + block * 2048, INCR, 3, 255, data, strb, OKAY);
    end
    for (int block = 0; block < 16; block++) begin
      random_beats(255, 1'b1, data, strb);
      write_burst(32'h0002_0000 + block * 2048, INCR, 3, 255, data, strb, OKAY);
    end
    for (int block = 0; block < 32; block++) read_burst(block * 2048, INCR, 3, 255, OKAY);
    for (int block = 0; block < 16; block++)
    read_burst(32'h0002_0000 + block * 2048, INCR, 3, 255, OKAY);
    if (events.size() != 0) fail("error events while filling");
    $display("fill done at %0t, %0d errors", $time, errors);

    // RANDOM BURSTS WITH COMPETING TRAFFIC
    busy_percent = 50;
    for (int i = 0; i < 400; i++) begin
      automatic int size = $urandom_range(3);
      automatic
      logic [1:0]
      burst = ($urandom_range(
          2
      ) == 0) ? WRAP : ($urandom_range(
          1
      ) ? INCR : FIXED);
      automatic int len = (burst == WRAP) ? (2 << $urandom_range(3)) - 1 : $urandom_range(15);
      automatic logic [31:0] base = $urandom_range(1) ? 32'h0000_0000 : 32'h0002_0000;
      automatic
      logic [31:0]
      addr = base + ($urandom_range(
          base == 0 ? 16'hf000 : 16'h7000
      ) & ~32'h7f) + ($urandom_range(
          31
      ) << size);
      random_beats(len, 1'b0, data, strb);
      if ($urandom_range(1)) write_burst(addr, burst, size, len, data, strb, OKAY);
      else read_burst(addr, burst, size, len, OKAY);
    end
    // READS AND WRITES AT ONCE
    // Writes go to the low half of a TCM and reads to the high half.
    for (int i = 0; i < 200; i++) begin
      automatic logic [31:0] write_base = $urandom_range(1) ? 32'h0000_0000 : 32'h0002_0000;
      automatic logic [31:0] read_base = $urandom_range(1) ? 32'h0000_8000 : 32'h0002_4000;
      automatic int write_len = $urandom_range(31);
      automatic int read_len = $urandom_range(31);
      random_beats(write_len, $urandom_range(1), data, strb);
      fork
        write_burst(write_base + ($urandom_range(16'h3e00) & ~32'h7), INCR, 3, write_len, data,
                    strb, OKAY);
        read_burst(read_base + ($urandom_range(16'h3e00) & ~32'h7), INCR, 3, read_len, OKAY);
      join
    end
    if (events.size() != 0) fail("error events in clean traffic");
    $display("random bursts done at %0t, %0d errors", $time, errors);
    busy_percent = 0;

    // UNMAPPED
    random_beats(0, 1'b1, data, strb);
    write_burst(32'h0001_0000, INCR, 3, 0, data, strb, DECERR);
    read_burst(32'h0002_8000, INCR, 3, 0, DECERR);

    // SINGLE FLIPS ARE CORRECTED AND LOGGED
    // DTCM byte 0x100 is bank 0 row 4; program word 0x40 is bank 0 row 16, word 0.
    // Data bit 0 has the column 0x07 in both codes.
    u_dtcm.g_bank[0].u_bank.u_data.g_1024x32.u_macro.mem[4][0] ^= 1'b1;
    read_burst(32'h0000_0100, INCR, 3, 0, OKAY);
    expect_event(1'b0, 4'd7, 32'h0000_0100, 8'h07);

    // THE WORD THAT DMA FOUND CORRECTABLE IS REWRITTEN
    repeat (4) @(negedge clk);
    if (u_dtcm.g_bank[0].u_bank.u_data.g_1024x32.u_macro.mem[4] !==
        {ref_bytes[32'h103], ref_bytes[32'h102], ref_bytes[32'h101], ref_bytes[32'h100]})
      fail("correctable word not rewritten after the DMA read");
    read_burst(32'h0000_0100, INCR, 3, 0, OKAY);
    repeat (4) @(negedge clk);
    if (events.size() != 0) fail("rewritten word still reads correctable");
    events.delete();
    u_ptcm.g_bank[0].u_word0.g_1024x64.u_macro.mem[16][0] ^= 1'b1;
    read_burst(32'h0002_0200, INCR, 3, 0, OKAY);
    expect_event(1'b0, 4'd1, 32'h0000_0200, 8'h07);

    // DOUBLE FLIPS ARE UNCORRECTABLE
    // Data bits 4 and 5 give 0x13 ^ 0x15 in the DTCM code; bits 0 and 1 give
    // 0x07 ^ 0x0b in the program code.
    u_dtcm.g_bank[1].u_bank.u_data.g_1024x32.u_macro.mem[8][5:4] ^= 2'b11;
    read_burst(32'h0000_0204, INCR, 2, 0, SLVERR);
    expect_event(1'b1, 4'd7, 32'h0000_0204, 8'h06);
    random_beats(0, 1'b0, data, strb);
    strb[0] = 8'h30;
    write_burst(32'h0000_0200, INCR, 3, 0, data, strb, SLVERR);
    expect_event(1'b1, 4'd7, 32'h0000_0204, 8'h06);
    u_ptcm.g_bank[0].u_word1.g_1024x64.u_macro.mem[16][1:0] ^= 2'b11;
    read_burst(32'h0002_0208, INCR, 3, 0, SLVERR);
    expect_event(1'b1, 4'd1, 32'h0000_0208, 8'h0c);
    strb[0] = 8'h0f;
    write_burst(32'h0002_0208, INCR, 3, 0, data, strb, SLVERR);
    repeat (4) @(negedge clk);
    if (events.size() != 0) fail("program TCM poisoned write logged by the AXI slave");
    if (poison_events != 1) fail($sformatf("%0d program TCM poison events", poison_events));

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #20ms;
    $display("FAIL");
    $fatal(1, "watchdog expired");
  end

endmodule
