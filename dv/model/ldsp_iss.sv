package ldsp_iss_pkg;

  `include "ldsp_isa.vh"
  `include "ldsp_params.vh"

  // BUNDLE RESULT
  typedef struct packed {
    logic              valid;
    logic              commit;
    logic              trap;
    logic              irq;
    logic              halt;
    logic              fatal;
    logic [31:0]       cause;
    logic [14:0]       pc;
    logic [14:0]       next_pc;
    logic [2:0]        len;
    logic [3:0]        swe;      // 0 SB, 1 LS load, 2 LS pointer, 3 VA
    logic [3:0][4:0]   sidx;
    logic [3:0][31:0]  sdata;
    logic [3:0]        sdc;      // value not predictable (CYCLE, IRQPEND)
    logic [2:0]        vwe;      // 0 VA, 1 LS load, 2 VM read-out
    logic [2:0][3:0]   vidx;
    logic [2:0][255:0] vdata;
    logic              awe;
    logic [1:0]        aidx;
    logic [639:0]      adata;
    logic              st_v;
    logic [15:0]       st_addr;
    logic [255:0]      st_data;
    logic [31:0]       st_be;
    logic              ecc;      // precise ECC trap, logged
    logic              replay;   // correctable error, the bundle runs again
    logic [1:0]        replays;  // replays ahead of this outcome
  } iss_result_t;

  // ARCHITECTURAL STATE
  logic [31:0] iss_sreg[LDSP_NSREG];
  logic [255:0] iss_vreg[LDSP_NVREG];
  logic [639:0] iss_acc[LDSP_NACC];
  logic [31:0] iss_creg[LDSP_CR_COUNT];
  logic [7:0] iss_dmem[65536];
  logic [31:0] iss_pmem[8192];  // one syllable per entry, index pc[14:2]
  logic [14:0] iss_pc;
  bit iss_halted;
  bit iss_fatal;
  bit iss_in_trap;
  logic [7:0] iss_irq_lines;  // synchronized lines, driven by the checker

  // INJECTED UPSETS, flip masks over whole code words
  logic [38:0] iss_srf_flip[LDSP_NSREG];
  logic [38:0] iss_vrf_flip[LDSP_NVREG][LDSP_GRANULES];
  logic [46:0] iss_acc_flip[LDSP_NACC][LDSP_LANES];
  logic [71:0] iss_pword_flip[4096];
  logic [38:0] iss_dword_flip[16384];

  // ERROR LOG
  logic [31:0] iss_elog_info;
  logic [31:0] iss_elog_addr;
  logic [31:0] iss_elog_pc;
  logic [31:0] iss_trec_info;
  logic [31:0] iss_trec_addr;
  logic [31:0] iss_trec_pc;
  logic [31:0] iss_errcnt[LDSP_NARRAYS];
  bit iss_errirq;
  localparam int ISS_REPLAY_LIMIT = 2;  // replays of one bundle in a row

  logic [31:0] iss_replays;  // the REPLAYS counter
  int iss_head_replays;  // replays of the bundle at the committed PC

  // UPSETS THAT LAND DURING A REPLAY
  // A test that flips a word between the detection and the repair tells the model here, and
  // the flip is applied ahead of the repair of the next replay.
  typedef struct {
    logic [3:0]  array;
    int          index;
    logic [71:0] mask;
  } iss_upset_t;

  iss_upset_t iss_replay_upsets[$];

  // CHECK STATUS, shared by the commit checker and the testbench
  bit iss_check_on;
  int iss_check_errors;
  string iss_check_message;
  int iss_commits;
  int iss_traps;
  int iss_irqs;
  int iss_refetches;
  int iss_replay_marks;  // trace events that showed a replay
  longint iss_cycle;  // checker cycle, the stamp of the cycle now running
  longint iss_commit_cycle[$];  // cycle of every committed bundle, in order
  logic [14:0] iss_commit_pc[$];
  logic [1:0] iss_commit_replays[$];
  longint iss_irq_cycle[$];  // interrupts and halts taken before a bundle
  longint iss_halt_cycle[$];
  longint iss_trap_cycle[$];

  // SECDED COLUMNS
  function automatic int popcount8(int value);
    int n = 0;
    /* verilator unroll_disable */
    for (int b = 0; b < 8; b++) n += (value >> b) & 1;
    return n;
  endfunction

  function automatic int check_width(int k);
    return (k == 64) ? 8 : 7;
  endfunction

  function automatic logic [7:0] secded_column(int k, int j);
    int r = check_width(k);
    int seen = 0;
    /* verilator unroll_disable */
    for (int weight = 3; weight <= 5; weight += 2) begin
      /* verilator unroll_disable */
      for (int value = 0; value < (1 << r); value++)
      if (popcount8(value) == weight) begin
        if (seen == j) return value[7:0];
        seen++;
      end
    end
    return 8'h00;
  endfunction

  logic [7:0] col32[32];
  logic [7:0] col40[40];
  logic [7:0] col64[64];
  bit columns_ready = 0;

  function automatic void build_columns();
    if (columns_ready) return;
    /* verilator unroll_disable */
    for (int j = 0; j < 32; j++) col32[j] = secded_column(32, j);
    /* verilator unroll_disable */
    for (int j = 0; j < 40; j++) col40[j] = secded_column(40, j);
    /* verilator unroll_disable */
    for (int j = 0; j < 64; j++) col64[j] = secded_column(64, j);
    columns_ready = 1;
  endfunction

  // The tables are filled once by iss_clear_memories; building them here would inline the
  // whole search into every caller.
  function automatic logic [7:0] column_of(int k, int j);
    if (k == 32) return col32[j];
    if (k == 40) return col40[j];
    return col64[j];
  endfunction

  // ENCODE AND CLASSIFY
  function automatic logic [7:0] secded_check(int k, logic [63:0] data);
    logic [7:0] check = '0;
    /* verilator unroll_disable */
    for (int j = 0; j < k; j++) if (data[j]) check ^= column_of(k, j);
    return check;
  endfunction

  // Syndrome of a flip mask laid over a code word {check, data}.
  function automatic logic [7:0] flip_syndrome(int k, logic [71:0] mask);
    logic [7:0] syn = '0;
    int r = check_width(k);
    /* verilator unroll_disable */
    for (int j = 0; j < k; j++) if (mask[j]) syn ^= column_of(k, j);
    /* verilator unroll_disable */
    for (int i = 0; i < r; i++) if (mask[k+i]) syn[i] = ~syn[i];
    return syn;
  endfunction

  function automatic bit syndrome_correctable(int k, logic [7:0] syn);
    int r = check_width(k);
    if (syn == 0) return 0;
    /* verilator unroll_disable */
    for (int i = 0; i < r; i++) if (syn == (8'd1 << i)) return 1;
    /* verilator unroll_disable */
    for (int j = 0; j < k; j++) if (syn == column_of(k, j)) return 1;
    return 0;
  endfunction

  // LANE HELPERS
  function automatic logic signed [15:0] lane16(logic [255:0] v, int i);
    return v[16*i+:16];
  endfunction

  function automatic logic signed [39:0] lane40(logic [639:0] a, int i);
    return a[40*i+:40];
  endfunction

  function automatic logic [15:0] sat16(longint value);
    if (value > 32767) return 16'h7fff;
    if (value < -32768) return 16'h8000;
    return value[15:0];
  endfunction

  function automatic logic [39:0] sat40(longint value);
    if (value > 64'sh7f_ffff_ffff) return 40'h7f_ffff_ffff;
    if (value < -64'sh80_0000_0000) return 40'h80_0000_0000;
    return value[39:0];
  endfunction

  // Read-out with round half to even at the shift position.
  function automatic logic [15:0] readout(logic signed [39:0] acc, int shift);
    longint value = acc;
    longint quotient;
    longint remainder;
    longint half;
    if (shift == 0) return sat16(value);
    quotient = value >>> shift;
    remainder = value - (quotient << shift);
    half = 64'sd1 << (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    return sat16(quotient);
  endfunction

  function automatic logic [31:0] sext13(logic [12:0] value);
    return {{19{value[12]}}, value};
  endfunction

  function automatic logic [14:0] pc_add(logic [14:0] base, int syllables);
    int sum = int'(base) + 4 * syllables;
    return sum[14:0];
  endfunction

  // CONTROL REGISTERS
  function automatic bit creg_read_only(int index);
    return index == LDSP_CR_IRQPEND || (index >= LDSP_CR_ELOG_INFO && index <= LDSP_CR_CYCLE);
  endfunction

  function automatic logic [31:0] creg_mask(int index);
    case (index)
      LDSP_CR_STATUS: return 32'h3;
      LDSP_CR_EPC, LDSP_CR_TVEC, LDSP_CR_LS0, LDSP_CR_LE0, LDSP_CR_LS1, LDSP_CR_LE1:
      return 32'h7ffc;
      LDSP_CR_CAUSE: return 32'h8000_001f;
      LDSP_CR_AM0, LDSP_CR_AM1: return 32'hf3;
      LDSP_CR_IRQEN: return 32'hff;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  function automatic logic [31:0] creg_value(int index);
    case (index)
      LDSP_CR_IRQPEND: return {24'h0, iss_irq_lines};
      LDSP_CR_ELOG_INFO: return iss_elog_info;
      LDSP_CR_ELOG_ADDR: return iss_elog_addr;
      LDSP_CR_ELOG_PC: return iss_elog_pc;
      LDSP_CR_TREC_INFO: return iss_trec_info;
      LDSP_CR_TREC_ADDR: return iss_trec_addr;
      LDSP_CR_TREC_PC: return iss_trec_pc;
      LDSP_CR_CYCLE: return 32'h0;
      default: return iss_creg[index];
    endcase
  endfunction

  // RESET
  function automatic void iss_reset(logic [14:0] boot_pc);
    /* verilator unroll_disable */
    for (int i = 0; i < LDSP_NSREG; i++) begin
      iss_sreg[i] = '0;
      iss_srf_flip[i] = '0;
    end
    /* verilator unroll_disable */
    for (int i = 0; i < LDSP_NVREG; i++) begin
      iss_vreg[i] = '0;
      /* verilator unroll_disable */
      for (int g = 0; g < LDSP_GRANULES; g++) iss_vrf_flip[i][g] = '0;
    end
    /* verilator unroll_disable */
    for (int i = 0; i < LDSP_NACC; i++) begin
      iss_acc[i] = '0;
      /* verilator unroll_disable */
      for (int l = 0; l < LDSP_LANES; l++) iss_acc_flip[i][l] = '0;
    end
    /* verilator unroll_disable */
    for (int i = 0; i < LDSP_CR_COUNT; i++) iss_creg[i] = '0;
    iss_elog_info = '0;
    iss_elog_addr = '0;
    iss_elog_pc = '0;
    iss_trec_info = '0;
    iss_trec_addr = '0;
    iss_trec_pc = '0;
    /* verilator unroll_disable */
    for (int a = 0; a < LDSP_NARRAYS; a++) iss_errcnt[a] = '0;
    iss_errirq = 0;
    iss_replays = '0;
    iss_head_replays = 0;
    iss_replay_upsets.delete();
    iss_pc = {boot_pc[14:2], 2'b00};
    iss_halted = 1;
    iss_fatal = 0;
    iss_in_trap = 0;
    iss_irq_lines = '0;
  endfunction

  // Memories keep their contents over a reset.
  function automatic void iss_clear_memories();
    build_columns();
    /* verilator unroll_disable */
    for (int a = 0; a < 65536; a++) iss_dmem[a] = '0;
    /* verilator unroll_disable */
    for (int w = 0; w < 8192; w++) iss_pmem[w] = '0;
    /* verilator unroll_disable */
    for (int w = 0; w < 4096; w++) iss_pword_flip[w] = '0;
    /* verilator unroll_disable */
    for (int w = 0; w < 16384; w++) iss_dword_flip[w] = '0;
  endfunction

  function automatic void iss_run();
    if (!iss_fatal) iss_halted = 0;
  endfunction

  // UPSETS
  function automatic void iss_flip_sreg(int index, logic [38:0] mask);
    iss_srf_flip[index] ^= mask;
  endfunction

  function automatic void iss_flip_vreg(int index, int granule, logic [38:0] mask);
    iss_vrf_flip[index][granule] ^= mask;
  endfunction

  function automatic void iss_flip_acc(int index, int lane, logic [46:0] mask);
    iss_acc_flip[index][lane] ^= mask;
  endfunction

  function automatic void iss_flip_pword(int word, logic [71:0] mask);
    iss_pword_flip[word] ^= mask;
  endfunction

  function automatic void iss_flip_dword(int word, logic [38:0] mask);
    iss_dword_flip[word] ^= mask;
  endfunction

  // Index as ELOG_ADDR gives it: register, index*8+granule, index*16+lane, byte address.
  function automatic void iss_flip(logic [3:0] array, int index, logic [71:0] mask);
    case (array)
      LDSP_ARR_SRF: iss_srf_flip[index] ^= mask[38:0];
      LDSP_ARR_VRF: iss_vrf_flip[index/8][index%8] ^= mask[38:0];
      LDSP_ARR_ACC: iss_acc_flip[index/16][index%16] ^= mask[46:0];
      LDSP_ARR_DTCM: iss_dword_flip[(index>>2)%16384] ^= mask[38:0];
      LDSP_ARR_PTCM: iss_pword_flip[(index>>3)%4096] ^= mask;
      default: ;
    endcase
  endfunction

  function automatic logic [71:0] flip_of(logic [3:0] array, int index);
    case (array)
      LDSP_ARR_SRF: return {33'h0, iss_srf_flip[index]};
      LDSP_ARR_VRF: return {33'h0, iss_vrf_flip[index/8][index%8]};
      LDSP_ARR_ACC: return {25'h0, iss_acc_flip[index/16][index%16]};
      LDSP_ARR_DTCM: return {33'h0, iss_dword_flip[(index>>2)%16384]};
      LDSP_ARR_PTCM: return iss_pword_flip[(index>>3)%4096];
      default: return '0;
    endcase
  endfunction

  function automatic int code_width(logic [3:0] array);
    if (array == LDSP_ARR_PTCM) return 64;
    if (array == LDSP_ARR_ACC) return 40;
    return 32;
  endfunction

  function automatic bit flip_correctable(logic [3:0] array, int index);
    int k = code_width(array);
    return syndrome_correctable(k, flip_syndrome(k, flip_of(array, index)));
  endfunction

  function automatic void iss_flip_during_replay(logic [3:0] array, int index,
                                                 logic [71:0] mask);
    iss_upset_t upset;
    upset.array = array;
    upset.index = index;
    upset.mask = mask;
    iss_replay_upsets.push_back(upset);
  endfunction

  // A repair rewrites the word only when it still reads correctable.
  function automatic void repair(logic [3:0] array, int index);
    if (!flip_correctable(array, index)) return;
    iss_flip(array, index, flip_of(array, index));
  endfunction

  // ERROR EVENTS
  function automatic logic [31:0] log_info(bit ue, logic [3:0] array, logic [2:0] source,
                                           logic [1:0] slot, logic [7:0] syndrome);
    return {8'h0, syndrome, 2'b00, slot, 1'b0, source, array, 1'b0, ue, 1'b0, 1'b1};
  endfunction

  function automatic void log_event(logic [31:0] info, logic [31:0] addr, logic [14:0] at_pc,
                                    bit trap);
    bit overflow = iss_elog_info[0] | iss_elog_info[1];
    iss_elog_info = info | {30'h0, overflow, 1'b1};
    iss_elog_addr = addr;
    iss_elog_pc = {17'h0, at_pc};
    if (iss_errcnt[info[7:4]] != 32'hffff_ffff) iss_errcnt[info[7:4]]++;
    if (!trap) return;
    if (iss_trec_info[0]) begin
      iss_trec_info[1] = 1'b1;
    end else begin
      iss_trec_info = info;
      iss_trec_addr = addr;
      iss_trec_pc = {17'h0, at_pc};
    end
  endfunction

  // EVENTS WITHOUT A BUNDLE
  // A failing word that DMA reads is logged. The result is set for a correctable word.
  function automatic bit dma_log_word(logic [3:0] array, int index);
    logic [71:0] mask = flip_of(array, index);
    int k = code_width(array);
    logic [7:0] syn = flip_syndrome(k, mask);
    bit ue;
    if (syn == 0) return 0;
    ue = !syndrome_correctable(k, syn);
    log_event(log_info(ue, array, LDSP_SRC_DMA, 2'd0, syn), index, 15'h0, 0);
    if (ue) iss_errirq = 1;
    return !ue;
  endfunction

  // DMA reads every 32-bit word of the 64-bit beat, and a correctable one is rewritten.
  function automatic void dma_word(logic [3:0] array, int index);
    if (dma_log_word(array, index)) repair(array, index);
  endfunction

  function automatic void iss_dma_read(logic [31:0] axi_addr);
    if (axi_addr < LDSP_AXI_DTCM_SIZE) begin
      dma_word(LDSP_ARR_DTCM, int'({axi_addr[15:3], 3'b000}));
      dma_word(LDSP_ARR_DTCM, int'({axi_addr[15:3], 3'b100}));
    end else begin
      dma_word(LDSP_ARR_PTCM, int'({axi_addr[14:3], 3'b000}));
    end
  endfunction

  // A partial DMA write logs every word it merges into that fails, with source DMA. When
  // both words of a data TCM beat fail, the log ends with the uncorrectable one, or with the
  // lower word when both are of one kind. Memory follows the poison rule in the AXI model.
  function automatic void iss_dma_merge(logic [31:0] axi_addr, logic [7:0] strb);
    int low = int'({axi_addr[15:3], 3'b000});
    int high = low + 4;
    bit low_part = strb[3:0] != 4'h0 && strb[3:0] != 4'hf;
    bit high_part = strb[7:4] != 4'h0 && strb[7:4] != 4'hf;
    bit high_first;
    if (axi_addr >= LDSP_AXI_DTCM_SIZE) begin
      if (strb != 8'hff) void'(dma_log_word(LDSP_ARR_PTCM, int'({axi_addr[14:3], 3'b000})));
      return;
    end
    high_first = !(high_part && flip_of(LDSP_ARR_DTCM, high) != 0 &&
                   !flip_correctable(LDSP_ARR_DTCM, high)) ||
        (low_part && flip_of(LDSP_ARR_DTCM, low) != 0 && !flip_correctable(LDSP_ARR_DTCM, low));
    if (high_first && high_part) void'(dma_log_word(LDSP_ARR_DTCM, high));
    if (low_part) void'(dma_log_word(LDSP_ARR_DTCM, low));
    if (!high_first && high_part) void'(dma_log_word(LDSP_ARR_DTCM, high));
  endfunction

  // A drain that reads a partial word correctable logs it and writes it corrected.
  function automatic void iss_drain_fix(int word);
    logic [7:0] syn = flip_syndrome(32, flip_of(LDSP_ARR_DTCM, word * 4));
    log_event(log_info(0, LDSP_ARR_DTCM, LDSP_SRC_DRAIN, 2'd0, syn), word * 4, 15'h0, 0);
    repair(LDSP_ARR_DTCM, word * 4);
  endfunction

  // A drain that read the word uncorrectable writes the merged data with the poison code.
  function automatic void iss_drain_poison(int word, logic [7:0] syn);
    /* verilator unroll_disable */
    for (int k = 0; k < 4; k++) iss_dmem[4*word+k] ^= iss_dword_flip[word][8*k+:8];
    iss_dword_flip[word] = {7'h64, 32'h0};
    log_event(log_info(1, LDSP_ARR_DTCM, LDSP_SRC_DRAIN, 2'd0, syn), word * 4, 15'h0, 0);
    iss_errirq = 1;
  endfunction

  // A store-buffer entry is corrected as it drains and logged at its entry index.
  function automatic void iss_stbuf_event(int entry, logic [38:0] mask);
    logic [7:0] syn = flip_syndrome(32, {33'h0, mask});
    bit ue = !syndrome_correctable(32, syn);
    log_event(log_info(ue, LDSP_ARR_STBUF, LDSP_SRC_DRAIN, 2'd0, syn), entry, 15'h0, 0);
    if (ue) iss_errirq = 1;
  endfunction

  function automatic void iss_log_clear(logic [2:0] bits);
    if (bits[0]) iss_elog_info[1:0] = 2'b00;
    if (bits[1]) begin
      iss_trec_info = '0;
      iss_trec_addr = '0;
      iss_trec_pc = '0;
    end
    if (bits[2]) iss_errirq = 0;
  endfunction

  // AGU POST-MODIFY
  function automatic logic [31:0] bit_reverse(logic [31:0] value, int width);
    logic [31:0] result = '0;
    /* verilator unroll_disable */
    for (int b = 0; b < width; b++) result[width-1-b] = value[b];
    return result;
  endfunction

  function automatic logic [31:0] agu_update(int k, logic [31:0] pointer, logic [31:0] inc);
    logic [31:0] mode_reg = k ? iss_creg[LDSP_CR_AM1] : iss_creg[LDSP_CR_AM0];
    logic [31:0] base = k ? iss_creg[LDSP_CR_AB1] : iss_creg[LDSP_CR_AB0];
    logic [31:0] length = k ? iss_creg[LDSP_CR_AL1] : iss_creg[LDSP_CR_AL0];
    logic [31:0] next;
    int width;
    logic [31:0] low_mask;
    logic [31:0] low;
    case (mode_reg[1:0])
      LDSP_AGU_CIRC: begin
        next = pointer + inc;
        if (next >= base + length) next -= length;
        if (next < base) next += length;
      end
      LDSP_AGU_BITREV: begin
        width = int'(mode_reg[7:4]);
        low_mask = (width == 0) ? 32'h0 : (32'hffff_ffff >> (32 - width));
        low = bit_reverse(bit_reverse(pointer & low_mask, width) +
                          bit_reverse(inc & low_mask, width), width) & low_mask;
        next = (pointer & ~low_mask) | low;
      end
      default: next = pointer + inc;
    endcase
    return next;
  endfunction

  // INTERRUPTS AND HALT
  function automatic int iss_irq_line();
    logic [7:0] active = iss_creg[LDSP_CR_IRQEN][7:0] & iss_irq_lines;
    if (!iss_creg[LDSP_CR_STATUS][LDSP_ST_IE] || active == 0) return -1;
    /* verilator unroll_disable */
    for (int line = 0; line < 8; line++) if (active[line]) return line;
    return -1;
  endfunction

  function automatic void trap_entry(inout iss_result_t r, input logic [31:0] cause);
    r.trap = 1;
    r.cause = cause;
    if (iss_in_trap) begin
      r.fatal = 1;
      r.next_pc = iss_pc;
      iss_fatal = 1;
      iss_halted = 1;
      iss_errirq = 1;
      return;
    end
    iss_creg[LDSP_CR_EPC] = {17'h0, iss_pc};
    iss_creg[LDSP_CR_CAUSE] = cause;
    iss_creg[LDSP_CR_STATUS][LDSP_ST_PIE] = iss_creg[LDSP_CR_STATUS][LDSP_ST_IE];
    iss_creg[LDSP_CR_STATUS][LDSP_ST_IE] = 1'b0;
    iss_pc = {iss_creg[LDSP_CR_TVEC][14:2], 2'b00};
    r.next_pc = iss_pc;
    iss_in_trap = 1;
  endfunction

  function automatic iss_result_t iss_take_irq(int line);
    iss_result_t r = '0;
    r.valid = 1;
    r.irq = 1;
    r.pc = iss_pc;
    trap_entry(r, 32'h8000_0000 | ({27'h0, LDSP_CAUSE_IRQ} + line));
    return r;
  endfunction

  function automatic void iss_halt_request();
    iss_halted = 1;
  endfunction

  // OPERAND READ CHECKS
  typedef struct packed {
    logic        hit;
    logic        ue;
    logic [3:0]  array;
    logic [2:0]  source;
    logic [1:0]  slot;
    logic [31:0] addr;
    logic [7:0]  syndrome;
  } read_error_t;

  // The first error of a bundle is kept, except that an uncorrectable operand or data read
  // replaces a correctable one of the same source.
  function automatic void note_error(inout read_error_t e, input int k, logic [71:0] mask,
                                     logic [3:0] array, logic [2:0] source, logic [1:0] slot,
                                     int addr);
    logic [7:0] syn;
    bit ue;
    if (mask == 0) return;
    syn = flip_syndrome(k, mask);
    ue = !syndrome_correctable(k, syn);
    if (syn == 0) return;
    if (e.hit && !(ue && !e.ue && source == e.source && source != LDSP_SRC_FETCH)) return;
    e.hit = 1;
    e.ue = ue;
    e.array = array;
    e.source = source;
    e.slot = slot;
    e.addr = addr;
    e.syndrome = syn;
  endfunction

  function automatic void note_sreg_read(inout read_error_t e, input int index, logic [1:0] slot);
    note_error(e, 32, {33'h0, iss_srf_flip[index]}, LDSP_ARR_SRF, LDSP_SRC_OPERAND, slot, index);
  endfunction

  function automatic void note_vreg_read(inout read_error_t e, input int index, logic [1:0] slot);
    /* verilator unroll_disable */
    for (int g = 0; g < LDSP_GRANULES; g++)
    note_error(e, 32, {33'h0, iss_vrf_flip[index][g]}, LDSP_ARR_VRF, LDSP_SRC_OPERAND, slot,
               index * 8 + g);
  endfunction

  // CMULR and CMULI replace one lane of each pair without reading it.
  function automatic void note_acc_read(inout read_error_t e, input int index, logic [5:0] opc);
    /* verilator unroll_disable */
    for (int l = 0; l < LDSP_LANES; l++)
    if (!(opc == LDSP_VM_CMULR && l % 2 == 0) && !(opc == LDSP_VM_CMULI && l % 2 == 1))
      note_error(e, 40, {25'h0, iss_acc_flip[index][l]}, LDSP_ARR_ACC, LDSP_SRC_OPERAND,
                 LDSP_SLOT_VM, index * 16 + l);
  endfunction

  function automatic void note_data_read(inout read_error_t e, input logic [15:0] addr, int bytes);
    /* verilator unroll_disable */
    for (int w = int'(addr) >> 2; w <= (int'(addr) + bytes - 1) >> 2; w++)
    note_error(e, 32, {33'h0, iss_dword_flip[w]}, LDSP_ARR_DTCM, LDSP_SRC_LOAD, LDSP_SLOT_LS,
               w * 4);
  endfunction

  // A sub-word store reads the words it only partly covers.
  function automatic void note_partial_words(inout read_error_t e, input logic [15:0] addr,
                                             int bytes);
    int first = int'(addr) >> 2;
    int last = (int'(addr) + bytes - 1) >> 2;
    if (addr[1:0] != 0) note_data_read(e, 16'(first * 4), 1);
    if (((int'(addr) + bytes) & 3) != 0 && (last != first || addr[1:0] == 0))
      note_data_read(e, 16'(last * 4), 1);
  endfunction

  // SCALAR ALU
  function automatic logic [31:0] sb_alu(logic [5:0] opc, logic [31:0] a, logic [31:0] b);
    case (opc)
      LDSP_SB_ADD, LDSP_SB_ADDI: return a + b;
      LDSP_SB_SUB: return a - b;
      LDSP_SB_AND, LDSP_SB_ANDI: return a & b;
      LDSP_SB_OR, LDSP_SB_ORI: return a | b;
      LDSP_SB_XOR, LDSP_SB_XORI: return a ^ b;
      LDSP_SB_SLL, LDSP_SB_SLLI: return a << b[4:0];
      LDSP_SB_SRL, LDSP_SB_SRLI: return a >> b[4:0];
      LDSP_SB_SRA, LDSP_SB_SRAI: return $signed(a) >>> b[4:0];
      LDSP_SB_SLT, LDSP_SB_SLTI: return ($signed(a) < $signed(b)) ? 32'd1 : 32'd0;
      LDSP_SB_SLTU, LDSP_SB_SLTIU: return (a < b) ? 32'd1 : 32'd0;
      LDSP_SB_MUL: return a * b;
      LDSP_SB_MIN: return ($signed(a) < $signed(b)) ? a : b;
      LDSP_SB_MAX: return ($signed(a) > $signed(b)) ? a : b;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit sb_is_rr(logic [5:0] opc);
    return opc >= LDSP_SB_ADD && opc <= LDSP_SB_MAX;
  endfunction

  function automatic bit sb_is_ri(logic [5:0] opc);
    return opc >= LDSP_SB_ADDI && opc <= LDSP_SB_SLTIU;
  endfunction

  function automatic bit sb_is_branch(logic [5:0] opc);
    return opc >= LDSP_SB_BEQ && opc <= LDSP_SB_BGEU;
  endfunction

  function automatic bit sb_known(logic [5:0] opc);
    return opc == LDSP_SB_NOP || sb_is_rr(opc) || sb_is_ri(opc) || opc == LDSP_SB_MOVI ||
        opc == LDSP_SB_MOVHI || (opc >= LDSP_SB_BEQ && opc <= LDSP_SB_LOOPI) ||
        opc == LDSP_SB_MFC || opc == LDSP_SB_MTC || opc == LDSP_SB_TRAP || opc == LDSP_SB_RFT ||
        opc == LDSP_SB_HALT;
  endfunction

  function automatic bit ls_known(logic [5:0] opc);
    logic [3:0] op = opc[3:0];
    if (opc == 6'h00) return 1;
    if (opc[5:4] == 2'd3 || op == LDSP_LS_NOP) return 0;
    return (op >= LDSP_LS_LB && op <= LDSP_LS_VLD) || (op >= LDSP_LS_SB && op <= LDSP_LS_VST);
  endfunction

  function automatic bit vm_known(logic [5:0] opc);
    return opc <= LDSP_VM_ACLR;
  endfunction

  function automatic bit va_known(logic [5:0] opc);
    return (opc <= LDSP_VA_VMAX) || (opc >= LDSP_VA_VCMPEQ && opc <= LDSP_VA_VCMPLE) ||
        opc == LDSP_VA_VSEL || (opc >= LDSP_VA_VRSUM && opc <= LDSP_VA_VRMIN) ||
        (opc >= LDSP_VA_VSHUF && opc <= LDSP_VA_VMOV);
  endfunction

  function automatic bit va_writes_vector(logic [5:0] opc);
    return (opc >= LDSP_VA_VADD && opc <= LDSP_VA_VMAX) || opc == LDSP_VA_VSEL ||
        opc == LDSP_VA_VSHUF || opc == LDSP_VA_VBCAST || opc == LDSP_VA_VINS ||
        opc == LDSP_VA_VMOV;
  endfunction

  function automatic bit va_writes_scalar(logic [5:0] opc);
    return (opc >= LDSP_VA_VCMPEQ && opc <= LDSP_VA_VCMPLE) ||
        (opc >= LDSP_VA_VRSUM && opc <= LDSP_VA_VRMIN) || opc == LDSP_VA_VEXT;
  endfunction

  function automatic bit va_reads_scalar(logic [5:0] opc);
    return opc == LDSP_VA_VSEL || opc == LDSP_VA_VBCAST || opc == LDSP_VA_VINS;
  endfunction

  function automatic bit va_reads_vb(logic [5:0] opc);
    return (opc >= LDSP_VA_VADD && opc <= LDSP_VA_VSUBS) ||
        (opc >= LDSP_VA_VAND && opc <= LDSP_VA_VMAX) ||
        (opc >= LDSP_VA_VCMPEQ && opc <= LDSP_VA_VCMPLE) || opc == LDSP_VA_VSEL ||
        opc == LDSP_VA_VSHUF;
  endfunction

  function automatic bit va_reads_va(logic [5:0] opc);
    return opc != LDSP_VA_NOP && opc != LDSP_VA_VBCAST;
  endfunction

  function automatic bit vm_reads_acc(logic [5:0] opc);
    return opc != LDSP_VM_NOP && opc != LDSP_VM_VMUL && opc != LDSP_VM_ACLR;
  endfunction

  // The R operations write the even lanes and the I operations the odd lanes.
  function automatic bit vm_writes_lane(logic [5:0] opc, int lane);
    if (opc >= LDSP_VM_CMULR && opc <= LDSP_VM_CMSUR) return lane % 2 == 0;
    if (opc >= LDSP_VM_CMULI && opc <= LDSP_VM_CMSUI) return lane % 2 == 1;
    return 1;
  endfunction

  function automatic bit vm_reads_vectors(logic [5:0] opc);
    return opc >= LDSP_VM_VMUL && opc <= LDSP_VM_CMSUI;
  endfunction

  // VECTOR ALU
  function automatic void va_execute(logic [31:0] syl, logic [255:0] a, logic [255:0] b,
                                     logic [31:0] s, output logic [255:0] vres,
                                     output logic [31:0] sres);
    logic [5:0] opc = syl[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
    logic [3:0] imm = syl[3:0];
    longint x;
    longint y;
    longint sum = 0;
    longint best;
    vres = '0;
    sres = '0;
    /* verilator unroll_disable */
    for (int i = 0; i < LDSP_LANES; i++) begin
      x = lane16(a, i);
      y = lane16(b, i);
      case (opc)
        LDSP_VA_VADD: vres[16*i+:16] = 16'(x + y);
        LDSP_VA_VSUB: vres[16*i+:16] = 16'(x - y);
        LDSP_VA_VADDS: vres[16*i+:16] = sat16(x + y);
        LDSP_VA_VSUBS: vres[16*i+:16] = sat16(x - y);
        LDSP_VA_VSLL: vres[16*i+:16] = a[16*i+:16] << imm;
        LDSP_VA_VSRL: vres[16*i+:16] = a[16*i+:16] >> imm;
        LDSP_VA_VSRA: vres[16*i+:16] = lane16(a, i) >>> imm;
        LDSP_VA_VAND: vres[16*i+:16] = a[16*i+:16] & b[16*i+:16];
        LDSP_VA_VOR: vres[16*i+:16] = a[16*i+:16] | b[16*i+:16];
        LDSP_VA_VXOR: vres[16*i+:16] = a[16*i+:16] ^ b[16*i+:16];
        LDSP_VA_VMIN: vres[16*i+:16] = (x < y) ? a[16*i+:16] : b[16*i+:16];
        LDSP_VA_VMAX: vres[16*i+:16] = (x > y) ? a[16*i+:16] : b[16*i+:16];
        LDSP_VA_VCMPEQ: sres[i] = (x == y);
        LDSP_VA_VCMPLT: sres[i] = (x < y);
        LDSP_VA_VCMPLE: sres[i] = (x <= y);
        LDSP_VA_VSEL: vres[16*i+:16] = s[i] ? a[16*i+:16] : b[16*i+:16];
        LDSP_VA_VSHUF: vres[16*i+:16] = a[16*int'(b[16*i+:4])+:16];
        LDSP_VA_VBCAST: vres[16*i+:16] = s[15:0];
        LDSP_VA_VINS: vres[16*i+:16] = (i == int'(imm)) ? s[15:0] : a[16*i+:16];
        LDSP_VA_VMOV: vres[16*i+:16] = a[16*i+:16];
        default: ;
      endcase
      sum += x;
    end
    case (opc)
      LDSP_VA_VRSUM: sres = 32'(sum);
      LDSP_VA_VRMAX, LDSP_VA_VRMIN: begin
        best = lane16(a, 0);
        /* verilator unroll_disable */
        for (int i = 1; i < LDSP_LANES; i++) begin
          x = lane16(a, i);
          if ((opc == LDSP_VA_VRMAX) ? (x > best) : (x < best)) best = x;
        end
        sres = 32'(best);
      end
      LDSP_VA_VEXT: sres = 32'(longint'(lane16(a, int'(imm))));
      default: ;
    endcase
  endfunction

  // VECTOR MAC
  function automatic logic [639:0] vm_execute(logic [31:0] syl, logic [255:0] a,
                                              logic [255:0] b_in, logic [639:0] acc);
    logic [5:0] opc = syl[LDSP_SYL_OPC_HI:LDSP_SYL_OPC_LO];
    bit bc = syl[LDSP_VM_BC];
    int lane = int'(syl[LDSP_VM_LANE_HI:LDSP_VM_LANE_LO]);
    bit conj = syl[LDSP_VM_CONJ];
    logic [255:0] b = b_in;
    logic [639:0] result = acc;
    longint prod;
    longint ar;
    longint ai;
    longint br;
    longint bi;
    longint re;
    longint im;
    bit complex_op = opc >= LDSP_VM_CMULR && opc <= LDSP_VM_CMSUI;
    if (bc) begin
      /* verilator unroll_disable */
      for (int i = 0; i < LDSP_LANES; i++) begin
        if (complex_op) b[16*i+:16] = b_in[16*(2*(lane%8)+(i%2))+:16];
        else b[16*i+:16] = b_in[16*lane+:16];
      end
    end
    case (opc)
      LDSP_VM_VMUL, LDSP_VM_VMAC, LDSP_VM_VMSU: begin
        /* verilator unroll_disable */
        for (int i = 0; i < LDSP_LANES; i++) begin
          prod = longint'(lane16(a, i)) * longint'(lane16(b, i));
          if (opc == LDSP_VM_VMUL) result[40*i+:40] = sat40(prod);
          else if (opc == LDSP_VM_VMAC) result[40*i+:40] = sat40(longint'(lane40(acc, i)) + prod);
          else result[40*i+:40] = sat40(longint'(lane40(acc, i)) - prod);
        end
      end
      LDSP_VM_CMULR, LDSP_VM_CMACR, LDSP_VM_CMSUR, LDSP_VM_CMULI, LDSP_VM_CMACI, LDSP_VM_CMSUI: begin
      /* verilator unroll_disable */
      for (int k = 0; k < LDSP_LANES / 2; k++) begin
        ar = lane16(a, 2 * k);
        ai = lane16(a, 2 * k + 1);
        br = lane16(b, 2 * k);
        bi = lane16(b, 2 * k + 1);
        if (conj) bi = -bi;
        re = ar * br - ai * bi;
        im = ar * bi + ai * br;
        case (opc)
          LDSP_VM_CMULR: result[40*(2*k)+:40] = sat40(re);
          LDSP_VM_CMACR: result[40*(2*k)+:40] = sat40(longint'(lane40(acc, 2 * k)) + re);
          LDSP_VM_CMSUR: result[40*(2*k)+:40] = sat40(longint'(lane40(acc, 2 * k)) - re);
          LDSP_VM_CMULI: result[40*(2*k+1)+:40] = sat40(im);
          LDSP_VM_CMACI: result[40*(2*k+1)+:40] = sat40(longint'(lane40(acc, 2 * k + 1)) + im);
          default: result[40*(2*k+1)+:40] = sat40(longint'(lane40(acc, 2 * k + 1)) - im);
        endcase
      end
      end
      LDSP_VM_ACLR: result = '0;
      default: ;
    endcase
    return result;
  endfunction

  // BUNDLE FETCH
  function automatic logic [31:0] fetch_syllable(logic [14:0] at_pc, int k);
    return iss_pmem[(int'(at_pc[14:2]) + k) % 8192];
  endfunction

  function automatic int bundle_length(input logic [14:0] at_pc, output bit nostop);
    nostop = 0;
    /* verilator unroll_disable */
    for (int k = 0; k < LDSP_MAX_SYL; k++)
    if (fetch_syllable(at_pc, k)[LDSP_SYL_STOP]) return k + 1;
    nostop = 1;
    return LDSP_MAX_SYL;
  endfunction

  function automatic void note_fetch(inout read_error_t e, input logic [14:0] at_pc, int len);
    int word;
    /* verilator unroll_disable */
    for (int k = 0; k < len; k++) begin
      word = ((int'(at_pc[14:2]) + k) % 8192) >> 1;
      note_error(e, 64, iss_pword_flip[word], LDSP_ARR_PTCM, LDSP_SRC_FETCH,
                 fetch_syllable(at_pc, 0)[LDSP_SYL_SLOT_HI:LDSP_SYL_SLOT_LO], word * 8);
    end
  endfunction

  // ONE EXECUTION OF THE BUNDLE AT THE COMMITTED PC
  function automatic iss_result_t iss_execute();
    iss_result_t r = '0;
    logic [31:0] syl[4];
    bit nostop;
    int len;
    bit illegal = 0;
    bit [3:0] slot_v = '0;
    logic [31:0] slot_syl[4];
    logic [31:0] sb;
    logic [31:0] ls;
    logic [31:0] vm;
    logic [31:0] va;
    logic [5:0] sb_op;
    logic [5:0] ls_op;
    logic [5:0] vm_op;
    logic [5:0] va_op;
    read_error_t err = '0;
    logic [14:0] end_pc;
    logic [14:0] next_pc;
    bit taken = 0;
    logic [14:0] target = '0;
    bit addr_exc = 0;
    bit trap_op = 0;
    bit [31:0] swritten = '0;
    bit [15:0] vwritten = '0;
    int vcount = 0;
    logic [31:0] sb_res = '0;
    bit sb_we = 0;
    logic [4:0] sb_rd = '0;
    bit sb_dc = 0;
    bit mtc = 0;
    logic [4:0] mtc_idx = '0;
    logic [31:0] mtc_val = '0;
    bit rft = 0;
    bit halt = 0;
    bit loop_set = 0;
    bit loop_lvl = 0;
    logic [31:0] loop_cnt = '0;
    logic [14:0] loop_ls = '0;
    logic [14:0] loop_le = '0;
    logic [1:0] ls_mode = '0;
    logic [3:0] ls_kind = '0;
    logic [4:0] rt = '0;
    logic [4:0] rb = '0;
    logic [31:0] addr = '0;
    int size = 0;
    bit is_load = 0;
    bit is_store = 0;
    bit is_vec = 0;
    logic [31:0] ptr_new = '0;
    bit ptr_we = 0;
    logic [255:0] load_data = '0;
    logic [255:0] va_vres;
    logic [31:0] va_sres;
    logic [639:0] acc_new;
    logic [1:0] acc_idx = '0;
    logic [31:0] cond_a;
    logic [31:0] cond_b;
    bit cond;

    r.valid = 1;
    r.pc = iss_pc;

    // FETCH AND SLOTS
    len = bundle_length(iss_pc, nostop);
    r.len = 3'(len);
    if (nostop) illegal = 1;
    /* verilator unroll_disable */
    for (int k = 0; k < 4; k++) slot_syl[k] = '0;
    /* verilator unroll_disable */
    for (int k = 0; k < len; k++) begin
      syl[k] = fetch_syllable(iss_pc, k);
      if (slot_v[syl[k][30:29]]) illegal = 1;
      slot_v[syl[k][30:29]] = 1;
      slot_syl[syl[k][30:29]] = syl[k];
    end
    sb = slot_syl[LDSP_SLOT_SB];
    ls = slot_syl[LDSP_SLOT_LS];
    vm = slot_syl[LDSP_SLOT_VM];
    va = slot_syl[LDSP_SLOT_VA];
    sb_op = sb[28:23];
    ls_op = ls[28:23];
    vm_op = vm[28:23];
    va_op = va[28:23];
    end_pc = pc_add(iss_pc, len);
    note_fetch(err, iss_pc, len);

    // LEGALITY
    if (!sb_known(sb_op) || !ls_known(ls_op) || !vm_known(vm_op) || !va_known(va_op))
      illegal = 1;
    if (sb_is_rr(sb_op) && sb[7:0] != 0) illegal = 1;
    if (sb_op == LDSP_SB_MOVHI && sb[17:16] != 0) illegal = 1;
    if ((sb_op == LDSP_SB_MFC || sb_op == LDSP_SB_MTC) && sb[12:8] >= LDSP_CR_COUNT) illegal = 1;
    if (sb_op == LDSP_SB_MTC && creg_read_only(int'(sb[12:8]))) illegal = 1;
    if ((sb_op == LDSP_SB_LOOP || sb_op == LDSP_SB_LOOPI) && sb[12:0] == 0) illegal = 1;
    ls_mode = ls_op[5:4];
    ls_kind = ls_op[3:0];
    rt = ls[22:18];
    rb = ls[17:13];
    if (ls_op != 0) begin
      is_load = ls_kind >= LDSP_LS_LB && ls_kind <= LDSP_LS_VLD;
      is_store = ls_kind >= LDSP_LS_SB && ls_kind <= LDSP_LS_VST;
      is_vec = ls_kind == LDSP_LS_VLD || ls_kind == LDSP_LS_VST;
      if (ls_mode == LDSP_LS_MODE_IDX && ls[7:0] != 0) illegal = 1;
      if (is_vec && rt[4]) illegal = 1;
      if (is_load && !is_vec && ls_mode == LDSP_LS_MODE_PM && rt == rb) illegal = 1;
    end
    if (slot_v[LDSP_SLOT_VM] && vm[6]) illegal = 1;
    if (vm_op != 0) begin
      if ((vm_op == LDSP_VM_VRD || vm_op == LDSP_VM_ACLR) && (vm[20:17] != 0 || vm[7])) illegal = 1;
      if (vm_op == LDSP_VM_VRD && vm[5:0] > LDSP_VM_SHIFT_MAX) illegal = 1;
    end
    if (va_op >= LDSP_VA_VSLL && va_op <= LDSP_VA_VSRA && va[5:4] != 0) illegal = 1;

    // WRITE CONFLICTS
    begin
      int sw[$];
      int vw[$];
      if (sb_is_rr(sb_op) || sb_is_ri(sb_op) || sb_op == LDSP_SB_MOVI || sb_op == LDSP_SB_MOVHI ||
          sb_op == LDSP_SB_MFC)
        sw.push_back(int'(sb[22:18]));
      if (sb_op == LDSP_SB_CALL || sb_op == LDSP_SB_CALLR) sw.push_back(int'(LDSP_LINK_REG));
      if (ls_op != 0 && is_load && !is_vec) sw.push_back(int'(rt));
      if (ls_op != 0 && ls_mode == LDSP_LS_MODE_PM) sw.push_back(int'(rb));
      if (va_writes_scalar(va_op)) sw.push_back(int'(va[10:6]));
      if (ls_op != 0 && ls_kind == LDSP_LS_VLD) vw.push_back(int'(rt[3:0]));
      if (va_writes_vector(va_op)) vw.push_back(int'(va[22:19]));
      if (vm_op == LDSP_VM_VRD) vw.push_back(int'(vm[16:13]));
      /* verilator unroll_disable */
      foreach (sw[i]) begin
        if (swritten[sw[i]]) illegal = 1;
        swritten[sw[i]] = 1;
      end
      if (vw.size() > 2) illegal = 1;
      /* verilator unroll_disable */
      foreach (vw[i]) begin
        if (vwritten[vw[i]]) illegal = 1;
        vwritten[vw[i]] = 1;
      end
    end

    // OPERAND READS, checked in port order
    if (sb_is_rr(sb_op)) begin
      note_sreg_read(err, int'(sb[17:13]), LDSP_SLOT_SB);
      note_sreg_read(err, int'(sb[12:8]), LDSP_SLOT_SB);
    end else if (sb_is_ri(sb_op) || sb_op == LDSP_SB_JR || sb_op == LDSP_SB_CALLR ||
                 sb_op == LDSP_SB_LOOP || sb_op == LDSP_SB_MTC) begin
      note_sreg_read(err, int'(sb[17:13]), LDSP_SLOT_SB);
    end else if (sb_op == LDSP_SB_MOVHI) begin
      note_sreg_read(err, int'(sb[22:18]), LDSP_SLOT_SB);
    end else if (sb_is_branch(sb_op)) begin
      note_sreg_read(err, int'(sb[22:18]), LDSP_SLOT_SB);
      note_sreg_read(err, int'(sb[17:13]), LDSP_SLOT_SB);
    end
    if (ls_op != 0) begin
      note_sreg_read(err, int'(rb), LDSP_SLOT_LS);
      if (ls_mode == LDSP_LS_MODE_IDX) note_sreg_read(err, int'(ls[12:8]), LDSP_SLOT_LS);
      if (is_store && !is_vec) note_sreg_read(err, int'(rt), LDSP_SLOT_LS);
    end
    if (va_reads_scalar(va_op)) note_sreg_read(err, int'(va[10:6]), LDSP_SLOT_VA);
    if (vm_reads_vectors(vm_op)) begin
      note_vreg_read(err, int'(vm[20:17]), LDSP_SLOT_VM);
      note_vreg_read(err, int'(vm[16:13]), LDSP_SLOT_VM);
    end
    if (va_reads_va(va_op)) note_vreg_read(err, int'(va[18:15]), LDSP_SLOT_VA);
    if (va_reads_vb(va_op)) note_vreg_read(err, int'(va[14:11]), LDSP_SLOT_VA);
    if (ls_op != 0 && ls_kind == LDSP_LS_VST) note_vreg_read(err, int'(rt[3:0]), LDSP_SLOT_LS);
    if (vm_reads_acc(vm_op)) note_acc_read(err, int'(vm[22:21]), vm_op);

    // SCALAR SLOT
    sb_rd = sb[22:18];
    if (sb_is_rr(sb_op)) begin
      sb_res = sb_alu(sb_op, iss_sreg[sb[17:13]], iss_sreg[sb[12:8]]);
      sb_we = 1;
    end else if (sb_is_ri(sb_op)) begin
      sb_res = sb_alu(sb_op, iss_sreg[sb[17:13]], sext13(sb[12:0]));
      sb_we = 1;
    end else begin
      case (sb_op)
        LDSP_SB_MOVI: begin
          sb_res = {{14{sb[17]}}, sb[17:0]};
          sb_we = 1;
        end
        LDSP_SB_MOVHI: begin
          sb_res = {sb[15:0], iss_sreg[sb_rd][15:0]};
          sb_we = 1;
        end
        LDSP_SB_BEQ, LDSP_SB_BNE, LDSP_SB_BLT, LDSP_SB_BGE, LDSP_SB_BLTU, LDSP_SB_BGEU: begin
          cond_a = iss_sreg[sb[22:18]];
          cond_b = iss_sreg[sb[17:13]];
          case (sb_op)
            LDSP_SB_BEQ: cond = cond_a == cond_b;
            LDSP_SB_BNE: cond = cond_a != cond_b;
            LDSP_SB_BLT: cond = $signed(cond_a) < $signed(cond_b);
            LDSP_SB_BGE: cond = $signed(cond_a) >= $signed(cond_b);
            LDSP_SB_BLTU: cond = cond_a < cond_b;
            default: cond = cond_a >= cond_b;
          endcase
          taken = cond;
          target = pc_add(iss_pc, int'($signed(sb[12:0])));
        end
        LDSP_SB_J, LDSP_SB_CALL: begin
          taken = 1;
          target = pc_add(iss_pc, int'($signed(sb[22:0])));
          if (sb_op == LDSP_SB_CALL) begin
            sb_we = 1;
            sb_rd = LDSP_LINK_REG;
            sb_res = {17'h0, end_pc};
          end
        end
        LDSP_SB_JR, LDSP_SB_CALLR: begin
          taken = 1;
          target = {iss_sreg[sb[17:13]][14:2], 2'b00};
          if (sb_op == LDSP_SB_CALLR) begin
            sb_we = 1;
            sb_rd = LDSP_LINK_REG;
            sb_res = {17'h0, end_pc};
          end
        end
        LDSP_SB_LOOP, LDSP_SB_LOOPI: begin
          loop_set = 1;
          loop_lvl = sb[LDSP_SB_LVL];
          loop_cnt = (sb_op == LDSP_SB_LOOP) ? iss_sreg[sb[17:13]] : {23'h0, sb[21:13]};
          loop_ls = end_pc;
          loop_le = pc_add(end_pc, int'(sb[12:0]));
        end
        LDSP_SB_MFC: begin
          sb_res = creg_value(int'(sb[12:8]));
          sb_dc = sb[12:8] == LDSP_CR_CYCLE || sb[12:8] == LDSP_CR_IRQPEND;
          sb_we = 1;
        end
        LDSP_SB_MTC: begin
          mtc = 1;
          mtc_idx = sb[12:8];
          mtc_val = iss_sreg[sb[17:13]];
        end
        LDSP_SB_TRAP: trap_op = 1;
        LDSP_SB_RFT: rft = 1;
        LDSP_SB_HALT: halt = 1;
        default: ;
      endcase
    end

    // LOAD-STORE SLOT
    if (ls_op != 0) begin
      case (ls_mode)
        LDSP_LS_MODE_OFF: addr = iss_sreg[rb] + sext13(ls[12:0]);
        LDSP_LS_MODE_IDX: addr = iss_sreg[rb] + iss_sreg[ls[12:8]];
        default: begin
          addr = iss_sreg[rb];
          ptr_new = agu_update(int'(ls[12]), iss_sreg[rb], {{20{ls[11]}}, ls[11:0]});
          ptr_we = 1;
        end
      endcase
      case (ls_kind)
        LDSP_LS_LB, LDSP_LS_LBU, LDSP_LS_SB: size = 1;
        LDSP_LS_LH, LDSP_LS_LHU, LDSP_LS_SH: size = 2;
        LDSP_LS_LW, LDSP_LS_SW: size = 4;
        default: size = 32;
      endcase
      if (addr[31:16] != 0 || ({16'h0, addr[15:0]} + size) > 32'h1_0000) addr_exc = 1;
      if ((size == 2 || size == 32) && addr[0]) addr_exc = 1;
      if (size == 4 && addr[1:0] != 0) addr_exc = 1;
      if (!addr_exc) begin
        /* verilator unroll_disable */
        for (int k = 0; k < size; k++) load_data[8*k+:8] = iss_dmem[addr[15:0]+16'(k)];
        case (ls_kind)
          LDSP_LS_LB: load_data = {{248{load_data[7]}}, load_data[7:0]};
          LDSP_LS_LBU: load_data = {248'h0, load_data[7:0]};
          LDSP_LS_LH: load_data = {{240{load_data[15]}}, load_data[15:0]};
          LDSP_LS_LHU: load_data = {240'h0, load_data[15:0]};
          default: ;
        endcase
      end
    end

    // VECTOR SLOTS
    va_execute(va, iss_vreg[va[18:15]], iss_vreg[va[14:11]], iss_sreg[va[10:6]], va_vres, va_sres);
    acc_idx = vm[22:21];
    acc_new = vm_execute(vm, iss_vreg[vm[20:17]], iss_vreg[vm[16:13]], iss_acc[acc_idx]);

    // EXCEPTIONS
    if (!err.hit && !illegal && !addr_exc && ls_op != 0 && is_load)
      note_data_read(err, addr[15:0], size);
    if (!err.hit && !illegal && !addr_exc && ls_op != 0 && is_store)
      note_partial_words(err, addr[15:0], size);
    if (err.hit && !err.ue && iss_head_replays < ISS_REPLAY_LIMIT) begin
      log_event(log_info(0, err.array, err.source, err.slot, err.syndrome), err.addr, iss_pc, 0);
      iss_replays++;
      iss_head_replays++;
      /* verilator unroll_disable */
      foreach (iss_replay_upsets[i])
      iss_flip(iss_replay_upsets[i].array, iss_replay_upsets[i].index, iss_replay_upsets[i].mask);
      iss_replay_upsets.delete();
      repair(err.array, int'(err.addr));
      r.replay = 1;
      r.next_pc = iss_pc;
      return r;
    end
    if (err.hit) begin
      log_event(log_info(err.ue, err.array, err.source, err.slot, err.syndrome), err.addr, iss_pc, 1);
      r.ecc = 1;
      trap_entry(r, {27'h0, LDSP_CAUSE_ECC});
      return r;
    end
    if (illegal) begin
      trap_entry(r, {27'h0, LDSP_CAUSE_ILLEGAL});
      return r;
    end
    if (addr_exc) begin
      trap_entry(r, {27'h0, LDSP_CAUSE_ADDRESS});
      return r;
    end
    if (trap_op) begin
      trap_entry(r, {27'h0, LDSP_CAUSE_TRAP});
      return r;
    end

    // NEXT PC AND LOOPS
    r.commit = 1;
    next_pc = end_pc;
    if (taken) begin
      next_pc = target;
    end else if (rft) begin
      next_pc = {iss_creg[LDSP_CR_EPC][14:2], 2'b00};
    end else if (loop_set) begin
      next_pc = (loop_cnt == 0) ? loop_le : loop_ls;
    end else if (end_pc == iss_creg[LDSP_CR_LE0][14:0] && iss_creg[LDSP_CR_LC0] != 0) begin
      if (iss_creg[LDSP_CR_LC0] > 1) begin
        next_pc = iss_creg[LDSP_CR_LS0][14:0];
        iss_creg[LDSP_CR_LC0]--;
      end else begin
        iss_creg[LDSP_CR_LC0] = 0;
        if (end_pc == iss_creg[LDSP_CR_LE1][14:0] && iss_creg[LDSP_CR_LC1] != 0) begin
          if (iss_creg[LDSP_CR_LC1] > 1) next_pc = iss_creg[LDSP_CR_LS1][14:0];
          iss_creg[LDSP_CR_LC1]--;
        end
      end
    end else if (end_pc == iss_creg[LDSP_CR_LE1][14:0] && iss_creg[LDSP_CR_LC1] != 0) begin
      if (iss_creg[LDSP_CR_LC1] > 1) next_pc = iss_creg[LDSP_CR_LS1][14:0];
      iss_creg[LDSP_CR_LC1]--;
    end
    if (loop_set) begin
      iss_creg[loop_lvl ? LDSP_CR_LS1 : LDSP_CR_LS0] = {17'h0, loop_ls};
      iss_creg[loop_lvl ? LDSP_CR_LE1 : LDSP_CR_LE0] = {17'h0, loop_le};
      iss_creg[loop_lvl ? LDSP_CR_LC1 : LDSP_CR_LC0] = loop_cnt;
    end
    if (rft) iss_creg[LDSP_CR_STATUS][LDSP_ST_IE] = iss_creg[LDSP_CR_STATUS][LDSP_ST_PIE];

    // RESULTS
    if (sb_we) begin
      r.swe[0] = 1;
      r.sidx[0] = sb_rd;
      r.sdata[0] = sb_res;
      r.sdc[0] = sb_dc;
    end
    if (ls_op != 0 && is_load && !is_vec) begin
      r.swe[1] = 1;
      r.sidx[1] = rt;
      r.sdata[1] = load_data[31:0];
    end
    if (ptr_we) begin
      r.swe[2] = 1;
      r.sidx[2] = rb;
      r.sdata[2] = ptr_new;
    end
    if (va_writes_scalar(va_op)) begin
      r.swe[3] = 1;
      r.sidx[3] = va[10:6];
      r.sdata[3] = va_sres;
    end
    if (va_writes_vector(va_op)) begin
      r.vwe[0] = 1;
      r.vidx[0] = va[22:19];
      r.vdata[0] = va_vres;
    end
    if (ls_op != 0 && ls_kind == LDSP_LS_VLD) begin
      r.vwe[1] = 1;
      r.vidx[1] = rt[3:0];
      r.vdata[1] = load_data;
    end
    if (vm_op == LDSP_VM_VRD) begin
      r.vwe[2] = 1;
      r.vidx[2] = vm[16:13];
      /* verilator unroll_disable */
      for (int i = 0; i < LDSP_LANES; i++)
      r.vdata[2][16*i+:16] = readout(lane40(iss_acc[acc_idx], i), int'(vm[5:0]));
    end
    if (vm_op != 0 && vm_op != LDSP_VM_VRD) begin
      r.awe = 1;
      r.aidx = acc_idx;
      r.adata = acc_new;
    end
    if (ls_op != 0 && is_store) begin
      r.st_v = 1;
      r.st_addr = addr[15:0];
      r.st_data = is_vec ? iss_vreg[rt[3:0]] : {224'h0, iss_sreg[rt]};
      r.st_be = (size == 32) ? 32'hffff_ffff : ((32'd1 << size) - 1);
    end

    // WRITE BACK
    /* verilator unroll_disable */
    for (int p = 0; p < 4; p++)
    if (r.swe[p]) begin
      iss_sreg[r.sidx[p]] = r.sdata[p];
      iss_srf_flip[r.sidx[p]] = '0;
    end
    /* verilator unroll_disable */
    for (int p = 0; p < 3; p++)
    if (r.vwe[p]) begin
      iss_vreg[r.vidx[p]] = r.vdata[p];
      /* verilator unroll_disable */
      for (int g = 0; g < LDSP_GRANULES; g++) iss_vrf_flip[r.vidx[p]][g] = '0;
    end
    if (r.awe) begin
      iss_acc[r.aidx] = r.adata;
      /* verilator unroll_disable */
      for (int l = 0; l < LDSP_LANES; l++)
      if (vm_writes_lane(vm_op, l)) iss_acc_flip[r.aidx][l] = '0;
    end
    if (r.st_v) begin
      /* verilator unroll_disable */
      for (int k = 0; k < size; k++) iss_dmem[r.st_addr+16'(k)] = r.st_data[8*k+:8];
      /* verilator unroll_disable */
      for (int w = (int'(r.st_addr) + 3) >> 2; w * 4 + 3 < int'(r.st_addr) + size; w++)
      iss_dword_flip[w] = '0;
    end
    if (mtc) iss_creg[mtc_idx] = mtc_val & creg_mask(int'(mtc_idx));
    if (halt) iss_halted = 1;
    iss_in_trap = 0;
    iss_pc = next_pc;
    r.halt = halt;
    r.next_pc = next_pc;
    return r;
  endfunction

  // ONE BUNDLE
  // A correctable first-ranked error logs, repairs the word and runs the bundle again, at most
  // twice in a row, so the bundle always ends in a commit or a trap.
  function automatic iss_result_t iss_step();
    iss_result_t r;
    int replays = 0;
    r = iss_execute();
    while (r.replay) begin
      replays++;
      r = iss_execute();
    end
    r.replays = 2'(replays);
    iss_head_replays = 0;
    return r;
  endfunction

  // DESCRIPTION FOR MESSAGES
  function automatic string iss_describe(iss_result_t r);
    string text;
    text = $sformatf("pc=%04h next=%04h len=%0d", r.pc, r.next_pc, r.len);
    if (r.trap) text = {text, $sformatf(" trap cause=%08h", r.cause)};
    if (r.irq) text = {text, " irq"};
    if (r.fatal) text = {text, " fatal"};
    if (r.halt) text = {text, " halt"};
    if (r.replays != 0) text = {text, $sformatf(" after %0d replays", r.replays)};
    /* verilator unroll_disable */
    for (int p = 0; p < 4; p++)
    if (r.swe[p]) text = {text, $sformatf(" r%0d=%08h", r.sidx[p], r.sdata[p])};
    /* verilator unroll_disable */
    for (int p = 0; p < 3; p++)
    if (r.vwe[p]) text = {text, $sformatf(" v%0d=%064h", r.vidx[p], r.vdata[p])};
    if (r.awe) text = {text, $sformatf(" a%0d=%0160h", r.aidx, r.adata)};
    if (r.st_v) text = {text, $sformatf(" st[%04h] be=%08h data=%064h", r.st_addr, r.st_be,
                                        r.st_data)};
    return text;
  endfunction

endpackage
