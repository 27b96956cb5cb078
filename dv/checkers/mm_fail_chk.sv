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
    input journal_event_t                         fail_ckpt_event,
    input logic                                   ckpt_fail_event_ack,
    input logic                                   owed_valid,
    input logic                                   owed_in_ready,
    input logic                                   fail_blk_remap_write,
    input logic                                   blk_fail_remap_entry_valid,
    input logic                                   fail_blk_retired_ack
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

  // WRITE-AHEAD
  // Shadow counts of records sent and acknowledged, checked against the permissions that go to
  // mm_blk. One record at most waits at a time, so the kind of the last record sent names the
  // acknowledge.
  int unsigned records_sent;
  int unsigned records_acked;
  logic last_retire;
  int unsigned remap_acks;
  int unsigned retire_acks;
  int unsigned remap_writes;
  int unsigned retire_answers;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_sent <= 0;
      records_acked <= 0;
      last_retire <= 1'b0;
      remap_acks <= 0;
      retire_acks <= 0;
      remap_writes <= 0;
      retire_answers <= 0;
    end else begin
      if (fail_ckpt_event_valid && fail_ckpt_event_ready) begin
        records_sent <= records_sent + 1;
        last_retire  <= fail_ckpt_event.kind == JR_SB_RETIRE;
      end
      if (ckpt_fail_event_ack) begin
        records_acked <= records_acked + 1;
        if (last_retire) retire_acks <= retire_acks + 1;
        else remap_acks <= remap_acks + 1;
      end
      if (fail_blk_remap_write) remap_writes <= remap_writes + 1;
      if (fail_blk_retired_ack) retire_answers <= retire_answers + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ckpt_fail_event_ack |-> owed_valid)
  else $error("journal acknowledge with no record owed");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_ckpt_event_valid && fail_ckpt_event_ready |-> owed_in_ready)
  else $error("record accepted with the queue of owed records full");

  // The erase step of mm_blk runs one remap or one retire at a time and holds it until the record
  // is acknowledged, so a record is never sent while another waits.
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_ckpt_event_valid && fail_ckpt_event_ready |-> records_sent == records_acked)
  else $error("record sent while another waits for its acknowledge");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_ckpt_event_valid && fail_ckpt_event.kind == JR_REMAP |-> blk_fail_remap_entry_valid)
  else $error("JR_REMAP sent with no entry held by mm_blk");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_remap_write |-> remap_writes < remap_acks)
  else $error("remap write allowed before its JR_REMAP was acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_retired_ack |-> retire_answers < retire_acks)
  else $error("retire answered before its JR_SB_RETIRE was acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n)
      blk_fail_retired_valid |-> retire_answers == retire_acks)
  else $error("superblock retired while an earlier retire is unanswered");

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
