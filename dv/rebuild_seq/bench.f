-MAKEFLAGS VM_PARALLEL_BUILDS=0
-f rtl/mm_common.f
-f rtl/mm_rebuild.f
dv/checkers/mm_common_bind.sv
dv/checkers/mm_fifo_chk.sv
dv/checkers/mm_skid_chk.sv
dv/checkers/mm_rr_arb_chk.sv
dv/checkers/mm_credit_chk.sv
dv/checkers/mm_prio_enc_chk.sv
dv/checkers/mm_ram_1p_chk.sv
dv/checkers/mm_ram_1r1w_chk.sv
dv/checkers/mm_rebuild_jread_chk.sv
dv/checkers/mm_rebuild_journal_chk.sv
dv/checkers/mm_rebuild_token_chk.sv
dv/checkers/mm_rebuild_apply_chk.sv
dv/checkers/mm_rebuild_count_chk.sv
dv/checkers/mm_rebuild_swap_chk.sv
dv/checkers/mm_rebuild_chk.sv
dv/checkers/mm_rebuild_bind.sv
dv/checkers/mm_rebuild_steps_bind.sv
-f dv/rebuild_common/tb_rebuild_ref.f
dv/rebuild_common/tb_rebuild_xlt.sv
dv/rebuild_seq/tb_rebuild_seq.sv
-GMAP_PAGES=9
