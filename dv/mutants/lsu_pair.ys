# GOLD
read_verilog -Igold/rtl/include gold/rtl/mem/ldsp_lsu.v gold/rtl/mem/ldsp_stbuf.v gold/rtl/mem/ldsp_tmr_reg.v
read_verilog -Igold/rtl/include gold/rtl/mem/ldsp_agu.v gold/rtl/mem/ldsp_lsu_align.v
read_verilog -Igold/rtl/include gold/rtl/common/ldsp_secded_enc.v gold/rtl/common/ldsp_secded_dec.v
hierarchy -check -top ldsp_lsu
proc
setattr -mod -unset keep_hierarchy A:keep_hierarchy
flatten
memory_map
setattr -unset keep
opt_clean
expose -evert-dff t:$dff t:$adff
opt_clean
rename ldsp_lsu gold
design -stash gold

# MUTANT
read_verilog -Igate/rtl/include gate/rtl/mem/ldsp_lsu.v gate/rtl/mem/ldsp_stbuf.v gate/rtl/mem/ldsp_tmr_reg.v
read_verilog -Igate/rtl/include gate/rtl/mem/ldsp_agu.v gate/rtl/mem/ldsp_lsu_align.v
read_verilog -Igate/rtl/include gate/rtl/common/ldsp_secded_enc.v gate/rtl/common/ldsp_secded_dec.v
hierarchy -check -top ldsp_lsu
proc
setattr -mod -unset keep_hierarchy A:keep_hierarchy
flatten
memory_map
setattr -unset keep
opt_clean
expose -evert-dff t:$dff t:$adff
opt_clean
rename ldsp_lsu gate
design -stash gate

# PAIR
# Every register is turned into an input for its value and outputs for its
# next value and reset value. The miter shares the inputs, so both copies start
# from one arbitrary state, and its trigger compares every output and next
# value. The bank set registers get inputs of their own, and their next and
# reset values and the bank output are left to the wrapper. The output port is
# a second name of the register, so it gets its own value input too, and so
# does the E1 slot-valid output, which the wrapper ties to the E1 valid. The
# copies of the E1 hold are named for the wrapper, because the R request takes
# the bank set while the hold is set.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
delete -port gold/ls_core_bank_e1 gate/ls_core_bank_e1
delete -port gold/ls_bank_set_e1.d gate/ls_bank_set_e1.d gold/ls_bank_set_e1.v gate/ls_bank_set_e1.v
delete -port gold/ls_core_bank_e1.d gate/ls_core_bank_e1.d gold/ls_core_bank_e1.v gate/ls_core_bank_e1.v
setattr -set keep 1 gold/ls_bank_set_e1.d gate/ls_bank_set_e1.d
cd gold
rename ls_bank_set_e1.q bank_q
rename ls_core_bank_e1.q bank_alias_q
add -input mutant_bank_q 16
add -input mutant_bank_alias_q 16
cd gate
rename ls_bank_set_e1.q mutant_bank_q
rename ls_core_bank_e1.q mutant_bank_alias_q
add -input bank_q 16
add -input bank_alias_q 16
cd ..
miter -equiv -flatten -make_outputs gold gate lsu_pair
expose lsu_pair/gold.ls_core_bank_e1 lsu_pair/gate.ls_core_bank_e1
expose lsu_pair/gold.ls_bank_set_e1.d lsu_pair/gate.ls_bank_set_e1.d
cd lsu_pair
rename in_bank_q gold_bank_q
rename in_bank_alias_q gold_bank_alias_q
rename in_mutant_bank_q gate_bank_q
rename in_mutant_bank_alias_q gate_bank_alias_q
rename gold.ls_bank_set_e1.d gold_bank_d
rename gate.ls_bank_set_e1.d gate_bank_d
rename gold.ls_core_bank_e1 gold_core_bank
rename gate.ls_core_bank_e1 gate_core_bank
rename in_ls_v_e1.q v_e1_q
rename in_ls_slot_v_e1.q v_e1_alias_q
rename gold_ls_v_e1.d v_e1_d
rename gold_ls_v_e1.v v_e1_v
rename in_u_hold_lsu.copy0_q.q hold0_q
rename in_u_hold_lsu.copy1_q.q hold1_q
rename in_u_hold_lsu.copy2_q.q hold2_q
rename gold_u_hold_lsu.copy0_q.d hold0_d
rename gold_u_hold_lsu.copy1_q.d hold1_d
rename gold_u_hold_lsu.copy2_q.d hold2_d
cd ..

# Logic outside the cone of the bank set is merged between the copies, which
# leaves the solver little more than that cone.
opt -keepdc lsu_pair

# A variable part-select leaves x bits past its range. Each becomes a free
# value, which can only make the proof harder.
techmap t:$shiftx
setundef -anyseq lsu_pair
opt -keepdc lsu_pair
