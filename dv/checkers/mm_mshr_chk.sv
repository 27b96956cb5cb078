// Handshake, waiter-count and write-back checks for mm_mshr.
module mm_mshr_chk
  import mm_pkg::*;
#(
    parameter int unsigned CACHE_SLOTS = MM_CACHE_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                       mshr_xlt_op_valid,
    input logic                       mshr_xlt_op_ready,
    input mshr_op_t                   mshr_xlt_op,
    input logic                       xlt_mshr_miss_valid,
    input xlt_miss_t                  xlt_mshr_miss,
    input logic                       xlt_mshr_free_pop,
    input logic         [MM_MISS_W:0] mshr_xlt_free_count,
    input logic                       mshr_gtd_lookup_valid,
    input logic                       mshr_gtd_lookup_ready,
    input gtd_lookup_t                mshr_gtd_lookup,
    input logic                       gtd_mshr_loc_valid,
    input gtd_loc_t                   gtd_mshr_loc,
    input logic                       sched_mshr_read_done_valid,
    input epoch_event_t [        1:0] mshr_blk_epoch_dec,
    input logic                       mshr_sched_read_valid,
    input logic                       mshr_sched_read_ready,
    input flash_read_t                mshr_sched_read,
    input logic                       mshr_alloc_wb_valid,
    input logic                       mshr_alloc_wb_ready,
    input map_wb_t                    mshr_alloc_wb,
    input logic                       gtd_mshr_wb_done_valid,
    input map_wb_done_t               gtd_mshr_wb_done,
    input logic                       mshr_dram_aw_valid,
    input logic                       mshr_dram_aw_ready,
    input dram_a_t                    mshr_dram_aw,
    input logic                       mshr_dram_w_valid,
    input logic                       mshr_dram_w_ready,
    input dram_w_t                    mshr_dram_w,

    // INTERNALS
    input logic     walk_miss,
    input logic     replay_accept,
    input logic     replay_done,
    input miss_id_t replay_miss,
    input logic     replaying,
    input logic     node_insert,
    input logic     node_available,
    input logic     free_id_at_head,
    input logic     walk_start_miss,
    input logic     stage_insert_miss,
    input miss_id_t stage_miss,

    input logic           mshr_ckpt_event_valid,
    input logic           mshr_ckpt_event_ready,
    input journal_event_t mshr_ckpt_event,
    input logic           ckpt_mshr_event_ack,
    input logic           unc_wait_valid,
    input xlt_req_t       waiter_replay_req,

    // LOST PAGES OF A REBUILD
    input logic         rebuild_mshr_hold,
    input logic         mshr_gtd_lost_valid,
    input logic         mshr_gtd_lost_ready,
    input gc_map_lost_t mshr_gtd_lost,
    input logic         gtd_mshr_lost_done_valid,
    input logic         lost_valid,
    input logic         lost_sent_q,
    input logic         lost_done_q
);

  localparam int unsigned SLOT_W = $clog2(CACHE_SLOTS);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned inserted        [  MM_MISSES];
  int unsigned replayed        [  MM_MISSES];
  int unsigned parked;
  int unsigned unparked;
  bit          writing         [CACHE_SLOTS];
  bit          waiter_error;
  bit          park_error;
  bit          writeback_error;

  // WAITER ACCOUNTING
  // Every request put on a miss entry comes back exactly once when that entry is replayed, and
  // parked requests never come back more often than they were parked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int miss = 0; miss < MM_MISSES; miss++) begin
        inserted[miss] <= 0;
        replayed[miss] <= 0;
      end
      parked          <= 0;
      unparked        <= 0;
      waiter_error    <= 1'b0;
      park_error      <= 1'b0;
      writeback_error <= 1'b0;
      for (int slot = 0; slot < CACHE_SLOTS; slot++) writing[slot] <= 1'b0;
    end else begin
      waiter_error    <= 1'b0;
      park_error      <= 1'b0;
      writeback_error <= 1'b0;
      if (xlt_mshr_miss_valid && xlt_mshr_miss.kind != MISS_PARK) begin
        if (xlt_mshr_miss.kind == MISS_TAKE && inserted[xlt_mshr_miss.miss] != 0) begin
          waiter_error <= 1'b1;
        end
        if (replaying && replay_miss == xlt_mshr_miss.miss) waiter_error <= 1'b1;
        inserted[xlt_mshr_miss.miss] <= inserted[xlt_mshr_miss.miss] + 1;
      end
      if (xlt_mshr_miss_valid && xlt_mshr_miss.kind == MISS_PARK) parked <= parked + 1;
      if (replay_accept && walk_miss) replayed[replay_miss] <= replayed[replay_miss] + 1;
      if (replay_accept && !walk_miss) begin
        unparked <= unparked + 1;
        if (unparked + 1 > parked) park_error <= 1'b1;
      end
      if (replay_done) begin
        if (replayed[replay_miss] != inserted[replay_miss]) waiter_error <= 1'b1;
        inserted[replay_miss] <= 0;
        replayed[replay_miss] <= 0;
      end

      // one write-back per cache slot at a time
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready) begin
        if (writing[mshr_alloc_wb.cslot[SLOT_W-1:0]]) writeback_error <= 1'b1;
        writing[mshr_alloc_wb.cslot[SLOT_W-1:0]] <= 1'b1;
      end
      if (gtd_mshr_wb_done_valid) begin
        if (!writing[gtd_mshr_wb_done.cslot[SLOT_W-1:0]]) writeback_error <= 1'b1;
        writing[gtd_mshr_wb_done.cslot[SLOT_W-1:0]] <= 1'b0;
      end
    end
  end

  no_waiter_lost_or_duplicated :
  assert property (!waiter_error);
  no_park_replayed_twice :
  assert property (!park_error);
  one_writeback_per_slot :
  assert property (!writeback_error);

  // HANDSHAKES
  op_held :
  assert property (mshr_xlt_op_valid && !mshr_xlt_op_ready |=> mshr_xlt_op_valid && $stable(
      mshr_xlt_op
  ));
  gtd_lookup_held :
  assert property (mshr_gtd_lookup_valid && !mshr_gtd_lookup_ready |=>
                   mshr_gtd_lookup_valid && $stable(
      mshr_gtd_lookup
  ));
  sched_read_held :
  assert property (mshr_sched_read_valid && !mshr_sched_read_ready |=>
                   mshr_sched_read_valid && $stable(
      mshr_sched_read
  ));
  alloc_wb_held :
  assert property (mshr_alloc_wb_valid && !mshr_alloc_wb_ready |=> mshr_alloc_wb_valid && $stable(
      mshr_alloc_wb
  ));
  aw_held :
  assert property (mshr_dram_aw_valid && !mshr_dram_aw_ready |=> mshr_dram_aw_valid && $stable(
      mshr_dram_aw
  ));
  w_held :
  assert property (mshr_dram_w_valid && !mshr_dram_w_ready |=> mshr_dram_w_valid && $stable(
      mshr_dram_w
  ));
  fill_bursts_bounded :
  assert property (mshr_dram_aw_valid |-> mshr_dram_aw.len <= 8'd15);
  sched_read_whole_page :
  assert property (mshr_sched_read_valid |-> mshr_sched_read.whole_page);
  waiter_node_available :
  assert property (node_insert |-> node_available);

  // The walker reads the head of a miss from the RAM, which misses an insertion still being written
  miss_start_after_head_write :
  assert property (walk_start_miss && stage_insert_miss |-> stage_miss != replay_miss);
  free_id_available :
  assert property (xlt_mshr_free_pop |-> mshr_xlt_free_count != '0);

  // The count runs behind the id queue, so a counted id is at the queue output when it is popped
  free_id_at_output :
  assert property (xlt_mshr_free_pop |-> free_id_at_head);

  // LOCATION EPOCHS
  // Each load counted by the directory is taken out of its epoch once: at its location when the
  // page was never written, and otherwise after its flash read
  int epoch_open_q[MM_EPOCHS];
  int epoch_open_next[MM_EPOCHS];
  int epoch_total;
  int reads_due_q;

  always_comb begin
    epoch_total = 0;
    for (int epoch = 0; epoch < MM_EPOCHS; epoch++) begin
      epoch_open_next[epoch] = epoch_open_q[epoch];
      if (gtd_mshr_loc_valid && gtd_mshr_loc.epoch == epoch) epoch_open_next[epoch]++;
      for (int lane = 0; lane < 2; lane++) begin
        if (mshr_blk_epoch_dec[lane].valid && mshr_blk_epoch_dec[lane].epoch == epoch) begin
          epoch_open_next[epoch]--;
        end
      end
      epoch_total += epoch_open_next[epoch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int epoch = 0; epoch < MM_EPOCHS; epoch++) epoch_open_q[epoch] <= 0;
      reads_due_q <= 0;
    end else begin
      for (int epoch = 0; epoch < MM_EPOCHS; epoch++) epoch_open_q[epoch] <= epoch_open_next[epoch];
      reads_due_q <= reads_due_q + (sched_mshr_read_done_valid ? 1 : 0) -
          (mshr_blk_epoch_dec[1].valid ? 1 : 0);
    end
  end

  for (genvar epoch = 0; epoch < MM_EPOCHS; epoch++) begin : g_epoch
    assert property (epoch_open_next[epoch] >= 0)
    else $error("epoch %0d taken out more often than loads were counted in it", epoch);
  end

  assert property (epoch_total <= MM_MISSES)
  else $error("more loads held in epochs than miss entries");

  // A read completion leaves its epoch exactly two cycles later
  assert property (reads_due_q >= 0 && reads_due_q <= 2)
  else $error("map-load read completions and their epoch pulses out of step");

  // UNCORRECTABLE MARKS
  int marks_accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_accepted_q <= 0;
    end else begin
      marks_accepted_q <= marks_accepted_q + int'(mshr_ckpt_event_valid && mshr_ckpt_event_ready) -
          int'(ckpt_mshr_event_ack);
    end
  end

  mark_held :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ckpt_event_valid && !mshr_ckpt_event_ready |=> mshr_ckpt_event_valid && $stable(
      mshr_ckpt_event
  ));

  mark_kind :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ckpt_event_valid |-> mshr_ckpt_event.kind == JR_UNC);

  mark_ack_of_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_mshr_event_ack |-> marks_accepted_q > 0 && unc_wait_valid)
  else $error("mark acknowledge with no accepted mark or no waiting fill");

  // LOST PAGES OF A REBUILD
  // Every lost-page swap and its fill finish while write-backs are held. The recount waits for
  // every lookup it sends, and the hold falls only after the recount, so an uncorrectable fill
  // left over would be installed dirty with its entry already swapped.
  lost_only_in_hold :
  assert property (lost_valid || lost_sent_q |-> rebuild_mshr_hold)
  else $error("a lost-page swap is pending after the write-back hold of the rebuild");

  lost_request_held :
  assert property (mshr_gtd_lost_valid && !mshr_gtd_lost_ready |=> mshr_gtd_lost_valid && $stable(
      mshr_gtd_lost
  ));

  lost_done_of_sent :
  assert property (gtd_mshr_lost_done_valid |-> lost_sent_q && !lost_done_q)
  else $error("lost-page answer with no swap out");

  // WAITER CONTENTS
  // Each replayed request was inserted and not yet replayed, so no waiter comes back twice or
  // altered. The count of a request held by no list must be zero.
  int unsigned waiting_q        [xlt_req_t];
  bit          replay_unknown_q;

  // The table is updated in place, because one request can leave and enter in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q.delete();
      replay_unknown_q <= 1'b0;
    end else begin
      replay_unknown_q <= 1'b0;
      if (replay_accept) begin
        if (!waiting_q.exists(waiter_replay_req)) begin
          replay_unknown_q <= 1'b1;
        end else if (waiting_q[waiter_replay_req] == 1) begin
          waiting_q.delete(waiter_replay_req);
        end else begin
          waiting_q[waiter_replay_req] = waiting_q[waiter_replay_req] - 1;
        end
      end
      if (xlt_mshr_miss_valid) begin
        if (waiting_q.exists(xlt_mshr_miss.req)) begin
          waiting_q[xlt_mshr_miss.req] = waiting_q[xlt_mshr_miss.req] + 1;
        end else begin
          waiting_q[xlt_mshr_miss.req] = 1;
        end
      end
    end
  end

  replay_of_waiting_request :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_unknown_q)
  else $error("replayed request was never inserted or was replayed twice");

endmodule
