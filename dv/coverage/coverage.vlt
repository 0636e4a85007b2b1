`verilator_config
// Line coverage of the RTL only, cover properties stay counted everywhere
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*_sva.sv"
coverage_off -file "*_bind.sv"
