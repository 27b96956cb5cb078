// Location epoch invariants of mm_blk.
module mm_blk_epoch_chk
  import mm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [MM_EPOCHS-1:0] underflow,
    input logic [MM_EPOCHS-1:0] overflow,
    input logic                 fence_valid,
    input logic                 fence_ready,
    input sb_t                  fence,
    input logic                 fence_active,
    input logic                 fence_done
);

  assert property (@(posedge clk) disable iff (!rst_n) underflow == '0)
  else $error("location epoch counter below zero (epochs %b)", underflow);

  assert property (@(posedge clk) disable iff (!rst_n) overflow == '0)
  else $error("location epoch counter overflow (epochs %b)", overflow);

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid && !fence_ready |=> fence_valid && $stable(
      fence
  ))
  else $error("fence request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) fence_done |-> $past(fence_active))
  else $error("fence done without a fence");

endmodule
