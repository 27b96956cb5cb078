rtl/mm_rebuild_jread.sv
rtl/mm_rebuild_journal.sv
rtl/mm_rebuild_token.sv
rtl/mm_rebuild_apply.sv
rtl/mm_rebuild_count.sv
rtl/mm_rebuild.sv
