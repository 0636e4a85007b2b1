# Every tap and end cell placed so far must reach the grid on both nets. The flow's own
# check is switched off, and without this one a floating row is found only by the IR drop
# analysis of the final report.
foreach net {VDD VSS} {
  check_power_grid -floorplanning -net $net -error_file $::env(REPORTS_DIR)/2_4_pdn_$net.rpt
}
