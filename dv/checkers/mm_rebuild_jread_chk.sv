// Read-request, credit and slot-stream checks for mm_rebuild_jread.
module mm_rebuild_jread_chk
  import mm_pkg::*;
#(
    parameter  int unsigned BEATS  = 16,
    localparam int unsigned FREE_W = $clog2(BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic rebuild_dram_ar_valid,
    input logic rebuild_dram_ar_ready,
    input dram_a_t rebuild_dram_ar,
    input logic dram_rebuild_r_valid,
    input logic buffer_in_ready,
    input logic [FREE_W-1:0] free_q,
    input logic run_start,
    input logic run_idle,
    input logic slot_valid,
    input logic slot_ready,
    input journal_record_t slot_record,
    input journal_seq_t slot_index,
    input journal_seq_t journal_slots
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild_jread: %s", message);
    failures++;
  endfunction

  // READ REQUESTS
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid && !rebuild_dram_ar_ready |=> rebuild_dram_ar_valid && $stable(
      rebuild_dram_ar
  ))
  else report("read request changed before it was accepted");

  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid |-> rebuild_dram_ar.addr[4:0] == '0 && rebuild_dram_ar.len < 8'd16 &&
      {1'b0, rebuild_dram_ar.addr[8:5]} + 5'(rebuild_dram_ar.len) < 5'd16)
  else report("read burst is unaligned or crosses 512 bytes");

  // CREDITS
  read_data_fits :
  assert property (@(posedge clk) disable iff (!rst_n) dram_rebuild_r_valid |-> buffer_in_ready)
  else report("read data arrived with the beat buffer full");

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_q <= FREE_W'(BEATS))
  else report("more beat credits than buffer entries");

  run_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> run_idle)
  else report("run started while the previous one is in flight");

  // SLOT STREAM
  slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && !slot_ready |=> slot_valid && $stable(
      slot_record
  ) && $stable(
      slot_index
  ))
  else report("slot changed before it was taken");

  slot_in_journal :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> slot_index < journal_slots)
  else report("slot index beyond the journal");

endmodule
