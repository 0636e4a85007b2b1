# Worst setup and hold slack at each corner, printed for syn/pnr_check.py. Runs as the
# flow's last step (POST_FINAL_REPORT_TCL), or on a finished run through the flow's
# "run" target, where it loads the final database itself.
if {[catch {ord::get_db_block} block] || $block eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}
foreach corner $::env(CORNERS) {
  set setup [expr {[sta::worst_slack_scene $corner max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $corner min] * 1e12}]
  puts [format "Corner slack %s setup %.1f hold %.1f" $corner $setup $hold]
}
