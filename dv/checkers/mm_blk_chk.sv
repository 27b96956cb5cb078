// Port protocol checks for mm_blk.
module mm_blk_chk
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    alloc_blk_take_valid,
    input logic                    alloc_blk_take_ready,
    input stream_e                 alloc_blk_take,
    input logic                    blk_alloc_grant_valid,
    input logic                    sched_blk_pblock_req_valid,
    input logic                    sched_blk_pblock_req_ready,
    input pblock_req_t             sched_blk_pblock_req,
    input logic                    blk_sched_pblock_rsp_valid,
    input logic        [MM_SB_W:0] blk_sched_free_count,
    input logic                    blk_dram_ar_valid,
    input logic                    blk_dram_ar_ready,
    input dram_a_t                 blk_dram_ar,
    input logic                    dram_blk_r_valid,
    input logic                    dram_blk_r_last,
    input logic                    blk_dram_aw_valid,
    input logic                    blk_dram_aw_ready,
    input dram_a_t                 blk_dram_aw,
    input logic                    blk_dram_w_valid,
    input logic                    blk_dram_w_ready,
    input dram_w_t                 blk_dram_w,
    input logic                    blk_csr_format_done,
    input logic                    blk_csr_init_done
);

  // REQUEST HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_blk_take_valid && !alloc_blk_take_ready |=> alloc_blk_take_valid && $stable(
      alloc_blk_take
  ))
  else $error("take changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_blk_pblock_req_valid && !sched_blk_pblock_req_ready |=>
      sched_blk_pblock_req_valid && $stable(
      sched_blk_pblock_req
  ))
  else $error("block lookup changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      !blk_csr_init_done |-> !alloc_blk_take_ready && !sched_blk_pblock_req_ready)
  else $error("block unit accepted a request before its sweep finished");

  // DRAM HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_dram_ar_valid && !blk_dram_ar_ready |=> blk_dram_ar_valid && $stable(
      blk_dram_ar
  ))
  else $error("block-table read address changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      blk_dram_aw_valid && !blk_dram_aw_ready |=> blk_dram_aw_valid && $stable(
      blk_dram_aw
  ))
  else $error("block-table write address changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      blk_dram_w_valid && !blk_dram_w_ready |=> blk_dram_w_valid && $stable(
      blk_dram_w
  ))
  else $error("block-table write data changed before it was accepted");

  // COUNTERS
  int unsigned reads_outstanding;
  int takes_waiting;
  int lookups_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_outstanding <= 0;
      takes_waiting <= 0;
      lookups_waiting <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + ((blk_dram_ar_valid && blk_dram_ar_ready) ? 1 : 0) -
          ((dram_blk_r_valid && dram_blk_r_last) ? 1 : 0);
      takes_waiting <= takes_waiting + ((alloc_blk_take_valid && alloc_blk_take_ready) ? 1 : 0) -
          (blk_alloc_grant_valid ? 1 : 0);
      lookups_waiting <= lookups_waiting + ((sched_blk_pblock_req_valid &&
          sched_blk_pblock_req_ready) ? 1 : 0) - (blk_sched_pblock_rsp_valid ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= MM_READS_BLK)
  else $error("block-table reads exceed the read budget");

  assert property (@(posedge clk) disable iff (!rst_n) takes_waiting >= 0 && takes_waiting <= 4)
  else $error("grant without a take, or more takes than streams");

  assert property (@(posedge clk) disable iff (!rst_n) lookups_waiting >= 0)
  else $error("block lookup response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      blk_sched_free_count <= (MM_SB_W + 1)'(SUPERBLOCKS))
  else $error("free count above the superblock count");

  assert property (@(posedge clk) disable iff (!rst_n) blk_csr_format_done |=> !blk_csr_format_done)
  else $error("format done held longer than one cycle");

endmodule
