# Port budgets at the cut pins between the bs_match glue and its RAM runs
#
# Every cut pin is split between the two runs that meet at it, and the two parts add up
# to exactly one period. The RAM run keeps its own part of each pin below, as a fraction
# of the period, and the glue gets the rest.
#   read  from the macro clock or rd_row_q through the read multiplexer to rd_data
#   addr  from rd_addr and wr_addr to the address registers (macro pins in pend)
#   write from wr_data, wr_en and rd_en to the macro pins across the whole array
# Each part is what the global route of that RAM run needed plus at least 50 ps. The
# head RAM's read data and the entry RAM's read address meet in the walker's two-cycle
# loop, which needs about 1 ns in the glue, so those two parts have the least to spare.
set ::match_cut_parts {
  entry {0.40 0.17 0.30}
  head  {0.34 0.18 0.30}
  order {0.35 0.18 0.30}
  pend  {0.35 0.18 0.30}
}

# Cut pins of this run as a list of {ports RAM-part kind}, where kind is the direction
# of the pin at the RAM run, or an empty list if it is not a matcher run. The RAM runs
# are named bs_match_<ram>_ram, and in the glue the pins are the ports that
# syn/glue.tcl made from the RAM instances (u_<ram>_ram ... u_macro).
proc match_cut_ports { } {
  set design $::env(DESIGN_NAME)
  set cuts {}
  if { $design eq "bs_ram_1r1w_macro" } {
    if { ![regexp {^bs_match_(\w+)_ram$} $::env(DESIGN_NICKNAME) _ ram]
        || ![dict exists $::match_cut_parts $ram] } {
      error "No cut budgets for RAM run $::env(DESIGN_NICKNAME)"
    }
    lassign [dict get $::match_cut_parts $ram] read addr write
    lappend cuts [list [get_ports rd_data*] $read output]
    lappend cuts [list [get_ports {rd_addr* wr_addr*}] $addr input]
    lappend cuts [list [get_ports {wr_data* wr_en rd_en}] $write input]
    return $cuts
  }
  if { $design ne "bs_match" || [llength [get_ports -quiet *.g_macro.u_macro.*]] == 0 } {
    return {}
  }
  set count 0
  dict for {ram parts} $::match_cut_parts {
    lassign $parts read addr write
    set prefix *u_${ram}_ram.*u_macro
    lappend cuts [list [get_ports $prefix.rd_data*] $read output]
    lappend cuts [list [get_ports "$prefix.rd_addr* $prefix.wr_addr*"] $addr input]
    lappend cuts [list [get_ports "$prefix.wr_data* $prefix.wr_en $prefix.rd_en"] $write input]
  }
  foreach cut $cuts {
    incr count [llength [lindex $cut 0]]
  }
  if { $count != [llength [get_ports *.g_macro.u_macro.*]] } {
    error "Cut pins of a RAM instance outside [dict keys $::match_cut_parts]"
  }
  return $cuts
}

# Maximum delays of the cut pins, against the clock given as {-clock ...}
proc set_match_cut_budgets { clock_args } {
  set period [get_property [get_clocks clk] period]
  set ram_run [expr { $::env(DESIGN_NAME) eq "bs_ram_1r1w_macro" }]
  set count 0
  foreach cut [match_cut_ports] {
    lassign $cut ports part kind
    set own [expr { $period * $part }]
    if { $ram_run && $kind eq "output" } {
      set_output_delay {*}$clock_args -max [expr { $period - $own }] $ports
    } elseif { $ram_run } {
      set_input_delay {*}$clock_args -max [expr { $period - $own }] $ports
    } elseif { $kind eq "output" } {
      set_input_delay {*}$clock_args -max $own $ports
    } else {
      set_output_delay {*}$clock_args -max $own $ports
    }
    incr count [llength $ports]
  }
  if { $count > 0 } {
    puts "Matcher cut budgets on $count pins"
  }
}
