`verilator_config
// Package sizes are shared by every unit and not all are used by each build
lint_off -rule UNUSEDPARAM -file "*/fx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fx_hj_pkg.sv"
