`verilator_config

// The package holds constants for every unit and geometry, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/mm_pkg.sv"

// The garbage-collection and checkpoint requesters of mm_xlt belong to later units, so the top
// leaves their response and ready outputs open
lint_off -rule PINCONNECTEMPTY -file "*rtl/mm_top.sv"

// MACRO only steers the synthesis build of the wrapper onto a macro, and simulation and lint
// always build the flop array
lint_off -rule UNUSEDPARAM -file "*rtl/mm_ram_1r1w.sv" -match "*'MACRO'*"
