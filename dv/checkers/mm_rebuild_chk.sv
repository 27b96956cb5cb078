// Sequence, format and read-arbiter checks for mm_rebuild.
module mm_rebuild_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        rebuild_busy,
    input logic        rebuild_gtd_format,
    input logic        rebuild_blk_format,
    input logic        formatted,
    input logic        replay_root,
    input logic        image_named,
    input logic        image_loaded,
    input logic        image_start_q,
    input logic        image_busy,
    input logic        scan_start_q,
    input logic        scan_busy,
    input logic        maps_start_q,
    input logic        maps_busy,
    input logic        swap_start_q,
    input logic        swap_busy,
    input logic        count_start_q,
    input logic        count_busy,
    input logic        sched_rebuild_read_done_valid,
    input logic        dram_rebuild_b_valid,
    input dram_b_t     dram_rebuild_b,
    input logic        apply_event_valid,
    input logic        apply_event_ready,
    input logic        rebuild_dram_ar_valid,
    input logic        rebuild_dram_ar_ready,
    input dram_a_t     rebuild_dram_ar,
    input logic        rebuild_sched_read_valid,
    input logic        rebuild_sched_read_ready,
    input flash_read_t rebuild_sched_read,
    input logic        rebuild_xlt_req_valid
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild: %s", message);
    failures++;
  endfunction

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid && !rebuild_dram_ar_ready |=> rebuild_dram_ar_valid && $stable(
      rebuild_dram_ar
  ))
  else report("read address changed before it was taken");

  format_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_gtd_format || rebuild_blk_format |-> rebuild_busy && rebuild_gtd_format &&
      rebuild_blk_format ##1 !rebuild_gtd_format && !rebuild_blk_format)
  else report("format requests not a single pulse of both while busy");

  events_after_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_event_valid && apply_event_ready |-> (replay_root && image_named) || formatted)
  else report("event applied before the formats of a replay without an image");

  events_after_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_event_valid && apply_event_ready && replay_root && image_named |-> image_loaded)
  else report("event applied before the image was loaded");

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_sched_read_valid && !rebuild_sched_read_ready |=> rebuild_sched_read_valid &&
      $stable(
      rebuild_sched_read
  ))
  else report("flash read changed before it was taken");

  reads_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_sched_read_valid |-> rebuild_busy)
  else report("flash read while no rebuild runs");

  image_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_start_q |-> !image_busy ##1 !image_start_q)
  else report("image load started twice or while it ran");

  scan_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_start_q |-> !scan_busy ##1 !scan_start_q)
  else report("token scan started twice or while it ran");

  maps_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      maps_start_q |-> !maps_busy ##1 !maps_start_q)
  else report("map-page step started twice or while it ran");

  answers_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rebuild_read_done_valid |-> rebuild_busy)
  else report("flash answer while no rebuild runs");

  write_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_rebuild_b_valid |-> dram_rebuild_b.id <= MM_DRAM_LID_W'(5))
  else report("write response with an id the unit never sends");

  swap_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_start_q |-> !swap_busy ##1 !swap_start_q)
  else report("swap step started twice or while it ran");

  count_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_start_q |-> !count_busy ##1 !count_start_q)
  else report("recount started twice or while it ran");

  lookups_in_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_xlt_req_valid |-> swap_busy || count_busy)
  else report("lookup outside the swap and recount steps");

endmodule
