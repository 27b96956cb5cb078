// DRAM handshake, hazard and queue checks for mm_rebuild_apply.
module mm_rebuild_apply_chk
  import mm_pkg::*;
#(
    parameter int unsigned TRACK = 128
) (
    input logic clk,
    input logic rst_n,

    input logic cleared,
    input logic clearing_q,
    input logic event_out_valid,
    input logic event_out_ready,
    input logic op_take,
    input logic hazard,
    input logic [1:0] stage_kind,
    input logic [$clog2(TRACK+1)-1:0] track_count_q,
    input logic line_ready,

    input logic    rebuild_dram_ar_valid,
    input logic    rebuild_dram_ar_ready,
    input dram_a_t rebuild_dram_ar,
    input logic    dram_rebuild_r_valid,
    input logic    rebuild_dram_aw_valid,
    input logic    rebuild_dram_aw_ready,
    input dram_a_t rebuild_dram_aw,
    input logic    rebuild_dram_w_valid,
    input logic    rebuild_dram_w_ready,
    input dram_w_t rebuild_dram_w,
    input logic    dram_rebuild_b_valid
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild_apply: %s", message);
    failures++;
  endfunction

  // DRAM CHANNELS
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid && !rebuild_dram_ar_ready |=> rebuild_dram_ar_valid && $stable(
      rebuild_dram_ar
  ))
  else report("read address changed before it was taken");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_aw_valid && !rebuild_dram_aw_ready |=> rebuild_dram_aw_valid && $stable(
      rebuild_dram_aw
  ))
  else report("write address changed before it was taken");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_w_valid && !rebuild_dram_w_ready |=> rebuild_dram_w_valid && $stable(
      rebuild_dram_w
  ))
  else report("write data changed before it was taken");

  single_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid |-> rebuild_dram_ar.len == '0)
  else report("read burst longer than one beat");

  single_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_aw_valid |-> rebuild_dram_aw.len == '0)
  else report("write burst longer than one beat");

  last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_dram_w_valid |-> rebuild_dram_w.last)
  else report("write beat without last");

  read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid |-> rebuild_dram_ar.id == MM_DRAM_LID_W'(MM_REBUILD_READ_ID))
  else report("line read with another id");

  // QUEUES
  line_room :
  assert property (@(posedge clk) disable iff (!rst_n) dram_rebuild_r_valid |-> line_ready)
  else report("read data arrived with its FIFO full");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dram_rebuild_b_valid |-> track_count_q != '0)
  else report("write response with no write unanswered");

  track_bound :
  assert property (@(posedge clk) disable iff (!rst_n) track_count_q <= ($clog2(TRACK + 1))'(TRACK))
  else report("more lines tracked than entries");

  read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) op_take && stage_kind != 2'd0 |-> !hazard)
  else report("line read while a write of its bucket is unanswered");

  events_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_out_valid && event_out_ready |-> cleared && !clearing_q)
  else report("event taken before the state RAMs were cleared");

endmodule
