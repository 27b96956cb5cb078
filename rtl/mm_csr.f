rtl/mm_csr_dram.sv
rtl/mm_csr_stats.sv
rtl/mm_csr_regs.sv
rtl/mm_csr.sv
