lassign $argv channels ways planes pages_per_block lane  ;# one instance in mm_gc

# SUMMARY SIZE AS IN MM_GC
set slots_per_page 4
set summary_bytes [expr {$channels * $ways * $pages_per_block * $planes * $slots_per_page * 4}]
set summary_slots [expr {($summary_bytes + 4095) / 4096}]
set summary_reads [expr {($summary_slots + $slots_per_page - 1) / $slots_per_page}]

# RENAMED VERSIONS
# Both copies of mm_gc_lane get their own module name, so that one read can hold them and the
# miter can name their registers.
foreach tree {gold gate} {
  set file [open $tree/mm_gc_lane.sv r]
  set text [read $file]
  close $file
  if {[regsub -line {^module mm_gc_lane$} $text "module mm_gc_lane_$tree" text] != 1} {
    error "no module line in $tree/mm_gc_lane.sv"
  }
  set file [open mm_gc_lane_$tree.sv w]
  puts -nonewline $file $text
  close $file
}

# MITER
yosys read_slang gold/mm_pkg.sv mm_gc_lane_gold.sv mm_gc_lane_gate.sv m31_miter.sv \
  --top m31_miter -GCHANNELS=$channels -GWAYS=$ways -GPLANES=$planes \
  -GPAGES_PER_BLOCK=$pages_per_block -GLANE=$lane -GSUMMARY_READS=$summary_reads
yosys prep -top m31_miter
