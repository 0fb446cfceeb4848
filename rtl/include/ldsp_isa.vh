// Loughor-DSP instruction encodings and field positions.

// Every module includes the whole table and uses a few entries.
/* verilator lint_off UNUSEDPARAM */

// SYLLABLE
localparam integer LDSP_SYL_W = 32;
localparam integer LDSP_SYL_STOP = 31;  // 1 ends the bundle
localparam integer LDSP_SYL_SLOT_HI = 30;
localparam integer LDSP_SYL_SLOT_LO = 29;
localparam integer LDSP_SYL_OPC_HI = 28;
localparam integer LDSP_SYL_OPC_LO = 23;
localparam integer LDSP_MAX_SYL = 4;

// SLOT CODES
localparam [1:0] LDSP_SLOT_SB = 2'd0;  // scalar and branch
localparam [1:0] LDSP_SLOT_LS = 2'd1;  // load-store
localparam [1:0] LDSP_SLOT_VM = 2'd2;  // vector MAC
localparam [1:0] LDSP_SLOT_VA = 2'd3;  // vector ALU and permute

// SCALAR SLOT FIELDS
localparam integer LDSP_SB_RD_HI = 22;
localparam integer LDSP_SB_RD_LO = 18;
localparam integer LDSP_SB_RS1_HI = 17;
localparam integer LDSP_SB_RS1_LO = 13;
localparam integer LDSP_SB_RS2_HI = 12;
localparam integer LDSP_SB_RS2_LO = 8;
localparam integer LDSP_SB_IMM13_HI = 12;
localparam integer LDSP_SB_IMM18_HI = 17;
localparam integer LDSP_SB_BRS1_HI = 22;  // branch compares name rs1 here
localparam integer LDSP_SB_BRS1_LO = 18;
localparam integer LDSP_SB_BRS2_HI = 17;
localparam integer LDSP_SB_BRS2_LO = 13;
localparam integer LDSP_SB_OFF23_HI = 22;
localparam integer LDSP_SB_LVL = 22;  // loop level
localparam integer LDSP_SB_LCNT_HI = 21;  // immediate loop count, 9 bits
localparam integer LDSP_SB_LCNT_LO = 13;
localparam integer LDSP_SB_LEND_HI = 12;  // loop body length in syllables, 13 bits
localparam integer LDSP_SB_CREG_HI = 12;
localparam integer LDSP_SB_CREG_LO = 8;

// SCALAR SLOT OPCODES
localparam [5:0] LDSP_SB_NOP = 6'h00;
localparam [5:0] LDSP_SB_ADD = 6'h01;
localparam [5:0] LDSP_SB_SUB = 6'h02;
localparam [5:0] LDSP_SB_AND = 6'h03;
localparam [5:0] LDSP_SB_OR = 6'h04;
localparam [5:0] LDSP_SB_XOR = 6'h05;
localparam [5:0] LDSP_SB_SLL = 6'h06;
localparam [5:0] LDSP_SB_SRL = 6'h07;
localparam [5:0] LDSP_SB_SRA = 6'h08;
localparam [5:0] LDSP_SB_SLT = 6'h09;
localparam [5:0] LDSP_SB_SLTU = 6'h0a;
localparam [5:0] LDSP_SB_MUL = 6'h0b;
localparam [5:0] LDSP_SB_MIN = 6'h0c;
localparam [5:0] LDSP_SB_MAX = 6'h0d;
localparam [5:0] LDSP_SB_ADDI = 6'h10;
localparam [5:0] LDSP_SB_ANDI = 6'h11;
localparam [5:0] LDSP_SB_ORI = 6'h12;
localparam [5:0] LDSP_SB_XORI = 6'h13;
localparam [5:0] LDSP_SB_SLLI = 6'h14;
localparam [5:0] LDSP_SB_SRLI = 6'h15;
localparam [5:0] LDSP_SB_SRAI = 6'h16;
localparam [5:0] LDSP_SB_SLTI = 6'h17;
localparam [5:0] LDSP_SB_SLTIU = 6'h18;
localparam [5:0] LDSP_SB_MOVI = 6'h19;
localparam [5:0] LDSP_SB_MOVHI = 6'h1a;
localparam [5:0] LDSP_SB_BEQ = 6'h20;
localparam [5:0] LDSP_SB_BNE = 6'h21;
localparam [5:0] LDSP_SB_BLT = 6'h22;
localparam [5:0] LDSP_SB_BGE = 6'h23;
localparam [5:0] LDSP_SB_BLTU = 6'h24;
localparam [5:0] LDSP_SB_BGEU = 6'h25;
localparam [5:0] LDSP_SB_J = 6'h26;
localparam [5:0] LDSP_SB_CALL = 6'h27;
localparam [5:0] LDSP_SB_JR = 6'h28;
localparam [5:0] LDSP_SB_CALLR = 6'h29;
localparam [5:0] LDSP_SB_LOOP = 6'h2a;
localparam [5:0] LDSP_SB_LOOPI = 6'h2b;
localparam [5:0] LDSP_SB_MFC = 6'h30;
localparam [5:0] LDSP_SB_MTC = 6'h31;
localparam [5:0] LDSP_SB_TRAP = 6'h38;
localparam [5:0] LDSP_SB_RFT = 6'h39;
localparam [5:0] LDSP_SB_HALT = 6'h3a;

