[options]
mode bmc
depth 11
multiclock off

[engines]
smtbmc boolector

[script]
read_slang mm_pkg.sv mm_prio_enc.sv mm_xlt_update.sv mm_xlt_update_formal.sv --top mm_xlt_update_formal
prep -top mm_xlt_update_formal
async2sync
memory_map
opt -full

[files]
../../rtl/mm_pkg.sv
../../rtl/mm_prio_enc.sv
../../rtl/mm_xlt_update.sv
mm_xlt_update_formal.sv
