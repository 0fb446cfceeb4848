// AXI BURSTS
// Every beat carries its byte lanes and expected data from the memory image at the time the
// burst is queued, so a test must not queue a read of bytes that a queued write still owns.
localparam [1:0] AXI_FIXED = 2'd0;
localparam [1:0] AXI_INCR = 2'd1;
localparam [1:0] AXI_WRAP = 2'd2;

class axi_burst;
  bit write;
  logic [AXI_ID_W-1:0] id;
  logic [31:0] addr;
  int len;  // beats
  int size;  // log2 bytes
  logic [1:0] kind;
  logic [31:0] beat_addr[$];
  logic [7:0] lanes[$];
  logic [63:0] data[$];  // write data, or expected read data
  logic [7:0] strb[$];
  logic [1:0] resp[$];  // expected, one per read beat, one per write burst
  int beats_seen;
  longint addr_cycle;  // address handshake
  bit done;
endclass

axi_burst axi_aw_q[$];
axi_burst axi_w_q[$];
axi_burst axi_b_q[$];
axi_burst axi_ar_q[$];
axi_burst axi_r_q[$];

int axi_errors = 0;
int axi_gap_pct = 0;  // chance of an idle cycle before each VALID
int axi_stall_pct = 0;  // chance of RREADY or BREADY low in a cycle
bit axi_check_data = 1;

// WAIT RECORDER
int axi_wait_aw[$];  // only for an address with no burst of its own direction open
int axi_wait_w[$];
int axi_wait_ar[$];
int axi_wait_r[$];  // address handshake to first beat, then beat to beat while ready
int axi_wait_b[$];  // last write beat to response
longint axi_bytes_read = 0;
longint axi_bytes_written = 0;

function automatic void axi_clear_waits();
  axi_wait_aw.delete();
  axi_wait_w.delete();
  axi_wait_ar.delete();
  axi_wait_r.delete();
  axi_wait_b.delete();
  axi_bytes_read = 0;
  axi_bytes_written = 0;
endfunction

function automatic int axi_max(int values[$]);
  int result = 0;
  /* verilator unroll_disable */
  foreach (values[i]) if (values[i] > result) result = values[i];
  return result;
endfunction

function automatic void axi_fail(string text);
  if (axi_errors == 0) fail($sformatf("axi: %s", text));
  else $display("[%0d] axi: %s", cycle, text);
  axi_errors++;
endfunction

// ADDRESS MAP AND MEMORY IMAGE
// The data TCM image is the model data memory and the program TCM image is the model program
// memory, one syllable per entry. Poisoned words are the ones the model was told about.
function automatic int axi_target(logic [31:0] addr);
  if (addr < LDSP_AXI_DTCM_SIZE) return 1;
  if (addr >= LDSP_AXI_PTCM_BASE && addr < LDSP_AXI_PTCM_BASE + LDSP_AXI_PTCM_SIZE) return 2;
  return 0;
endfunction

function automatic logic [7:0] image_byte(logic [31:0] addr);
  int offset;
  if (axi_target(addr) == 1) return iss_dmem[addr[15:0]];
  offset = int'(addr - LDSP_AXI_PTCM_BASE);
  return iss_pmem[offset>>2][8*(offset%4)+:8];
endfunction

function automatic void image_write(logic [31:0] addr, logic [7:0] value);
  int offset;
  if (axi_target(addr) == 1) begin
    iss_dmem[addr[15:0]] = value;
    return;
  end
  offset = int'(addr - LDSP_AXI_PTCM_BASE);
  iss_pmem[offset>>2][8*(offset%4)+:8] = value;
endfunction

