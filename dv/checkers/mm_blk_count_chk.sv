// Count pipeline invariants of mm_blk.
module mm_blk_count_chk (
    input logic clk,
    input logic rst_n,
    input logic count_underflow,
    input logic count_overflow,
    input logic close_not_free,
    input logic victim_not_closed,
    input logic erase_not_victim,
    input logic clear_out_of_range,
    input logic held_issue
);

  assert property (@(posedge clk) disable iff (!rst_n) !count_underflow)
  else $error("superblock valid count below zero");

  assert property (@(posedge clk) disable iff (!rst_n) !count_overflow)
  else $error("superblock valid count above its slot count");

  assert property (@(posedge clk) disable iff (!rst_n) !close_not_free)
  else $error("close of a superblock that is already closed or a victim");

  assert property (@(posedge clk) disable iff (!rst_n) !victim_not_closed)
  else $error("victim mark of a superblock that is not closed");

  assert property (@(posedge clk) disable iff (!rst_n) !erase_not_victim)
  else $error("erase of a closed superblock that is not a victim");

  assert property (@(posedge clk) disable iff (!rst_n) !clear_out_of_range)
  else $error("clear of a superblock beyond the table");

  // Only the victim mark may pass a pick hold, so the pick sees settled buckets
  assert property (@(posedge clk) disable iff (!rst_n) !held_issue)
  else $error("count operation issued during a victim pick");

endmodule
