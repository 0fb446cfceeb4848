// REGISTER FILE UPSETS
// Direct writes of the raw code-word arrays; the model is told the same mask.
task automatic upset_srf(int index, logic [38:0] mask);
  u_core.u_srf.srf_mem_q[index] = u_core.u_srf.srf_mem_q[index] ^ mask;
  iss_flip_sreg(index, mask);
endtask

task automatic upset_vrf(int index, int granule, logic [38:0] mask);
  u_core.u_vrf.vrf_mem_q[index*8+granule] = u_core.u_vrf.vrf_mem_q[index*8+granule] ^ mask;
  iss_flip_vreg(index, granule, mask);
endtask

task automatic upset_acc(int index, int lane, logic [46:0] mask);
  u_core.u_acc.acc_mem_q[index*16+lane] = u_core.u_acc.acc_mem_q[index*16+lane] ^ mask;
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

// PARITY UPSETS
// A parity flop is inverted just after a rising edge, so the flipped value moves on to the
// next stage at the following edge exactly as an upset of the flop itself would. The flip
// waits for a cycle in which the stage holds a bundle, because a flip in an empty stage
// reaches no commit.
function automatic bit stage_valid(string name);
  case (name.substr(name.len() - 2, name.len() - 1))
    "_r": return u_core.dec_v_r;
    "e1": return u_core.iss_v_e1;
    "e2": return u_core.iss_v_e2;
    "e3": return u_core.iss_v_e3;
    default: return u_core.iss_v_c;
  endcase
endfunction

task automatic upset_parity(string name);
  int waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!stage_valid(name) && waited < 50);
  case (name)
    "dec_r": u_core.u_decode.dec_par_q = ~u_core.u_decode.dec_par_q;
    "iss_e1": u_core.u_issue.iss_e1_par_q = ~u_core.u_issue.iss_e1_par_q;
    "iss_e2": u_core.u_issue.iss_e2_par_q = ~u_core.u_issue.iss_e2_par_q;
    "iss_e3": u_core.u_issue.iss_e3_par_q = ~u_core.u_issue.iss_e3_par_q;
    "iss_c": u_core.u_issue.iss_c_par_q = ~u_core.u_issue.iss_c_par_q;
    "sc_e1": u_core.u_scalar.sc_e1_par_q = ~u_core.u_scalar.sc_e1_par_q;
    "sc_e2": u_core.u_scalar.sc_e2_par_q = ~u_core.u_scalar.sc_e2_par_q;
    "sc_e3": u_core.u_scalar.sc_e3_par_q = ~u_core.u_scalar.sc_e3_par_q;
    "sc_c": u_core.u_scalar.sc_c_par_q = ~u_core.u_scalar.sc_c_par_q;
    "ls_e1": u_core.u_lsu.ls_e1_par_q = ~u_core.u_lsu.ls_e1_par_q;
    "ls_e2": u_core.u_lsu.ls_e2_par_q = ~u_core.u_lsu.ls_e2_par_q;
    "ls_e3": u_core.u_lsu.ls_e3_par_q = ~u_core.u_lsu.ls_e3_par_q;
    "ls_c": u_core.u_lsu.ls_c_par_q = ~u_core.u_lsu.ls_c_par_q;
    "vm_e1": u_core.u_vmac.u_e1.slot_e1_par_q = ~u_core.u_vmac.u_e1.slot_e1_par_q;
    "vm_e2": u_core.u_vmac.vm_e2_par_q = ~u_core.u_vmac.vm_e2_par_q;
    "vm_e3": u_core.u_vmac.vm_e3_par_q = ~u_core.u_vmac.vm_e3_par_q;
    "vm_c": u_core.u_vmac.vm_c_par_q = ~u_core.u_vmac.vm_c_par_q;
    "va_e1": u_core.u_valu.u_e1.slot_e1_par_q = ~u_core.u_valu.u_e1.slot_e1_par_q;
    "va_e2": u_core.u_valu.va_e2_par_q = ~u_core.u_valu.va_e2_par_q;
    "va_e3": u_core.u_valu.va_e3_par_q = ~u_core.u_valu.va_e3_par_q;
    "va_c": u_core.u_valu.va_c_par_q = ~u_core.u_valu.va_c_par_q;
    default: fail($sformatf("unknown parity register %s", name));
  endcase
endtask

// CONTROL WORDS
// Words 0 to 16 are the control registers, 17 SCRATCH and 18 the committed PC.
task automatic upset_ctrl(int word, logic [38:0] mask);
  u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] =
      u_core.u_commit.u_ctrl_regs.cm_creg_mem_q[word] ^ mask;
endtask
