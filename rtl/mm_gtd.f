rtl/mm_gtd.sv
