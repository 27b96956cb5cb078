[options]
mode bmc
depth 12
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -U SYNTHESIS mm_pkg.sv mm_prio_enc.sv mm_fifo.sv mm_ram_1r1w.sv mm_mshr_queue.sv mm_mshr_waiters.sv mm_mshr_waiters_formal.sv --top mm_mshr_waiters_formal
prep -top mm_mshr_waiters_formal
async2sync
# Start from the state in which the node sweep has just finished, after one cycle per node. A
# longer run would load the unknown free inputs into the state.
sim -clock clk -n 529 -w

[files]
../../rtl/mm_pkg.sv
../../rtl/mm_prio_enc.sv
../../rtl/mm_fifo.sv
../../rtl/mm_ram_1r1w.sv
../../rtl/mm_mshr_queue.sv
../../rtl/mm_mshr_waiters.sv
mm_mshr_waiters_formal.sv
