[options]
mode bmc
depth 9
multiclock off

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS mm_pkg.sv mm_prio_enc.sv mm_rr_arb.sv mm_fifo.sv mm_ram_1r1w.sv mm_xlt_ring.sv mm_xlt_update.sv mm_xlt_release.sv mm_xlt_compare.sv mm_xlt_tags.sv mm_xlt.sv mm_xlt_tags_formal.sv --top mm_xlt_tags_formal
prep -top mm_xlt_tags_formal
# The ring, the update table and the response queue reach the tags only through their counts and
# the pin releases of the update table. Those are cut to free values, which covers every order
# they could come in.
cutpoint w:u_xlt.ring_count w:u_xlt.read_count w:u_xlt.ar_count w:u_xlt.rspq_count
cutpoint w:u_xlt.update_free_count w:u_xlt.unpin_valid w:u_xlt.unpin_slot w:u_xlt.unpin_cslot
opt_clean
async2sync
memory_map
opt -full

[files]
../../rtl/mm_pkg.sv
../../rtl/mm_prio_enc.sv
../../rtl/mm_rr_arb.sv
../../rtl/mm_fifo.sv
../../rtl/mm_ram_1r1w.sv
../../rtl/mm_xlt_ring.sv
../../rtl/mm_xlt_update.sv
../../rtl/mm_xlt_release.sv
../../rtl/mm_xlt_compare.sv
../../rtl/mm_xlt_tags.sv
../../rtl/mm_xlt.sv
mm_xlt_tags_formal.sv
