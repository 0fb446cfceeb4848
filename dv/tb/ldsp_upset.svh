// REGISTER FILE UPSETS
// Direct writes of the raw code-word arrays. The upset_ tasks tell the model the same mask at
// once, the flip_ functions leave that to the caller.
function automatic void flip_srf(int index, logic [38:0] mask);
  u_core.u_srf.srf_mem_q[index] = u_core.u_srf.srf_mem_q[index] ^ mask;
endfunction

function automatic void flip_vrf(int entry, logic [38:0] mask);
  u_core.u_vrf.vrf_mem_q[entry] = u_core.u_vrf.vrf_mem_q[entry] ^ mask;
endfunction

function automatic void flip_acc(int entry, logic [46:0] mask);
  u_core.u_acc.acc_mem_q[entry] = u_core.u_acc.acc_mem_q[entry] ^ mask;
endfunction

task automatic upset_srf(int index, logic [38:0] mask);
  flip_srf(index, mask);
  iss_flip_sreg(index, mask);
endtask

task automatic upset_vrf(int index, int granule, logic [38:0] mask);
  flip_vrf(index * 8 + granule, mask);
  iss_flip_vreg(index, granule, mask);
endtask

task automatic upset_acc(int index, int lane, logic [46:0] mask);
  flip_acc(index * 16 + lane, mask);
  iss_flip_acc(index, lane, mask);
endtask

// MEMORY UPSETS
task automatic upset_dtcm(int word, logic [38:0] mask);
  flip_dtcm_word(word, mask);
  iss_flip_dword(word, mask);
endtask

task automatic upset_ptcm(int word, logic [71:0] mask);
  write_pword(word, read_pword(word) ^ mask);
  iss_flip_pword(word, mask);
endtask

