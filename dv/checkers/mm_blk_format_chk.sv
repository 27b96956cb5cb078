// Bad-block list and spare choice invariants of the mm_blk format.
module mm_blk_format_chk
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned BAD_BLOCKS = MM_BAD_BLOCKS
) (
    input logic clk,
    input logic rst_n,
    input logic append_request,
    input logic [$clog2(BAD_BLOCKS):0] count,
    input logic [$clog2(BAD_BLOCKS):0] forward,
    input logic remap_valid,
    input logic remap_ready,
    input logic spare_valid,
    input pblock_t spare
);

  assert property (@(posedge clk) disable iff (!rst_n)
      append_request |-> count != ($clog2(BAD_BLOCKS) + 1)'(BAD_BLOCKS))
  else $error("bad block listed while the list is full");

  assert property (@(posedge clk) disable iff (!rst_n) forward <= count)
  else $error("bad-block forward pointer past the end of the list");

  assert property (@(posedge clk) disable iff (!rst_n) remap_valid |-> remap_ready)
  else $error("bitmap remap pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid |-> 32'(spare) >= SUPERBLOCKS && spare != '1)
  else $error("spare %0d outside the spare blocks of a plane", spare);

endmodule
