rtl/mm_xlt_ring.sv
rtl/mm_xlt_update.sv
rtl/mm_xlt_release.sv
rtl/mm_xlt_compare.sv
rtl/mm_xlt_tags.sv
rtl/mm_xlt.sv