// Code word {check, data} of one data TCM word as the bank macros hold it now.
function automatic logic [38:0] dtcm_word_now(int word);
  int row = word / LDSP_DBANKS;
  case (word % LDSP_DBANKS)
    0:
    return {
      u_core.u_dtcm.g_bank[0].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[0].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    1:
    return {
      u_core.u_dtcm.g_bank[1].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[1].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    2:
    return {
      u_core.u_dtcm.g_bank[2].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[2].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    3:
    return {
      u_core.u_dtcm.g_bank[3].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[3].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    4:
    return {
      u_core.u_dtcm.g_bank[4].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[4].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    5:
    return {
      u_core.u_dtcm.g_bank[5].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[5].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    6:
    return {
      u_core.u_dtcm.g_bank[6].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[6].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    7:
    return {
      u_core.u_dtcm.g_bank[7].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[7].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    8:
    return {
      u_core.u_dtcm.g_bank[8].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[8].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    9:
    return {
      u_core.u_dtcm.g_bank[9].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[9].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    10:
    return {
      u_core.u_dtcm.g_bank[10].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[10].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    11:
    return {
      u_core.u_dtcm.g_bank[11].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[11].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    12:
    return {
      u_core.u_dtcm.g_bank[12].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[12].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    13:
    return {
      u_core.u_dtcm.g_bank[13].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[13].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    14:
    return {
      u_core.u_dtcm.g_bank[14].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[14].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
    default:
    return {
      u_core.u_dtcm.g_bank[15].u_bank.u_check.g_1024x8.u_macro.mem[row][6:0],
      u_core.u_dtcm.g_bank[15].u_bank.u_data.g_1024x32.u_macro.mem[row]
    };
  endcase
endfunction

// PIPELINE REGISTER UPSETS
// A parity-covered register is every flop under one parity bit, the parity flop included.
// Its fields are listed here as declared, and their widths are taken from the declarations.
// The valid flags of the stages sit outside these registers and are not listed.
typedef struct {
  string register;
  string field;
  int stage;  // 0 R, 1 E1, 2 E2, 3 E3, 4 C
} pipe_field_t;

localparam int PIPE_FIELDS = 80;

pipe_field_t pipe_fields[PIPE_FIELDS] = '{
    '{"dec_r", "bus_q", 0},
    '{"dec_r", "target_q", 0},
    '{"dec_r", "dec_par_q", 0},
    '{"iss_e1", "ctl_e1", 1},
    '{"iss_e1", "iss_e1_par_q", 1},
    '{"iss_e2", "ctl_e2", 2},
    '{"iss_e2", "iss_e2_par_q", 2},
    '{"iss_e3", "ctl_e3", 3},
    '{"iss_e3", "iss_e3_par_q", 3},
    '{"iss_c", "ctl_c", 4},
    '{"iss_c", "iss_c_par_q", 4},
    '{"sc_e1", "ctl_e1", 1},
    '{"sc_e1", "sc_e1_par_q", 1},
    '{"sc_e2", "ctl_e2", 2},
    '{"sc_e2", "sc_e2_par_q", 2},
    '{"sc_e3", "ctl_e3", 3},
    '{"sc_e3", "sc_e3_par_q", 3},
    '{"sc_c", "ctl_c", 4},
    '{"sc_c", "sc_c_par_q", 4},
    '{"ls_e1", "ls_syl_e1", 1},
    '{"ls_e1", "ls_e1_par_q", 1},
    '{"ls_e1_fields", "ls_exc_e1_q", 1},
    '{"ls_e1_fields", "ls_go_e1_q", 1},
    '{"ls_e1_fields", "ls_read_e1_q", 1},
    '{"ls_e1_fields", "ls_alloc_e1_q", 1},
    '{"ls_e1_fields", "ls_bank_set_e1", 1},
    '{"ls_e1_fields", "ls_addr_e1", 1},
    '{"ls_e1_fields", "ls_count_e1", 1},
    '{"ls_e1_fields", "ls_first_mask_e1", 1},
    '{"ls_e1_fields", "ls_last_mask_e1", 1},
    '{"ls_e1_fields", "ls_lanes_e1", 1},
    '{"ls_e1_fields", "ls_next_row_e1", 1},
    '{"ls_e1_fields", "ls_wrap_e1", 1},
    '{"ls_e1_fields", "ls_e1_fields_par_q", 1},
    '{"ls_e1_overlap", "ls_overlap_e1", 1},
    '{"ls_e1_overlap", "ls_e1_overlap_par_q", 1},
    '{"ls_e1_ptr", "ls_ptr_e1", 1},
    '{"ls_e1_ptr", "ls_ptr_copy_e1", 1},
    '{"ls_e2", "ls_op_e2", 2},
    '{"ls_e2", "ls_rt_e2", 2},
    '{"ls_e2", "ls_ptr_we_e2_q", 2},
    '{"ls_e2", "ls_ptr_idx_e2_q", 2},
    '{"ls_e2", "ls_e2_par_q", 2},
    '{"ls_e3", "ls_op_e3", 3},
    '{"ls_e3", "ls_rt_e3", 3},
    '{"ls_e3", "ls_ptr_we_e3_q", 3},
    '{"ls_e3", "ls_ptr_idx_e3_q", 3},
    '{"ls_e3", "ls_e3_par_q", 3},
    '{"ls_c", "ls_op_c", 4},
    '{"ls_c", "ls_rt_c", 4},
    '{"ls_c", "ls_ptr_we_c_q", 4},
    '{"ls_c", "ls_ptr_idx_c_q", 4},
    '{"ls_c", "ls_c_par_q", 4},
    '{"vm_e1", "slot_syl_e1", 1},
    '{"vm_e1", "slot_e1_par_q", 1},
    '{"vm_e2", "vm_ctl_e2", 2},
    '{"vm_e2", "vm_e2_par_q", 2},
    '{"vm_e3", "vm_ctl_e3", 3},
    '{"vm_e3", "vm_fwd_e3", 3},
    '{"vm_e3", "vm_fwd_tag_e3", 3},
    '{"vm_e3", "vm_e3_par_q", 3},
    '{"vm_c", "vm_awr_c", 4},
    '{"vm_c", "vm_acc_idx_q", 4},
    '{"vm_c", "vm_vrd_we_q", 4},
    '{"vm_c", "vm_vrd_idx_q", 4},
    '{"vm_c", "vm_c_par_q", 4},
    '{"va_e1", "slot_syl_e1", 1},
    '{"va_e1", "slot_e1_par_q", 1},
    '{"va_e2", "va_ctl_e2", 2},
    '{"va_e2", "va_e2_par_q", 2},
    '{"va_e3", "va_vwe_e3", 3},
    '{"va_e3", "va_swe_e3", 3},
    '{"va_e3", "va_vd_e3", 3},
    '{"va_e3", "va_rs_e3", 3},
    '{"va_e3", "va_e3_par_q", 3},
    '{"va_c", "va_vwe_c", 4},
    '{"va_c", "va_swe_c", 4},
    '{"va_c", "va_vd_c", 4},
    '{"va_c", "va_rs_c", 4},
    '{"va_c", "va_c_par_q", 4}
};

// The top bit of the D to R bundle register is its valid flag.
function automatic int pipe_field_bits(int field);
  case (field)
    0: return $bits(u_core.u_decode.bus_q) - 1;
    1: return $bits(u_core.u_decode.target_q);
    2: return $bits(u_core.u_decode.dec_par_q);
    3: return $bits(u_core.u_issue.ctl_e1);
    4: return $bits(u_core.u_issue.iss_e1_par_q);
    5: return $bits(u_core.u_issue.ctl_e2);
    6: return $bits(u_core.u_issue.iss_e2_par_q);
    7: return $bits(u_core.u_issue.ctl_e3);
    8: return $bits(u_core.u_issue.iss_e3_par_q);
    9: return $bits(u_core.u_issue.ctl_c);
    10: return $bits(u_core.u_issue.iss_c_par_q);
    11: return $bits(u_core.u_scalar.ctl_e1);
    12: return $bits(u_core.u_scalar.sc_e1_par_q);
    13: return $bits(u_core.u_scalar.ctl_e2);
    14: return $bits(u_core.u_scalar.sc_e2_par_q);
    15: return $bits(u_core.u_scalar.ctl_e3);
    16: return $bits(u_core.u_scalar.sc_e3_par_q);
    17: return $bits(u_core.u_scalar.ctl_c);
    18: return $bits(u_core.u_scalar.sc_c_par_q);
    19: return $bits(u_core.u_lsu.ls_syl_e1);
    20: return $bits(u_core.u_lsu.ls_e1_par_q);
    21: return $bits(u_core.u_lsu.ls_exc_e1_q);
    22: return $bits(u_core.u_lsu.ls_go_e1_q);
    23: return $bits(u_core.u_lsu.ls_read_e1_q);
    24: return $bits(u_core.u_lsu.ls_alloc_e1_q);
    25: return $bits(u_core.u_lsu.ls_bank_set_e1);
    26: return $bits(u_core.u_lsu.ls_addr_e1);
    27: return $bits(u_core.u_lsu.ls_count_e1);
    28: return $bits(u_core.u_lsu.ls_first_mask_e1);
    29: return $bits(u_core.u_lsu.ls_last_mask_e1);
    30: return $bits(u_core.u_lsu.ls_lanes_e1);
    31: return $bits(u_core.u_lsu.ls_next_row_e1);
    32: return $bits(u_core.u_lsu.ls_wrap_e1);
    33: return $bits(u_core.u_lsu.ls_e1_fields_par_q);
    34: return $bits(u_core.u_lsu.ls_overlap_e1);
    35: return $bits(u_core.u_lsu.ls_e1_overlap_par_q);
    36: return $bits(u_core.u_lsu.ls_ptr_e1);
    37: return $bits(u_core.u_lsu.ls_ptr_copy_e1);
    38: return $bits(u_core.u_lsu.ls_op_e2);
    39: return $bits(u_core.u_lsu.ls_rt_e2);
    40: return $bits(u_core.u_lsu.ls_ptr_we_e2_q);
    41: return $bits(u_core.u_lsu.ls_ptr_idx_e2_q);
    42: return $bits(u_core.u_lsu.ls_e2_par_q);
    43: return $bits(u_core.u_lsu.ls_op_e3);
    44: return $bits(u_core.u_lsu.ls_rt_e3);
    45: return $bits(u_core.u_lsu.ls_ptr_we_e3_q);
    46: return $bits(u_core.u_lsu.ls_ptr_idx_e3_q);
    47: return $bits(u_core.u_lsu.ls_e3_par_q);
    48: return $bits(u_core.u_lsu.ls_op_c);
    49: return $bits(u_core.u_lsu.ls_rt_c);
    50: return $bits(u_core.u_lsu.ls_ptr_we_c_q);
    51: return $bits(u_core.u_lsu.ls_ptr_idx_c_q);
    52: return $bits(u_core.u_lsu.ls_c_par_q);
    53: return $bits(u_core.u_vmac.u_e1.slot_syl_e1);
    54: return $bits(u_core.u_vmac.u_e1.slot_e1_par_q);
    55: return $bits(u_core.u_vmac.vm_ctl_e2);
    56: return $bits(u_core.u_vmac.vm_e2_par_q);
    57: return $bits(u_core.u_vmac.vm_ctl_e3);
    58: return $bits(u_core.u_vmac.vm_fwd_e3);
    59: return $bits(u_core.u_vmac.vm_fwd_tag_e3);
    60: return $bits(u_core.u_vmac.vm_e3_par_q);
    61: return $bits(u_core.u_vmac.vm_awr_c);
    62: return $bits(u_core.u_vmac.vm_acc_idx_q);
    63: return $bits(u_core.u_vmac.vm_vrd_we_q);
    64: return $bits(u_core.u_vmac.vm_vrd_idx_q);
    65: return $bits(u_core.u_vmac.vm_c_par_q);
    66: return $bits(u_core.u_valu.u_e1.slot_syl_e1);
    67: return $bits(u_core.u_valu.u_e1.slot_e1_par_q);
    68: return $bits(u_core.u_valu.va_ctl_e2);
    69: return $bits(u_core.u_valu.va_e2_par_q);
    70: return $bits(u_core.u_valu.va_vwe_e3);
    71: return $bits(u_core.u_valu.va_swe_e3);
    72: return $bits(u_core.u_valu.va_vd_e3);
    73: return $bits(u_core.u_valu.va_rs_e3);
    74: return $bits(u_core.u_valu.va_e3_par_q);
    75: return $bits(u_core.u_valu.va_vwe_c);
    76: return $bits(u_core.u_valu.va_swe_c);
    77: return $bits(u_core.u_valu.va_vd_c);
    78: return $bits(u_core.u_valu.va_rs_c);
    79: return $bits(u_core.u_valu.va_c_par_q);
    default: return 0;
  endcase
endfunction

task automatic pipe_field_flip(int field, int bit_index);
  case (field)
    0: u_core.u_decode.bus_q[bit_index] = !u_core.u_decode.bus_q[bit_index];
    1: u_core.u_decode.target_q[bit_index] = !u_core.u_decode.target_q[bit_index];
    2: u_core.u_decode.dec_par_q = !u_core.u_decode.dec_par_q;
    3: u_core.u_issue.ctl_e1[bit_index] = !u_core.u_issue.ctl_e1[bit_index];
    4: u_core.u_issue.iss_e1_par_q = !u_core.u_issue.iss_e1_par_q;
    5: u_core.u_issue.ctl_e2[bit_index] = !u_core.u_issue.ctl_e2[bit_index];
    6: u_core.u_issue.iss_e2_par_q = !u_core.u_issue.iss_e2_par_q;
    7: u_core.u_issue.ctl_e3[bit_index] = !u_core.u_issue.ctl_e3[bit_index];
    8: u_core.u_issue.iss_e3_par_q = !u_core.u_issue.iss_e3_par_q;
    9: u_core.u_issue.ctl_c[bit_index] = !u_core.u_issue.ctl_c[bit_index];
    10: u_core.u_issue.iss_c_par_q = !u_core.u_issue.iss_c_par_q;
    11: u_core.u_scalar.ctl_e1[bit_index] = !u_core.u_scalar.ctl_e1[bit_index];
    12: u_core.u_scalar.sc_e1_par_q = !u_core.u_scalar.sc_e1_par_q;
    13: u_core.u_scalar.ctl_e2[bit_index] = !u_core.u_scalar.ctl_e2[bit_index];
    14: u_core.u_scalar.sc_e2_par_q = !u_core.u_scalar.sc_e2_par_q;
    15: u_core.u_scalar.ctl_e3[bit_index] = !u_core.u_scalar.ctl_e3[bit_index];
    16: u_core.u_scalar.sc_e3_par_q = !u_core.u_scalar.sc_e3_par_q;
    17: u_core.u_scalar.ctl_c[bit_index] = !u_core.u_scalar.ctl_c[bit_index];
    18: u_core.u_scalar.sc_c_par_q = !u_core.u_scalar.sc_c_par_q;
    19: u_core.u_lsu.ls_syl_e1[bit_index] = !u_core.u_lsu.ls_syl_e1[bit_index];
    20: u_core.u_lsu.ls_e1_par_q = !u_core.u_lsu.ls_e1_par_q;
    21: u_core.u_lsu.ls_exc_e1_q = !u_core.u_lsu.ls_exc_e1_q;
    22: u_core.u_lsu.ls_go_e1_q = !u_core.u_lsu.ls_go_e1_q;
    23: u_core.u_lsu.ls_read_e1_q = !u_core.u_lsu.ls_read_e1_q;
    24: u_core.u_lsu.ls_alloc_e1_q = !u_core.u_lsu.ls_alloc_e1_q;
    25: u_core.u_lsu.ls_bank_set_e1[bit_index] = !u_core.u_lsu.ls_bank_set_e1[bit_index];
    26: u_core.u_lsu.ls_addr_e1[bit_index] = !u_core.u_lsu.ls_addr_e1[bit_index];
    27: u_core.u_lsu.ls_count_e1[bit_index] = !u_core.u_lsu.ls_count_e1[bit_index];
    28: u_core.u_lsu.ls_first_mask_e1[bit_index] = !u_core.u_lsu.ls_first_mask_e1[bit_index];
    29: u_core.u_lsu.ls_last_mask_e1[bit_index] = !u_core.u_lsu.ls_last_mask_e1[bit_index];
    30: u_core.u_lsu.ls_lanes_e1[bit_index] = !u_core.u_lsu.ls_lanes_e1[bit_index];
    31: u_core.u_lsu.ls_next_row_e1[bit_index] = !u_core.u_lsu.ls_next_row_e1[bit_index];
    32: u_core.u_lsu.ls_wrap_e1[bit_index] = !u_core.u_lsu.ls_wrap_e1[bit_index];
    33: u_core.u_lsu.ls_e1_fields_par_q = !u_core.u_lsu.ls_e1_fields_par_q;
    34: u_core.u_lsu.ls_overlap_e1[bit_index] = !u_core.u_lsu.ls_overlap_e1[bit_index];
    35: u_core.u_lsu.ls_e1_overlap_par_q = !u_core.u_lsu.ls_e1_overlap_par_q;
    36: u_core.u_lsu.ls_ptr_e1[bit_index] = !u_core.u_lsu.ls_ptr_e1[bit_index];
    37: u_core.u_lsu.ls_ptr_copy_e1[bit_index] = !u_core.u_lsu.ls_ptr_copy_e1[bit_index];
    38: u_core.u_lsu.ls_op_e2[bit_index] = !u_core.u_lsu.ls_op_e2[bit_index];
    39: u_core.u_lsu.ls_rt_e2[bit_index] = !u_core.u_lsu.ls_rt_e2[bit_index];
    40: u_core.u_lsu.ls_ptr_we_e2_q = !u_core.u_lsu.ls_ptr_we_e2_q;
    41: u_core.u_lsu.ls_ptr_idx_e2_q[bit_index] = !u_core.u_lsu.ls_ptr_idx_e2_q[bit_index];
    42: u_core.u_lsu.ls_e2_par_q = !u_core.u_lsu.ls_e2_par_q;
    43: u_core.u_lsu.ls_op_e3[bit_index] = !u_core.u_lsu.ls_op_e3[bit_index];
    44: u_core.u_lsu.ls_rt_e3[bit_index] = !u_core.u_lsu.ls_rt_e3[bit_index];
    45: u_core.u_lsu.ls_ptr_we_e3_q = !u_core.u_lsu.ls_ptr_we_e3_q;
    46: u_core.u_lsu.ls_ptr_idx_e3_q[bit_index] = !u_core.u_lsu.ls_ptr_idx_e3_q[bit_index];
    47: u_core.u_lsu.ls_e3_par_q = !u_core.u_lsu.ls_e3_par_q;
    48: u_core.u_lsu.ls_op_c[bit_index] = !u_core.u_lsu.ls_op_c[bit_index];
    49: u_core.u_lsu.ls_rt_c[bit_index] = !u_core.u_lsu.ls_rt_c[bit_index];
    50: u_core.u_lsu.ls_ptr_we_c_q = !u_core.u_lsu.ls_ptr_we_c_q;
    51: u_core.u_lsu.ls_ptr_idx_c_q[bit_index] = !u_core.u_lsu.ls_ptr_idx_c_q[bit_index];
    52: u_core.u_lsu.ls_c_par_q = !u_core.u_lsu.ls_c_par_q;
    53: u_core.u_vmac.u_e1.slot_syl_e1[bit_index] = !u_core.u_vmac.u_e1.slot_syl_e1[bit_index];
    54: u_core.u_vmac.u_e1.slot_e1_par_q = !u_core.u_vmac.u_e1.slot_e1_par_q;
    55: u_core.u_vmac.vm_ctl_e2[bit_index] = !u_core.u_vmac.vm_ctl_e2[bit_index];
    56: u_core.u_vmac.vm_e2_par_q = !u_core.u_vmac.vm_e2_par_q;
    57: u_core.u_vmac.vm_ctl_e3[bit_index] = !u_core.u_vmac.vm_ctl_e3[bit_index];
    58: u_core.u_vmac.vm_fwd_e3 = !u_core.u_vmac.vm_fwd_e3;
    59: u_core.u_vmac.vm_fwd_tag_e3[bit_index] = !u_core.u_vmac.vm_fwd_tag_e3[bit_index];
    60: u_core.u_vmac.vm_e3_par_q = !u_core.u_vmac.vm_e3_par_q;
    61: u_core.u_vmac.vm_awr_c = !u_core.u_vmac.vm_awr_c;
    62: u_core.u_vmac.vm_acc_idx_q[bit_index] = !u_core.u_vmac.vm_acc_idx_q[bit_index];
    63: u_core.u_vmac.vm_vrd_we_q = !u_core.u_vmac.vm_vrd_we_q;
    64: u_core.u_vmac.vm_vrd_idx_q[bit_index] = !u_core.u_vmac.vm_vrd_idx_q[bit_index];
    65: u_core.u_vmac.vm_c_par_q = !u_core.u_vmac.vm_c_par_q;
    66: u_core.u_valu.u_e1.slot_syl_e1[bit_index] = !u_core.u_valu.u_e1.slot_syl_e1[bit_index];
    67: u_core.u_valu.u_e1.slot_e1_par_q = !u_core.u_valu.u_e1.slot_e1_par_q;
    68: u_core.u_valu.va_ctl_e2[bit_index] = !u_core.u_valu.va_ctl_e2[bit_index];
    69: u_core.u_valu.va_e2_par_q = !u_core.u_valu.va_e2_par_q;
    70: u_core.u_valu.va_vwe_e3 = !u_core.u_valu.va_vwe_e3;
    71: u_core.u_valu.va_swe_e3 = !u_core.u_valu.va_swe_e3;
    72: u_core.u_valu.va_vd_e3[bit_index] = !u_core.u_valu.va_vd_e3[bit_index];
    73: u_core.u_valu.va_rs_e3[bit_index] = !u_core.u_valu.va_rs_e3[bit_index];
    74: u_core.u_valu.va_e3_par_q = !u_core.u_valu.va_e3_par_q;
    75: u_core.u_valu.va_vwe_c = !u_core.u_valu.va_vwe_c;
    76: u_core.u_valu.va_swe_c = !u_core.u_valu.va_swe_c;
    77: u_core.u_valu.va_vd_c[bit_index] = !u_core.u_valu.va_vd_c[bit_index];
    78: u_core.u_valu.va_rs_c[bit_index] = !u_core.u_valu.va_rs_c[bit_index];
    79: u_core.u_valu.va_c_par_q = !u_core.u_valu.va_c_par_q;
    default: fail($sformatf("unknown pipeline field %0d", field));
  endcase
endtask

function automatic int pipe_bits();
  int total = 0;
  /* verilator unroll_disable */
  for (int field = 0; field < PIPE_FIELDS; field++) total += pipe_field_bits(field);
  return total;
endfunction

// Field and bit of bit n, counting over every listed field in order.
function automatic void pipe_locate(int n, output int field, output int bit_index);
  field = 0;
  bit_index = n;
  /* verilator unroll_disable */
  while (field < PIPE_FIELDS - 1 && bit_index >= pipe_field_bits(field)) begin
    bit_index -= pipe_field_bits(field);
    field++;
  end
endfunction

function automatic bit stage_valid(int stage);
  case (stage)
    0: return u_core.dec_v_r;
    1: return u_core.iss_v_e1;
    2: return u_core.iss_v_e2;
    3: return u_core.iss_v_e3;
    default: return u_core.iss_v_c;
  endcase
endfunction

// The flip lands just after a rising edge, so the flipped value moves on at the next edge
// exactly as an upset of the flop itself would. It waits for a cycle in which the stage
// holds a bundle, because a flip in an empty stage reaches no commit.
task automatic upset_pipe(int n);
  int field;
  int bit_index;
  int waited = 0;
  pipe_locate(n, field, bit_index);
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!stage_valid(pipe_fields[field].stage) && waited < 50);
  pipe_field_flip(field, bit_index);
endtask

// Inverts the parity flop of the named register, the last field listed for it.
task automatic upset_parity(string name);
  int n = 0;
  int last = -1;
  /* verilator unroll_disable */
  for (int field = 0; field < PIPE_FIELDS; field++) begin
    if (pipe_fields[field].register == name) last = n + pipe_field_bits(field) - 1;
    n += pipe_field_bits(field);
  end
  if (last < 0) fail($sformatf("unknown parity register %s", name));
  else upset_pipe(last);
endtask

// CONTROL WORDS
// Words 0 to 16 are the control registers, 17 SCRATCH and 18 the committed PC.
task automatic upset_ctrl(int word, logic [38:0] mask);
  u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] =
      u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] ^ mask;
endtask

// VOTED CONTROL FLOPS
// Every triple is an ldsp_tmr_reg. Its bits are addressed by triple, bit of the triple and
// flop (copy0_q to copy2_q).
typedef struct {
  string name;
  int width;
} tmr_triple_t;

localparam int TMR_SQUASH_FIRST = 0;
localparam int TMR_REQUEST_FIRST = 8;
localparam int TMR_HOLD_FIRST = 11;
localparam int TMR_TRIPLES = 17;

tmr_triple_t tmr_triples[17] = '{
    '{"u_commit.u_squash_commit", 1},
    '{"u_commit.u_squash_fetch", 1},
    '{"u_commit.u_squash_decode", 1},
    '{"u_commit.u_squash_issue", 1},
    '{"u_commit.u_squash_scalar", 1},
    '{"u_commit.u_squash_vmac", 1},
    '{"u_commit.u_squash_valu", 1},
    '{"u_commit.u_squash_lsu", 1},
    '{"u_commit.u_replay", 1},
    '{"u_repair.u_flop_req", 3},
    '{"u_repair.u_entry_v", 2},
    '{"u_lsu.u_hold_lsu", 1},
    '{"u_lsu.u_hold_issue", 1},
    '{"u_lsu.u_hold_scalar", 1},
    '{"u_lsu.u_hold_vmac", 1},
    '{"u_lsu.u_hold_valu", 1},
    '{"u_lsu.u_hold_errctl", 1}
};

`define TMR_FLOPS(triple, index) \
  return {triple.copy2_q[index], triple.copy1_q[index], triple.copy0_q[index]};

`define TMR_FLIP(triple, flop, index) \
  case (flop) \
    0: triple.copy0_q[index] = !triple.copy0_q[index]; \
    1: triple.copy1_q[index] = !triple.copy1_q[index]; \
    default: triple.copy2_q[index] = !triple.copy2_q[index]; \
  endcase

function automatic bit tmr_present(int triple);
  return triple >= 0 && triple < TMR_TRIPLES;
endfunction

// Flops {copy2, copy1, copy0} of one bit of a triple.
function automatic logic [2:0] tmr_flops(int triple, int index);
  case (triple)
    0: `TMR_FLOPS(u_core.u_commit.u_squash_commit, 0)
    1: `TMR_FLOPS(u_core.u_commit.u_squash_fetch, 0)
    2: `TMR_FLOPS(u_core.u_commit.u_squash_decode, 0)
    3: `TMR_FLOPS(u_core.u_commit.u_squash_issue, 0)
    4: `TMR_FLOPS(u_core.u_commit.u_squash_scalar, 0)
    5: `TMR_FLOPS(u_core.u_commit.u_squash_vmac, 0)
    6: `TMR_FLOPS(u_core.u_commit.u_squash_valu, 0)
    7: `TMR_FLOPS(u_core.u_commit.u_squash_lsu, 0)
    8: `TMR_FLOPS(u_core.u_commit.u_replay, 0)
    9: `TMR_FLOPS(u_core.u_repair.u_flop_req, index)
    10: `TMR_FLOPS(u_core.u_repair.u_entry_v, index)
    11: `TMR_FLOPS(u_core.u_lsu.u_hold_lsu, 0)
    12: `TMR_FLOPS(u_core.u_lsu.u_hold_issue, 0)
    13: `TMR_FLOPS(u_core.u_lsu.u_hold_scalar, 0)
    14: `TMR_FLOPS(u_core.u_lsu.u_hold_vmac, 0)
    15: `TMR_FLOPS(u_core.u_lsu.u_hold_valu, 0)
    16: `TMR_FLOPS(u_core.u_lsu.u_hold_errctl, 0)
    default: return 3'b000;
  endcase
endfunction

// Inverts one flop until the next edge, where it takes its input again.
task automatic tmr_flip(int triple, int index, int flop);
  case (triple)
    0: `TMR_FLIP(u_core.u_commit.u_squash_commit, flop, 0)
    1: `TMR_FLIP(u_core.u_commit.u_squash_fetch, flop, 0)
    2: `TMR_FLIP(u_core.u_commit.u_squash_decode, flop, 0)
    3: `TMR_FLIP(u_core.u_commit.u_squash_issue, flop, 0)
    4: `TMR_FLIP(u_core.u_commit.u_squash_scalar, flop, 0)
    5: `TMR_FLIP(u_core.u_commit.u_squash_vmac, flop, 0)
    6: `TMR_FLIP(u_core.u_commit.u_squash_valu, flop, 0)
    7: `TMR_FLIP(u_core.u_commit.u_squash_lsu, flop, 0)
    8: `TMR_FLIP(u_core.u_commit.u_replay, flop, 0)
    9: `TMR_FLIP(u_core.u_repair.u_flop_req, flop, index)
    10: `TMR_FLIP(u_core.u_repair.u_entry_v, flop, index)
    11: `TMR_FLIP(u_core.u_lsu.u_hold_lsu, flop, 0)
    12: `TMR_FLIP(u_core.u_lsu.u_hold_issue, flop, 0)
    13: `TMR_FLIP(u_core.u_lsu.u_hold_scalar, flop, 0)
    14: `TMR_FLIP(u_core.u_lsu.u_hold_vmac, flop, 0)
    15: `TMR_FLIP(u_core.u_lsu.u_hold_valu, flop, 0)
    16: `TMR_FLIP(u_core.u_lsu.u_hold_errctl, flop, 0)
    default: fail($sformatf("triple %s is not in this build", tmr_triples[triple].name));
  endcase
endtask

`undef TMR_FLOPS
`undef TMR_FLIP

// STAGE AND SLOT VALID BITS
// These sit inside their stage parity. The D to R buffer, issue and load-store valid flags
// are not listed.
localparam int VALID_BITS = 10;

string valid_names[VALID_BITS] = '{
    "u_scalar.v_e1",
    "u_scalar.v_e2",
    "u_scalar.v_e3",
    "u_scalar.v_c",
    "u_vmac.u_e1.slot_v_e1",
    "u_vmac.vm_v_e2",
    "u_vmac.vm_v_e3",
    "u_vmac.vm_v_c",
    "u_valu.u_e1.slot_v_e1",
    "u_valu.va_v_e2"
};

function automatic int valid_width(int n);
  case (n)
    0: return $bits(u_core.u_scalar.v_e1);
    1: return $bits(u_core.u_scalar.v_e2);
    2: return $bits(u_core.u_scalar.v_e3);
    3: return $bits(u_core.u_scalar.v_c);
    4: return $bits(u_core.u_vmac.u_e1.slot_v_e1);
    5: return $bits(u_core.u_vmac.vm_v_e2);
    6: return $bits(u_core.u_vmac.vm_v_e3);
    7: return $bits(u_core.u_vmac.vm_v_c);
    8: return $bits(u_core.u_valu.u_e1.slot_v_e1);
    9: return $bits(u_core.u_valu.va_v_e2);
    default: return 0;
  endcase
endfunction

function automatic bit valid_now(int n);
  case (n)
    0: return u_core.u_scalar.v_e1;
    1: return u_core.u_scalar.v_e2;
    2: return u_core.u_scalar.v_e3;
    3: return u_core.u_scalar.v_c;
    4: return u_core.u_vmac.u_e1.slot_v_e1;
    5: return u_core.u_vmac.vm_v_e2;
    6: return u_core.u_vmac.vm_v_e3;
    7: return u_core.u_vmac.vm_v_c;
    8: return u_core.u_valu.u_e1.slot_v_e1;
    9: return u_core.u_valu.va_v_e2;
    default: return 0;
  endcase
endfunction

task automatic valid_flip(int n);
  if (valid_width(n) != 1)
    fail($sformatf("valid bit %s is %0d bits wide", valid_names[n], valid_width(n)));
  case (n)
    0: u_core.u_scalar.v_e1 = !u_core.u_scalar.v_e1;
    1: u_core.u_scalar.v_e2 = !u_core.u_scalar.v_e2;
    2: u_core.u_scalar.v_e3 = !u_core.u_scalar.v_e3;
    3: u_core.u_scalar.v_c = !u_core.u_scalar.v_c;
    4: u_core.u_vmac.u_e1.slot_v_e1 = !u_core.u_vmac.u_e1.slot_v_e1;
    5: u_core.u_vmac.vm_v_e2 = !u_core.u_vmac.vm_v_e2;
    6: u_core.u_vmac.vm_v_e3 = !u_core.u_vmac.vm_v_e3;
    7: u_core.u_vmac.vm_v_c = !u_core.u_vmac.vm_v_c;
    8: u_core.u_valu.u_e1.slot_v_e1 = !u_core.u_valu.u_e1.slot_v_e1;
    9: u_core.u_valu.va_v_e2 = !u_core.u_valu.va_v_e2;
    default: fail($sformatf("unknown valid bit %0d", n));
  endcase
endtask

// A flipped valid bit takes its bundle off the forward bus or puts a stale one on it before
// the parity check in C refetches. The bound assertions that state the fault-free pipeline
// (a missing producer is squashed in the next cycle) are therefore switched off from the flip
// until the refetch has squashed, at most 30 cycles. The commit checker stays on.
task automatic valid_upset(int n);
  int waited = 0;
  $assertoff;
  valid_flip(n);
  while (!halted && waited < 30 && u_core.cm_squash !== 1'b1) begin
    @(posedge clk);
    #1;
    waited++;
  end
  @(posedge clk);
  #1;
  $asserton;
endtask
