yosys -import
set root $::env(ROOT)
set out $::env(OUT)

if {[info exists ::env(NETLIST)]} {
  # SG13G2 NETLIST
  # The store buffer is cut out of the core netlist and renamed, so the testbench
  # binds to it as it does to the generic netlist.
  read_liberty -lib $::env(STDCELL_LIB)
  read_verilog $::env(NETLIST)
  set stbuf [lsearch -inline -glob [tee -q -s result.string select -list-mod =A:*] \
      {ldsp_stbuf$*}]
  hierarchy -top $stbuf
  yosys rename $stbuf ldsp_stbuf
  tee -o $out/ldsp_stbuf_stat.txt stat -top ldsp_stbuf
  write_verilog -noattr $out/ldsp_stbuf_syn.v
  flatten
  set flops {t:sg13g2_*df*}
} else {
  # SYNTHESIS
  read_slang -I $root/rtl/include --top ldsp_stbuf \
      $root/rtl/mem/ldsp_stbuf.v $root/rtl/mem/ldsp_tmr_reg.v \
      $root/rtl/common/ldsp_secded_enc.v $root/rtl/common/ldsp_secded_dec.v
  synth -top ldsp_stbuf
  tee -o $out/ldsp_stbuf_stat.txt stat
  write_verilog -noattr $out/ldsp_stbuf_syn.v
  set flops {t:$_*DFF*}
}

# THREE FLOPS PER BIT AND A VOTER
# A merged copy would leave its wire driven by the flop of another copy, so the distinct
# driver count across the three wires drops below three per bit.
foreach {instance width} {u_tmr_ptr 12 u_tmr_valid 8 u_tmr_committed 8} {
  foreach copy {copy0_q copy1_q copy2_q} {
    select -assert-count $width w:$instance.$copy %ci1:+\[Q\] $flops %i
    select -assert-min $width w:$instance.$copy %co1 $flops %d c:* %i
  }
  select -assert-count [expr {3 * $width}] w:$instance.copy* %ci1:+\[Q\] $flops %i
}
