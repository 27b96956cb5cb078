// Unit testbench for the map-page directory and the block state units, at three geometries.
module tb_gtd_blk;
  import mm_pkg::*;

  tb_gtd_blk_harness #(
      .NAME           ("small"),
      .CHANNELS       (4),
      .WAYS           (2),
      .PLANES         (4),
      .PAGES_PER_BLOCK(16),
      .SUPERBLOCKS    (64),
      .LOGICAL_PAGES  (20_000_000)
  ) u_small ();

  tb_gtd_blk_harness #(
      .NAME           ("two_planes"),
      .CHANNELS       (4),
      .WAYS           (2),
      .PLANES         (2),
      .PAGES_PER_BLOCK(32),
      .SUPERBLOCKS    (32),
      .LOGICAL_PAGES  (300_000)
  ) u_two_planes ();

  tb_gtd_blk_harness #(
      .NAME           ("default"),
      .CHANNELS       (MM_CHANNELS),
      .WAYS           (MM_WAYS),
      .PLANES         (MM_PLANES),
      .PAGES_PER_BLOCK(MM_PAGES_PER_BLOCK),
      .SUPERBLOCKS    (MM_SUPERBLOCKS),
      .LOGICAL_PAGES  (MM_LOGICAL_PAGES)
  ) u_default ();

endmodule
