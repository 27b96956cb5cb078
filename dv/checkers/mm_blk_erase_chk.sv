// Remap, retire and erased-report invariants of the erase step of mm_blk.
module mm_blk_erase_chk
  import mm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        gc_blk_erased_valid,
    input logic        gc_blk_erased_ready,
    input logic        fail_busy,
    input logic        fail_remap_valid,
    input logic        fail_remap_ready,
    input logic        remap_done_valid,
    input logic        remap_active,
    input logic        remap_entry_valid,
    input logic        remap_write,
    input logic        retire_valid,
    input logic        retired_valid,
    input logic        retired_ack,
    input logic        retire_clear,
    input logic        release_valid,
    input logic        bitmap_valid,
    input logic        bitmap_ready,
    input blk_remap_t  bitmap,
    input logic        aw_valid,
    input logic        w_valid,
    input logic        guard_valid
);

  // The erased report must not pass mm_fail while it still holds fails of the superblock
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_erased_valid && gc_blk_erased_ready |-> !fail_busy)
  else $error("erased report accepted while fails are pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_remap_valid && fail_remap_ready |-> !remap_active)
  else $error("remap accepted while another is being written");

  assert property (@(posedge clk) disable iff (!rst_n) remap_done_valid |-> remap_active)
  else $error("remap answer outside a remap");

  // Only the remap line is written while the guard holds its superblock
  assert property (@(posedge clk) disable iff (!rst_n)
      remap_active && (aw_valid || w_valid) |-> guard_valid)
  else $error("remap write without the guard of its superblock");

  assert property (@(posedge clk) disable iff (!rst_n) !(retire_valid && retire_clear))
  else $error("retire mark and retire clear in one cycle");

  // WRITE-AHEAD
  // The remap line is written, and a retired superblock leaves the step, only after mm_fail has
  // passed on the acknowledge of the record.
  logic write_allowed;
  logic retire_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_allowed  <= 1'b0;
      retire_allowed <= 1'b0;
    end else begin
      if (remap_done_valid) write_allowed <= 1'b0;
      else if (remap_write) write_allowed <= 1'b1;
      if (retire_clear) retire_allowed <= 1'b0;
      else if (retired_ack) retire_allowed <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      remap_active && (aw_valid || w_valid) |-> write_allowed)
  else $error("remap entry write started before its JR_REMAP was acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n) remap_write |-> remap_entry_valid)
  else $error("remap write allowed with no entry waiting");

  assert property (@(posedge clk) disable iff (!rst_n) retire_clear |-> retire_allowed)
  else $error("superblock retired before its JR_SB_RETIRE was acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n) !(retired_valid && release_valid))
  else $error("retired superblock also returned to the pool");

  assert property (@(posedge clk) disable iff (!rst_n)
      bitmap_valid && !bitmap_ready |=> bitmap_valid && $stable(
      bitmap
  ))
  else $error("bitmap set changed before it was accepted");

endmodule
