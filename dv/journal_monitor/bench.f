rtl/mm_pkg.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top_journal_pkg.sv
dv/journal_monitor/tb_journal_monitor.sv
