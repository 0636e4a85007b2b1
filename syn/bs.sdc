# Balasore-SURF timing constraints: one clock, shared with the pixel source.
set clk_period 2353
set io_max [expr {$clk_period * 0.3}]
set io_min 20

# The flops on the far side of every port sit on the same balanced SoC clock tree as
# ours. Before clock tree synthesis the ports are timed against a virtual clock whose
# source latency stands in for that tree, and the same figure stands in for our own
# tree. After it, syn/post_cts.tcl times the ports against the clock at one of our own
# registers, so both sides follow the built tree at every corner.
set tree_latency 200

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_io -period $clk_period
set_clock_latency $tree_latency [get_clocks clk]
set_clock_latency -source $tree_latency [get_clocks clk_io]
# Hold is checked on one edge, so cycle jitter drops out of its uncertainty
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -clock clk_io -max $io_max $data_inputs
set_input_delay -clock clk_io -min $io_min $data_inputs
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]

# The cut pins between the matcher glue and its RAM runs instead get two budgets that add
# up to one period, from syn/cut_budgets.tcl, which syn/post_cts.tcl applies again. This
# file is read from a copy in the run's results, so the path comes from SDC_FILE.
source [file join [file dirname $::env(SDC_FILE)] cut_budgets.tcl]
set_match_cut_budgets [list -clock clk_io]

# The reset comes from the SoC's reset synchronizer and fans out unbuffered until the
# clock tree and repair steps buffer it, so it gets its own, looser budget.
set_input_delay -clock clk_io -max [expr {$clk_period * 0.1}] [get_ports rst_n]
set_input_delay -clock clk_io -min $io_min [get_ports rst_n]
set_max_delay $clk_period -from [get_ports rst_n]

# Port drive and load
#
# The flow puts a BUFx2 on every port of every run, so a pin that is cut between two runs
# of the assembled block is driven by the BUFx2 of one run and loads the BUFx2 of the
# other (0.51 fF) through the wire between them. We hold the block's own ports to the same
# figures, and the wire to 55 um of signal routing (0.173 fF/um), which rounds the load to
# 10 fF. A longer wire must be repeated by the integrator within the port budgets.
set port_driver BUFx2_ASAP7_75t_R
set port_load 10
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]