function automatic bit image_poisoned(logic [31:0] addr);
  logic [71:0] mask;
  int k = 32;
  if (axi_target(addr) == 1) mask = {33'h0, iss_dword_flip[addr[15:2]]};
  else begin
    mask = iss_pword_flip[int'(addr-LDSP_AXI_PTCM_BASE)>>3];
    k = 64;
  end
  return flip_syndrome(k, mask) != 0 && !syndrome_correctable(k, flip_syndrome(k, mask));
endfunction

// A write that covers the code word, or a read-modify-write of a correctable one, leaves a
// clean word. A read-modify-write of an uncorrectable one merges into the data as read and
// leaves the poison code on the check bits.
function automatic void image_rewrite(logic [31:0] addr, bit full);
  if (axi_target(addr) == 1) begin
    int word = addr[15:2];
    if (!full && image_poisoned(addr)) begin
      /* verilator unroll_disable */
      for (int k = 0; k < 4; k++) iss_dmem[4*word+k] ^= iss_dword_flip[word][8*k+:8];
      iss_dword_flip[word] = {7'h64, 32'h0};
    end else iss_dword_flip[word] = '0;
  end else begin
    int word = int'(addr - LDSP_AXI_PTCM_BASE) >> 3;
    if (!full && image_poisoned(addr)) begin
      /* verilator unroll_disable */
      for (int k = 0; k < 2; k++) iss_pmem[2*word+k] ^= iss_pword_flip[word][32*k+:32];
      iss_pword_flip[word] = {8'h5b, 64'h0};
    end else iss_pword_flip[word] = '0;
  end
endfunction

// BEAT ADDRESSES AND LANES
function automatic void axi_plan(axi_burst burst);
  int bytes = 1 << burst.size;
  logic [31:0] span = bytes * burst.len;
  logic [31:0] wrap_low = (burst.addr / span) * span;
  logic [31:0] at = burst.addr;
  burst.beat_addr.delete();
  burst.lanes.delete();
  /* verilator unroll_disable */
  for (int n = 0; n < burst.len; n++) begin
    int low = at % 8;
    int high = ((at / bytes) * bytes) % 8 + bytes - 1;
    logic [7:0] mask = '0;
    /* verilator unroll_disable */
    for (int lane = low; lane <= high; lane++) mask[lane] = 1'b1;
    burst.beat_addr.push_back(at);
    burst.lanes.push_back(mask);
    if (burst.kind == AXI_FIXED) continue;
    at = (at / bytes) * bytes + bytes;
    if (burst.kind == AXI_WRAP && at >= wrap_low + span) at = wrap_low;
  end
endfunction

// QUEUEING
function automatic axi_burst axi_new(bit write, logic [31:0] addr, int len, int size,
                                     logic [1:0] kind);
  axi_burst burst = new;
  burst.write = write;
  burst.id = AXI_ID_W'($urandom);
  burst.addr = addr;
  burst.len = len;
  burst.size = size;
  burst.kind = kind;
  axi_plan(burst);
  return burst;
endfunction

function automatic void axi_queue_write(axi_burst burst);
  logic [1:0] resp = LDSP_RESP_OKAY;
  if (axi_target(burst.addr) == 0) resp = LDSP_RESP_DECERR;
  /* verilator unroll_disable */
  foreach (burst.beat_addr[n]) begin
    logic [31:0] base = {burst.beat_addr[n][31:3], 3'b000};
    logic [7:0] strb = burst.strb[n] & burst.lanes[n];
    burst.strb[n] = strb;
    if (resp == LDSP_RESP_DECERR) continue;
    /* verilator unroll_disable */
    for (int part = 0; part < 2; part++) begin
      logic [31:0] addr = base + 4 * part;
      bit touched = (axi_target(addr) == 1) ? strb[4*part+:4] != 0 : part == 0;
      bit full = (axi_target(addr) == 1) ? strb[4*part+:4] == 4'hf : strb == 8'hff;
      if (!touched) continue;
      if (!full && image_poisoned(addr)) resp = LDSP_RESP_SLVERR;
      image_rewrite(addr, full);
    end
    /* verilator unroll_disable */
    for (int lane = 0; lane < 8; lane++)
    if (strb[lane]) image_write(base + lane, burst.data[n][8*lane+:8]);
  end
  burst.resp.push_back(resp);
  axi_aw_q.push_back(burst);
  axi_w_q.push_back(burst);
endfunction

function automatic void axi_queue_read(axi_burst burst);
  burst.data.delete();
  burst.resp.delete();
  /* verilator unroll_disable */
  foreach (burst.beat_addr[n]) begin
    logic [31:0] base = {burst.beat_addr[n][31:3], 3'b000};
    logic [63:0] value = '0;
    logic [1:0] resp = LDSP_RESP_OKAY;
    if (axi_target(burst.addr) == 0) resp = LDSP_RESP_DECERR;
    else
      for (int lane = 0; lane < 8; lane++) begin
        value[8*lane+:8] = image_byte(base + lane);
        if (image_poisoned(base + lane)) resp = LDSP_RESP_SLVERR;
      end
    burst.data.push_back(value);
    burst.resp.push_back(resp);
  end
  axi_ar_q.push_back(burst);
endfunction

// Random data and strobes inside the lanes of every beat. Of the beats, full_pct keep every
// lane.
function automatic axi_burst axi_write(logic [31:0] addr, int len, int size, logic [1:0] kind,
                                       int full_pct = 100);
  axi_burst burst = axi_new(1'b1, addr, len, size, kind);
  /* verilator unroll_disable */
  foreach (burst.lanes[n]) begin
    burst.data.push_back({$urandom, $urandom});
    burst.strb.push_back(($urandom_range(99) < full_pct) ? 8'hff : 8'($urandom));
  end
  axi_queue_write(burst);
  return burst;
endfunction

function automatic axi_burst axi_read(logic [31:0] addr, int len, int size, logic [1:0] kind);
  axi_burst burst = axi_new(1'b0, addr, len, size, kind);
  axi_queue_read(burst);
  return burst;
endfunction

function automatic bit axi_idle();
  return axi_aw_q.size() == 0 && axi_w_q.size() == 0 && axi_b_q.size() == 0 &&
      axi_ar_q.size() == 0 && axi_r_q.size() == 0;
endfunction

task automatic axi_wait_idle(int limit = 20000);
  int waited = 0;
  while (!axi_idle() && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!axi_idle()) axi_fail($sformatf("bursts still open after %0d cycles", limit));
endtask

// Drops every queued burst and every VALID, for a reset in mid-burst.
task automatic axi_abort();
  axi_aw_q.delete();
  axi_w_q.delete();
  axi_b_q.delete();
  axi_ar_q.delete();
  axi_r_q.delete();
  s_axi_awvalid = 1'b0;
  s_axi_wvalid = 1'b0;
  s_axi_arvalid = 1'b0;
endtask

// CHANNEL DRIVERS
// Signals change 1 ns after a rising edge and handshakes are sampled at the edge.
task automatic axi_gap();
  while ($urandom_range(99) < axi_gap_pct) @(posedge clk);
  #1;
endtask

initial begin : axi_aw_driver
  forever begin
    axi_burst burst;
    int waited;
    bit alone;
    @(posedge clk);
    if (axi_aw_q.size() == 0 || !rst_n) continue;
    burst = axi_aw_q[0];
    axi_gap();
    if (axi_aw_q.size() == 0 || axi_aw_q[0] != burst) continue;
    s_axi_awid = burst.id;
    s_axi_awaddr = burst.addr;
    s_axi_awlen = 8'(burst.len - 1);
    s_axi_awsize = 3'(burst.size);
    s_axi_awburst = burst.kind;
    s_axi_awvalid = 1'b1;
    alone = axi_b_q.size() == 0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(s_axi_awready === 1'b1) && s_axi_awvalid);
    if (!s_axi_awvalid) continue;
    if (alone) axi_wait_aw.push_back(waited - 1);
    axi_b_q.push_back(burst);
    void'(axi_aw_q.pop_front());
    #1;
    s_axi_awvalid = 1'b0;
  end
end

initial begin : axi_w_driver
  forever begin
    axi_burst burst;
    bit aborted;
    @(posedge clk);
    if (axi_w_q.size() == 0 || !rst_n) continue;
    burst = axi_w_q[0];
    aborted = 0;
    /* verilator unroll_disable */
    for (int n = 0; n < burst.len && !aborted; n++) begin
      int waited;
      waited = 0;
      axi_gap();
      if (axi_w_q.size() == 0 || axi_w_q[0] != burst) begin
        aborted = 1;
        break;
      end
      s_axi_wdata = burst.data[n];
      s_axi_wstrb = burst.strb[n];
      s_axi_wlast = (n == burst.len - 1);
      s_axi_wvalid = 1'b1;
      do begin
        @(posedge clk);
        waited++;
      end while (!(s_axi_wready === 1'b1) && s_axi_wvalid);
      if (!s_axi_wvalid) aborted = 1;
      else axi_wait_w.push_back(waited - 1);
      #1;
      s_axi_wvalid = 1'b0;
    end
    if (aborted) continue;
    axi_bytes_written += 8 * burst.len;
    void'(axi_w_q.pop_front());
  end
end

initial begin : axi_ar_driver
  forever begin
    axi_burst burst;
    int waited;
    bit alone;
    @(posedge clk);
    if (axi_ar_q.size() == 0 || !rst_n) continue;
    burst = axi_ar_q[0];
    axi_gap();
    if (axi_ar_q.size() == 0 || axi_ar_q[0] != burst) continue;
    s_axi_arid = burst.id;
    s_axi_araddr = burst.addr;
    s_axi_arlen = 8'(burst.len - 1);
    s_axi_arsize = 3'(burst.size);
    s_axi_arburst = burst.kind;
    s_axi_arvalid = 1'b1;
    alone = axi_r_q.size() == 0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(s_axi_arready === 1'b1) && s_axi_arvalid);
    if (!s_axi_arvalid) continue;
    if (alone) axi_wait_ar.push_back(waited - 1);
    burst.addr_cycle = cycle;
    axi_r_q.push_back(burst);
    void'(axi_ar_q.pop_front());
    #1;
    s_axi_arvalid = 1'b0;
  end
end

// RESPONSE MONITORS
longint axi_r_last_cycle = 0;
longint axi_w_last_cycle = 0;

always @(posedge clk) begin : axi_r_monitor
  if (rst_n) begin
    if (s_axi_rvalid === 1'b1 && s_axi_rready) begin
      if (axi_r_q.size() == 0) begin
        axi_fail("read beat with no burst open");
      end else begin
        axi_burst burst;
        int n;
        longint mark;
        burst = axi_r_q[0];
        n = burst.beats_seen;
        mark = (burst.addr_cycle > axi_r_last_cycle) ? burst.addr_cycle : axi_r_last_cycle;
        axi_wait_r.push_back(int'(cycle - mark) - 1);
        axi_r_last_cycle <= cycle;
        if (s_axi_rid !== burst.id)
          axi_fail($sformatf("read %08h beat %0d: RID %0h, expected %0h", burst.addr, n, s_axi_rid,
                             burst.id));
        if (s_axi_rresp !== burst.resp[n])
          axi_fail($sformatf("read %08h beat %0d at %08h: RRESP %0d, expected %0d", burst.addr, n,
                             burst.beat_addr[n], s_axi_rresp, burst.resp[n]));
        if (s_axi_rlast !== (n == burst.len - 1))
          axi_fail($sformatf("read %08h beat %0d: RLAST %0b", burst.addr, n, s_axi_rlast));
        if (axi_check_data && burst.resp[n] != LDSP_RESP_SLVERR)
          for (int lane = 0; lane < 8; lane++)
          if (burst.lanes[n][lane] && s_axi_rdata[8*lane+:8] !== burst.data[n][8*lane+:8]) begin
            axi_fail($sformatf("read %08h beat %0d at %08h: data %016h, expected %016h lanes %02h",
                               burst.addr, n, burst.beat_addr[n], s_axi_rdata, burst.data[n],
                               burst.lanes[n]));
            break;
          end
        burst.beats_seen++;
        axi_bytes_read += 8;
        if (burst.beats_seen == burst.len) begin
          burst.done = 1;
          void'(axi_r_q.pop_front());
        end
      end
    end
  end
end

always @(posedge clk) begin : axi_b_monitor
  if (rst_n && s_axi_wvalid && s_axi_wready && s_axi_wlast) axi_w_last_cycle <= cycle;
  if (rst_n && s_axi_bvalid === 1'b1 && s_axi_bready) begin
    if (axi_b_q.size() == 0) begin
      axi_fail("write response with no burst open");
    end else begin
      axi_burst burst;
      burst = axi_b_q[0];
      axi_wait_b.push_back(int'(cycle - axi_w_last_cycle) - 1);
      if (s_axi_bid !== burst.id)
        axi_fail($sformatf("write %08h: BID %0h, expected %0h", burst.addr, s_axi_bid, burst.id));
      if (s_axi_bresp !== burst.resp[0])
        axi_fail($sformatf("write %08h: BRESP %0d, expected %0d", burst.addr, s_axi_bresp,
                           burst.resp[0]));
      burst.done = 1;
      void'(axi_b_q.pop_front());
    end
  end
end

// READY BACK-PRESSURE
always @(posedge clk) begin : axi_ready_driver
  #1;
  s_axi_rready = ($urandom_range(99) >= axi_stall_pct);
  s_axi_bready = ($urandom_range(99) >= axi_stall_pct);
end
