rtl/mm_pkg.sv
rtl/mm_prio_enc.sv
rtl/mm_rr_arb.sv
rtl/mm_credit.sv
rtl/mm_fifo.sv
rtl/mm_skid.sv
rtl/mm_ram_1p.sv
rtl/mm_ram_1r1w.sv
rtl/mm_mshr_queue.sv
rtl/mm_burst_fill.sv
