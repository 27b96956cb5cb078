# DIES AND CONTEXTS OF EVERY BUILD AND BENCH WITH MM_SCHED_ROUTE
set parameter_sets {
  4 1024
  8 1024
  32 1024
  128 1024
  256 1024
  8 32
}

# The route RAM is a black box on both sides. The equiv passes merge black boxes without looking at
# their parameters, so the parameters are compared here.
proc read_version {tree dies contexts} {
  yosys read_slang --no-synthesis-define --blackboxed-module mm_ram_1r1w $tree/rtl/mm_pkg.sv \
    $tree/rtl/mm_ram_1r1w.sv $tree/rtl/mm_sched_route.sv --top mm_sched_route \
    -GDIES=$dies -GCONTEXTS=$contexts
  yosys hierarchy -top mm_sched_route
  yosys proc
  yosys memory
  yosys flatten
  yosys async2sync
  yosys opt_clean
  yosys rename mm_sched_route $tree
  yosys tee -q -o $tree.ram.txt dump t:mm_ram_1r1w
  yosys design -stash $tree
}

proc ram_parameters {tree} {
  set file [open $tree.ram.txt r]
  set lines {}
  while {[gets $file line] >= 0} {
    if {[regexp {^\s*(cell|parameter) } $line]} {
      lappend lines [string trim $line]
    }
  }
  close $file
  return $lines
}

foreach {dies contexts} $parameter_sets {
  yosys log "M18 at DIES=$dies CONTEXTS=$contexts"

  # READ BOTH VERSIONS
  read_version gold $dies $contexts
  read_version gate $dies $contexts
  if {[ram_parameters gold] ne [ram_parameters gate]} {
    error "route RAM parameters differ at DIES=$dies CONTEXTS=$contexts"
  }

  # PROVE
  yosys design -copy-from gold -as gold gold
  yosys design -copy-from gate -as gate gate
  yosys equiv_make gold gate equiv
  yosys hierarchy -top equiv
  yosys equiv_struct -icells -fwd
  yosys equiv_simple
  # The induction leaves the merged RAM free. It feeds both sides, so a free read value cannot hide
  # a difference.
  yosys equiv_induct -ignore-unknown-cells
  yosys equiv_status -assert
  yosys design -reset
}
