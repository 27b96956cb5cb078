// Handshake and buffer checks for mm_rebuild_count.
module mm_rebuild_count_chk
  import mm_pkg::*;
#(
    parameter int unsigned LOOKUPS = MM_XLT_CREDITS_GC,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK
) (
    input logic clk,
    input logic rst_n,

    input logic busy,
    input logic done,
    input logic start,
    input logic rebuild_xlt_req_valid,
    input logic rebuild_xlt_req_ready,
    input xlt_req_t rebuild_xlt_req,
    input logic xlt_rebuild_rsp_valid,
    input int unsigned lookup_flight,
    input logic rebuild_dram_ar_valid,
    input logic rebuild_dram_ar_ready,
    input dram_a_t rebuild_dram_ar,
    input logic rebuild_dram_aw_valid,
    input logic rebuild_dram_aw_ready,
    input dram_a_t rebuild_dram_aw,
    input logic rebuild_dram_w_valid,
    input logic rebuild_dram_w_ready,
    input dram_w_t rebuild_dram_w,
    input logic dir_push,
    input logic dir_fifo_in_ready,
    input logic line_push,
    input logic line_fifo_in_ready,
    input logic increment_valid,
    input int unsigned increment_result,
    input logic token_push,
    input logic token_fifo_in_ready,
    input logic tag_push,
    input logic tag_in_ready,
    input int unsigned queue_used
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_rebuild_count: %s", message);
    failures++;
  endfunction

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_xlt_req_valid && !rebuild_xlt_req_ready |=> rebuild_xlt_req_valid && $stable(
      rebuild_xlt_req
  ))
  else report("lookup changed before it was taken");

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_ar_valid && !rebuild_dram_ar_ready |=> rebuild_dram_ar_valid && $stable(
      rebuild_dram_ar
  ))
  else report("read changed before it was taken");

  write_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_aw_valid && !rebuild_dram_aw_ready |=> rebuild_dram_aw_valid && $stable(
      rebuild_dram_aw
  ))
  else report("write address changed before it was taken");

  write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_dram_w_valid && !rebuild_dram_w_ready |=> rebuild_dram_w_valid && $stable(
      rebuild_dram_w
  ))
  else report("write data changed before it was taken");

  lookups_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_flight <= LOOKUPS)
  else report("more lookups in flight than credits");

  no_answer_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_rebuild_rsp_valid |-> lookup_flight > 0)
  else report("lookup answer with none in flight");

  directory_room :
  assert property (@(posedge clk) disable iff (!rst_n) dir_push |-> dir_fifo_in_ready)
  else report("directory beat arrived at a full buffer");

  line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> line_fifo_in_ready)
  else report("block-table line arrived at a full buffer");

  token_room :
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> token_fifo_in_ready)
  else report("token read queued at a full buffer");

  tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready)
  else report("token read sent with its tag queue full");

  queue_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) queue_used <= LOOKUPS)
  else report("more checked entries than lookup credits");

  // A larger count would wrap in the 11-bit field, which only a map that names one slot twice
  // can cause
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      increment_valid |-> increment_result <= PAGES_PER_BLOCK * MM_SLOTS_PER_PAGE)
  else report("block count past the slots of a block");

  idle_when_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy && !start |-> !rebuild_xlt_req_valid && !rebuild_dram_ar_valid)
  else report("request while not busy");

  done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else report("done while still busy");

endmodule
