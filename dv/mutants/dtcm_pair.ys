# DATA TCM
read_verilog -Igold/rtl/include gold/rtl/mem/ldsp_dtcm.v gold/rtl/mem/ldsp_dbank.v gold/rtl/mem/ldsp_tmr_reg.v
read_verilog -Igold/rtl/include gold/rtl/common/ldsp_sram_1p.v gold/rtl/common/ldsp_secded_enc.v gold/rtl/common/ldsp_secded_dec.v
read_verilog -lib gold/syn/ldsp_macros_bb.v
hierarchy -check -top ldsp_dtcm
proc
setattr -mod -unset keep_hierarchy A:keep_hierarchy
flatten
memory_map
setattr -unset keep
opt_clean

# PAIR
# Every register and SRAM macro is turned into inputs for what it holds and
# outputs for what it is given. The miter shares the inputs, so both copies
# work from one arbitrary state and SRAM content, and its trigger compares
# every output, next value and macro input. The bank input of the second copy
# gets a port of its own, driven by the wrapper.
expose -evert-dff t:$dff t:$adff
expose -evert
opt_clean
rename ldsp_dtcm gold
copy gold gate
cd gold
add -input mutant_core_bank 16
cd gate
rename ls_core_bank_e1 mutant_core_bank
add -input ls_core_bank_e1 16
cd ..
miter -equiv -flatten -make_outputs gold gate dtcm_pair

# Logic outside the cone of the bank input is merged between the copies.
opt -keepdc dtcm_pair

# A variable part-select leaves x bits past its range. Each becomes a free
# value, which can only make the proof harder.
techmap t:$shiftx
setundef -anyseq dtcm_pair
opt -keepdc dtcm_pair
