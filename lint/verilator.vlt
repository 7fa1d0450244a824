`verilator_config

// The package defines complete encodings, and not every code is used by the design
lint_off -rule UNUSEDPARAM -file "*rtl/alp_pkg.sv"

// Package functions take whole structs, and each caller reads only some fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_pkg.sv" -match "*function variable*"
