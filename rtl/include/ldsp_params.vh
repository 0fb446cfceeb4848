// Loughor-DSP widths, memory map, array codes and register offsets.

// Every module includes the whole table and uses a few entries.
/* verilator lint_off UNUSEDPARAM */

// DATAPATH WIDTHS
localparam integer LDSP_XLEN = 32;
localparam integer LDSP_VLEN = 256;
localparam integer LDSP_LANES = 16;
localparam integer LDSP_LANE_W = 16;
localparam integer LDSP_ACC_W = 40;
localparam integer LDSP_NSREG = 32;
localparam integer LDSP_NVREG = 16;
localparam integer LDSP_NACC = 4;
localparam integer LDSP_SREG_IDX_W = 5;
localparam integer LDSP_VREG_IDX_W = 4;
localparam integer LDSP_ACC_IDX_W = 2;
localparam integer LDSP_TAG_W = 3;  // in-flight bundle tag

// PROGRAM ADDRESSING
localparam integer LDSP_PC_W = 15;  // byte address, bits 1:0 always zero
localparam integer LDSP_LINE_W = 128;
localparam integer LDSP_PWORD_W = 64;
localparam integer LDSP_PCODE_W = 72;
localparam integer LDSP_PLINES = 2048;
localparam integer LDSP_PLINE_IDX_W = 11;
localparam integer LDSP_PBANK_ROWS = 1024;  // per even or odd line bank
localparam integer LDSP_FBUF_LINES = 4;

// DATA ADDRESSING
localparam integer LDSP_DADDR_W = 16;  // byte address
localparam integer LDSP_DBANKS = 16;
localparam integer LDSP_DBANK_IDX_W = 4;
localparam integer LDSP_DROWS = 1024;
localparam integer LDSP_DROW_W = 10;
localparam integer LDSP_DWORD_W = 32;
localparam integer LDSP_DCODE_W = 39;
localparam integer LDSP_VWORDS = 9;  // words touched by one vector access, at most
localparam integer LDSP_SB_ENTRIES = 8;  // store buffer

// SECDED
localparam integer LDSP_CHK32_W = 7;
localparam integer LDSP_CHK40_W = 7;
localparam integer LDSP_CHK64_W = 8;
localparam integer LDSP_ACC_CODE_W = 47;
localparam integer LDSP_GRANULES = 8;  // vector register granules of 32 bits

// AXI MAP, byte addresses on the 32-bit AXI address
localparam [31:0] LDSP_AXI_DTCM_BASE = 32'h0000_0000;
localparam [31:0] LDSP_AXI_DTCM_SIZE = 32'h0001_0000;
localparam [31:0] LDSP_AXI_PTCM_BASE = 32'h0002_0000;
localparam [31:0] LDSP_AXI_PTCM_SIZE = 32'h0000_8000;

// AXI RESPONSES
localparam [1:0] LDSP_RESP_OKAY = 2'b00;
localparam [1:0] LDSP_RESP_SLVERR = 2'b10;
localparam [1:0] LDSP_RESP_DECERR = 2'b11;

// PROTECTED ARRAYS, error log and injection codes
localparam [3:0] LDSP_ARR_NONE = 4'd0;
localparam [3:0] LDSP_ARR_PTCM = 4'd1;
localparam [3:0] LDSP_ARR_FBUF = 4'd2;
localparam [3:0] LDSP_ARR_PIPE = 4'd3;  // parity of decoded bundle and PC
localparam [3:0] LDSP_ARR_SRF = 4'd4;
localparam [3:0] LDSP_ARR_VRF = 4'd5;
localparam [3:0] LDSP_ARR_ACC = 4'd6;
localparam [3:0] LDSP_ARR_DTCM = 4'd7;
localparam [3:0] LDSP_ARR_STBUF = 4'd8;
localparam [3:0] LDSP_ARR_CTRL = 4'd9;  // committed PC, loop and control registers
localparam integer LDSP_NARRAYS = 10;

