// Table read and spare choice invariants of the mm_blk format.
module mm_blk_format_chk
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS  = MM_SUPERBLOCKS,
    parameter int unsigned BUFFER_BEATS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic table_beat_valid,
    input logic table_beat_ready,
    input logic [$clog2(BUFFER_BEATS+1)-1:0] reserved,
    input logic [MM_BAD_TABLE_COUNT_W-1:0] walk_index,
    input logic [MM_BAD_TABLE_COUNT_W-1:0] walk_count,
    input logic remap_valid,
    input logic remap_ready,
    input logic spare_valid,
    input pblock_t spare
);

  assert property (@(posedge clk) disable iff (!rst_n) table_beat_valid |-> table_beat_ready)
  else $error("bad-block table beat arrived with no room reserved");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= BUFFER_BEATS)
  else $error("more table beats reserved than the buffer holds");

  assert property (@(posedge clk) disable iff (!rst_n) walk_index <= walk_count)
  else $error("bad-block table walk past the end of the table");

  assert property (@(posedge clk) disable iff (!rst_n) remap_valid |-> remap_ready)
  else $error("bitmap remap pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid |-> 32'(spare) >= SUPERBLOCKS && spare != '1)
  else $error("spare %0d outside the spare blocks of a plane", spare);

endmodule
