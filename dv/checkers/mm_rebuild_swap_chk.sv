// Handshake and bookkeeping checks for mm_rebuild_swap and mm_rebuild_feed.
module mm_rebuild_swap_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic busy,
    input logic done,
    input logic all_free,
    input logic rebuild_xlt_req_valid,
    input logic rebuild_xlt_req_ready,
    input xlt_req_t rebuild_xlt_req,
    input logic rebuild_sched_read_valid,
    input logic rebuild_sched_read_ready,
    input flash_read_t rebuild_sched_read,
    input logic rebuild_dram_ar_valid,
    input logic rebuild_dram_ar_ready,
    input dram_a_t rebuild_dram_ar,
    input logic fetch_take,
    input logic tag_in_ready,
    input logic fetch_back,
    input logic tag_valid,
    input logic judge_valid,
    input logic judge_ready,
    input logic feed_beat_push,
    input logic feed_beat_in_ready
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild_swap: %s", message);
    failures++;
  endfunction

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_xlt_req_valid && !rebuild_xlt_req_ready |=> rebuild_xlt_req_valid && $stable(
      rebuild_xlt_req
  ))
  else report("translation request changed before it was taken");

  flash_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_sched_read_valid && !rebuild_sched_read_ready |=> rebuild_sched_read_valid && $stable(
      rebuild_sched_read
  ))
  else report("flash read changed before it was taken");

  dram_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid && !rebuild_dram_ar_ready |=> rebuild_dram_ar_valid && $stable(
      rebuild_dram_ar
  ))
  else report("read changed before it was taken");

  swap_from_gc_contexts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_xlt_req_valid |-> rebuild_xlt_req.src == REQ_GC &&
      rebuild_xlt_req.op inside {XOP_LOOKUP, XOP_CAS})
  else report("request other than a lookup or swap of the GC contexts");

  tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> tag_in_ready)
  else report("random read issued with its tag queue full");

  tag_for_every_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_back |-> tag_valid)
  else report("random read answered with no tag queued");

  judge_taken_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) judge_valid |-> judge_ready)
  else report("token rule refused a question although its verdicts are never held");

  feed_room :
  assert property (@(posedge clk) disable iff (!rst_n) feed_beat_push |-> feed_beat_in_ready)
  else report("stream beat arrived at a full buffer");

  free_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> all_free && !busy)
  else report("done with a swap still in progress");

  idle_when_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> all_free)
  else report("swap in progress while not busy");

endmodule
