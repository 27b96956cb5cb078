// Map-page directory with a write-through cache of directory lines in front of DRAM.
module mm_gtd
  import mm_pkg::*;
#(
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES
) (
    input  logic           clk,
    input  logic           rst_n,
    // Only the directory base is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           mshr_gtd_lookup_valid,
    output logic           mshr_gtd_lookup_ready,
    input  gtd_lookup_t    mshr_gtd_lookup,
    output logic           gtd_mshr_loc_valid,
    output gtd_loc_t       gtd_mshr_loc,
    input  logic           alloc_gtd_update_valid,
    output logic           alloc_gtd_update_ready,
    input  map_update_t    alloc_gtd_update,
    output logic           gtd_alloc_update_done_valid,
    output logic           gtd_mshr_wb_done_valid,
    output map_wb_done_t   gtd_mshr_wb_done,
    output logic           gtd_gc_done_valid,
    output gc_page_done_t  gtd_gc_done,
    input  logic           gc_gtd_lookup_valid,
    output logic           gc_gtd_lookup_ready,
    input  gc_gtd_lookup_t gc_gtd_lookup,
    input  logic           gc_gtd_lost_valid,
    output logic           gc_gtd_lost_ready,
    input  gc_map_lost_t   gc_gtd_lost,
    output logic           gtd_gc_loc_valid,
    output gtd_gc_loc_t    gtd_gc_loc,
    input  epoch_t         blk_epoch,
    output epoch_event_t   gtd_blk_epoch_inc,
    output logic           gtd_blk_delta_valid,
    output blk_delta_t     gtd_blk_delta,
    input  logic           blk_gtd_delta_afull,
    input  logic           csr_gtd_format,
    output logic           gtd_csr_format_done,
    input  logic           rebuild_gtd_format,
    output logic           gtd_rebuild_format_done,
    output logic           gtd_dram_ar_valid,
    input  logic           gtd_dram_ar_ready,
    output dram_a_t        gtd_dram_ar,
    input  logic           dram_gtd_r_valid,
    // Response codes and last flags are not checked, every read is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t        dram_gtd_r,
    output logic           gtd_dram_aw_valid,
    input  logic           gtd_dram_aw_ready,
    output dram_a_t        gtd_dram_aw,
    output logic           gtd_dram_w_valid,
    input  logic           gtd_dram_w_ready,
    output dram_w_t        gtd_dram_w,
    input  logic           dram_gtd_b_valid,
    input  dram_b_t        dram_gtd_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           gtd_csr_init_done,
    output logic           gtd_ckpt_event_valid,
    input  logic           gtd_ckpt_event_ready,
    output journal_event_t gtd_ckpt_event,
    input  logic           ckpt_gtd_event_ack,
    input  logic           ckpt_gtd_fence,
    output logic           gtd_ckpt_fenced,
    input  version_t       xlt_gtd_version               // last version stamped
);

  // GEOMETRY
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned LINE_ENTRIES = MM_DRAM_DATA_W / MM_ENTRY_W;
  localparam int unsigned WORD_W = $clog2(LINE_ENTRIES);
  localparam int unsigned DIR_LINES = (MAP_PAGES + LINE_ENTRIES - 1) / LINE_ENTRIES;
  localparam int unsigned LAST_LINE_ENTRIES = MAP_PAGES - (DIR_LINES - 1) * LINE_ENTRIES;
  localparam int unsigned LINE_W = MM_MPN_W - WORD_W;
  localparam int unsigned CACHE_LINES = 256;
  localparam int unsigned INDEX_W = $clog2(CACHE_LINES);
  localparam int unsigned TAG_W = LINE_W - INDEX_W;
  localparam int unsigned LINE_BYTES_W = $clog2(MM_DRAM_DATA_W / 8);

  // BUFFERING
  localparam int unsigned PENDING = MM_READS_GTD;  // lines with a DRAM access in flight
  localparam int unsigned PENDING_W = $clog2(PENDING);
  localparam int unsigned WAITERS_W = 6;
  localparam int unsigned RETRY_DEPTH = 16;
  localparam int unsigned RETRY_COUNT_W = $clog2(RETRY_DEPTH + 1);
  localparam int unsigned WRITE_QUEUE = 16;  // entry writes, most of them waiting for a record
  localparam int unsigned WRITE_QUEUE_COUNT_W = $clog2(WRITE_QUEUE + 1);
  localparam int unsigned WRITE_CREDITS = 16;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_CREDITS + 1);
  localparam int unsigned UPDATES = 16;  // updates between acceptance and their done pulse
  localparam int unsigned UPDATE_W = $clog2(UPDATES);
  localparam logic [MM_DRAM_LID_W-1:0] FORMAT_ID = MM_DRAM_LID_W'(PENDING);

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [MM_DRAM_DATA_W-1:0] line_data_t;

  // A lookup from mm_gc answers on its own port and is not counted in an epoch
  typedef struct packed {
    logic update;
    logic relocate;
    logic lost;  // swap to the lost-page marker, answered like a relocation without an order place
    logic gc;
    logic [UPDATE_W-1:0] order;
    miss_id_t miss;
    ctx_t ctx;
    mpn_t mpn;
    cslot_t cslot;
    ppa_t ppa;
    ppa_t expected;
    frame_t frame;
  } request_t;

  typedef struct packed {
    request_t request;
    logic [PENDING_W-1:0] entry;
  } retry_t;

  typedef enum logic {
    LINE_FETCH = 1'b0,
    LINE_READY = 1'b1
  } line_state_e;

  function automatic line_t mpn_line(mpn_t mpn);
    return line_t'(mpn >> WORD_W);
  endfunction

  function automatic logic [MM_DRAM_ADDR_W-1:0] line_address(logic [MM_DRAM_ADDR_W-1:0] base,
                                                             line_t line);
    return base + (MM_DRAM_ADDR_W'(line) << LINE_BYTES_W);
  endfunction

  // Open primitive outputs, some watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [PENDING-1:0] pend_onehot_s2;
  logic [PENDING-1:0] pend_free_onehot;
  logic pend_free_valid;
  logic retry_fifo_ready;
  logic fetch_fifo_ready;
  logic [$clog2(PENDING+1)-1:0] fetch_fifo_count;
  logic fetch_almost_full;
  logic write_fifo_ready;
  // verilator lint_on UNUSEDSIGNAL

  // STATE
  logic init_done_q;
  logic format_busy;
  logic format_request;
  logic format_done;
  logic format_rebuild_q;  // the running format was asked for by the rebuild
  logic pipeline_drained;
  logic accepting;

  // Lines with a DRAM access in flight. While an entry exists it holds the newest copy of its line.
  logic pend_valid_q[PENDING];
  line_state_e pend_state_q[PENDING];
  line_t pend_line_q[PENDING];
  line_data_t pend_data_q[PENDING];
  logic [WRITE_COUNT_W-1:0] pend_writes_q[PENDING];
  logic [WAITERS_W-1:0] pend_waiters_q[PENDING];

  logic valid_s1;
  logic replay_s1;
  request_t request_s1;
  logic valid_s2;
  logic replay_s2;
  request_t request_s2;
  line_data_t data_s2;

  logic [WRITE_COUNT_W-1:0] writes_total;

  // INSTALL SELECT
  logic [PENDING-1:0] install_candidate;
  logic install_valid;
  logic [PENDING_W-1:0] install_entry;

  always_comb begin
    for (int e = 0; e < PENDING; e++) begin
      install_candidate[e] = pend_valid_q[e] && pend_state_q[e] == LINE_READY &&
          pend_writes_q[e] == '0 && pend_waiters_q[e] == '0;
    end
  end

  // CREDITS
  logic [1:0] inflight;
  logic [PENDING_W:0] pend_free;
  logic [RETRY_COUNT_W-1:0] retry_count;
  logic [WRITE_QUEUE_COUNT_W-1:0] write_queue_count;
  logic new_credit;
  logic replay_credit;

  assign inflight = 2'(valid_s1) + 2'(valid_s2);

  always_comb begin
    pend_free = '0;
    for (int e = 0; e < PENDING; e++) begin
      pend_free += (PENDING_W + 1)'(!pend_valid_q[e]);
    end
  end

  assign replay_credit = (WRITE_COUNT_W'(WRITE_CREDITS) - writes_total > WRITE_COUNT_W'(inflight))
      && (WRITE_QUEUE_COUNT_W'(WRITE_QUEUE) - write_queue_count >
      WRITE_QUEUE_COUNT_W'(inflight));
  assign new_credit = replay_credit && (pend_free > (PENDING_W + 1)'(inflight)) &&
      (RETRY_COUNT_W'(RETRY_DEPTH) - retry_count > RETRY_COUNT_W'(inflight));

  // ISSUE
  // Replays go first, then updates, then lost-page swaps, then lookups. An install takes the RAM
  // port for its cycle. The two lookup requesters alternate when both wait.
  logic retry_valid;
  retry_t retry_head;
  logic replay_ready;
  logic issue_replay;
  logic issue_update;
  logic issue_lost;
  logic lookup_slot;
  logic issue_lookup;
  logic issue_gc_lookup;
  logic issue;
  logic prefer_gc_q;
  logic update_room;
  logic [UPDATE_W-1:0] order_tail;
  request_t issue_request;
  logic [INDEX_W-1:0] issue_index;

  assign replay_ready = retry_valid && pend_state_q[retry_head.entry] == LINE_READY &&
      replay_credit;
  assign issue_replay = !install_valid && replay_ready;
  assign issue_update = !install_valid && !replay_ready && accepting && new_credit &&
      alloc_gtd_update_valid && !blk_gtd_delta_afull && update_room;
  assign issue_lost = !install_valid && !replay_ready && accepting && new_credit && !issue_update &&
      gc_gtd_lost_valid && !blk_gtd_delta_afull;
  assign lookup_slot = !install_valid && !replay_ready && accepting && new_credit &&
      !issue_update && !issue_lost;
  assign issue_lookup = lookup_slot && mshr_gtd_lookup_valid &&
      !(gc_gtd_lookup_valid && prefer_gc_q);
  assign issue_gc_lookup = lookup_slot && gc_gtd_lookup_valid &&
      !(mshr_gtd_lookup_valid && !prefer_gc_q);
  assign issue = issue_replay || issue_update || issue_lost || issue_lookup || issue_gc_lookup;

  assign alloc_gtd_update_ready = issue_update;
  assign mshr_gtd_lookup_ready = issue_lookup;
  assign gc_gtd_lookup_ready = issue_gc_lookup;
  assign gc_gtd_lost_ready = issue_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_gc_q <= 1'b0;
    end else if (issue_lookup || issue_gc_lookup) begin
      prefer_gc_q <= issue_lookup;
    end
  end

  always_comb begin
    issue_request = '0;
    if (issue_replay) begin
      issue_request = retry_head.request;
    end else if (issue_update) begin
      issue_request.update = 1'b1;
      issue_request.relocate = alloc_gtd_update.relocate;
      issue_request.order = order_tail;
      issue_request.mpn = alloc_gtd_update.mpn;
      issue_request.cslot = alloc_gtd_update.cslot;
      issue_request.ppa = alloc_gtd_update.ppa;
      issue_request.expected = alloc_gtd_update.expected;
      issue_request.frame = alloc_gtd_update.frame;
    end else if (issue_lost) begin
      issue_request.update = 1'b1;
      issue_request.relocate = 1'b1;
      issue_request.lost = 1'b1;
      issue_request.mpn = gc_gtd_lost.mpn;
      issue_request.ppa = MM_PPA_MAP_LOST;
      issue_request.expected = gc_gtd_lost.expected;
      issue_request.frame = gc_gtd_lost.frame;
    end else if (issue_gc_lookup) begin
      issue_request.gc  = 1'b1;
      issue_request.ctx = gc_gtd_lookup.ctx;
      issue_request.mpn = gc_gtd_lookup.mpn;
    end else begin
      issue_request.miss = mshr_gtd_lookup.miss;
      issue_request.mpn  = mshr_gtd_lookup.mpn;
    end
  end

  assign issue_index = issue_request.mpn[WORD_W+:INDEX_W];

  // LINE CACHE
  logic [INDEX_W-1:0] index_s1;
  line_data_t data_s1;
  line_t line_s2;
  logic [INDEX_W-1:0] index_s2;
  logic [TAG_W-1:0] tag_s2;
  logic cache_hit_s2;
  logic tag_clear;

  mm_gtd_cache #(
      .PENDING    (PENDING),
      .LINE_W     (LINE_W),
      .CACHE_LINES(CACHE_LINES)
  ) u_cache (
      .clk              (clk),
      .rst_n            (rst_n),
      .install_candidate(install_candidate),
      .pend_line        (pend_line_q),
      .pend_data        (pend_data_q),
      .install_valid    (install_valid),
      .install_entry    (install_entry),
      .issue            (issue),
      .issue_index      (issue_index),
      .index_s1         (index_s1),
      .data_s1          (data_s1),
      .index_s2         (index_s2),
      .tag_s2           (tag_s2),
      .data_s2          (data_s2),
      .hit_s2           (cache_hit_s2),
      .tag_clear        (tag_clear)
  );

  // STAGE 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      request_s1 <= issue_request;
      replay_s1  <= issue_replay;
    end
  end

  assign index_s1 = request_s1.mpn[WORD_W+:INDEX_W];

  // STAGE 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      request_s2 <= request_s1;
      replay_s2  <= replay_s1;
      data_s2    <= data_s1;
    end
  end

  // Pending lines decide before the cache tags
  logic [WORD_W-1:0] word_s2;
  logic [PENDING-1:0] pend_match_s2;
  logic pend_hit_s2;
  logic [PENDING_W-1:0] pend_entry_s2;
  logic park_s2;
  logic serve_s2;
  logic miss_s2;
  logic [PENDING-1:0] pend_free_vector;
  logic [PENDING_W-1:0] pend_free_entry;
  line_data_t line_data_s2;
  ppa_t old_ppa_s2;
  line_data_t new_line_s2;
  logic [PENDING-1:0] pend_expected_s2;
  logic cache_expected_s2;
  logic swap_ok_s2;

  assign line_s2  = mpn_line(request_s2.mpn);
  assign index_s2 = line_s2[INDEX_W-1:0];
  assign tag_s2   = line_s2[LINE_W-1:INDEX_W];
  assign word_s2  = request_s2.mpn[WORD_W-1:0];

  always_comb begin
    for (int e = 0; e < PENDING; e++) begin
      pend_match_s2[e] = pend_valid_q[e] && pend_line_q[e] == line_s2;
      pend_free_vector[e] = !pend_valid_q[e];
    end
  end

  mm_prio_enc #(
      .WIDTH(PENDING)
  ) u_match_enc (
      .request(pend_match_s2),
      .valid  (pend_hit_s2),
      .index  (pend_entry_s2),
      .onehot (pend_onehot_s2)
  );

  mm_prio_enc #(
      .WIDTH(PENDING)
  ) u_free_enc (
      .request(pend_free_vector),
      .valid  (pend_free_valid),
      .index  (pend_free_entry),
      .onehot (pend_free_onehot)
  );

  // A new request queues behind earlier waiters of its line so that it never overtakes them
  assign park_s2 = valid_s2 && pend_hit_s2 && (pend_state_q[pend_entry_s2] == LINE_FETCH ||
      (!replay_s2 && pend_waiters_q[pend_entry_s2] != '0));
  assign serve_s2 = valid_s2 && !park_s2 && (pend_hit_s2 || cache_hit_s2);
  assign miss_s2 = valid_s2 && !pend_hit_s2 && !cache_hit_s2;

  assign line_data_s2 = pend_hit_s2 ? pend_data_q[pend_entry_s2] : data_s2;
  assign old_ppa_s2 = line_data_s2[word_s2*MM_ENTRY_W+:MM_PPA_W];

  // The swap compare runs on every copy of the line in parallel with the line match, which then
  // selects one result
  always_comb begin
    for (int e = 0; e < PENDING; e++) begin
      pend_expected_s2[e] = pend_data_q[e][word_s2*MM_ENTRY_W+:MM_PPA_W] == request_s2.expected;
    end
  end

  assign cache_expected_s2 = data_s2[word_s2*MM_ENTRY_W+:MM_PPA_W] == request_s2.expected;
  assign swap_ok_s2 = pend_hit_s2 ? pend_expected_s2[pend_entry_s2] : cache_expected_s2;

  always_comb begin
    new_line_s2 = line_data_s2;
    new_line_s2[word_s2*MM_ENTRY_W+:MM_ENTRY_W] = {1'b0, request_s2.ppa};
  end

  // A relocation whose swap fails leaves the line alone
  logic update_served_s2;
  logic write_s2;
  logic allocate_s2;
  logic [PENDING_W-1:0] allocate_entry_s2;

  assign update_served_s2 = serve_s2 && request_s2.update;
  assign write_s2 = update_served_s2 && (!request_s2.relocate || swap_ok_s2);
  assign allocate_s2 = miss_s2 || (write_s2 && !pend_hit_s2);
  assign allocate_entry_s2 = pend_free_entry;

  // PENDING LINES
  logic r_fill;
  logic b_line;

  assign r_fill = dram_gtd_r_valid;
  assign b_line = dram_gtd_b_valid && dram_gtd_b.id != FORMAT_ID;

  logic [PENDING-1:0] pend_touched;
  logic [WRITE_COUNT_W-1:0] pend_writes_next[PENDING];
  logic [WAITERS_W-1:0] pend_waiters_next[PENDING];

  always_comb begin
    for (int e = 0; e < PENDING; e++) begin
      pend_touched[e] = pend_hit_s2 && pend_entry_s2 == PENDING_W'(e);
      pend_writes_next[e] = pend_writes_q[e];
      pend_waiters_next[e] = pend_waiters_q[e];
      if (pend_touched[e] && write_s2) begin
        pend_writes_next[e] = pend_writes_next[e] + WRITE_COUNT_W'(1);
      end
      if (b_line && dram_gtd_b.id == MM_DRAM_LID_W'(e)) begin
        pend_writes_next[e] = pend_writes_next[e] - WRITE_COUNT_W'(1);
      end
      if (pend_touched[e] && park_s2) begin
        pend_waiters_next[e] = pend_waiters_next[e] + WAITERS_W'(1);
      end
      if (pend_touched[e] && serve_s2 && replay_s2) begin
        pend_waiters_next[e] = pend_waiters_next[e] - WAITERS_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < PENDING; e++) begin
        pend_valid_q[e]   <= 1'b0;
        pend_state_q[e]   <= LINE_FETCH;
        pend_writes_q[e]  <= '0;
        pend_waiters_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < PENDING; e++) begin
        if (allocate_s2 && allocate_entry_s2 == PENDING_W'(e)) begin
          pend_valid_q[e]   <= 1'b1;
          pend_state_q[e]   <= miss_s2 ? LINE_FETCH : LINE_READY;
          pend_writes_q[e]  <= miss_s2 ? '0 : WRITE_COUNT_W'(1);
          pend_waiters_q[e] <= miss_s2 ? WAITERS_W'(1) : '0;
        end else begin
          if (install_valid && install_entry == PENDING_W'(e) &&
              !(pend_touched[e] && write_s2)) begin
            pend_valid_q[e] <= 1'b0;
          end
          if (r_fill && dram_gtd_r.id == MM_DRAM_LID_W'(e)) begin
            pend_state_q[e] <= LINE_READY;
          end
          pend_writes_q[e]  <= pend_writes_next[e];
          pend_waiters_q[e] <= pend_waiters_next[e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PENDING; e++) begin
      if (allocate_s2 && allocate_entry_s2 == PENDING_W'(e)) begin
        pend_line_q[e] <= line_s2;
        if (!miss_s2) begin
          pend_data_q[e] <= new_line_s2;
        end
      end else if (write_s2 && pend_hit_s2 && pend_entry_s2 == PENDING_W'(e)) begin
        pend_data_q[e] <= new_line_s2;
      end else if (r_fill && dram_gtd_r.id == MM_DRAM_LID_W'(e)) begin
        pend_data_q[e] <= dram_gtd_r.data;
      end
    end
  end

  // RETRY QUEUE
  retry_t retry_push_data;

  assign retry_push_data.request = request_s2;
  assign retry_push_data.entry   = miss_s2 ? allocate_entry_s2 : pend_entry_s2;

  // A parked relocation keeps all its fields, so the queue sits in a macro. Its head comes out of a
  // flop buffer a few cycles after the push, and the count here covers the entries on their way.
  logic retry_push;
  logic [RETRY_COUNT_W-1:0] retry_count_q;

  assign retry_push  = park_s2 || miss_s2;
  assign retry_count = retry_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_count_q <= '0;
    end else if (retry_push != issue_replay) begin
      retry_count_q <= retry_push ? retry_count_q + RETRY_COUNT_W'(1) :
          retry_count_q - RETRY_COUNT_W'(1);
    end
  end

  mm_mshr_queue #(
      .WIDTH($bits(retry_t)),
      .DEPTH(RETRY_DEPTH),
      .MACRO(1'b1)
  ) u_retry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retry_push),
      .in_ready (retry_fifo_ready),
      .in_data  (retry_push_data),
      .out_valid(retry_valid),
      .out_ready(issue_replay),
      .out_data (retry_head)
  );

  // LINE READS
  dram_a_t fetch_request;

  assign fetch_request.id   = MM_DRAM_LID_W'(allocate_entry_s2);
  assign fetch_request.addr = line_address(cfg.dir_base, line_s2);
  assign fetch_request.len  = '0;

  mm_fifo #(
      .WIDTH($bits(dram_a_t)),
      .DEPTH(PENDING)
  ) u_fetch_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (miss_s2),
      .in_ready   (fetch_fifo_ready),
      .in_data    (fetch_request),
      .out_valid  (gtd_dram_ar_valid),
      .out_ready  (gtd_dram_ar_ready),
      .out_data   (gtd_dram_ar),
      .count      (fetch_fifo_count),
      .almost_full(fetch_almost_full)
  );

  // ENTRY WRITES
  // A write-back update and a lost-page swap that won are journaled, and their entry goes to DRAM
  // after the record is acknowledged. A relocation swap of GC writes no record. The lost record
  // carries the last version stamped, above every write the lost copy held and below every write
  // after it, which the rebuild needs to mark the page.
  logic record_s2;
  journal_dir_t record_payload_s2;
  journal_unc_t lost_payload_s2;
  logic [MM_JOURNAL_PAYLOAD_W-1:0] record_bits_s2;
  journal_event_t record_s2_event;

  assign record_s2 = !request_s2.relocate || request_s2.lost;
  assign record_payload_s2 = '{mpn: request_s2.mpn, ppa: request_s2.ppa};
  assign lost_payload_s2 = '{map: 1'b1, id: MM_LPN_W'(request_s2.mpn), version: xlt_gtd_version};
  assign record_bits_s2 = request_s2.lost ? MM_JOURNAL_PAYLOAD_W'(lost_payload_s2) :
      MM_JOURNAL_PAYLOAD_W'(record_payload_s2);
  assign record_s2_event = '{
          kind: request_s2.lost ? JR_MAP_LOST : JR_DIR_DELTA,
          payload: record_bits_s2
      };

  mm_gtd_write #(
      .DIR_LINES        (DIR_LINES),
      .LAST_LINE_ENTRIES(LAST_LINE_ENTRIES),
      .WRITE_QUEUE      (WRITE_QUEUE),
      .FORMAT_ID        (FORMAT_ID),
      .WRITE_IDS        (PENDING)
  ) u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dir_base            (cfg.dir_base),
      .push_valid          (write_s2),
      .push_ready          (write_fifo_ready),
      .push_id             (MM_DRAM_LID_W'(pend_hit_s2 ? pend_entry_s2 : allocate_entry_s2)),
      .push_addr           (line_address(cfg.dir_base, line_s2)),
      .push_word           (word_s2),
      .push_ppa            (request_s2.ppa),
      .push_record         (record_s2),
      .push_event          (record_s2_event),
      .count               (write_queue_count),
      .fence               (ckpt_gtd_fence),
      .fenced              (gtd_ckpt_fenced),
      .init_done           (init_done_q),
      .csr_gtd_format      (format_request),
      .pipeline_drained    (pipeline_drained),
      .format_busy         (format_busy),
      .format_clear        (tag_clear),
      .gtd_csr_format_done (format_done),
      .gtd_ckpt_event_valid(gtd_ckpt_event_valid),
      .gtd_ckpt_event_ready(gtd_ckpt_event_ready),
      .gtd_ckpt_event      (gtd_ckpt_event),
      .ckpt_gtd_event_ack  (ckpt_gtd_event_ack),
      .gtd_dram_aw_valid   (gtd_dram_aw_valid),
      .gtd_dram_aw_ready   (gtd_dram_aw_ready),
      .gtd_dram_aw         (gtd_dram_aw),
      .gtd_dram_w_valid    (gtd_dram_w_valid),
      .gtd_dram_w_ready    (gtd_dram_w_ready),
      .gtd_dram_w          (gtd_dram_w),
      .dram_gtd_b_valid    (dram_gtd_b_valid),
      .dram_gtd_b          (dram_gtd_b)
  );

  // WRITE ANSWERS
  // A served update keeps its answer until the DRAM has acknowledged its entry write, so a later
  // reader of the DRAM directory finds it. A relocation that lost its swap is answered at once.
  mm_gtd_answer #(
      .ANSWERS(WRITE_CREDITS),
      .UPDATES(UPDATES),
      .PENDING(PENDING)
  ) u_answer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .served_valid               (update_served_s2),
      .served_write               (write_s2),
      .served_relocate            (request_s2.relocate),
      .served_lost                (request_s2.lost),
      .served_order               (request_s2.order),
      .served_mpn                 (request_s2.mpn),
      .served_cslot               (request_s2.cslot),
      .served_ppa                 (request_s2.ppa),
      .served_frame               (request_s2.frame),
      .served_cas_ok              (swap_ok_s2),
      .served_entry               (pend_hit_s2 ? pend_entry_s2 : allocate_entry_s2),
      .b_valid                    (b_line),
      .b_id                       (PENDING_W'(dram_gtd_b.id)),
      .writes_total               (writes_total),
      .update_issue               (issue_update),
      .order_tail                 (order_tail),
      .update_room                (update_room),
      .gtd_alloc_update_done_valid(gtd_alloc_update_done_valid),
      .gtd_mshr_wb_done_valid     (gtd_mshr_wb_done_valid),
      .gtd_mshr_wb_done           (gtd_mshr_wb_done),
      .gtd_gc_done_valid          (gtd_gc_done_valid),
      .gtd_gc_done                (gtd_gc_done)
  );

  // FORMAT
  // The format waits until the pipeline has drained and then clears the tags in the cycle its
  // fill starts
  always_comb begin
    pipeline_drained = !valid_s1 && !valid_s2 && retry_count_q == '0 && writes_total == '0 &&
        !gtd_dram_ar_valid;
    for (int e = 0; e < PENDING; e++) begin
      pipeline_drained = pipeline_drained && !pend_valid_q[e];
    end
  end

  assign accepting = init_done_q && !format_busy && !format_request;

  // FORMAT REQUESTS
  // The rebuild asks for the same directory format as the register and gets its own done pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_rebuild_q <= 1'b0;
    end else if (format_request && !format_busy) begin
      format_rebuild_q <= rebuild_gtd_format;
    end
  end

  assign format_request = csr_gtd_format || rebuild_gtd_format;
  assign gtd_csr_format_done = format_done && !format_rebuild_q;
  assign gtd_rebuild_format_done = format_done && format_rebuild_q;

  // RESPONSES
  // A load lookup is counted in the epoch current when it reads the directory
  logic load_served_s2;

  assign load_served_s2 = serve_s2 && !request_s2.update && !request_s2.gc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gtd_mshr_loc_valid <= 1'b0;
      gtd_gc_loc_valid <= 1'b0;
      gtd_blk_delta_valid <= 1'b0;
      gtd_blk_epoch_inc <= '0;
    end else begin
      gtd_mshr_loc_valid <= load_served_s2;
      gtd_gc_loc_valid <= serve_s2 && !request_s2.update && request_s2.gc;
      gtd_blk_delta_valid <= write_s2;
      gtd_blk_epoch_inc.valid <= load_served_s2;
      gtd_blk_epoch_inc.epoch <= blk_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_s2) begin
      gtd_mshr_loc.miss <= request_s2.miss;
      gtd_mshr_loc.ppa <= old_ppa_s2;
      gtd_mshr_loc.epoch <= blk_epoch;
      gtd_gc_loc.ctx <= request_s2.ctx;
      gtd_gc_loc.ppa <= old_ppa_s2;
      gtd_blk_delta.inc_valid <= !request_s2.lost;
      gtd_blk_delta.inc_ppa <= request_s2.ppa;
      gtd_blk_delta.dec_valid <= old_ppa_s2 != MM_PPA_UNMAPPED && old_ppa_s2 != MM_PPA_MAP_LOST;
      gtd_blk_delta.dec_ppa <= old_ppa_s2;
      gtd_blk_delta.count <= 3'd4;
    end
  end
  // INITIALIZATION
  // The tag valid bits live in flops and are cleared by reset, so no sweep is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign gtd_csr_init_done = init_done_q;

endmodule
