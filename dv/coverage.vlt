`verilator_config
// Line points of the benches are not counted, so they are left out to keep the runs fast.
coverage_off -file "dv/*"