// Parity injection targets, INJ_INDEX = unit * 8 + stage
localparam [2:0] LDSP_PAR_UNIT_BUNDLE = 3'd0;  // bundle and PC copy
localparam [2:0] LDSP_PAR_UNIT_SB = 3'd1;
localparam [2:0] LDSP_PAR_UNIT_LS = 3'd2;
localparam [2:0] LDSP_PAR_UNIT_VM = 3'd3;
localparam [2:0] LDSP_PAR_UNIT_VA = 3'd4;
localparam [2:0] LDSP_PAR_STAGE_R = 3'd0;  // D to R register, bundle copy only
localparam [2:0] LDSP_PAR_STAGE_E1 = 3'd1;
localparam [2:0] LDSP_PAR_STAGE_E2 = 3'd2;
localparam [2:0] LDSP_PAR_STAGE_E3 = 3'd3;
localparam [2:0] LDSP_PAR_STAGE_C = 3'd4;

// ERROR SOURCES
localparam [2:0] LDSP_SRC_FETCH = 3'd0;
localparam [2:0] LDSP_SRC_OPERAND = 3'd1;
localparam [2:0] LDSP_SRC_LOAD = 3'd2;
localparam [2:0] LDSP_SRC_DRAIN = 3'd3;
localparam [2:0] LDSP_SRC_DMA = 3'd4;
localparam [2:0] LDSP_SRC_SCRUB = 3'd5;
localparam [2:0] LDSP_SRC_REPAIR = 3'd6;
localparam [2:0] LDSP_SRC_CHECK = 3'd7;  // commit-time consistency check

// APB REGISTER OFFSETS, 12-bit byte address
localparam [11:0] LDSP_APB_ID = 12'h000;
localparam [11:0] LDSP_APB_CTRL = 12'h004;
localparam [11:0] LDSP_APB_STATUS = 12'h008;
localparam [11:0] LDSP_APB_BOOT = 12'h00c;
localparam [11:0] LDSP_APB_PC = 12'h010;
localparam [11:0] LDSP_APB_IRQ = 12'h014;
localparam [11:0] LDSP_APB_ELOG_INFO = 12'h020;
localparam [11:0] LDSP_APB_ELOG_ADDR = 12'h024;
localparam [11:0] LDSP_APB_ELOG_PC = 12'h028;
localparam [11:0] LDSP_APB_ELOG_CLR = 12'h02c;
localparam [11:0] LDSP_APB_TREC_INFO = 12'h030;
localparam [11:0] LDSP_APB_TREC_ADDR = 12'h034;
localparam [11:0] LDSP_APB_TREC_PC = 12'h038;
localparam [11:0] LDSP_APB_ERRCNT0 = 12'h040;  // one per array, 0x040 to 0x064
localparam [11:0] LDSP_APB_CYCLES = 12'h080;
localparam [11:0] LDSP_APB_BUNDLES = 12'h084;
localparam [11:0] LDSP_APB_MACBUSY = 12'h088;
localparam [11:0] LDSP_APB_STALLS = 12'h08c;
localparam [11:0] LDSP_APB_REPLAYS = 12'h090;
localparam [11:0] LDSP_APB_SCRUB_CTRL = 12'h0a0;
localparam [11:0] LDSP_APB_SCRUB_STAT = 12'h0a4;
localparam [11:0] LDSP_APB_INJ_ARRAY = 12'h0c0;
localparam [11:0] LDSP_APB_INJ_INDEX = 12'h0c4;
localparam [11:0] LDSP_APB_INJ_MASK0 = 12'h0c8;
localparam [11:0] LDSP_APB_INJ_MASK1 = 12'h0cc;
localparam [11:0] LDSP_APB_INJ_ARM = 12'h0d0;
localparam [11:0] LDSP_APB_SCRUB_PASS = 12'h0a8;

localparam [31:0] LDSP_ID_VALUE = 32'h4c44_5350;  // "LDSP"

// PRODUCER AVAILABILITY, first stage register holding a result
localparam [1:0] LDSP_AVAIL_E2 = 2'd0;
localparam [1:0] LDSP_AVAIL_E3 = 2'd1;
localparam [1:0] LDSP_AVAIL_C = 2'd2;

/* verilator lint_on UNUSEDPARAM */
