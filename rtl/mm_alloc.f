rtl/mm_alloc_pick.sv
rtl/mm_alloc_beat.sv
rtl/mm_alloc_summary.sv
rtl/mm_alloc_done.sv
rtl/mm_alloc_fail.sv
rtl/mm_alloc_journal.sv
rtl/mm_alloc_replay.sv
rtl/mm_alloc.sv
