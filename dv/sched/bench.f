--output-split 5000
-f rtl/mm_common.f
-f rtl/mm_sched.f
dv/checkers/mm_sched_chk.sv
dv/checkers/mm_sched_bind.sv
dv/sched/sched_harness.sv
dv/sched/tb_sched.sv
