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
dv/checkers/mm_rebuild_count_chk.sv
dv/checkers/mm_rebuild_swap_chk.sv
dv/checkers/mm_rebuild_steps_bind.sv
dv/rebuild_common/tb_rebuild_ref_pkg.sv
dv/rebuild_common/tb_rebuild_dram.sv
dv/rebuild_common/tb_rebuild_xlt.sv
dv/rebuild_swap/tb_rebuild_swap.sv
