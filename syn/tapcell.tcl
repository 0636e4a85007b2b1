# Tap and end cells of the platform, with narrow row segments removed

# A row segment narrower than one M5 pitch of syn/pdn.tcl (5.4 um) plus a strap may lie
# between two straps of its net, and then its rails have no via up to the grid. We drop
# every segment under 6 um. On the store scales these are the rows inside the macro halos
# between macro columns, where global placement puts no cell anyway.
tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width 6.0
