[tasks]
prove
cover
upsets

[options]
prove: mode prove
upsets: mode bmc
upsets: depth 22
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
upsets: abc bmc3
cover: smtbmc

[script]
prove: read_slang --top ldsp_dtcm_env ldsp_fifo.v ldsp_secded_enc.v ldsp_secded_dec.v ldsp_sram_1p.v ldsp_macros_bb.v ldsp_dbank.v ldsp_dtcm.v ldsp_dtcm_arb_prop.sv ldsp_dtcm_ahead_prop.sv ldsp_request_rule.sv ldsp_dtcm_env.sv
~prove: read_slang -D UPSETS --top ldsp_dtcm_env ldsp_fifo.v ldsp_secded_enc.v ldsp_secded_dec.v ldsp_sram_1p.v ldsp_macros_bb.v ldsp_dbank.v ldsp_dtcm.v ldsp_dtcm_arb_prop.sv ldsp_dtcm_ahead_prop.sv ldsp_request_rule.sv ldsp_dtcm_env.sv
prep -top ldsp_dtcm_env
cutpoint -blackbox
# The code words that a bank captures and issues feed only the macros and
# the read-modify-write merge. Cut, they leave the arbiter's proof four times shorter.
cutpoint w:*u_bank.captured_code w:*u_bank.captured_raw w:*u_bank.issued_code

[files]
../rtl/include/ldsp_params.vh
../rtl/include/ldsp_secded.vh
../rtl/include/ldsp_isa.vh
../rtl/common/ldsp_fifo.v
../rtl/common/ldsp_secded_enc.v
../rtl/common/ldsp_secded_dec.v
../rtl/common/ldsp_sram_1p.v
../syn/ldsp_macros_bb.v
../rtl/mem/ldsp_dbank.v
../rtl/mem/ldsp_dtcm.v
../dv/bind/ldsp_dtcm_arb_prop.sv
../dv/bind/ldsp_dtcm_ahead_prop.sv
ldsp_request_rule.sv
ldsp_dtcm_env.sv
