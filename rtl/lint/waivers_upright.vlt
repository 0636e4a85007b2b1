`verilator_config
// In the upright-only build no orientation unit exists, so the orientation lanes and the
// dispatch's upright flag have no reader.
lint_off -rule UNUSEDSIGNAL -file "rtl/if/bs_smp_if.sv" -match "*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/bs_disp_if.sv" -match "*upright*"
