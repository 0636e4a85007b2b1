# Glue run of a unit whose sub-units are laid out on their own (SYNTH_CANONICALIZE_TCL,
# set by syn/config.mk when BS_GLUE lists the sub-unit modules). The rest of the unit
# is flattened, each sub-unit instance is removed, and its pins become ports of the
# run, which syn/bs.sdc then times like any other port. The sub-unit clock pins are
# dropped, because they carry the unit's own clock.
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
hierarchy -check -top $top
