rtl/mm_rebuild_jread.sv
rtl/mm_rebuild_journal.sv
rtl/mm_rebuild_token.sv
rtl/mm_rebuild_apply.sv
rtl/mm_rebuild_image.sv
rtl/mm_rebuild_scan.sv
rtl/mm_rebuild_maps.sv
rtl/mm_rebuild_copy.sv
rtl/mm_rebuild_count.sv
rtl/mm_rebuild_probe.sv
rtl/mm_rebuild_feed.sv
rtl/mm_rebuild_fetch.sv
rtl/mm_rebuild_swap.sv
rtl/mm_rebuild_ports.sv
rtl/mm_rebuild.sv
