// Protocol and invariant checks for mm_alloc.
module mm_alloc_chk
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK
) (
    input logic clk,
    input logic rst_n,

    input logic       cmd_alloc_page_valid,
    input host_page_t cmd_alloc_page,
    input logic       alloc_cmd_credit,

    input logic        alloc_xlt_req_valid,
    input logic        alloc_xlt_req_ready,
    input xlt_req_t    alloc_xlt_req,
    input logic        xlt_alloc_rsp_valid,
    input xlt_rsp_t    xlt_alloc_rsp,
    input logic        alloc_xlt_release_valid,
    input logic        alloc_xlt_release_ready,
    input wb_release_t alloc_xlt_release,

    input logic        mshr_alloc_wb_valid,
    input logic        mshr_alloc_wb_ready,
    input map_wb_t     mshr_alloc_wb,
    input logic        alloc_gtd_update_valid,
    input logic        alloc_gtd_update_ready,
    input map_update_t alloc_gtd_update,
    input logic        gtd_alloc_update_done_valid,

    input logic          gc_alloc_page_valid,
    input logic          gc_alloc_page_ready,
    input gc_page_t      gc_alloc_page,
    input logic          alloc_gc_done_valid,
    input gc_page_done_t alloc_gc_done,
    input logic          gc_alloc_map_hold,

    input logic           alloc_sched_prog_valid,
    input logic           alloc_sched_prog_ready,
    input prog_req_t      alloc_sched_prog,
    input logic           sched_alloc_beat_req_valid,
    input logic           sched_alloc_beat_req_ready,
    input prog_beat_req_t sched_alloc_beat_req,
    input logic           alloc_sched_beat_valid,
    input prog_beat_t     alloc_sched_beat,
    input logic           sched_alloc_prog_done_valid,
    input prog_done_t     sched_alloc_prog_done,

    input logic      alloc_blk_take_valid,
    input logic      alloc_blk_take_ready,
    input stream_e   alloc_blk_take,
    input logic      blk_alloc_grant_valid,
    input sb_grant_t blk_alloc_grant,
    input logic      alloc_blk_close_valid,
    input sb_t       alloc_blk_close,

    input logic    alloc_dram_ar_valid,
    input logic    alloc_dram_aw_valid,
    input logic    alloc_dram_aw_ready,
    input dram_a_t alloc_dram_aw,
    input logic    alloc_dram_w_valid,
    input logic    alloc_dram_w_ready,
    input dram_w_t alloc_dram_w,

    input stat_t alloc_csr_stat,
    input logic  alloc_csr_init_done,
    input logic  csr_alloc_format,

    // internal state
    input logic                           input_ready,
    input logic         [MM_PROGRAMS-1:0] free_q,
    input logic                           spare_take,
    input prog_id_t                       spare,
    input alloc_kind_e                    spare_kind,
    input logic                           host_may_take,
    input logic         [    MM_PROG_W:0] free_count_q,
    input logic                           place,
    input sb_t                            place_sb,
    input logic                           issue_push,
    input logic                           issue_in_ready,
    input logic                           summary_push,
    input logic                           summary_in_ready,
    input logic                           release_valid_q,
    input logic         [           31:0] release_count,
    input logic                           cmd_alloc_accept_valid,
    input ring_accept_t                   cmd_alloc_accept,
    input logic                           replay_taken,
    input sb_t                            replay_taken_sb,
    input logic                           replay_push,
    input stream_e                        replay_push_stream,
    input logic                           replay_pop,
    input stream_e                        replay_pop_stream,
    input logic         [            3:0] replay_owns,
    input logic         [            3:0] replay_placing,
    input logic                           replay_head_waits
);

  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(CHANNELS * WAYS);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned CAS_COUNT_W = 8;

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_alloc: %s", message);
    failures++;
  endfunction

  // UNIT AND SUMMARY STAGES
  issue_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue_push |-> issue_in_ready)
  else report("registered unit found the issue queue full");

  summary_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) summary_push |-> summary_in_ready)
  else report("registered summary job found the summary queue full");

  // REPLAY STORE
  // New slots enter a stream only while none of its failed slots waits, so the failed slots of one
  // stream never outnumber the slots of the program table, which is the depth of its replay queue.
  localparam int unsigned REPLAY_BOUND = MM_PROGRAMS * UNIT_SLOTS;
  localparam int unsigned REPLAY_WAIT_MAX = 4;

  int unsigned replay_waiting     [4];
  int unsigned replay_blocked;
  logic        replay_other_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (replay_waiting[stream]) replay_waiting[stream] = 0;
    end else begin
      if (replay_pop) begin
        if (replay_waiting[replay_pop_stream] == 0) begin
          report($sformatf("replay placed for stream %0d with no failed slot", replay_pop_stream));
        end else begin
          replay_waiting[replay_pop_stream]--;
        end
      end
      if (replay_push) begin
        if (replay_waiting[replay_push_stream] >= REPLAY_BOUND) begin
          report($sformatf(
                 "stream %0d holds more than %0d failed slots", replay_push_stream, REPLAY_BOUND));
        end
        replay_waiting[replay_push_stream]++;
      end
    end
  end

  // A head that waits for a stream which is not open must give way within a few cycles to a stream
  // that can place its own failed slots.
  assign replay_other_ready = (replay_owns & replay_placing &
      ~(4'b0001 << replay_pop_stream)) != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_blocked = 0;
    end else if (replay_head_waits && replay_other_ready) begin
      replay_blocked++;
    end else begin
      replay_blocked = 0;
    end
  end

  replay_head_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n) replay_blocked <= REPLAY_WAIT_MAX)
  else report("replay head waits for a stream that is not open and blocks an open stream");

  // RING EPOCHS
  ring_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid_q |-> release_count != '0)
  else report("slot released from a ring epoch that counts no slot");

  ring_accept_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_alloc_accept_valid |-> cmd_alloc_accept.pages != '0)
  else report("write accepted with no page");

  // HANDSHAKES HELD
  xlt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_xlt_req_valid && !alloc_xlt_req_ready |=> alloc_xlt_req_valid && $stable(
      alloc_xlt_req
  ))
  else report("translation request changed before it was accepted");

  release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_xlt_release_valid && !alloc_xlt_release_ready |=>
      alloc_xlt_release_valid && $stable(
      alloc_xlt_release
  ))
  else report("release changed before it was accepted");

  gtd_update_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_gtd_update_valid && !alloc_gtd_update_ready |=>
      alloc_gtd_update_valid && $stable(
      alloc_gtd_update
  ))
  else report("directory update changed before it was accepted");

  prog_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sched_prog_valid && !alloc_sched_prog_ready |=>
      alloc_sched_prog_valid && $stable(
      alloc_sched_prog
  ))
  else report("program request changed before it was accepted");

  take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_blk_take_valid && !alloc_blk_take_ready |=> alloc_blk_take_valid && $stable(
      alloc_blk_take
  ))
  else report("superblock take changed before it was accepted");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_dram_aw_valid && !alloc_dram_aw_ready |=> alloc_dram_aw_valid && $stable(
      alloc_dram_aw
  ))
  else report("write address changed before it was accepted");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_dram_w_valid && !alloc_dram_w_ready |=> alloc_dram_w_valid && $stable(
      alloc_dram_w
  ))
  else report("write data changed before it was accepted");

  map_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_alloc_wb_valid && !mshr_alloc_wb_ready |=> mshr_alloc_wb_valid && $stable(
      mshr_alloc_wb
  ))
  else report("write-back request changed before it was accepted");

  gc_page_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_alloc_page_valid && !gc_alloc_page_ready |=> gc_alloc_page_valid && $stable(
      gc_alloc_page
  ))
  else report("relocation changed before it was accepted");

  beat_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc_beat_req_valid && !sched_alloc_beat_req_ready |=>
      sched_alloc_beat_req_valid && $stable(
      sched_alloc_beat_req
  ))
  else report("beat request changed before it was accepted");

  // INITIALIZATION
  init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_csr_init_done |=> alloc_csr_init_done)
  else report("init done fell without a reset");

  no_requests_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_csr_init_done |-> !sched_alloc_beat_req_ready && !mshr_alloc_wb_ready &&
      !gc_alloc_page_ready)
  else report("ready before init done");

  no_dram_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_dram_ar_valid)
  else report("DRAM read issued");

  // HOST PAGES
  page_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_alloc_page_valid |-> input_ready)
  else report("host page arrived with the page queue full");

  page_host_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_alloc_page_valid |-> cmd_alloc_page.stream inside {STREAM_HOT, STREAM_COLD})
  else report("host page names a stream other than hot or cold");

  // SUPERBLOCK TAKES
  logic [3:0] take_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_waiting_q <= '0;
    end else begin
      if (blk_alloc_grant_valid) begin
        take_waiting_q[blk_alloc_grant.stream] <= 1'b0;
      end
      if (alloc_blk_take_valid && alloc_blk_take_ready) begin
        take_waiting_q[alloc_blk_take] <= 1'b1;
      end
    end
  end

  one_take_per_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_blk_take_valid |-> !take_waiting_q[alloc_blk_take])
  else report("second take for a stream still waiting for its grant");

  grant_was_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_alloc_grant_valid |-> take_waiting_q[blk_alloc_grant.stream])
  else report("grant for a stream that did not ask");

  // The map superblock granted last must reach mm_blk as a close before the next map take, unless
  // a format has dropped it
  logic map_granted_q;
  sb_t  map_granted_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_granted_q <= 1'b0;
    end else if (csr_alloc_format) begin
      map_granted_q <= 1'b0;
    end else if (blk_alloc_grant_valid && (blk_alloc_grant.stream == STREAM_MAP)) begin
      map_granted_q <= 1'b1;
    end else if (alloc_blk_close_valid && (alloc_blk_close == map_granted_sb_q)) begin
      map_granted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_alloc_grant_valid && (blk_alloc_grant.stream == STREAM_MAP)) begin
      map_granted_sb_q <= blk_alloc_grant.sb;
    end
  end

  map_take_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_blk_take_valid && (alloc_blk_take == STREAM_MAP) |-> !map_granted_q)
  else report("map stream takes again before mm_blk has the close of its superblock");

  // PROGRAMS
  logic [MM_PROGRAMS-1:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      if (sched_alloc_prog_done_valid) begin
        issued_q[sched_alloc_prog_done.prog] <= 1'b0;
      end
      if (alloc_sched_prog_valid && alloc_sched_prog_ready) begin
        issued_q[alloc_sched_prog.prog] <= 1'b1;
      end
    end
  end

  prog_not_reissued :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sched_prog_valid |-> !issued_q[alloc_sched_prog.prog])
  else report("program id issued while still in flight");

  prog_planes :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sched_prog_valid |-> (alloc_sched_prog.plane_mask != '0) &&
      ((alloc_sched_prog.plane_mask & ~4'((1 << PLANES) - 1)) == '0))
  else report("program plane mask is empty or names a plane past PLANES");

  beat_of_issued_prog :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc_beat_req_valid |-> issued_q[sched_alloc_beat_req.prog] &&
      (32'(sched_alloc_beat_req.beat) < UNIT_SLOTS))
  else report("beat request for a program not in flight");

  done_of_issued_prog :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc_prog_done_valid |-> issued_q[sched_alloc_prog_done.prog])
  else report("completion of a program not in flight");

  beat_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc_beat_req_valid && sched_alloc_beat_req_ready |-> ##3 alloc_sched_beat_valid &&
      alloc_sched_beat.prog == $past(
      sched_alloc_beat_req.prog, 3
  ) && alloc_sched_beat.beat == $past(
      sched_alloc_beat_req.beat, 3
  ))
  else report("beat answer missing or out of order");

  spare_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) spare_take |-> free_q[spare])
  else report("program entry taken while in use");

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count_q) == $countones(free_q))
  else report("free entry count differs from the free vector");

  host_leaves_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_take && (spare_kind == ALLOC_KIND_DATA) |-> host_may_take)
  else report("host unit took a program entry kept for the map stream");

  stat_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(alloc_csr_stat.slots) <= UNIT_SLOTS)
  else report("slot statistic exceeds the unit size");

  // COMPARE-AND-SWAP CREDITS AND CONTEXTS
  logic [MM_XLT_CREDITS_ALLOC-1:0] cas_waiting_q;
  logic [         CAS_COUNT_W-1:0] cas_count_q;
  logic                            cas_sent;
  logic [                     5:0] sent_index;
  logic [                     5:0] answer_index;

  assign cas_sent = alloc_xlt_req_valid && alloc_xlt_req_ready;
  assign sent_index = alloc_xlt_req.ctx[5:0];
  assign answer_index = xlt_alloc_rsp.ctx[5:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cas_waiting_q <= '0;
      cas_count_q   <= '0;
    end else begin
      if (xlt_alloc_rsp_valid) begin
        cas_waiting_q[answer_index] <= 1'b0;
      end
      if (cas_sent) begin
        cas_waiting_q[sent_index] <= 1'b1;
      end
      cas_count_q <= cas_count_q + CAS_COUNT_W'(cas_sent) - CAS_COUNT_W'(xlt_alloc_rsp_valid);
    end
  end

  cas_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cas_count_q) <= MM_XLT_CREDITS_ALLOC)
  else report("more compare-and-swaps outstanding than credits");

  cas_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_xlt_req_valid |-> alloc_xlt_req.op == XOP_CAS && alloc_xlt_req.src == REQ_ALLOC &&
      (alloc_xlt_req.expected.wb || mm_entry_is_ppa(
      alloc_xlt_req.expected
  )) && !alloc_xlt_req.value.wb)
  else report("translation request is not an allocator compare-and-swap");

  cas_context_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_sent |-> !cas_waiting_q[sent_index] && (alloc_xlt_req.ctx[MM_CTX_W-1:6] == '0))
  else report("compare-and-swap context already in use");

  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlt_alloc_rsp_valid |-> cas_waiting_q[answer_index])
  else report("answer for a context with nothing outstanding");

  // MAP HOLD
  no_writeback_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_alloc_wb_valid && mshr_alloc_wb_ready |-> !gc_alloc_map_hold)
  else report("write-back taken while the map hold is high");

  update_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_gtd_update_valid && !alloc_gtd_update.relocate |->
      alloc_gtd_update.expected == '0 && alloc_gtd_update.frame == '0)
  else report("write-back update carries relocation fields");

  // RELOCATION ANSWERS
  // Every GC data slot is answered once, by the frame it came in, and a map page never is.
  bit gc_frames_waiting[frame_t];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_frames_waiting.delete();
    end else begin
      if (alloc_gc_done_valid) begin
        if (alloc_gc_done.map) begin
          report("relocation answer for a map page");
        end else if (!gc_frames_waiting.exists(alloc_gc_done.frame)) begin
          report($sformatf(
                 "relocation answer for frame %0h, which is not waiting", alloc_gc_done.frame));
        end else begin
          gc_frames_waiting.delete(alloc_gc_done.frame);
        end
      end
      if (gc_alloc_page_valid && gc_alloc_page_ready && !gc_alloc_page.map) begin
        if (gc_frames_waiting.exists(gc_alloc_page.frame)) begin
          report($sformatf("relocation frame %0h taken twice", gc_alloc_page.frame));
        end
        gc_frames_waiting[gc_alloc_page.frame] = 1'b1;
      end
    end
  end

  // CLOSE AFTER THE LAST SWAP
  // Each placed slot or map page counts against its superblock until its compare-and-swap has
  // been answered or mm_gtd has finished its update (DR-16), or until a failed program hands it
  // back to be placed again.
  int unsigned swaps_open[          1<<MM_SB_W];
  sb_t         cas_sb    [MM_XLT_CREDITS_ALLOC];
  sb_t         update_sb [                   $];

  function automatic sb_t ppa_sb(ppa_t ppa);
    return mm_ppa_sb(ppa, PLANE_W, DIE_W, PAGE_W);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (swaps_open[sb]) swaps_open[sb] = 0;
      update_sb.delete();
    end else begin
      if (xlt_alloc_rsp_valid) begin
        swaps_open[cas_sb[answer_index]]--;
      end
      if (gtd_alloc_update_done_valid) begin
        if (update_sb.size() == 0) begin
          report("directory update finished that was never sent");
        end else begin
          swaps_open[update_sb.pop_front()]--;
        end
      end
      if (cas_sent) begin
        cas_sb[sent_index] = ppa_sb(alloc_xlt_req.value.value);
      end
      if (alloc_gtd_update_valid && alloc_gtd_update_ready) begin
        update_sb.push_back(ppa_sb(alloc_gtd_update.ppa));
      end
      if (place) begin
        swaps_open[place_sb]++;
      end
      if (replay_taken) begin
        swaps_open[replay_taken_sb]--;
      end
      if (alloc_blk_close_valid && swaps_open[alloc_blk_close] != 0) begin
        report($sformatf(
               "superblock %0d closed with %0d swaps unfinished",
               alloc_blk_close,
               swaps_open[alloc_blk_close]
               ));
      end
    end
  end

endmodule
