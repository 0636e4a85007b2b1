# Every tap and end cell placed so far must reach the grid on both nets. The flow's own
# check is switched off, and without this one a floating row is found only by the IR drop
# analysis of the final report. A passing check writes no report, so an old one is
# removed first.
foreach net {VDD VSS} {
  set report $::env(REPORTS_DIR)/2_4_pdn_$net.rpt
  file delete -force $report
  check_power_grid -floorplanning -net $net -error_file $report
}
