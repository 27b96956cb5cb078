// Block lookup invariants of mm_blk.
module mm_blk_pblock_chk (
    input logic clk,
    input logic rst_n,
    input logic csr_blk_remap_valid,
    input logic remap_fifo_ready,
    input logic fetch_push,
    input logic fetch_ready,
    input logic fast_response,
    input logic dram_response
);

  assert property (@(posedge clk) disable iff (!rst_n) csr_blk_remap_valid |-> remap_fifo_ready)
  else $error("remap queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> fetch_ready)
  else $error("block-table fetch queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(fast_response && dram_response))
  else $error("two block lookup responses in one cycle");

endmodule
