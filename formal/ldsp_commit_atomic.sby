[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ldsp_core -f rtl/ldsp_core.f ldsp_macros_bb.v ldsp_commit_prop.sv
prep -top ldsp_core
cutpoint -blackbox
cutpoint w:fe_* w:pt_* w:dec_* w:iss_* w:srf_r* w:vrf_r* w:acc_r* w:sc_* w:va_* w:dt_* w:ec_* w:axi_* w:apb_* w:sync_* w:rp_* w:scr_* w:ij_*
opt_clean
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl
../syn/ldsp_macros_bb.v
../dv/bind/ldsp_commit_prop.sv
