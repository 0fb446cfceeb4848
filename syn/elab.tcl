# Read the whole design and stop on latches, loops and bad nets
yosys read_slang --top ldsp_core -f rtl/ldsp_core.f syn/ldsp_macros_bb.v
yosys hierarchy -check -top ldsp_core
yosys proc
yosys flatten
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert -noinit
yosys stat
