-MAKEFLAGS VM_PARALLEL_BUILDS=0
-f rtl/mm_common.f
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
dv/common_blocks/tb_common_blocks_pkg.sv
dv/common_blocks/tb_fifo_harness.sv
dv/common_blocks/tb_skid_harness.sv
dv/common_blocks/tb_rr_arb_harness.sv
dv/common_blocks/tb_credit_harness.sv
dv/common_blocks/tb_prio_enc_harness.sv
dv/common_blocks/tb_ram_1p_harness.sv
dv/common_blocks/tb_ram_1r1w_harness.sv
dv/common_blocks/tb_burst_fill_harness.sv
dv/common_blocks/tb_common_blocks.sv