localparam [4:0] LDSP_LINK_REG = 5'd31;  // CALL and CALLR write the link here

// LOAD-STORE SLOT FIELDS
localparam integer LDSP_LS_RT_HI = 22;  // data register, scalar or vector
localparam integer LDSP_LS_RT_LO = 18;
localparam integer LDSP_LS_RB_HI = 17;  // base or pointer register
localparam integer LDSP_LS_RB_LO = 13;
localparam integer LDSP_LS_RI_HI = 12;  // index register
localparam integer LDSP_LS_RI_LO = 8;
localparam integer LDSP_LS_IMM13_HI = 12;  // byte offset, signed
localparam integer LDSP_LS_AGU = 12;  // address generator for post-modify
localparam integer LDSP_LS_INC_HI = 11;  // post-modify increment, bytes, signed
localparam integer LDSP_LS_MODE_HI = 28;  // opcode bits 5:4 select the mode
localparam integer LDSP_LS_MODE_LO = 27;

// LOAD-STORE ADDRESSING MODES
localparam [1:0] LDSP_LS_MODE_OFF = 2'd0;  // rb + imm13
localparam [1:0] LDSP_LS_MODE_IDX = 2'd1;  // rb + ri
localparam [1:0] LDSP_LS_MODE_PM = 2'd2;  // rb, then rb updated by the AGU

// LOAD-STORE OPERATIONS, opcode bits 3:0
localparam [3:0] LDSP_LS_NOP = 4'h0;
localparam [3:0] LDSP_LS_LB = 4'h1;
localparam [3:0] LDSP_LS_LBU = 4'h2;
localparam [3:0] LDSP_LS_LH = 4'h3;
localparam [3:0] LDSP_LS_LHU = 4'h4;
localparam [3:0] LDSP_LS_LW = 4'h5;
localparam [3:0] LDSP_LS_VLD = 4'h6;
localparam [3:0] LDSP_LS_SB = 4'h9;
localparam [3:0] LDSP_LS_SH = 4'ha;
localparam [3:0] LDSP_LS_SW = 4'hb;
localparam [3:0] LDSP_LS_VST = 4'hc;

// VECTOR MAC SLOT FIELDS
localparam integer LDSP_VM_ACC_HI = 22;
localparam integer LDSP_VM_ACC_LO = 21;
localparam integer LDSP_VM_VA_HI = 20;
localparam integer LDSP_VM_VA_LO = 17;
localparam integer LDSP_VM_VB_HI = 16;  // second operand, or read-out destination
localparam integer LDSP_VM_VB_LO = 13;
localparam integer LDSP_VM_BC = 12;  // broadcast one lane of vb
localparam integer LDSP_VM_LANE_HI = 11;
localparam integer LDSP_VM_LANE_LO = 8;
localparam integer LDSP_VM_CONJ = 7;  // conjugate vb in complex operations
localparam integer LDSP_VM_SHIFT_HI = 5;  // read-out right shift
localparam integer LDSP_VM_SHIFT_LO = 0;

// VECTOR MAC SLOT OPCODES
localparam [5:0] LDSP_VM_NOP = 6'h00;
localparam [5:0] LDSP_VM_VMUL = 6'h01;
localparam [5:0] LDSP_VM_VMAC = 6'h02;
localparam [5:0] LDSP_VM_VMSU = 6'h03;
localparam [5:0] LDSP_VM_CMULR = 6'h04;
localparam [5:0] LDSP_VM_CMACR = 6'h05;
localparam [5:0] LDSP_VM_CMSUR = 6'h06;
localparam [5:0] LDSP_VM_CMULI = 6'h07;
localparam [5:0] LDSP_VM_CMACI = 6'h08;
localparam [5:0] LDSP_VM_CMSUI = 6'h09;
localparam [5:0] LDSP_VM_VRD = 6'h0a;
localparam [5:0] LDSP_VM_ACLR = 6'h0b;

localparam integer LDSP_VM_SHIFT_MAX = 39;  // read-out shifts above this are illegal

// VECTOR ALU SLOT FIELDS
localparam integer LDSP_VA_VD_HI = 22;
localparam integer LDSP_VA_VD_LO = 19;
localparam integer LDSP_VA_VA_HI = 18;
localparam integer LDSP_VA_VA_LO = 15;
localparam integer LDSP_VA_VB_HI = 14;
localparam integer LDSP_VA_VB_LO = 11;
localparam integer LDSP_VA_RS_HI = 10;  // scalar source or destination
localparam integer LDSP_VA_RS_LO = 6;
localparam integer LDSP_VA_IMM_HI = 5;  // shift amount or lane index
localparam integer LDSP_VA_IMM_LO = 0;

