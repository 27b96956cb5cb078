// Protocol, credit and victim checks for mm_gc.
module mm_gc_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         gc_blk_victim_req_valid,
    input logic         gc_blk_victim_req_ready,
    input victim_kind_e gc_blk_victim_req,
    input logic         blk_gc_victim_valid,
    input gc_victim_t   blk_gc_victim,
    input logic         blk_gc_release_valid,
    input logic         gc_blk_release_ready,
    input logic         gc_blk_clear_valid,
    input logic         gc_blk_clear_ready,
    input sb_t          gc_blk_clear,
    input logic         gc_blk_fence_valid,
    input logic         gc_blk_fence_ready,
    input sb_t          gc_blk_fence,
    input logic         gc_blk_erased_valid,
    input logic         gc_blk_erased_ready,
    input gc_erased_t   gc_blk_erased,

    input logic           gc_xlt_req_valid,
    input logic           gc_xlt_req_ready,
    input xlt_req_t       gc_xlt_req,
    input logic           xlt_gc_rsp_valid,
    input xlt_rsp_t       xlt_gc_rsp,
    input logic           gc_gtd_lookup_valid,
    input logic           gc_gtd_lookup_ready,
    input gc_gtd_lookup_t gc_gtd_lookup,
    input logic           gc_gtd_lost_valid,
    input logic           gc_gtd_lost_ready,
    input gc_map_lost_t   gc_gtd_lost,

    input logic           gc_ckpt_event_valid,
    input logic           gc_ckpt_event_ready,
    input journal_event_t gc_ckpt_event,
    input logic           ckpt_gc_event_ack,
    input logic           gc_ckpt_mark_valid,
    input logic           gc_ckpt_mark_ready,
    input journal_event_t gc_ckpt_mark,
    input logic           ckpt_gc_mark_ack,
    input irq_event_t     gc_csr_irq,

    input logic        gc_sched_read_valid,
    input logic        gc_sched_read_ready,
    input flash_read_t gc_sched_read,
    input logic        gc_sched_erase_valid,
    input logic        gc_sched_erase_ready,
    input erase_req_t  gc_sched_erase,

    input logic     gc_alloc_page_valid,
    input logic     gc_alloc_page_ready,
    input gc_page_t gc_alloc_page,

    input logic    gc_dram_ar_valid,
    input logic    gc_dram_ar_ready,
    input dram_a_t gc_dram_ar,
    input logic    dram_gc_r_valid,
    input logic    gc_dram_aw_valid,
    input logic    gc_dram_aw_ready,
    input dram_a_t gc_dram_aw,
    input logic    gc_dram_w_valid,
    input logic    gc_dram_w_ready,
    input dram_w_t gc_dram_w,
    input logic [MM_DRAM_ADDR_W-1:0] summary_first,  // first byte of the summary areas
    input frame_t  summary_end,  // first frame past them

    input gc_stat_t gc_csr_stat,
    input logic     gc_csr_init_done,

    input logic       csr_gc_format,
    input logic [1:0] lane_active
);

  localparam int unsigned COUNT_W = 8;

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_gc: %s", message);
    failures++;
  endfunction

  // FORMAT
  format_with_gc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_gc_format |-> lane_active == '0 && !gc_blk_victim_req_valid && !gc_blk_erased_valid &&
      !gc_sched_erase_valid && !gc_ckpt_event_valid)
  else report("format request while a victim is in progress");

  // HANDSHAKES HELD
  victim_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_victim_req_valid && !gc_blk_victim_req_ready |=> gc_blk_victim_req_valid && $stable(
      gc_blk_victim_req
  ))
  else report("victim request changed before it was accepted");

  clear_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_clear_valid && !gc_blk_clear_ready |=> gc_blk_clear_valid && $stable(
      gc_blk_clear
  ))
  else report("clear changed before it was accepted");

  fence_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_fence_valid && !gc_blk_fence_ready |=> gc_blk_fence_valid && $stable(
      gc_blk_fence
  ))
  else report("fence request changed before it was accepted");

  erased_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_erased_valid && !gc_blk_erased_ready |=> gc_blk_erased_valid && $stable(
      gc_blk_erased
  ))
  else report("erased report changed before it was accepted");

  xlt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_xlt_req_valid && !gc_xlt_req_ready |=> gc_xlt_req_valid && $stable(
      gc_xlt_req
  ))
  else report("translation request changed before it was accepted");

  gtd_lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_gtd_lookup_valid && !gc_gtd_lookup_ready |=> gc_gtd_lookup_valid && $stable(
      gc_gtd_lookup
  ))
  else report("directory lookup changed before it was accepted");

  lost_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_gtd_lost_valid && !gc_gtd_lost_ready |=> gc_gtd_lost_valid && $stable(
      gc_gtd_lost
  ))
  else report("lost-page swap changed before it was accepted");

  record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_ckpt_event_valid && !gc_ckpt_event_ready |=> gc_ckpt_event_valid && $stable(
      gc_ckpt_event
  ))
  else report("journal record changed before it was accepted");

  mark_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_ckpt_mark_valid && !gc_ckpt_mark_ready |=> gc_ckpt_mark_valid && $stable(gc_ckpt_mark))
  else report("journal mark changed before it was accepted");

  // JOURNAL RECORDS
  // Erase records on one port and data marks on the other, at most one record of each source
  // waiting for its acknowledge, and no acknowledge without a record behind it
  int records_open;
  int marks_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_open <= 0;
      marks_open   <= 0;
    end else begin
      records_open <= records_open + ((gc_ckpt_event_valid && gc_ckpt_event_ready) ? 1 : 0) -
          (ckpt_gc_event_ack ? 1 : 0);
      marks_open <= marks_open + ((gc_ckpt_mark_valid && gc_ckpt_mark_ready) ? 1 : 0) -
          (ckpt_gc_mark_ack ? 1 : 0);
    end
  end

  record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_ckpt_event_valid |-> gc_ckpt_event.kind inside {JR_SB_ERASE_START, JR_SB_ERASE})
  else report("erase port carries a record of another kind");

  mark_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_ckpt_mark_valid |-> gc_ckpt_mark.kind == JR_UNC)
  else report("mark port carries a record of another kind");

  records_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) records_open >= 0 && records_open <= 2 &&
      marks_open >= 0 && marks_open <= 1)
  else report("journal acknowledges out of step with the records taken");

  unc_marks_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_ckpt_mark_valid |-> !gc_ckpt_mark.payload[79])
  else report("JR_UNC record of GC with the map flag set");

  irq_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gc_csr_irq.pool_empty && !gc_csr_irq.program_fail && !gc_csr_irq.erase_fail)
  else report("interrupt event of another unit");

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_sched_read_valid && !gc_sched_read_ready |=> gc_sched_read_valid && $stable(
      gc_sched_read
  ))
  else report("flash read changed before it was accepted");

  erase_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_sched_erase_valid && !gc_sched_erase_ready |=> gc_sched_erase_valid && $stable(
      gc_sched_erase
  ))
  else report("erase changed before it was accepted");

  page_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_alloc_page_valid && !gc_alloc_page_ready |=> gc_alloc_page_valid && $stable(
      gc_alloc_page
  ))
  else report("relocation changed before it was accepted");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dram_ar_valid && !gc_dram_ar_ready |=> gc_dram_ar_valid && $stable(
      gc_dram_ar
  ))
  else report("DRAM read changed before it was accepted");

  // INITIALIZATION AND UNUSED CHANNELS
  init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) gc_csr_init_done |=> gc_csr_init_done)
  else report("init done fell without a reset");

  // Only summary words rebuilt from tokens are written, one word per beat
  dram_write_in_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dram_aw_valid |-> gc_dram_aw.len == '0 && gc_dram_aw.addr >= summary_first &&
      frame_t'(gc_dram_aw.addr >> 12) < summary_end)
  else report("DRAM write outside the summary areas");

  dram_write_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dram_w_valid |-> gc_dram_w.last && $countones(
      gc_dram_w.strb
  ) == 4)
  else report("DRAM write of other than one word");

  dram_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dram_aw_valid && !gc_dram_aw_ready |=> gc_dram_aw_valid && $stable(
      gc_dram_aw
  ))
  else report("DRAM write address changed before it was accepted");

  // VICTIM REQUESTS
  logic         victim_waiting_q;
  victim_kind_e victim_kind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_waiting_q <= 1'b0;
      victim_kind_q    <= VICTIM_DATA;
    end else begin
      if (blk_gc_victim_valid) begin
        victim_waiting_q <= 1'b0;
      end
      if (gc_blk_victim_req_valid && gc_blk_victim_req_ready) begin
        victim_waiting_q <= 1'b1;
        victim_kind_q    <= gc_blk_victim_req;
      end
    end
  end

  one_victim_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_victim_req_valid |-> !victim_waiting_q)
  else report("victim request while the last one is unanswered");

  victim_answer_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_gc_victim_valid |-> victim_waiting_q &&
      (!blk_gc_victim.found || blk_gc_victim.kind == victim_kind_q))
  else report("victim answer without a request, or of another kind");

  // TRANSLATION CREDITS
  logic [COUNT_W-1:0] xlt_count_q;
  logic               xlt_sent;

  assign xlt_sent = gc_xlt_req_valid && gc_xlt_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_count_q <= '0;
    end else begin
      xlt_count_q <= xlt_count_q + COUNT_W'(xlt_sent) - COUNT_W'(xlt_gc_rsp_valid);
    end
  end

  xlt_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(xlt_count_q) <= MM_XLT_CREDITS_GC)
  else report("more translation requests outstanding than GC credits");

  xlt_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_gc_rsp_valid |-> xlt_count_q != '0)
  else report("translation answer with nothing outstanding");

  xlt_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_xlt_req_valid |-> gc_xlt_req.src == REQ_GC &&
      (gc_xlt_req.op == XOP_LOOKUP || (gc_xlt_req.op == XOP_CAS && gc_xlt_req.value == MM_ENTRY_UNC)))
  else report("translation request is neither a GC lookup nor an uncorrectable mark");

  // An uncorrectable mark lands exactly when the entry still held the PPA that GC expected
  entry_t mark_expected_q      [ctx_t][$];
  bit     mark_outcome_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_expected_q.delete();
      mark_outcome_error_q <= 1'b0;
    end else begin
      mark_outcome_error_q <= 1'b0;
      if (xlt_gc_rsp_valid && xlt_gc_rsp.op == XOP_CAS) begin
        if (!mark_expected_q.exists(xlt_gc_rsp.ctx)) begin
          mark_outcome_error_q <= 1'b1;
        end else if (mark_expected_q[xlt_gc_rsp.ctx].size() == 0) begin
          mark_outcome_error_q <= 1'b1;
        end else begin
          if (xlt_gc_rsp.cas_ok != (xlt_gc_rsp.entry == mark_expected_q[xlt_gc_rsp.ctx][0])) begin
            mark_outcome_error_q <= 1'b1;
          end
          void'(mark_expected_q[xlt_gc_rsp.ctx].pop_front());
        end
      end
      if (xlt_sent && gc_xlt_req.op == XOP_CAS) begin
        mark_expected_q[gc_xlt_req.ctx].push_back(gc_xlt_req.expected);
      end
    end
  end

  mark_lands_on_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !mark_outcome_error_q)
  else report("uncorrectable mark outcome does not match the entry found and the entry expected");

  // DRAM READ BUDGET
  logic [COUNT_W-1:0] dram_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_count_q <= '0;
    end else begin
      dram_count_q <= dram_count_q + COUNT_W'(gc_dram_ar_valid && gc_dram_ar_ready) -
          COUNT_W'(dram_gc_r_valid);
    end
  end

  dram_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dram_count_q) <= MM_READS_GC)
  else report("more DRAM reads outstanding than the GC budget");

  dram_single_lines :
  assert property (@(posedge clk) disable iff (!rst_n) gc_dram_ar_valid |-> gc_dram_ar.len == '0)
  else report("DRAM read of more than one line");

  // STATISTICS
  erase_with_report :
  assert property (@(posedge clk) disable iff (!rst_n) gc_csr_stat.erase |-> $past(
      gc_blk_erased_valid && gc_blk_erased_ready
  ))
  else report("erase statistic without an erased report");

  victim_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n) gc_csr_stat.victim |-> $past(
      (blk_gc_victim_valid && blk_gc_victim.found) || (blk_gc_release_valid && gc_blk_release_ready)
  ))
  else report("victim statistic without a victim");

endmodule
