`verilator_config
// Every unit below mm_top is counted by its own unit bench. Line counters in the top-level
// benches would slow their runs by about half, so only mm_top.sv and mm_ckpt_writeback.sv, which
// no unit bench instantiates, are counted here.
coverage_off -file "rtl/mm_a*"
coverage_off -file "rtl/mm_b*"
coverage_off -file "rtl/mm_ckpt.sv"
coverage_off -file "rtl/mm_ckpt_b*"
coverage_off -file "rtl/mm_ckpt_f*"
coverage_off -file "rtl/mm_ckpt_i*"
coverage_off -file "rtl/mm_ckpt_s*"
coverage_off -file "rtl/mm_cmd*"
coverage_off -file "rtl/mm_cr*"
coverage_off -file "rtl/mm_cs*"
coverage_off -file "rtl/mm_f*"
coverage_off -file "rtl/mm_g*"
coverage_off -file "rtl/mm_m*"
coverage_off -file "rtl/mm_p*"
coverage_off -file "rtl/mm_r*"
coverage_off -file "rtl/mm_s*"
coverage_off -file "rtl/mm_x*"
