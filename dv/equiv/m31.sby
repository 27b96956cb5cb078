[tasks]
geometry_4x1x1x16_lane0
geometry_4x1x1x16_lane1
geometry_4x2x4x64_lane0
geometry_4x2x4x64_lane1
geometry_8x1x2x256_lane0
geometry_8x1x2x256_lane1
geometry_8x4x2x64_lane0
geometry_8x4x2x64_lane1
geometry_16x8x4x256_lane0
geometry_16x8x4x256_lane1
geometry_32x8x4x16_lane0
geometry_32x8x4x16_lane1

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
geometry_4x1x1x16_lane0: tcl m31.tcl 4 1 1 16 0
geometry_4x1x1x16_lane1: tcl m31.tcl 4 1 1 16 1
geometry_4x2x4x64_lane0: tcl m31.tcl 4 2 4 64 0
geometry_4x2x4x64_lane1: tcl m31.tcl 4 2 4 64 1
geometry_8x1x2x256_lane0: tcl m31.tcl 8 1 2 256 0
geometry_8x1x2x256_lane1: tcl m31.tcl 8 1 2 256 1
geometry_8x4x2x64_lane0: tcl m31.tcl 8 4 2 64 0
geometry_8x4x2x64_lane1: tcl m31.tcl 8 4 2 64 1
geometry_16x8x4x256_lane0: tcl m31.tcl 16 8 4 256 0
geometry_16x8x4x256_lane1: tcl m31.tcl 16 8 4 256 1
geometry_32x8x4x16_lane0: tcl m31.tcl 32 8 4 16 0
geometry_32x8x4x16_lane1: tcl m31.tcl 32 8 4 16 1

[files]
gold/mm_pkg.sv gold/rtl/mm_pkg.sv
gold/mm_gc_lane.sv gold/rtl/mm_gc_lane.sv
gate/mm_gc_lane.sv gate/rtl/mm_gc_lane.sv
m31.tcl gold/dv/equiv/m31.tcl
m31_miter.sv gold/dv/equiv/m31_miter.sv
