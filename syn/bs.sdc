# Balasore-SURF timing constraints: one clock, shared with the pixel source.
set clk_period 2353
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset comes from the SoC's reset synchronizer and fans out unbuffered until the
# clock tree and repair steps buffer it, so it gets its own, looser budget.
set_input_delay -clock clk -max [expr {$clk_period * 0.1}] [get_ports rst_n]
set_input_delay -clock clk -min $io_min [get_ports rst_n]
set_max_delay $clk_period -from [get_ports rst_n]
