// Failure-handling bench: mm_fail with the block unit and its DRAM model, at two geometries.
module tb_fail;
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

endmodule
