--output-split 5000
-f rtl/mm_common.f
-f rtl/mm_gc.f
dv/checkers/mm_fifo_chk.sv
dv/checkers/mm_skid_chk.sv
dv/checkers/mm_rr_arb_chk.sv
dv/checkers/mm_credit_chk.sv
dv/checkers/mm_prio_enc_chk.sv
dv/checkers/mm_ram_1p_chk.sv
dv/checkers/mm_ram_1r1w_chk.sv
dv/checkers/mm_burst_fill_chk.sv
dv/checkers/mm_mshr_queue_chk.sv
dv/checkers/mm_common_bind.sv
dv/checkers/mm_gc_chk.sv
dv/checkers/mm_gc_move_chk.sv
dv/checkers/mm_gc_lane_chk.sv
dv/checkers/mm_gc_scan_chk.sv
dv/checkers/mm_gc_bind.sv
dv/checkers/mm_gc_cover.sv
dv/checkers/mm_gc_cover_bind.sv
dv/gc/tb_gc_harness.sv
dv/gc/tb_gc.sv
