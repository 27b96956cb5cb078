dv/rebuild_common/tb_rebuild_ref_pkg.sv
dv/rebuild_common/tb_rebuild_dram.sv
