[tasks]
prove
cover
upsets

[options]
prove: mode prove
upsets: mode bmc
upsets: depth 32
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
upsets: smtbmc
cover: smtbmc

[script]
~upsets: read_slang --top ldsp_ptcm_env ldsp_fifo.v ldsp_secded_enc.v ldsp_secded_dec.v ldsp_sram_1p.v ldsp_macros_bb.v ldsp_ptcm.v ldsp_ptcm_arb_prop.sv ldsp_request_rule.sv ldsp_ptcm_env.sv
upsets: read_slang -D UPSETS --top ldsp_ptcm_env ldsp_fifo.v ldsp_secded_enc.v ldsp_secded_dec.v ldsp_sram_1p.v ldsp_macros_bb.v ldsp_ptcm.v ldsp_ptcm_arb_prop.sv ldsp_request_rule.sv ldsp_ptcm_env.sv
prep -top ldsp_ptcm_env
cutpoint -blackbox

[files]
../rtl/include/ldsp_params.vh
../rtl/include/ldsp_secded.vh
../rtl/include/ldsp_isa.vh
../rtl/common/ldsp_fifo.v
../rtl/common/ldsp_secded_enc.v
../rtl/common/ldsp_secded_dec.v
../rtl/common/ldsp_sram_1p.v
../syn/ldsp_macros_bb.v
../rtl/front/ldsp_ptcm.v
../dv/bind/ldsp_ptcm_arb_prop.sv
ldsp_request_rule.sv
ldsp_ptcm_env.sv
