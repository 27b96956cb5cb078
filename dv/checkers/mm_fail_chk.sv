// Queue, handshake and spare invariants of mm_fail.
module mm_fail_chk
  import mm_pkg::*;
#(
    parameter int unsigned PROG_DEPTH = MM_PROGRAMS,
    parameter int unsigned ERASE_DEPTH = 256,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   prog_in_q,
    input logic                                   erase_in_q,
    input logic               [$clog2(PROG_DEPTH+1)-1:0] prog_count,
    input logic               [$clog2(ERASE_DEPTH+1)-1:0] erase_count,
    input logic                                   blk_fail_factory_valid,
    input logic                                   factory_in_ready,
    input logic                                   blk_fail_retired_valid,
    input logic                                   retired_in_ready,
    input logic                                   fail_blk_remap_valid,
    input logic                                   fail_blk_remap_ready,
    input fail_remap_t                            fail_blk_remap,
    input logic                                   blk_fail_remap_done_valid,
    input logic                                   waiting,
    input logic                                   fail_ckpt_event_valid,
    input logic                                   fail_ckpt_event_ready,
    input journal_event_t                         fail_ckpt_event
);

  // QUEUES
  // The queues are sized for every program and erase that can be in flight, so a push never
  // finds them full.
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_in_q |-> prog_count != ($clog2(PROG_DEPTH + 1))'(PROG_DEPTH))
  else $error("program fail queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      erase_in_q |-> erase_count != ($clog2(ERASE_DEPTH + 1))'(ERASE_DEPTH))
  else $error("erase fail queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) blk_fail_factory_valid |-> factory_in_ready)
  else $error("factory spare dropped, its FIFO is full");

  assert property (@(posedge clk) disable iff (!rst_n) blk_fail_retired_valid |-> retired_in_ready)
  else $error("retire report dropped, its FIFO is full");

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_remap_valid && !fail_blk_remap_ready |=> fail_blk_remap_valid && $stable(
      fail_blk_remap
  ))
  else $error("remap request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) blk_fail_remap_done_valid |-> waiting)
  else $error("remap answer with no request open");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_ckpt_event_valid && !fail_ckpt_event_ready |=> fail_ckpt_event_valid && $stable(
      fail_ckpt_event
  ))
  else $error("journal event changed before it was accepted");

  // SPARES
  // A spare is a block number at or above SUPERBLOCKS, and 0x1FFF only when none is offered.
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_remap_valid |-> fail_blk_remap.spare >= pblock_t'(SUPERBLOCKS))
  else $error("spare %0d below the spare range", fail_blk_remap.spare);

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_remap_valid && fail_blk_remap.spare_ok |-> fail_blk_remap.spare != MM_NO_SPARE)
  else $error("remap offers no spare with spare_ok set");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_remap_valid && fail_blk_remap.erase |-> fail_blk_remap.switch_page == '0)
  else $error("erase remap with a switch page");

endmodule
