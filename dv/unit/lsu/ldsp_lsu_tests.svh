// Directed and random sequences for the load-store testbench.

// VECTOR ACCESSES AT EVERY HALFWORD OFFSET
task automatic test_vector_offsets();
  for (int off = 0; off < 64; off += 2) begin
    logic [31:0] addr = 32'h1000 + 32'(off) * 65;
    addr[0] = 1'b0;
    push(make_op(LDSP_LS_VST, addr, random_data()));
    push(make_op(LDSP_LS_VLD, addr, '0));
    push(make_op(LDSP_LS_VLD, addr - 2, '0));
    push(make_op(LDSP_LS_LW, addr & ~32'd3, '0));
    push(make_op(LDSP_LS_LH, addr + 30, '0));
  end
  drain_all();
endtask

// SCALAR ACCESSES OF EVERY SIZE AND BYTE OFFSET
task automatic test_scalar_sizes();
  logic [3:0] ops[8] = '{
      LDSP_LS_SB,
      LDSP_LS_SH,
      LDSP_LS_SW,
      LDSP_LS_LB,
      LDSP_LS_LBU,
      LDSP_LS_LH,
      LDSP_LS_LHU,
      LDSP_LS_LW
  };
  for (int off = 0; off < 8; off++) begin
    foreach (ops[k]) begin
      push(make_op(ops[k], 32'h2000 + 32'(off) + 32'(k) * 8, random_data()));
    end
  end
  for (int off = 0; off < 16; off++) begin
    push(make_op(LDSP_LS_SB, 32'h2100 + 32'(off), random_data()));
    push(make_op(LDSP_LS_LW, 32'h2100 + 32'(off & ~3), '0));
  end
  drain_all();
endtask

// STORES FOLLOWED BY OVERLAPPING LOADS
task automatic test_overlap();
  bubble_percent = 0;
  for (int i = 0; i < 200; i++) begin
    logic [31:0] addr = 32'h2800 + 32'($urandom_range(0, 255));
    logic [3:0] store_ops[4] = '{LDSP_LS_SB, LDSP_LS_SH, LDSP_LS_SW, LDSP_LS_VST};
    logic [3:0] load_ops[6] = '{
        LDSP_LS_LB,
        LDSP_LS_LBU,
        LDSP_LS_LH,
        LDSP_LS_LHU,
        LDSP_LS_LW,
        LDSP_LS_VLD
    };
    logic [3:0] st = store_ops[$urandom_range(0, 3)];
    logic [3:0] ld = load_ops[$urandom_range(0, 5)];
    logic [31:0] st_addr = addr & ~32'(op_bytes(st) == 32 ? 1 : op_bytes(st) - 1);
    logic [31:0] ld_addr = st_addr + 32'($urandom_range(0, 8)) - 4;
    ld_addr = ld_addr & ~32'(op_bytes(ld) == 32 ? 1 : op_bytes(ld) - 1);
    push(make_op(st, st_addr, random_data()));
    push(make_op(ld, ld_addr, '0));
  end
  drain_all();
  bubble_percent = 20;
endtask

// BACK-TO-BACK ODD-HALFWORD VECTOR STORES FILL THE BUFFER
task automatic test_fill();
  bubble_percent = 0;
  for (int i = 0; i < 24; i++) push(make_op(LDSP_LS_VST, 32'h3002 + 32'(i) * 36, random_data()));
  for (int i = 0; i < 24; i++) push(make_op(LDSP_LS_VLD, 32'h3002 + 32'(i) * 36, '0));
  drain_all();
  bubble_percent = 20;
endtask

// RANDOM TRAFFIC
function automatic op_t random_op(input int lo, input int hi);
  logic [3:0] ops[10] = '{
      LDSP_LS_LB,
      LDSP_LS_LBU,
      LDSP_LS_LH,
      LDSP_LS_LHU,
      LDSP_LS_LW,
      LDSP_LS_VLD,
      LDSP_LS_SB,
      LDSP_LS_SH,
      LDSP_LS_SW,
      LDSP_LS_VST
  };
  logic [3:0] op = ops[$urandom_range(0, 9)];
  int size = op_bytes(op);
  logic [31:0] addr = 32'($urandom_range(lo, hi - 32));
  op_t o;
  addr = addr & ~32'(size == 32 ? 1 : size - 1);
  o = make_op(op, addr, random_data());
  case ($urandom_range(
      0, 2
  ))
    0: begin
      o.mode  = LDSP_LS_MODE_IDX;
      o.index = 32'($signed($urandom_range(0, 2000)) - 1000);
      o.base  = addr - o.index;
      o.low   = {5'(o.low[12:8]), 8'd0};
    end
    1: begin
      o.mode = LDSP_LS_MODE_PM;
      o.base = addr;
      o.low  = 13'($urandom);
    end
    default: ;
  endcase
  return o;
endfunction

task automatic test_random(input int count, input int lo = 0, input int hi = CORE_TOP);
  for (int i = 0; i < count; i++) begin
    // Keep the queue short so the commit decisions see fresh state.
    while (pending.size() > 8) @(posedge clk);
    push(random_op(lo, hi));
  end
  drain_all();
endtask

// SQUASH OF UNCOMMITTED STORES
task automatic test_squash();
  trap_percent   = 15;
  squash_percent = 10;
  test_random(3000);
  test_random(3000, 32'h2800, 32'h2a00);
  trap_percent   = 0;
  squash_percent = 0;
endtask

// ADDRESS EXCEPTIONS
task automatic test_exceptions();
  op_t o;
  o = make_op(LDSP_LS_LW, 32'h0001_0000, '0);
  push(o);
  o = make_op(LDSP_LS_SW, 32'hffff_fff0, random_data());
  push(o);
  o = make_op(LDSP_LS_VLD, 32'h0000_fff0, '0);
  push(o);
  o = make_op(LDSP_LS_VST, 32'h0000_ffe2, random_data());
  push(o);
  o = make_op(LDSP_LS_LH, 32'h0000_2001, '0);
  push(o);
  o = make_op(LDSP_LS_SW, 32'h0000_2002, random_data());
  push(o);
  o = make_op(LDSP_LS_VLD, 32'h0000_2001, '0);
  push(o);
  o = make_op(LDSP_LS_VST, 32'h0000_2003, random_data());
  o.mode = LDSP_LS_MODE_PM;
  o.base = 32'h0000_2003;
  o.low = 13'h0040;
  push(o);
  o = make_op(LDSP_LS_VLD, 32'h0000_ffe0, '0);
  push(o);
  drain_all();
endtask

// CORRECTABLE AND UNCORRECTABLE WORDS
task automatic test_errors();
  op_t o;
  int  word;

  // correctable word read by a vector load and a scalar load
  word = 32'h5004 >> 2;
  inject_flip(word, 5);
  push(make_op(LDSP_LS_VLD, 32'h5002, '0));
  push(make_op(LDSP_LS_LW, 32'h5004, '0));
  drain_all();

  // a full-word store replaces it
  push(make_op(LDSP_LS_SW, 32'h5004, random_data()));
  push(make_op(LDSP_LS_LW, 32'h5004, '0));
  drain_all();

  // a poisoned word traps a load and a sub-word store, and the store writes nothing
  word = 32'h5100 >> 2;
  inject_poison(word);
  push(make_op(LDSP_LS_LW, 32'h5100, '0));
  push(make_op(LDSP_LS_SB, 32'h5101, random_data()));
  push(make_op(LDSP_LS_VLD, 32'h50f0, '0));
  drain_all();

  // a partial write committed anyway rewrites the word as poison
  o = make_op(LDSP_LS_SH, 32'h5102, random_data());
  o.force_commit = 1;
  push(o);
  push(make_op(LDSP_LS_LHU, 32'h5102, '0));
  drain_all();
  if (expect_poison.size() != 0) fail("drain poison event missing");

  // a double flip in a word the store only partly covers
  word = 32'h5200 >> 2;
  inject_flip(word, 3);
  inject_flip(word, 17);
  o = make_op(LDSP_LS_VST, 32'h51e2, random_data());
  o.force_commit = 1;
  push(o);
  push(make_op(LDSP_LS_LW, 32'h5200, '0));
  drain_all();
  if (expect_poison.size() != 0) fail("drain poison event missing");

  // both partial words of one vector store poisoned, once inside a row and once across rows
  inject_poison(32'h5400 >> 2);
  inject_poison(32'h5420 >> 2);
  o = make_op(LDSP_LS_VST, 32'h5402, random_data());
  o.force_commit = 1;
  push(o);
  inject_poison(32'h5460 >> 2);
  inject_poison(32'h5480 >> 2);
  o = make_op(LDSP_LS_VST, 32'h5462, random_data());
  o.force_commit = 1;
  push(o);
  push(make_op(LDSP_LS_LW, 32'h5480, '0));
  drain_all();
  if (expect_poison.size() != 0) fail("drain poison event missing");

  // a correctable word ahead of an uncorrectable one in one vector load and in
  // the two check reads of one vector store
  inject_flip(32'h5600 >> 2, 4);
  inject_flip(32'h5610 >> 2, 7);
  inject_flip(32'h5610 >> 2, 8);
  push(make_op(LDSP_LS_VLD, 32'h5602, '0));
  inject_flip(32'h5640 >> 2, 4);
  inject_flip(32'h5660 >> 2, 7);
  inject_flip(32'h5660 >> 2, 8);
  o = make_op(LDSP_LS_VST, 32'h5642, random_data());
  o.force_commit = 1;
  push(o);
  drain_all();
  if (expect_poison.size() != 0) fail("drain poison event missing");

  // a correctable word under a sub-word store is corrected by the merge
  word = 32'h5300 >> 2;
  inject_flip(word, 36);
  o = make_op(LDSP_LS_SB, 32'h5302, random_data());
  o.force_commit = 1;
  push(o);
  push(make_op(LDSP_LS_LW, 32'h5300, '0));
  drain_all();
  if (expect_fix.size() != 0) fail("drain correction event missing");
endtask

// DMA ON A POISONED WORD
task automatic test_dma_poison();
  int word = 32'h9010 >> 2;
  inject_poison(word);
  dma_directed.push_back('{1, 13'(32'h9010 >> 3), {$urandom, $urandom}, 8'h03});
  dma_directed.push_back('{0, 13'(32'h9010 >> 3), 64'd0, 8'h00});
  dma_directed.push_back('{1, 13'(32'h9010 >> 3), {$urandom, $urandom}, 8'hf0});
  repeat (20) @(posedge clk);
  if (word_state[word] != 2) fail("DMA partial write cleared a poisoned word");
endtask

// CIRCULAR AND BIT-REVERSED POST-MODIFY
task automatic test_agu();
  logic [31:0] expect_rev[16] = '{0, 32, 16, 48, 8, 40, 24, 56, 4, 36, 20, 52, 12, 44, 28, 60};
  int edge_step[3] = '{-12, -4, 4};
  logic [31:0] p;
  op_t o;

  // circular buffer of 96 bytes at 0x4000, stepped by +20 and -12
  drain_all();
  cm_am0 = {30'd0, LDSP_AGU_CIRC};
  cm_ab0 = 32'h4000;
  cm_al0 = 32'd96;
  p = 32'h4000;
  for (int i = 0; i < 40; i++) begin
    int step = i % 3 == 2 ? -12 : 20;
    logic [31:0] next = p + 32'(step);
    if (next >= 32'h4000 + 96) next -= 96;
    else if (next < 32'h4000) next += 96;
    o = make_op(i % 2 ? LDSP_LS_SW : LDSP_LS_LW, p, random_data());
    o.mode = LDSP_LS_MODE_PM;
    o.base = p;
    o.low = {1'b0, 12'(step)};
    o.check_ptr = 1;
    o.expect_ptr = next;
    push(o);
    p = next;
  end

  // steps that end exactly on the base, below it and on the end
  p = 32'h400c;
  foreach (edge_step[i]) begin
    logic [31:0] next = p + 32'(edge_step[i]);
    if (next >= 32'h4000 + 96) next -= 96;
    else if (next < 32'h4000) next += 96;
    o = make_op(LDSP_LS_LW, p, '0);
    o.mode = LDSP_LS_MODE_PM;
    o.base = p;
    o.low = {1'b0, 12'(edge_step[i])};
    o.check_ptr = 1;
    o.expect_ptr = next;
    push(o);
    p = next;
  end
  drain_all();

  // bit-reversed walk of sixteen words, six address bits
  cm_am1 = {24'd0, 4'd6, 2'd0, LDSP_AGU_BITREV};
  p = 32'h4400;
  for (int i = 0; i < 15; i++) begin
    o = make_op(LDSP_LS_LW, p, '0);
    o.mode = LDSP_LS_MODE_PM;
    o.base = p;
    o.low = {1'b1, 12'd32};
    o.check_ptr = 1;
    o.expect_ptr = 32'h4400 + expect_rev[i+1];
    push(o);
    p = o.expect_ptr;
  end
  drain_all();

  // reverse-carry walk with vector loads on the first generator
  cm_am0 = {24'd0, 4'd9, 2'd0, LDSP_AGU_BITREV};
  p = 32'h4800;
  for (int i = 0; i < 16; i++) begin
    o = make_op(i % 2 ? LDSP_LS_VST : LDSP_LS_VLD, p, random_data());
    o.mode = LDSP_LS_MODE_PM;
    o.base = p;
    o.low = {1'b0, 12'd256};
    push(o);
    p = ref_ptr(p, o.low);
  end
  drain_all();
  cm_am0 = 0;
  cm_am1 = 0;
endtask

// FLIPPED ADDRESS BIT IN A WAITING ENTRY
task automatic test_entry_upset();
  int index;
  bubble_percent = 0;
  for (int i = 0; i < 6; i++) push(make_op(LDSP_LS_VST, 32'h6002 + 32'(i) * 64, random_data()));
  push(make_op(LDSP_LS_LW, 32'h7000, '0));
  while (u_lsu.u_stbuf.valid == 0) @(posedge clk);
  @(negedge clk);
  index = (u_lsu.u_stbuf.tail_ptr - 1) & 7;
  u_lsu.u_stbuf.meta_q[index][6] ^= 1'b1;
  sb_expect.push_back('{0, 3'(index), COLUMN[6]});
  #1;
  if (!u_lsu.overlap_r[index]) fail("damaged entry does not overlap every access");
  drain_all();
  bubble_percent = 20;
endtask

// PARITY UPSETS IN EVERY STAGE
task automatic test_parity();
  for (int i = 0; i < 40; i++) begin
    op_t o;
    o = random_op(32'h0000, CORE_TOP);
    o.par_stage = i % 5;
    push(o);
  end
  drain_all();
endtask

// RANDOM GENERATOR SETTINGS
task automatic test_agu_random();
  for (int round = 0; round < 12; round++) begin
    logic [31:0] base = 32'h4000 + 32'($urandom_range(0, 255)) * 4;
    logic [31:0] length = 32'($urandom_range(8, 512)) * 4;
    logic [31:0] p[2];
    cm_am0 = {24'd0, 4'($urandom_range(0, 15)), 2'd0, LDSP_AGU_CIRC};
    cm_ab0 = base;
    cm_al0 = length;
    cm_am1 = {24'd0, 4'($urandom_range(2, 12)), 2'd0, LDSP_AGU_BITREV};
    p[0]   = base + 32'($urandom_range(0, length / 4 - 1)) * 4;
    p[1]   = 32'h6000 + 32'($urandom_range(0, 1023)) * 4;
    for (int i = 0; i < 30; i++) begin
      op_t o;
      int unit = $urandom_range(0, 1);
      int step = unit ? 4 << $urandom_range(
          0, 9
      ) : int'($urandom_range(
          0, length / 4 - 1
      )) * 4 * ($urandom_range(
          0, 1
      ) ? 1 : -1);
      o = make_op(i % 3 == 0 ? LDSP_LS_SW : LDSP_LS_LW, p[unit], random_data());
      o.mode = LDSP_LS_MODE_PM;
      o.base = p[unit];
      o.low = {1'(unit), 12'(step)};
      push(o);
      p[unit] = ref_ptr(p[unit], o.low);
    end
    drain_all();
  end
  cm_am0 = 0;
  cm_am1 = 0;
endtask

// DMA AGAINST A STREAM OF PARTIAL DRAINS ON ITS BANKS
// Byte stores alternate between banks 0 and 1, so every drain holds one of the
// two banks of the DMA beat for three cycles.
task automatic test_dma_against_drains();
  bubble_percent = 0;
  for (int i = 0; i < 300; i++) begin
    push(make_op(
         LDSP_LS_SB, 32'h1000 + 32'(i / 2) * 64 + 32'(i % 2) * 4 + 32'(i % 4 / 2), random_data()));
    if (i % 4 == 0) dma_directed.push_back('{0, 13'(CORE_TOP / 8 + (i / 4) * 8), 64'd0, 8'h00});
  end
  drain_all();
  bubble_percent = 20;
endtask

// LOADS ON EVERY BANK MUST NOT STARVE A COMMITTED STORE
task automatic test_drain_starve();
  bubble_percent = 0;
  push(make_op(LDSP_LS_VST, 32'h3800, random_data()));
  push(make_op(LDSP_LS_VST, 32'h3820, random_data()));
  for (int i = 0; i < 100; i++) push(make_op(LDSP_LS_VLD, 32'h3c02 + 32'(i % 2) * 32, '0));
  push(make_op(LDSP_LS_VLD, 32'h3800, '0));
  drain_all();
  bubble_percent = 20;
endtask

task automatic run_tests();
  test_vector_offsets();
  test_scalar_sizes();
  test_overlap();
  test_fill();
  test_exceptions();
  test_agu();
  test_agu_random();
  test_errors();
  test_entry_upset();
  test_repair();
  test_dma_rewrite();
  test_inject();
  test_scrub();
  test_double_poison();
  test_straddle();
  test_stbuf_inject();
  test_three_way();
  test_load_against_dma();
  test_dma_against_injections();
  test_parity();
  test_drain_starve();
  test_dma_against_drains();
  dma_enable   = 1;
  upset_enable = 1;
  test_random_with_errors(8000);
  test_random(4000, 32'h2800, 32'h2a00);
  upset_enable = 0;
  test_squash();
  test_fill();
  dma_enable = 0;
  drain_all();
  repeat (20) @(posedge clk);
  test_dma_poison();
endtask

// REPAIR OF ONE WORD
// The repair writes the corrected word only when its own read is correctable.
task automatic check_repair(input int word, input bit expect_write, input logic [38:0] expect_code);
  int bank = word & 15;
  int writes = bank_writes[bank];
  request_repair(word);
  repeat (4) @(posedge clk);
  if (bank_writes[bank] - writes != int'(expect_write))
    fail($sformatf(
         "repair of word %h: %0d writes, expected %0d",
         word * 4,
         bank_writes[bank] - writes,
         expect_write
         ));
  if (bd_read(word) !== expect_code)
    fail($sformatf("repair of word %h left %h, expected %h", word * 4, bd_read(word), expect_code));
endtask

task automatic wait_dma_idle();
  while (dma_directed.size() != 0 || axi_dt_req || dma_pending_read.size() != 0) @(posedge clk);
  repeat (6) @(posedge clk);
endtask

task automatic test_repair();
  int word;
  logic [38:0] code;
  drain_all();

  // correctable data bit and check bit
  word = 32'h5800 >> 2;
  inject_flip(word, 7);
  check_repair(word, 1, ref_encode(model_word(word)));
  word_state[word] = 0;
  word = 32'h5844 >> 2;
  inject_flip(word, 35);
  check_repair(word, 1, ref_encode(model_word(word)));
  word_state[word] = 0;

  // clean and uncorrectable words are left alone
  word = 32'h5808 >> 2;
  check_repair(word, 0, bd_read(word));
  word = 32'h580c >> 2;
  inject_flip(word, 3);
  inject_flip(word, 9);
  code = bd_read(word);
  check_repair(word, 0, code);

  // a DMA write lands between the read that found the error and the repair
  word = 32'h9800 >> 2;
  inject_flip(word, 12);
  dma_directed.push_back('{1, 13'(word >> 1), {$urandom, $urandom}, 8'hff});
  wait_dma_idle();
  check_repair(word, 0, ref_encode(model_word(word)));
  word = 32'h9808 >> 2;
  inject_flip(word, 20);
  dma_directed.push_back('{1, 13'(word >> 1), {$urandom, $urandom}, 8'h01});
  wait_dma_idle();
  check_repair(word, 0, ref_encode(model_word(word)));

  // a repair and a DMA write to the same word requested in one cycle
  word = 32'h9810 >> 2;
  inject_flip(word, 30);
  @(negedge clk);
  dma_directed.push_back('{1, 13'(word >> 1), {$urandom, $urandom}, 8'h0f});
  request_repair(word);
  wait_dma_idle();
  if (bd_read(word) !== ref_encode(model_word(word)))
    fail($sformatf("repair against a DMA write left %h", bd_read(word)));
endtask

// DMA READ REWRITE
// A DMA read corrects the data it returns and the data TCM rewrites the
// stored word. Two reads on one bank pair in different rows follow back to
// back, so the second waits for the first one's rewrite slot.
task automatic test_dma_rewrite();
  int words[4] = '{32'h9900 >> 2, 32'h9904 >> 2, 32'h9940 >> 2, 32'h9a08 >> 2};
  foreach (words[k]) inject_flip(words[k], 4 * k + 1);
  dma_directed.push_back('{0, 13'(words[0] >> 1), 64'd0, 8'h00});
  dma_directed.push_back('{0, 13'(words[2] >> 1), 64'd0, 8'h00});
  dma_directed.push_back('{0, 13'(words[2] >> 1), 64'd0, 8'h00});
  dma_directed.push_back('{0, 13'(words[3] >> 1), 64'd0, 8'h00});
  wait_dma_idle();
  foreach (words[k]) begin
    if (bd_read(words[k]) !== ref_encode(model_word(words[k])))
      fail($sformatf("DMA read left word %h as %h", words[k] * 4, bd_read(words[k])));
    word_state[words[k]] = 0;
  end
endtask

// INJECTION
task automatic test_inject();
  int word;
  logic [38:0] code;
  logic [38:0] mask;
  drain_all();

  // one bit: a load finds it correctable
  word = 32'h5900 >> 2;
  code = bd_read(word);
  mask = 39'd1 << 13;
  request_injection(word, mask);
  repeat (4) @(posedge clk);
  if (bd_read(word) !== (code ^ mask)) fail($sformatf("one-bit injection left %h", bd_read(word)));
  word_state[word] = 1;
  push(make_op(LDSP_LS_LW, word * 4, '0));
  drain_all();

  // one check bit on a word that already has a correctable error is two bits
  word = 32'h5904 >> 2;
  inject_flip(word, 2);
  code = bd_read(word);
  mask = 39'd1 << 37;
  request_injection(word, mask);
  repeat (4) @(posedge clk);
  if (bd_read(word) !== (code ^ mask)) fail($sformatf("injection left %h", bd_read(word)));
  word_state[word] = 2;

  // two bits: a load traps
  word = 32'h5908 >> 2;
  code = bd_read(word);
  mask = (39'd1 << 0) | (39'd1 << 31);
  request_injection(word, mask);
  repeat (4) @(posedge clk);
  if (bd_read(word) !== (code ^ mask)) fail($sformatf("two-bit injection left %h", bd_read(word)));
  word_state[word] = 2;
  push(make_op(LDSP_LS_LW, word * 4, '0));
  push(make_op(LDSP_LS_VLD, 32'h58f2, '0));
  drain_all();

  // an injection and a core load on its bank in one cycle
  word = 32'h590c >> 2;
  code = bd_read(word);
  mask = 39'd1 << 38;
  push(make_op(LDSP_LS_LW, 32'h5a0c, '0));
  request_injection(word, mask);
  drain_all();
  if (bd_read(word) !== (code ^ mask)) fail($sformatf("injection left %h", bd_read(word)));
  word_state[word] = 1;
endtask

// SCRUBBER READS
task automatic test_scrub();
  int word;
  drain_all();

  // clean, correctable and uncorrectable words one at a time
  word = 32'h5b00 >> 2;
  request_scrub(word);
  word = 32'h5b04 >> 2;
  inject_flip(word, 22);
  request_scrub(word);
  repeat (7) @(posedge clk);
  if (bd_read(word) !== ref_encode(model_word(word)))
    fail($sformatf("scrubbed correctable word left %h", bd_read(word)));
  word_state[word] = 0;
  word = 32'h5b08 >> 2;
  inject_poison(word);
  begin
    logic [38:0] code = bd_read(word);
    int writes = bank_writes[word&15];
    request_scrub(word);
    repeat (6) @(posedge clk);
    if (bd_read(word) !== code || bank_writes[word&15] != writes)
      fail("scrubber changed an uncorrectable word");
  end

  // a stream of back-to-back reads over two rows with correctable words
  for (int k = 0; k < 32; k += 5) inject_flip((32'h5c00 >> 2) + k, k);
  fork
    for (int k = 0; k < 32; k++) request_scrub((32'h5c00 >> 2) + k);
    begin
      push(make_op(LDSP_LS_LW, 32'h5c04, '0));
      push(make_op(LDSP_LS_LH, 32'h5c0e, '0));
      push(make_op(LDSP_LS_SB, 32'h5c41, random_data()));
    end
  join
  drain_all();
  repeat (8) @(posedge clk);
  for (int k = 0; k < 32; k += 5) begin
    int w = (32'h5c00 >> 2) + k;
    if (bd_read(w) !== ref_encode(model_word(w)))
      fail($sformatf("stream left correctable word %h as %h", w * 4, bd_read(w)));
    word_state[w] = 0;
  end
  if (scrub_expect.size() != 0) fail("scrub responses missing");
endtask

// TWO DRAINS IN A ROW, EACH POISONING TWO WORDS
task automatic test_double_poison();
  int  events = poison_events;
  op_t o;
  drain_all();
  bubble_percent = 0;
  inject_poison(32'h5d00 >> 2);
  inject_poison(32'h5d20 >> 2);
  inject_poison(32'h5d60 >> 2);
  inject_poison(32'h5d80 >> 2);
  o = make_op(LDSP_LS_VST, 32'h5d02, random_data());
  o.force_commit = 1;
  push(o);
  o = make_op(LDSP_LS_VST, 32'h5d62, random_data());
  o.force_commit = 1;
  push(o);
  drain_all();
  if (poison_events - events != 4)
    fail($sformatf("%0d poison events from two drains, expected 4", poison_events - events));
  if (expect_poison.size() != 0) fail("drain poison event missing");
  bubble_percent = 20;
endtask

// SUB-WORD STORE ACROSS TWO BANKS WITH ONE WORD UNCORRECTABLE
task automatic test_straddle();
  op_t o;
  int  id;
  int  last;
  int  writes;
  drain_all();
  bubble_percent = 0;

  // found by the check read in E1: the store traps and writes nothing
  inject_poison(32'h5e20 >> 2);
  writes = bank_writes[0] + bank_writes[8];
  push(make_op(LDSP_LS_VST, 32'h5e02, random_data()));
  drain_all();
  if (bank_writes[0] + bank_writes[8] != writes) fail("trapped store wrote a partial word");

  // an upset after the check read: the drain poisons that word and merges the other
  o  = make_op(LDSP_LS_VST, 32'h5e42, random_data());
  id = next_id;
  push(o);
  last = 32'h5e60 >> 2;
  while (!(c_v && c_op.id == id)) @(negedge clk);
  inject_flip(last, 6);
  inject_flip(last, 7);
  word_state[last] = 0;
  expect_poison.push_back(last * 4);
  @(posedge clk);
  #1 word_state[last] = 2;
  drain_all();
  if (expect_poison.size() != 0) fail("straddling store did not poison its upset word");
  bubble_percent = 20;
endtask

// STORE-BUFFER INJECTION
// Each case injects into the entry of one vector store at an odd halfword,
// whose fields 0 and 8 are its partial words and 9 its address and masks.
task automatic inject_store(input logic [31:0] addr, input int field, input logic [38:0] mask,
                            input bit expect_ue, input bit dropped, input bit poisons);
  op_t o;
  int  entry;
  int  id = next_id;
  int  first = addr >> 2;
  o = make_op(LDSP_LS_VST, addr, random_data());
  if (dropped) save_words(first, 9);
  push(o);
  while (!u_lsu.alloc_e1) @(negedge clk);
  entry = u_lsu.u_stbuf.tail_ptr[2:0];
  @(negedge clk);
  inject_entry(entry, field, mask);
  sb_expect.push_back('{expect_ue, 3'(entry), ref_syndrome(mask)});
  if (poisons) begin
    while (!(c_v && c_op.id == id)) @(negedge clk);
    @(posedge clk);
    #1 word_state[first+field] = 2;
  end
  drain_all();
  if (dropped) restore_words();
  if (sb_expect.size() != 0) fail($sformatf("no store buffer event for field %0d", field));
endtask

task automatic test_stbuf_inject();
  int  entry;
  op_t o;
  drain_all();
  bubble_percent = 0;

  // data words: one bit is corrected, two bits poison the word
  inject_store(32'h6a02, 4, 39'd1 << 10, 0, 0, 0);
  inject_store(32'h6a42, 0, 39'd1 << 35, 0, 0, 0);
  inject_store(32'h6a82, 8, 39'd1 << 2, 0, 0, 0);
  inject_store(32'h6ac2, 3, 39'h6, 1, 0, 1);
  inject_store(32'h6b02, 8, 39'h3 << 20, 1, 0, 1);
  inject_store(32'h6b42, 0, 39'h101, 1, 0, 1);

  // the address and mask word: one bit is corrected, two drop the entry
  inject_store(32'h6b82, 9, 39'd1 << 3, 0, 0, 0);
  inject_store(32'h6bc2, 9, 39'd1 << 36, 0, 0, 0);
  inject_store(32'h6c02, 9, 39'h3 << 4, 1, 1, 0);

  // a field the entry does not use changes nothing
  o = make_op(LDSP_LS_SW, 32'h6c44, random_data());
  push(o);
  while (!u_lsu.alloc_e1) @(negedge clk);
  entry = u_lsu.u_stbuf.tail_ptr[2:0];
  @(negedge clk);
  inject_entry(entry, 5, 39'd1);
  drain_all();

  // an injection into the entry written in the same cycle lands after the write
  o = make_op(LDSP_LS_VST, 32'h6c82, random_data());
  push(o);
  while (!u_lsu.alloc_e1) @(negedge clk);
  entry = u_lsu.u_stbuf.tail_ptr[2:0];
  sb_expect.push_back('{0, 3'(entry), ref_syndrome(39'd1 << 5)});
  inject_entry(entry, 2, 39'd1 << 5);
  drain_all();
  if (sb_expect.size() != 0) fail("no store buffer event for an injection at allocation");
  bubble_percent = 20;
endtask

// SCRUBBER, DMA WRITE AND DRAIN ON ONE WORD IN ONE CYCLE
// An injection with an empty mask holds the word's bank while the drain and
// a DMA write queue up, so the DMA beat, now a retry, the drain and the
// scrubber all ask for the bank in the cycle the hold ends. The DMA beat goes
// first, the drain merges its byte into the DMA word, and the scrubber reads
// last and finds the word clean.
task automatic test_three_way();
  int word = 32'h5f04 >> 2;
  int id;
  int order[$];
  logic [63:0] dma_data = {$urandom, $urandom};
  op_t o;
  drain_all();
  bubble_percent = 0;
  o = make_op(LDSP_LS_SB, word * 4 + 1, random_data());
  id = next_id;
  push(o);
  while (!(c_v && c_op.id == id)) @(negedge clk);
  // The store has passed its check read, so the model keeps the word clean.
  inject_flip(word, 17);
  word_state[word] = 0;
  dma_directed.push_back('{1, 13'(word >> 1), dma_data, 8'hf0});
  fork
    request_injection((32'h5f44 >> 2), 39'd0);
    begin
      repeat (2) @(negedge clk);
      request_scrub(word);
    end
    begin
      for (int cycle = 0; cycle < 20; cycle++) begin
        @(posedge clk);
        if (dt_dma_gnt && u_dtcm.dma_mask[1]) order.push_back(1);
        if (dt_drn_gnt && ls_drn_bank[1]) order.push_back(2);
        if (dt_scr_gnt && scr_dt_bank == 4'd1) order.push_back(3);
      end
    end
  join
  wait_dma_idle();
  drain_all();
  if (order.size() != 3 || order[0] != 1 || order[1] != 2 || order[2] != 3)
    fail($sformatf("DMA, drain and scrubber granted in order %p", order));
  model[word*4+1] = o.data[7:0];
  if (bd_read(word) !== ref_encode(model_word(word)))
    fail($sformatf("three-way word is %h, expected %h", bd_read(word), ref_encode(model_word(word))
         ));
  word_state[word] = 0;
  bubble_percent   = 20;
endtask

// ERRORS AND REPAIR TRAFFIC BESIDE RANDOM ACCESSES
// Bits flip in the DMA half of the array, while the scrubber walks it and
// repairs and injections arrive at random. Only clean words are flipped, so
// a word the model calls clean is clean, and one it calls correctable may
// already have been rewritten.
bit agents_on = 0;
int injecting = -1;

function automatic int dma_half_word();
  return $urandom_range(CORE_TOP / 4, WORDS - 1);
endfunction

task automatic error_agents();
  int scrub_word = CORE_TOP / 4;
  fork
    while (agents_on) begin
      @(negedge clk);
      if ($urandom_range(0, 99) < 4) begin
        int w = dma_half_word();
        if (word_state[w] == 0 && w != injecting) inject_flip(w, $urandom_range(0, 38));
      end
    end
    while (agents_on) begin
      repeat ($urandom_range(0, 6)) @(posedge clk);
      request_scrub(scrub_word);
      scrub_word = scrub_word == WORDS - 1 ? CORE_TOP / 4 : scrub_word + 1;
    end
    while (agents_on) begin
      int w = dma_half_word();
      repeat ($urandom_range(10, 60)) @(posedge clk);
      request_repair(w);
    end
    while (agents_on) begin
      int w = dma_half_word();
      repeat ($urandom_range(40, 200)) @(posedge clk);
      if (word_state[w] == 0) begin
        injecting = w;
        request_injection(w, 39'd1 << $urandom_range(0, 38));
        if (word_state[w] == 0) word_state[w] = 1;
        injecting = -1;
      end
    end
  join
endtask

task automatic test_random_with_errors(input int count);
  agents_on = 1;
  fork
    begin
      test_random(count);
      agents_on = 0;
    end
    error_agents();
  join
  repeat (20) @(posedge clk);
  if (scrub_expect.size() != 0) fail("scrub responses missing");
endtask

// A LOAD AGAINST A STREAM OF PARTIAL DMA WRITES ON ITS BANK
// Each beat waits for the previous beat's hold, so without the core's
// reservation the stream would keep the load in E1 for its whole length.
task automatic test_load_against_dma();
  int longest = 0;
  int run = 0;
  drain_all();
  bubble_percent = 0;
  for (int i = 0; i < 24; i++)
    dma_directed.push_back('{1, 13'((32'h9c00 >> 3) + i * 8), {$urandom, $urandom}, 8'h01});
  repeat (6) @(posedge clk);
  for (int i = 0; i < 4; i++) push(make_op(LDSP_LS_LW, 32'h5c80 + 32'(i) * 64, '0));
  while (pending.size() != 0 || r_v || e1_v) begin
    @(posedge clk);
    run = ls_hold_e1 ? run + 1 : 0;
    if (run > longest) longest = run;
  end
  wait_dma_idle();
  drain_all();
  $display("load held %0d cycles at most by partial DMA writes", longest);
  if (longest > 3)
    fail($sformatf("load held %0d cycles by a stream of partial DMA writes", longest));
  bubble_percent = 20;
endtask

// A DMA BEAT AGAINST BACK-TO-BACK INJECTIONS ON ITS BANK
// Injections rank above a fresh or promoted beat, so only its age lets it in.
task automatic test_dma_against_injections();
  int granted_at = -1;
  int injections = 0;
  drain_all();
  dma_directed.push_back('{1, 13'(32'h9e00 >> 3), {$urandom, $urandom}, 8'hff});
  fork
    for (int i = 0; i < 8; i++) begin
      request_injection((32'h9e40 >> 2) + i * 16, 39'd0);
      injections++;
    end
    while (granted_at < 0) begin
      @(posedge clk);
      if (dt_dma_gnt && axi_dt_addr == 13'(32'h9e00 >> 3)) granted_at = injections;
    end
  join
  wait_dma_idle();
  if (granted_at >= 8) fail("DMA beat waited for every injection");
endtask
