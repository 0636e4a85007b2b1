# Worst setup slack into the matcher's RAM address registers, on a make synth floorplan
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

proc worst_to {label cell_pattern name_filter} {
  set pins {}
  foreach cell [get_cells -hierarchical -quiet $cell_pattern] {
    if {[string match $name_filter [get_full_name $cell]]} {
      lappend pins {*}[get_pins -quiet -of_objects $cell -filter "name == D"]
    }
  }
  if {[llength $pins] == 0} {
    puts "Path group $label has no endpoint"
    return
  }
  foreach path [find_timing_paths -to $pins -path_delay max -group_path_count 1] {
    puts [format "Path group %s, %d endpoints, slack %.1f ps, %s to %s" $label [llength $pins] \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

worst_to entry_read_address {*group_raddr*} {*u_entry_ram*}
worst_to entry_write_address {*group_waddr*} {*u_entry_ram*}
worst_to head_read_address {*group_raddr*} {*u_head_ram*}
worst_to head_write_address {*group_waddr*} {*u_head_ram*}
worst_to order_read_address {*group_raddr*} {*u_order_ram*}
worst_to order_write_address {*group_waddr*} {*u_order_ram*}
worst_to insert_head_address {*hr_addr*} {u_insert*}
