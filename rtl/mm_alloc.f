rtl/mm_alloc_pick.sv
rtl/mm_alloc_beat.sv
rtl/mm_alloc_summary.sv
rtl/mm_alloc_done.sv
rtl/mm_alloc_fail.sv
rtl/mm_alloc_journal.sv
rtl/mm_alloc_replay.sv
rtl/mm_alloc_pad.sv
rtl/mm_alloc_close.sv
rtl/mm_alloc_slot.sv
rtl/mm_alloc_issue.sv
rtl/mm_alloc_image.sv
rtl/mm_alloc.sv
