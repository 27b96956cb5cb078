rtl/mm_fail_queue.sv
rtl/mm_fail.sv
