// Read-request, credit and slot-stream checks for mm_rebuild_jread.
module mm_rebuild_jread_chk
  import mm_pkg::*;
#(
    parameter  int unsigned BEATS  = 128,
    localparam int unsigned FREE_W = $clog2(BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic rebuild_dram_ar_valid,
    input logic rebuild_dram_ar_ready,
    input dram_a_t rebuild_dram_ar,
    input logic dram_rebuild_r_valid,
    input logic [FREE_W-1:0] free_q,
    input logic [FREE_W-1:0] stored_q,
    input logic beat_valid_q,
    input logic checked_in_ready,
    input logic run_start,
    input logic run_idle,
    input logic slot_valid,
    input logic slot_ready,
    input journal_record_t slot_record,
    input journal_seq_t slot_index,
    input logic pair_valid,
    input logic pair_ready,
    input journal_record_t pair_record,
    input journal_seq_t pair_index,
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
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_rebuild_r_valid |-> stored_q < FREE_W'(BEATS))
  else report("read data arrived with the beat buffer full");

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_q <= FREE_W'(BEATS) && stored_q <= FREE_W'(BEATS) - free_q)
  else report("more beat credits than buffer entries");

  checked_fits :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q |-> checked_in_ready)
  else report("checked beat arrived with the queue full");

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

  pair_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> slot_valid && pair_index == slot_index + journal_seq_t'(1))
  else report("second slot offered alone or out of order");

  pair_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && pair_valid && !(slot_ready && pair_ready) |=> slot_valid &&
      (slot_record == $past(
      slot_ready ? pair_record : slot_record
  )) && (slot_index == $past(
      slot_ready ? pair_index : slot_index
  )))
  else report("second slot lost or changed before it was taken");

  slot_in_journal :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> slot_index < journal_slots)
  else report("slot index beyond the journal");

endmodule
