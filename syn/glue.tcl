# Glue run of a unit whose sub-units are laid out on their own (SYNTH_CANONICALIZE_TCL,
# set by syn/config.mk when BS_GLUE lists the sub-unit modules). The rest of the unit
# is flattened, each sub-unit instance is removed, and its pins become ports of the
# run, which syn/bs.sdc then times like any other port. The sub-unit clock pins are
# dropped, because they carry the unit's own clock. A sub-unit input that is wired
# straight to an input of the unit would become an output port that only repeats that
# input, and such ports are dropped too. They hold no cell, and the glue of bs_sched had
# about 14,000 such port bits against 5,200 others, which would have set its die size.
set top $::env(DESIGN_NAME)
set modules {}
set cells {}
foreach module $::env(BS_GLUE) {
  lappend modules $module "$module\$*"
  lappend cells "$top/t:$module" "$top/t:$module\$*"
}

setattr -mod -set keep_hierarchy 1 {*}$modules
flatten
select -assert-min 1 {*}$cells
expose -evert {*}$cells
delete -port $top/w:*.clk
opt_clean -purge

# Ports and plain assignments, read from the netlist as Verilog
set netlist [file join $::env(RESULTS_DIR) glue_ports.v]
select $top
write_verilog -noattr -selected $netlist
select -clear
set handle [open $netlist]
set text [read $handle]
close $handle
file delete $netlist

set identifier {(\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)}
set port_pattern [string cat {^\s*(input|output) (?:\[[0-9:]+\] )?} $identifier {;}]
set assign_pattern [string cat {^\s*assign } $identifier { = (.*);$}]
set term_pattern {^(\\\S+|[A-Za-z_][A-Za-z0-9_$]*) ?(\[[0-9:]+\])?$}

set ports {}
foreach {_ direction name} [regexp -all -inline -line $port_pattern $text] {
  dict set ports [string trim $name] $direction
}

# Outputs assigned from input bits alone
set feedthroughs {}
foreach {_ name value} [regexp -all -inline -line $assign_pattern $text] {
  set name [string trim $name]
  if {![dict exists $ports $name] || [dict get $ports $name] ne "output"} {
    continue
  }
  set from_inputs 1
  foreach term [split [string trim $value " {}"] ","] {
    if {![regexp $term_pattern [string trim $term] _ source]
        || ![dict exists $ports [string trim $source]]
        || [dict get $ports [string trim $source]] ne "input"} {
      set from_inputs 0
      break
    }
  }
  if {$from_inputs} {
    lappend feedthroughs $name
  }
}

# Escaped names hold brackets, which a selection reads as a pattern
puts "Glue: [llength $feedthroughs] feedthrough ports dropped"
foreach name $feedthroughs {
  set pattern [string map {[ ? ] ?} [string trimleft $name "\\"]]
  delete -port $top/w:$pattern
}
opt_clean -purge
hierarchy -check -top $top
