// Protocol and invariant checks for mm_gtd.
module mm_gtd_chk
  import mm_pkg::*;
#(
    parameter int unsigned PENDING = MM_READS_GTD,
    parameter int unsigned LINE_W = 16,
    parameter int unsigned WRITE_COUNT_W = 5,
    parameter int unsigned WAITERS_W = 6
) (
    input logic           clk,
    input logic           rst_n,
    input logic           mshr_gtd_lookup_valid,
    input logic           mshr_gtd_lookup_ready,
    input gtd_lookup_t    mshr_gtd_lookup,
    input logic           alloc_gtd_update_valid,
    input logic           alloc_gtd_update_ready,
    input map_update_t    alloc_gtd_update,
    input logic           gtd_alloc_update_done_valid,
    input logic           gtd_mshr_wb_done_valid,
    input logic           gtd_gc_done_valid,
    input gc_page_done_t  gtd_gc_done,
    input logic           dram_gtd_b_valid,
    input dram_b_t        dram_gtd_b,
    input logic           gc_gtd_lookup_valid,
    input logic           gc_gtd_lookup_ready,
    input gc_gtd_lookup_t gc_gtd_lookup,
    input logic           gtd_gc_loc_valid,
    input logic           gc_gtd_lost_valid,
    input logic           gc_gtd_lost_ready,
    input gc_map_lost_t   gc_gtd_lost,
    input logic           gtd_mshr_loc_valid,
    input gtd_loc_t       gtd_mshr_loc,
    input epoch_event_t   gtd_blk_epoch_inc,
    input logic           gtd_blk_delta_valid,
    input logic           blk_gtd_delta_afull,
    input logic           gtd_dram_ar_valid,
    input logic           gtd_dram_ar_ready,
    input dram_a_t        gtd_dram_ar,
    input logic           dram_gtd_r_valid,
    input logic           gtd_dram_aw_valid,
    input logic           gtd_dram_aw_ready,
    input dram_a_t        gtd_dram_aw,
    input logic           gtd_dram_w_valid,
    input logic           gtd_dram_w_ready,
    input dram_w_t        gtd_dram_w,
    input logic           gtd_csr_format_done,
    input logic           gtd_csr_init_done,

    // Internal state
    input logic                     retry_push,
    input logic                     retry_fifo_ready,
    input logic                     fetch_push,
    input logic                     fetch_fifo_ready,
    input logic                     write_push,
    input logic                     write_fifo_ready,
    input logic                     pend_valid      [PENDING],
    input logic [       LINE_W-1:0] pend_line       [PENDING],
    input logic [WRITE_COUNT_W-1:0] pend_writes     [PENDING],
    input logic [    WAITERS_W-1:0] pend_waiters    [PENDING],
    input logic [WRITE_COUNT_W-1:0] writes_total,
    input logic [             15:0] format_bursts,
    input logic                     gtd_ckpt_event_valid,
    input logic                     gtd_ckpt_event_ready,
    input journal_event_t           gtd_ckpt_event
);

  // JOURNAL RECORDS
  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_ckpt_event_valid && !gtd_ckpt_event_ready |=> gtd_ckpt_event_valid && $stable(
      gtd_ckpt_event
  ))
  else $error("directory record changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_ckpt_event_valid |-> gtd_ckpt_event.kind inside {JR_DIR_DELTA, JR_MAP_LOST})
  else $error("directory record of a kind mm_gtd does not own");

  // REQUEST HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_gtd_lookup_valid && !mshr_gtd_lookup_ready |=> mshr_gtd_lookup_valid && $stable(
      mshr_gtd_lookup
  ))
  else $error("directory lookup changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_gtd_update_valid && !alloc_gtd_update_ready |=> alloc_gtd_update_valid && $stable(
      alloc_gtd_update
  ))
  else $error("directory update changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      !gtd_csr_init_done |-> !mshr_gtd_lookup_ready && !alloc_gtd_update_ready)
  else $error("directory request accepted before initialization");

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_gtd_update_ready |-> !blk_gtd_delta_afull)
  else $error("update accepted while the block delta queue is almost full");

  // DRAM HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_dram_ar_valid && !gtd_dram_ar_ready |=> gtd_dram_ar_valid && $stable(
      gtd_dram_ar
  ))
  else $error("directory read address changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_dram_aw_valid && !gtd_dram_aw_ready |=> gtd_dram_aw_valid && $stable(
      gtd_dram_aw
  ))
  else $error("directory write address changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_dram_w_valid && !gtd_dram_w_ready |=> gtd_dram_w_valid && $stable(
      gtd_dram_w
  ))
  else $error("directory write data changed before it was accepted");

  // Read budget
  int unsigned reads_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_outstanding <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + ((gtd_dram_ar_valid && gtd_dram_ar_ready) ? 1 : 0) -
          (dram_gtd_r_valid ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= MM_READS_GTD)
  else $error("directory reads exceed the read budget");

  assert property (@(posedge clk) disable iff (!rst_n) dram_gtd_r_valid |-> reads_outstanding != 0)
  else $error("directory read data with no read outstanding");

  // QUEUES NEVER OVERFLOW
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_fifo_ready)
  else $error("retry queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> fetch_fifo_ready)
  else $error("line fetch queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_fifo_ready)
  else $error("entry write queue overflow");

  // PENDING LINES
  // One entry per line, so a line has exactly one newest copy on chip
  for (genvar a = 0; a < PENDING; a++) begin : g_unique
    for (genvar b = a + 1; b < PENDING; b++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pend_valid[a] && pend_valid[b] && pend_line[a] == pend_line[b]))
      else $error("two pending entries hold line %0d", pend_line[a]);
    end

    logic entry_valid;
    logic [WRITE_COUNT_W-1:0] entry_writes;
    logic [WAITERS_W-1:0] entry_waiters;

    assign entry_valid   = pend_valid[a];
    assign entry_writes  = pend_writes[a];
    assign entry_waiters = pend_waiters[a];

    assert property (@(posedge clk) disable iff (!rst_n)
        !entry_valid |-> entry_writes == '0 && entry_waiters == '0)
    else $error("free pending entry %0d still counts writes or waiters", a);

    // A count that wrapped below zero lands far above these bounds
    assert property (@(posedge clk) disable iff (!rst_n) entry_writes <= WRITE_COUNT_W'(16))
    else $error("write count of pending entry %0d out of range", a);

    assert property (@(posedge clk) disable iff (!rst_n) entry_waiters <= WAITERS_W'(18))
    else $error("waiter count of pending entry %0d out of range", a);
  end

  assert property (@(posedge clk) disable iff (!rst_n) writes_total <= WRITE_COUNT_W'(16))
  else $error("directory writes exceed their credits");

  // FORMAT
  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_csr_format_done |-> format_bursts == '0 && writes_total == '0)
  else $error("format done with writes outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) gtd_csr_format_done |=> !gtd_csr_format_done)
  else $error("format done held longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      gc_gtd_lookup_valid && !gc_gtd_lookup_ready |=> gc_gtd_lookup_valid && $stable(
      gc_gtd_lookup
  ))
  else $error("GC directory lookup changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) !gtd_csr_init_done |-> !gc_gtd_lookup_ready)
  else $error("GC directory lookup accepted before initialization");

  assert property (@(posedge clk) disable iff (!rst_n)
      gc_gtd_lost_valid && !gc_gtd_lost_ready |=> gc_gtd_lost_valid && $stable(gc_gtd_lost))
  else $error("lost-page swap changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      gc_gtd_lost_ready |-> !blk_gtd_delta_afull && gtd_csr_init_done)
  else $error("lost-page swap accepted while the delta queue is almost full or before init");

  // UPDATES, ANSWERS AND DELTAS
  // A write-back answers mm_mshr and a relocation or lost-page swap answers mm_gc, each once. Only
  // an update that won its swap sends a delta, and every update of mm_alloc ends in one done pulse.
  int writebacks_waiting;
  int relocations_waiting;
  int deltas_allowed;
  int done_waiting;
  int gc_lookups_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writebacks_waiting <= 0;
      relocations_waiting <= 0;
      deltas_allowed <= 0;
      done_waiting <= 0;
      gc_lookups_waiting <= 0;
    end else begin
      writebacks_waiting <= writebacks_waiting + ((alloc_gtd_update_valid &&
          alloc_gtd_update_ready && !alloc_gtd_update.relocate) ? 1 : 0) -
          (gtd_mshr_wb_done_valid ? 1 : 0);
      relocations_waiting <= relocations_waiting + ((alloc_gtd_update_valid &&
          alloc_gtd_update_ready && alloc_gtd_update.relocate) ? 1 : 0) +
          ((gc_gtd_lost_valid && gc_gtd_lost_ready) ? 1 : 0) - (gtd_gc_done_valid ? 1 : 0);
      deltas_allowed <= deltas_allowed + ((alloc_gtd_update_valid && alloc_gtd_update_ready) ?
          1 : 0) + ((gc_gtd_lost_valid && gc_gtd_lost_ready) ? 1 : 0) -
          (gtd_blk_delta_valid ? 1 : 0);
      done_waiting <= done_waiting + ((alloc_gtd_update_valid && alloc_gtd_update_ready) ? 1 : 0) -
          (gtd_alloc_update_done_valid ? 1 : 0);
      gc_lookups_waiting <= gc_lookups_waiting + ((gc_gtd_lookup_valid && gc_gtd_lookup_ready) ?
          1 : 0) - (gtd_gc_loc_valid ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) writebacks_waiting >= 0)
  else $error("write-back done with no write-back behind it");

  assert property (@(posedge clk) disable iff (!rst_n) relocations_waiting >= 0)
  else $error("relocation done with no relocation behind it");

  assert property (@(posedge clk) disable iff (!rst_n) deltas_allowed >= 0)
  else $error("directory delta with no update behind it");

  assert property (@(posedge clk) disable iff (!rst_n) done_waiting >= 0 && done_waiting <= 16)
  else $error("update done pulses out of step with accepted updates");

  assert property (@(posedge clk) disable iff (!rst_n) gc_lookups_waiting >= 0)
  else $error("GC location with no GC lookup behind it");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {gtd_mshr_wb_done_valid, gtd_gc_done_valid}
  ) <= 1)
  else $error("one cycle answers both a write-back and a relocation");

  // An answer of an update that wrote its entry leaves only after that write was acknowledged. The
  // format uses the id PENDING and every other write response is an entry write.
  int entry_writes_acked;
  int written_answers;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_writes_acked <= 0;
      written_answers <= 0;
    end else begin
      entry_writes_acked <= entry_writes_acked +
          ((dram_gtd_b_valid && dram_gtd_b.id != MM_DRAM_LID_W'(PENDING)) ? 1 : 0);
      written_answers <= written_answers + (gtd_mshr_wb_done_valid ? 1 : 0) +
          ((gtd_gc_done_valid && gtd_gc_done.cas_ok) ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) written_answers <= entry_writes_acked)
  else $error("directory write answered before its DRAM write response");

  // LOCATION EPOCHS
  // Every load location is counted in the epoch it reports, and nothing else is counted
  assert property (@(posedge clk) disable iff (!rst_n)
      gtd_blk_epoch_inc.valid == gtd_mshr_loc_valid &&
      (!gtd_mshr_loc_valid || gtd_blk_epoch_inc.epoch == gtd_mshr_loc.epoch))
  else $error("load location and its epoch count differ");

endmodule
