# Read the whole design and stop on latches, loops and bad nets
yosys read_slang --top ldsp_core -f rtl/ldsp_core.f syn/ldsp_macros_bb.v
yosys hierarchy -check -top ldsp_core
yosys proc
yosys flatten
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert -noinit

# RESET AT THE MACRO PINS
# An SRAM macro input must not change between clock edges when rst_n falls,
# so no path from rst_n, through logic or through a flop that it clears at
# once, may reach one without a flop in between. The macro count and a cone
# holding reset flops keep a renamed cell type from passing unchecked.
yosys select -assert-count 38 t:RM_IHPSG13_*
yosys select -set pins t:RM_IHPSG13_* %ci1:+\[A_MEN,A_WEN,A_REN,A_ADDR,A_DIN,A_BM\]
yosys select -set cone @pins %ci*:-\$aldff\[D,CLK,AD,ALOAD\]:-\$dff\[D,CLK\]
yosys select -assert-min 1 @cone t:\$aldff %i
yosys select -set reset_logic w:rst_n %co*:-\$aldff\[Q\]:-\$dff\[Q\] w:* %i
yosys select -set reset_flops @reset_logic %co1:+\$aldff\[ALOAD\] t:\$aldff %i
yosys select -assert-none @cone @reset_flops %i
yosys select -assert-none @cone @reset_logic %i

yosys stat
