rtl/mm_gtd_cache.sv
rtl/mm_gtd_write.sv
rtl/mm_gtd_answer.sv
rtl/mm_gtd.sv
