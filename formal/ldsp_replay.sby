[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang -D FORMAL --top ldsp_commit ldsp_tmr_reg.v ldsp_ctrl_regs.v ldsp_secded_enc.v ldsp_secded_dec.v ldsp_commit.v ldsp_replay_prop.sv ldsp_replay_env.sv
cutpoint ldsp_commit/w:*e1_hold
prep -top ldsp_commit
cutpoint w:cr_rdata w:cr_ue w:cr_err_valid w:cr_err_ue w:cr_err_syn w:cr_more_ce w:cr_more_ue
opt_clean
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/include/ldsp_params.vh
../rtl/include/ldsp_secded.vh
../rtl/include/ldsp_isa.vh
../rtl/common/ldsp_secded_enc.v
../rtl/common/ldsp_secded_dec.v
../rtl/mem/ldsp_tmr_reg.v
../rtl/ctrl/ldsp_ctrl_regs.v
../rtl/ctrl/ldsp_commit.v
../dv/bind/ldsp_replay_prop.sv
ldsp_replay_env.sv
