[tasks]
lsu
dtcm
reach

[options]
lsu: mode prove
lsu: depth 1
dtcm: mode prove
dtcm: depth 1
reach: mode cover
reach: depth 1

[engines]
lsu: smtbmc yices
dtcm: abc pdr
reach: smtbmc yices

[script]
~dtcm: script lsu_pair.ys
~dtcm: read_verilog -formal -sv mutant_37_lsu.sv
~dtcm: prep -top mutant_37_lsu
dtcm: script dtcm_pair.ys
dtcm: read_verilog -formal -sv mutant_37_dtcm.sv
dtcm: prep -top mutant_37_dtcm

[files]
gold/rtl gold/rtl
gold/syn gold/syn
gate/rtl gate/rtl
gold/dv/mutants/mutant_37_lsu.sv
gold/dv/mutants/mutant_37_dtcm.sv
gold/dv/mutants/lsu_pair.ys
gold/dv/mutants/dtcm_pair.ys
