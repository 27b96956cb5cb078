rtl/mm_gc_lane.sv
rtl/mm_gc_scan.sv
rtl/mm_gc_mark.sv
rtl/mm_gc_move.sv
rtl/mm_gc_token.sv
rtl/mm_gc.sv
