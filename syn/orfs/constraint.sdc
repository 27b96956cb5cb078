current_design $::env(DESIGN_NAME)

# CLOCK
set clock_period 2353
set tree_latency 150
create_clock -name clk -period $clock_period [get_ports clk]

# The ideal latency stands in for the clock tree until it is built, after which the flow propagates
# the real one.
set_clock_latency $tree_latency [get_clocks clk]

# Port delays refer to a virtual copy of clk, because the logic on the far side of every port is
# clocked from the same tree. Its latency is a typical insertion delay of the trees the flow builds,
# and the route report checks hold at the ports again against the fastest and slowest clock pins.
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# PORT BUDGETS
# Every port signal has one arrival time, as a fraction of the cycle. The sender must drive it by
# then and the receiver may use it from then on. A signal keeps its name on both sides of a port,
# so two unit runs use the same arrival and the budgets of a path through a port add up to one
# cycle. Most signals arrive at half the cycle. A unit that passes a signal to an output without a
# flop (a ready that answers a valid) gets the middle third, so the signals that feed it arrive at
# a third and its outputs at two thirds. The journal events form a chain of two such units and
# use quarters.
set arrival_default 0.5
set arrival_early {
  ckpt_alloc_image_valid gc_alloc_map_hold gc_alloc_page gc_alloc_page_valid mshr_alloc_wb_valid
  alloc_blk_take fail_blk_remap_valid fail_blk_busy csr_blk_bad_table_base cfg
  csr_all_ready m_cpl_tready xlt_cmd_release_valid
  ckpt_dram_ar_valid gc_dram_ar_valid alloc_dram_ar_valid blk_dram_ar_valid gtd_dram_ar_valid
  mshr_dram_ar_valid xlt_dram_ar_valid
  ckpt_dram_aw_valid gc_dram_aw_valid alloc_dram_aw_valid blk_dram_aw_valid gtd_dram_aw_valid
  mshr_dram_aw_valid xlt_dram_aw_valid
  blk_gc_release_valid
  rebuild_gtd_format csr_gtd_format blk_gtd_delta_afull gc_gtd_lost_valid gc_gtd_lookup_valid
  alloc_gtd_update_valid mshr_gtd_lookup_valid
  alloc_sched_prog_valid gc_sched_erase_valid gc_sched_read_valid mshr_sched_read_valid
  cmd_sched_read_valid
  mshr_xlt_init_done mshr_xlt_free_count mshr_xlt_op mshr_xlt_op_valid blk_xlt_delta_afull
  gc_xlt_req gc_xlt_req_valid alloc_xlt_req alloc_xlt_req_valid cmd_xlt_req cmd_xlt_req_valid
}
set arrival_late {
  gc_alloc_page_ready mshr_alloc_wb_ready ckpt_alloc_image_ready
  alloc_blk_take_ready blk_ckpt_settled blk_dram_ar blk_dram_aw fail_blk_remap_ready
  gc_blk_erased_ready
  s_cmd_tready cmd_xlt_wbdone_valid xlt_cmd_release_ready
  ckpt_dram_ar_ready gc_dram_ar_ready alloc_dram_ar_ready blk_dram_ar_ready gtd_dram_ar_ready
  mshr_dram_ar_ready xlt_dram_ar_ready
  ckpt_dram_aw_ready gc_dram_aw_ready alloc_dram_aw_ready blk_dram_aw_ready gtd_dram_aw_ready
  mshr_dram_aw_ready xlt_dram_aw_ready
  gc_blk_release_ready
  alloc_gtd_update_ready gc_gtd_lookup_ready gc_gtd_lost_ready mshr_gtd_lookup_ready
  rebuild_dram_ar
  alloc_sched_prog_ready gc_sched_erase_ready gc_sched_read_ready mshr_sched_read_ready
  cmd_sched_read_ready
  alloc_xlt_req_ready cmd_xlt_req_ready gc_xlt_req_ready mshr_xlt_op_ready
}
set arrival {}
foreach name $arrival_early {
  dict set arrival $name 0.333
}
foreach name $arrival_late {
  dict set arrival $name 0.667
}
dict set arrival ckpt_alloc_open_hold 0.25
dict set arrival alloc_ckpt_event_valid 0.5
foreach name {alloc cmd fail gc gtd mshr} {
  dict set arrival ${name}_ckpt_event_ready 0.75
}
dict set arrival gc_ckpt_mark_ready 0.75

# The sender holds every output for the hold margin after the edge, and the receiver counts on
# exactly that margin.
set hold_margin [expr {0.02 * $clock_period}]

proc port_arrival {port} {
  global arrival arrival_default
  set name [regsub {\[.*$} [get_full_name $port] ""]
  if {[dict exists $arrival $name]} {
    return [dict get $arrival $name]
  }
  return $arrival_default
}

foreach port [all_inputs -no_clocks] {
  set_input_delay -clock clk_ports -max [expr {[port_arrival $port] * $clock_period}] $port
  set_input_delay -clock clk_ports -min $hold_margin $port
}
foreach port [all_outputs] {
  set_output_delay -clock clk_ports -max [expr {(1.0 - [port_arrival $port]) * $clock_period}] $port
  set_output_delay -clock clk_ports -min [expr {-$hold_margin}] $port
}

# RESET
# Until placement the reset net has no buffer tree, so its recovery and removal checks see one pin
# driving every flop. The synthesis report sets MM_UNTIMED_RESET to time data pins only.
if {[info exists ::env(MM_UNTIMED_RESET)] && $::env(MM_UNTIMED_RESET)} {
  set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
}
