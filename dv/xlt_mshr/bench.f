-MAKEFLAGS VM_PARALLEL_BUILDS=0
--output-split 5000
-f rtl/mm_common.f
-f rtl/mm_xlt.f
-f rtl/mm_mshr.f
dv/checkers/mm_fifo_chk.sv
dv/checkers/mm_skid_chk.sv
dv/checkers/mm_rr_arb_chk.sv
dv/checkers/mm_credit_chk.sv
dv/checkers/mm_prio_enc_chk.sv
dv/checkers/mm_ram_1p_chk.sv
dv/checkers/mm_ram_1r1w_chk.sv
dv/checkers/mm_burst_fill_chk.sv
dv/checkers/mm_common_bind.sv
dv/checkers/mm_xlt_chk.sv
dv/checkers/mm_xlt_bind.sv
dv/checkers/mm_xlt_cover.sv
dv/checkers/mm_xlt_cover_bind.sv
dv/checkers/mm_mshr_chk.sv
dv/checkers/mm_mshr_flush_chk.sv
dv/checkers/mm_mshr_queue_chk.sv
dv/checkers/mm_mshr_bind.sv
dv/checkers/mm_mshr_cover.sv
dv/checkers/mm_mshr_cover_bind.sv
dv/xlt_mshr/tb_xlt_mshr.sv
