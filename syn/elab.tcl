set filelist $::env(ELAB_FILELIST)
set top $::env(ELAB_TOP)
set params [split [string trim $::env(ELAB_PARAMS)]]
set netlist_dump $::env(ELAB_DUMP)

# READ AND ELABORATE
yosys read_slang -D SYNTHESIS syn/asap7_macro_stubs.sv -f $filelist --top $top {*}$params
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# STRUCTURAL CHECKS
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert

# The slang frontend ties a variable that is never assigned to constant X instead of leaving it
# undriven, so check misses it. Fail on a wire tied to X at module level instead. Cell ports are
# left alone because the frontend also feeds X into the out-of-range arm of an array read.
yosys tee -q -o $netlist_dump dump
set dump_file [open $netlist_dump r]
set undriven 0
while {[gets $dump_file line] >= 0} {
  if {[regexp {^  connect \S+ .*[0-9]+'[01xz]*x} $line]} {
    puts "undriven or X-driven connection: [string trim $line]"
    incr undriven
  }
}
close $dump_file
if {$undriven > 0} {
  error "$undriven connections driven by X in $top"
}
yosys stat
