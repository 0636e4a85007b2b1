# Port timing after clock tree synthesis, then the hold and setup repair that the flow
# would run at this point (SKIP_CTS_REPAIR_TIMING is set in syn/config.mk).
#
# Until now the ports were timed against clk_io, whose fixed latency stands in for the
# SoC tree. Our own tree is built now, and its latency differs by corner (about 660 ps
# at WC and 440 ps at BC on bs_iig), so a fixed figure gives every port a hold miss at
# one corner or the other. The far side of every port sits on the same balanced tree,
# so we time the ports against the clock at one of our own registers, the one whose
# latency is closest to the mean at WC. The budgets are those of syn/bs.sdc and, at the
# matcher's cut pins, syn/cut_budgets.tcl.
set clock_pins [all_registers -clock_pins]
set latency_sum 0.0
foreach pin $clock_pins {
  set latency_sum [expr {$latency_sum + [get_property $pin arrival_max_rise]}]
}
set latency_mean [expr {$latency_sum / [llength $clock_pins]}]
set reference_pin ""
set best -1
foreach pin $clock_pins {
  set distance [expr {abs([get_property $pin arrival_max_rise] - $latency_mean)}]
  if {$best < 0 || $distance < $best} {
    set best $distance
    set reference_pin $pin
  }
}
puts "Port timing reference [get_full_name $reference_pin],\
  mean register clock latency [format %.1f $latency_mean] ps at WC"

set clk_period [get_property [get_clocks clk] period]
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set port_clock [list -clock clk -reference_pin $reference_pin]
set_input_delay {*}$port_clock -max $io_max $data_inputs
set_input_delay {*}$port_clock -min $io_min $data_inputs
set_output_delay {*}$port_clock -max $io_max [all_outputs]
set_output_delay {*}$port_clock -min $io_min [all_outputs]
source [file join [file dirname [info script]] cut_budgets.tcl]
set_match_cut_budgets $port_clock
set_input_delay {*}$port_clock -max [expr {$clk_period * 0.1}] [get_ports rst_n]
set_input_delay {*}$port_clock -min $io_min [get_ports rst_n]
# Port drive and load of syn/bs.sdc, set again in case a stage's SDC dropped them
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10 [all_outputs]

# Hold endpoints under the repair margin, by the kind of their startpoint
proc report_hold_startpoints { } {
  set margin $::env(HOLD_SLACK_MARGIN)
  set paths [find_timing_paths -path_delay min -slack_max $margin \
    -group_path_count 1000000 -endpoint_path_count 1]
  foreach kind {port register} {
    set count($kind) 0
    set worst($kind) 0.0
  }
  foreach path $paths {
    set kind register
    if { [sta::Pin_is_top_level_port [get_property $path startpoint]] } {
      set kind port
    }
    incr count($kind)
    set slack [get_property $path slack]
    if { $slack < $worst($kind) } {
      set worst($kind) $slack
    }
  }
  foreach kind {port register} {
    puts [format "Hold endpoints under %s ps from a %s: %d, worst %.1f ps" \
      $margin $kind $count($kind) $worst($kind)]
  }
}
report_hold_startpoints

# Repair. HOLD_PORT_MARGIN (ps) shortens the input ports' minimum delay for this repair
# only, so paths from a port get more hold margin than those between registers. A port
# path of bs_nms_rows went from the 15 ps margin after global routing to -5.3 ps at BC
# in the final report.
set port_margin 0
if { [info exists ::env(HOLD_PORT_MARGIN)] && $::env(HOLD_PORT_MARGIN) ne "" } {
  set port_margin $::env(HOLD_PORT_MARGIN)
}
if { $port_margin > 0 } {
  set_input_delay {*}$port_clock -min [expr {$io_min - $port_margin}] $data_inputs
  report_hold_startpoints
}
# The resizer stops at 20 % of the cells, too few hold buffers for a run that is mostly
# macros (bs_match_pend_ram, 243 cells, stopped at 233 buffers), so HOLD_BUFFER_PERCENT
# raises the limit for this repair.
set buffer_args {}
if { [info exists ::env(HOLD_BUFFER_PERCENT)] && $::env(HOLD_BUFFER_PERCENT) ne "" } {
  set buffer_args [list -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)]
}
repair_timing_helper {*}$buffer_args
if { $port_margin > 0 } {
  set_input_delay {*}$port_clock -min $io_min $data_inputs
}
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