// VECTOR ALU SLOT OPCODES
localparam [5:0] LDSP_VA_NOP = 6'h00;
localparam [5:0] LDSP_VA_VADD = 6'h01;
localparam [5:0] LDSP_VA_VSUB = 6'h02;
localparam [5:0] LDSP_VA_VADDS = 6'h03;
localparam [5:0] LDSP_VA_VSUBS = 6'h04;
localparam [5:0] LDSP_VA_VSLL = 6'h05;
localparam [5:0] LDSP_VA_VSRL = 6'h06;
localparam [5:0] LDSP_VA_VSRA = 6'h07;
localparam [5:0] LDSP_VA_VAND = 6'h08;
localparam [5:0] LDSP_VA_VOR = 6'h09;
localparam [5:0] LDSP_VA_VXOR = 6'h0a;
localparam [5:0] LDSP_VA_VMIN = 6'h0b;
localparam [5:0] LDSP_VA_VMAX = 6'h0c;
localparam [5:0] LDSP_VA_VCMPEQ = 6'h10;
localparam [5:0] LDSP_VA_VCMPLT = 6'h11;
localparam [5:0] LDSP_VA_VCMPLE = 6'h12;
localparam [5:0] LDSP_VA_VSEL = 6'h14;
localparam [5:0] LDSP_VA_VRSUM = 6'h18;
localparam [5:0] LDSP_VA_VRMAX = 6'h19;
localparam [5:0] LDSP_VA_VRMIN = 6'h1a;
localparam [5:0] LDSP_VA_VSHUF = 6'h1c;
localparam [5:0] LDSP_VA_VBCAST = 6'h1d;
localparam [5:0] LDSP_VA_VEXT = 6'h1e;
localparam [5:0] LDSP_VA_VINS = 6'h1f;
localparam [5:0] LDSP_VA_VMOV = 6'h20;

// CONTROL REGISTERS, MFC and MTC index
localparam [4:0] LDSP_CR_STATUS = 5'd0;
localparam [4:0] LDSP_CR_EPC = 5'd1;
localparam [4:0] LDSP_CR_CAUSE = 5'd2;
localparam [4:0] LDSP_CR_TVEC = 5'd3;
localparam [4:0] LDSP_CR_LS0 = 5'd4;
localparam [4:0] LDSP_CR_LE0 = 5'd5;
localparam [4:0] LDSP_CR_LC0 = 5'd6;
localparam [4:0] LDSP_CR_LS1 = 5'd7;
localparam [4:0] LDSP_CR_LE1 = 5'd8;
localparam [4:0] LDSP_CR_LC1 = 5'd9;
localparam [4:0] LDSP_CR_AM0 = 5'd10;  // AGU 0 mode and bit-reverse width
localparam [4:0] LDSP_CR_AB0 = 5'd11;  // AGU 0 circular base
localparam [4:0] LDSP_CR_AL0 = 5'd12;  // AGU 0 circular length
localparam [4:0] LDSP_CR_AM1 = 5'd13;
localparam [4:0] LDSP_CR_AB1 = 5'd14;
localparam [4:0] LDSP_CR_AL1 = 5'd15;
localparam [4:0] LDSP_CR_IRQEN = 5'd16;
localparam [4:0] LDSP_CR_IRQPEND = 5'd17;  // read only
localparam [4:0] LDSP_CR_ELOG_INFO = 5'd18;  // read only, error log
localparam [4:0] LDSP_CR_ELOG_ADDR = 5'd19;
localparam [4:0] LDSP_CR_ELOG_PC = 5'd20;
localparam [4:0] LDSP_CR_TREC_INFO = 5'd21;  // read only, trap error record
localparam [4:0] LDSP_CR_TREC_ADDR = 5'd22;
localparam [4:0] LDSP_CR_TREC_PC = 5'd23;
localparam [4:0] LDSP_CR_CYCLE = 5'd24;  // read only
localparam [4:0] LDSP_CR_SCRATCH = 5'd25;
localparam integer LDSP_CR_COUNT = 26;  // indices at or above this are illegal

// STATUS BITS
localparam integer LDSP_ST_IE = 0;  // interrupts enabled
localparam integer LDSP_ST_PIE = 1;  // IE before trap entry

// AGU MODES, AMn bits 1:0, bit-reverse width in AMn bits 7:4
localparam [1:0] LDSP_AGU_LINEAR = 2'd0;
localparam [1:0] LDSP_AGU_CIRC = 2'd1;
localparam [1:0] LDSP_AGU_BITREV = 2'd2;

// TRAP CAUSES, CAUSE bits 4:0, bit 31 marks an interrupt
localparam [4:0] LDSP_CAUSE_NONE = 5'd0;
localparam [4:0] LDSP_CAUSE_ILLEGAL = 5'd1;
localparam [4:0] LDSP_CAUSE_ADDRESS = 5'd2;
localparam [4:0] LDSP_CAUSE_TRAP = 5'd3;
localparam [4:0] LDSP_CAUSE_ECC = 5'd4;  // uncorrectable, or correctable while replay is absent
localparam [4:0] LDSP_CAUSE_IRQ = 5'd16;  // plus the line number

/* verilator lint_on UNUSEDPARAM */
