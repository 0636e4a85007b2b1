`verilator_config
// Interface signals that not every consumer needs
// bs_msr counts lines itself, so the integral stream's end-of-line flag and the token's
// row count and flags are for other consumers and for checkers.
lint_off -rule UNUSEDSIGNAL -file "rtl/if/bs_int_if.sv" -match "*eol*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/bs_int_if.sv" -match "*'tok'*"
// The engines count their own reads, so the lane's echo of req_last is unused; the
// orientation unit keeps 41 of the 44 interpolated bits, which hold every side-4 Haar
// response exactly.
lint_off -rule UNUSEDSIGNAL -file "rtl/if/bs_smp_if.sv" -match "*rsp_last*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/bs_smp_if.sv" -match "*'rsp_data'*"
