rtl/mm_mshr_fill.sv
rtl/mm_mshr_waiters.sv
rtl/mm_mshr_flush.sv
rtl/mm_mshr.sv
