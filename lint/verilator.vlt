`verilator_config

// The package holds constants for every unit and geometry, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/mm_pkg.sv"
