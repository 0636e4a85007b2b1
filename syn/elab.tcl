# Structural checks on one build: no latch, no combinational loop, no undriven or
# multiply driven net. Called with the build's file list in BS_FLIST.
yosys -import
set flist $::env(BS_FLIST)
yosys read_slang --top bs_top -f $flist
yosys hierarchy -check -top bs_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
