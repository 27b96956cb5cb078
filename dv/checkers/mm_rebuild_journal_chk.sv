// Output handshake and pass checks for mm_rebuild_journal.
module mm_rebuild_journal_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic busy,
    input logic done,
    input logic replay_valid,
    input logic replay_ready,
    input rebuild_event_t replay_event,
    input logic scan_valid,
    input logic scan_ready,
    input sb_t scan_sb,
    input logic slot_valid,
    input logic slot_last,
    input logic pair_valid,
    input logic pair_last,
    input logic run_pending_q,
    input journal_seq_t run_count_q,
    input journal_seq_t slots_q
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild_journal: %s", message);
    failures++;
  endfunction

  // OUTPUTS
  replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_event
  ))
  else report("replay event changed before it was taken");

  scan_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid && !scan_ready |=> scan_valid && $stable(
      scan_sb
  ))
  else report("scan superblock changed before it was taken");

  outputs_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid || scan_valid |-> busy)
  else report("output valid outside a rebuild");

  one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_valid && scan_valid))
  else report("event and superblock offered together");

  // PASSES
  done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && busy))
  else report("done while busy");

  slots_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> busy)
  else report("journal slot outside a rebuild");

  run_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_pending_q |-> run_count_q != '0 && run_count_q <= slots_q)
  else report("run of no slots or more slots than the journal");

  last_closes_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_valid && slot_last) || (pair_valid && pair_last) |-> !run_pending_q)
  else report("a run is pending before the previous one ended");

endmodule
