// Handshake and verdict checks for mm_rebuild_token.
module mm_rebuild_token_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic judge_valid,
    input logic judge_ready,
    input logic verdict_valid,
    input logic verdict_ready,
    input rebuild_verdict_t verdict
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild_token: %s", message);
    failures++;
  endfunction

  verdict_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict_ready |=> verdict_valid && $stable(
      verdict
  ))
  else report("verdict changed before it was taken");

  verdict_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict.verdict inside {VERDICT_KEEP, VERDICT_EMPTY, VERDICT_NEWER})
  else report("verdict out of range");

  empty_means_no_ppa :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VERDICT_EMPTY |-> !mm_entry_is_ppa(
      verdict.entry
  ))
  else report("empty-entry verdict on an entry that holds a PPA");

  newer_means_ppa :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VERDICT_NEWER |-> mm_entry_is_ppa(
      verdict.entry
  ))
  else report("newer-token verdict on an entry without a PPA");

  ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) !verdict_valid |-> judge_ready)
  else report("question refused with the pipeline empty at its end");

endmodule
