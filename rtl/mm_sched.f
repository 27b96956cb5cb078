rtl/mm_sched_free.sv
rtl/mm_sched_issue.sv
rtl/mm_sched_pick.sv
rtl/mm_sched_route.sv
rtl/mm_sched.sv
