`verilator_config

// The package holds constants for every unit and geometry, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/mm_pkg.sv"

// The busy flag of mm_ckpt serves its unit bench, and no register shows a running checkpoint,
// so the top leaves that one output open
lint_off -rule PINCONNECTEMPTY -file "*rtl/mm_top.sv" -match "*'ckpt_csr_busy'*"

// MACRO only steers the synthesis build of the wrapper onto a macro, and simulation and lint
// always build the flop array
lint_off -rule UNUSEDPARAM -file "*rtl/mm_ram_1r1w.sv" -match "*'MACRO'*"
