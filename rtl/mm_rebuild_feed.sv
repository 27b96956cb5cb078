// Feeds the swaps of the rebuild with the scanned data tokens and then the kept trims.
module mm_rebuild_feed
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned READ_ID = 66,
    localparam int unsigned SB_INDEX_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] rebuild_base,
    input logic [MM_DRAM_ADDR_W-1:0] table_base,  // first token-table entry
    input journal_seq_t trim_count,
    input logic [MM_DRAM_ADDR_W-1:0] journal_base,
    input journal_seq_t journal_records,
    input journal_seq_t marks_slot,  // first slot and sequence number after the head
    input journal_seq_t marks_seq,
    input logic [4:0] window_bits,  // map pages of one pass, as a power of two
    input logic contexts_idle,  // every item handed on has finished

    input  logic start,        // superblock table, then the token stream
    output logic tokens_done,
    input  logic trims_start,
    output logic trims_done,

    // State of every superblock after the replay, one cycle after the read. The checkpoint flag
    // and the image mark are not used.
    output logic        sb_read_valid,
    output sb_t         sb_read,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rebuild_sb_t sb_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        sb_erased,      // a JR_SB_ERASE was replayed, whatever followed it

    output logic               item_valid,
    input  logic               item_ready,
    output rebuild_swap_item_t item,

    // Scan facts of one superblock, one cycle after the query
    input  logic              query_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_t               query_sb,     // upper bits past the superblock count are zero
    /* verilator lint_on UNUSEDSIGNAL */
    output rebuild_sb_facts_t query_facts,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,   // beats of this reader only
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned SLOT_BITS = MM_SLOT_W + PLANE_W + DIE_W + PAGE_W;  // slot in superblock
  localparam int unsigned BURST = 16;  // beats, one 512-byte block
  localparam int unsigned MAP_PAGES =
      (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) / MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned BUFFER = 16;  // beats read ahead
  localparam int unsigned BUFFER_W = $clog2(BUFFER + 1);
  localparam int unsigned TOKEN_ENTRY_W = SB_INDEX_W + SLOT_BITS + 1;
  localparam int unsigned BEAT_W = (TOKEN_ENTRY_W > MM_JOURNAL_SEQ_W + 1) ? TOKEN_ENTRY_W :
      MM_JOURNAL_SEQ_W + 1;

  typedef enum logic [3:0] {
    FEED_IDLE        = 4'd0,
    FEED_TABLE       = 4'd1,
    FEED_TOKENS      = 4'd2,
    FEED_TOKENS_NEXT = 4'd3,
    FEED_WAIT        = 4'd4,
    FEED_TRIMS       = 4'd5,
    FEED_TRIMS_NEXT  = 4'd6,
    FEED_DONE        = 4'd7,
    FEED_MARKS_WAIT  = 4'd8,
    FEED_MARKS       = 4'd9
  } feed_state_e;

  feed_state_e state_q;
  logic streaming;

  // SUPERBLOCK TABLE
  // Every superblock is read once from the applier. A scanned one takes the next scan index, and
  // the order RAM maps each index back to its superblock.
  logic [SB_INDEX_W:0] table_sb_q;
  logic table_answer_q;
  sb_t table_answer_sb_q;
  logic [SB_INDEX_W:0] scanned_q;
  logic table_finished;
  rebuild_sb_facts_t table_facts;

  assign sb_read_valid = state_q == FEED_TABLE && 32'(table_sb_q) < SUPERBLOCKS;
  assign sb_read = sb_t'(table_sb_q);
  assign table_finished = 32'(table_sb_q) == SUPERBLOCKS && !table_answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sb_q <= '0;
      table_answer_q <= 1'b0;
      scanned_q <= '0;
    end else begin
      table_answer_q <= sb_read_valid;
      if (start) begin
        table_sb_q <= '0;
        scanned_q  <= '0;
      end else begin
        if (sb_read_valid) begin
          table_sb_q <= table_sb_q + 1'b1;
        end
        if (table_answer_q && sb_state.scan) begin
          scanned_q <= scanned_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sb_read_valid) begin
      table_answer_sb_q <= sb_read;
    end
  end

  assign table_facts = mm_rebuild_facts(sb_state, sb_erased, sb_t'(scanned_q));

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(rebuild_sb_facts_t))
  ) u_facts (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (query_valid),
      .rd_addr(SB_INDEX_W'(query_sb)),
      .rd_data(query_facts),
      .wr_en  (table_answer_q),
      .wr_addr(SB_INDEX_W'(table_answer_sb_q)),
      .wr_data(table_facts)
  );

  logic order_rd_en;
  logic [SB_INDEX_W-1:0] order_rd_addr;
  logic [MM_SB_W:0] order_rd_data;  // erased bit and superblock

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(MM_SB_W + 1)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (order_rd_en),
      .rd_addr(order_rd_addr),
      .rd_data(order_rd_data),
      .wr_en  (table_answer_q && sb_state.scan),
      .wr_addr(SB_INDEX_W'(scanned_q)),
      .wr_data({table_facts.erased, table_answer_sb_q})
  );

  // STREAM READS
  // The token table and the trim list are both read front to back in bursts that stay inside a
  // 512-byte block, and only as far ahead as the beat buffer has room.
  logic [BEAT_W-1:0] beats_total_q;
  logic [BEAT_W-1:0] beats_requested_q;
  logic [MM_DRAM_ADDR_W-1:0] stream_base_q;
  logic [BUFFER_W-1:0] reserved_q;
  logic [7:0] burst;
  logic ar_take;
  logic beat_valid;
  logic beat_pop;
  logic [MM_DRAM_DATA_W-1:0] beat_data;
  // verilator lint_off UNUSEDSIGNAL
  logic beat_in_ready;  // watched by the checker
  logic [BUFFER_W-1:0] beat_count;
  logic beat_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  assign streaming = state_q == FEED_TOKENS || state_q == FEED_TRIMS;

  always_comb begin
    logic [31:0] left;
    logic [31:0] to_block;
    left = 32'(beats_total_q) - 32'(beats_requested_q);
    to_block = 32'(BURST) - (32'(beats_requested_q) % 32'(BURST));
    burst = 8'((left < to_block) ? left : to_block);
  end

  // MARK READS
  // The journal slots after the head hold the records that the rebuild itself wrote. Each slot is
  // read as a beat of its own, since the run can start at an odd slot and wrap at the end of the
  // journal, and the reads stop at the first slot that does not continue the run.
  journal_seq_t mark_read_slot_q;
  journal_seq_t mark_reads_q;
  journal_seq_t mark_slot_q;
  journal_seq_t mark_seq_q;
  journal_seq_t mark_taken_q;
  logic mark_stop_q;
  logic mark_read_valid;
  logic mark_entry_ok;
  logic mark_entry_take;

  // A read offered before the stop is kept until it is taken, and its beat is dropped
  logic mark_offered_q;

  assign mark_read_valid = state_q == FEED_MARKS && (mark_offered_q || (!mark_stop_q &&
      mark_reads_q < journal_records && 32'(reserved_q) < BUFFER));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_offered_q <= 1'b0;
    end else begin
      mark_offered_q <= mark_read_valid && !rebuild_dram_ar_ready;
    end
  end

  assign rebuild_dram_ar_valid = (streaming && beats_requested_q < beats_total_q &&
      32'(reserved_q) + 32'(burst) <= BUFFER) || mark_read_valid;
  assign ar_take = rebuild_dram_ar_valid && rebuild_dram_ar_ready;

  always_comb begin
    rebuild_dram_ar = '0;
    rebuild_dram_ar.id = MM_DRAM_LID_W'(READ_ID);
    if (state_q == FEED_MARKS) begin
      rebuild_dram_ar.addr = journal_base + MM_DRAM_ADDR_W'({mark_read_slot_q[MM_JOURNAL_SEQ_W-1:1],
                                                             5'd0});
      rebuild_dram_ar.len = 8'd0;
    end else begin
      rebuild_dram_ar.addr = stream_base_q + MM_DRAM_ADDR_W'({beats_requested_q, 5'd0});
      rebuild_dram_ar.len  = burst - 8'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_read_slot_q <= '0;
      mark_reads_q <= '0;
      mark_slot_q <= '0;
      mark_seq_q <= '0;
      mark_taken_q <= '0;
      mark_stop_q <= 1'b0;
    end else if (state_q == FEED_MARKS_WAIT) begin
      mark_read_slot_q <= marks_slot;
      mark_reads_q <= '0;
      mark_slot_q <= marks_slot;
      mark_seq_q <= marks_seq;
      mark_taken_q <= '0;
      mark_stop_q <= 1'b0;
    end else if (state_q == FEED_MARKS) begin
      if (mark_read_valid && rebuild_dram_ar_ready) begin
        mark_read_slot_q <= (mark_read_slot_q == journal_records - 1'b1) ? '0 :
            mark_read_slot_q + 1'b1;
        mark_reads_q <= mark_reads_q + 1'b1;
      end
      if (mark_entry_take) begin
        mark_slot_q  <= (mark_slot_q == journal_records - 1'b1) ? '0 : mark_slot_q + 1'b1;
        mark_seq_q   <= mark_seq_q + 1'b1;
        mark_taken_q <= mark_taken_q + 1'b1;
        if (!mark_entry_ok) mark_stop_q <= 1'b1;
      end
    end
  end

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BUFFER)
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dram_rebuild_r_valid),
      .in_ready   (beat_in_ready),
      .in_data    (dram_rebuild_r.data),
      .out_valid  (beat_valid),
      .out_ready  (beat_pop),
      .out_data   (beat_data),
      .count      (beat_count),
      .almost_full(beat_almost_full)
  );

  // PASSES
  // Each stream is read once for every window of map pages, and a pass hands on only the items of
  // its own window. A window holds one map page for each set in use, so a miss of one pass never
  // evicts a page that the same pass has dirtied, and each page is written back at most once for
  // the tokens and once for the trims. Items past the last window go with the last pass.
  mpn_t window_mask_q;  // low bits of a map page within its window
  mpn_t window_base_q;
  logic window_last;
  mpn_t item_mpn;
  mpn_t item_base;
  logic item_in_pass;
  logic window_step;

  assign window_step = (state_q == FEED_TOKENS_NEXT || state_q == FEED_TRIMS_NEXT) && contexts_idle;
  assign window_last = 32'(window_base_q | window_mask_q) >= MAP_PAGES - 1;
  assign item_base = item_mpn & ~window_mask_q;
  assign item_in_pass = item_base == window_base_q || (window_last && item_base > window_base_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_mask_q <= '0;
      window_base_q <= '0;
    end else begin
      if (start) begin
        window_mask_q <= mpn_t'((64'd1 << window_bits) - 64'd1);
      end
      if (start || (state_q == FEED_WAIT && trims_start)) begin
        window_base_q <= '0;
      end else if (window_step) begin
        window_base_q <= (window_base_q | window_mask_q) + 1'b1;
      end
    end
  end

  // UNPACK
  // Two 16-byte entries per beat, one per cycle. A token entry names its slot by its place in the
  // table, and its superblock comes from the order RAM once per scan index.
  logic [BEAT_W:0] entry_q;  // entry of the stream at the head of the buffer
  logic [BEAT_W:0] entries_total_q;
  logic entry_half;
  // Only the kind and payload of a trim entry and the status and token of a token entry are used
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] entry_bits;
  // verilator lint_on UNUSEDSIGNAL
  logic [SB_INDEX_W-1:0] entry_scan_index;
  logic [SB_INDEX_W-1:0] current_index_q;
  logic current_known_q;
  logic order_pending_q;
  sb_t current_sb_q;
  logic current_erased_q;
  logic entry_ready_to_emit;
  logic entry_take;
  logic emit_valid;
  rebuild_swap_item_t emit_item;
  logic out_in_ready;
  journal_trim_t trim_payload;
  journal_unc_t unc_payload;
  token_t entry_token;
  fs_status_e entry_status;
  logic [SLOT_BITS-1:0] entry_slot;

  // A journal record carries its check in the low byte, so it is shifted into the layout of a trim
  // list entry. The run ends at the first record with a bad check or another sequence number. The
  // slot at the head is not cleared after a cut and can hold a torn record of the right number.

  logic [127:0] beat_half;

  assign entry_half = state_q == FEED_MARKS ? mark_slot_q[0] : entry_q[0];
  assign beat_half = entry_half ? beat_data[255:128] : beat_data[127:0];
  assign entry_bits = state_q == FEED_MARKS ? {8'd0, beat_half[127:8]} : beat_half;
  assign mark_entry_ok = !mark_stop_q && journal_seq_t'(entry_bits[115:96]) == mark_seq_q &&
      journal_kind_e'(entry_bits[119:116]) != JR_NONE &&
      mm_journal_check(
      beat_half[127:MM_JOURNAL_CHECK_W]
  ) == beat_half[MM_JOURNAL_CHECK_W-1:0];
  assign entry_scan_index = SB_INDEX_W'(entry_q >> SLOT_BITS);
  assign entry_slot = SLOT_BITS'(entry_q);
  assign entry_token = entry_bits[$bits(token_t)-1:0];
  assign entry_status = fs_status_e'(entry_bits[$bits(token_t)+:3]);
  assign trim_payload = entry_bits[$bits(journal_trim_t)-1:0];
  assign unc_payload = entry_bits[$bits(journal_unc_t)-1:0];

  // The order RAM answers one cycle after the read, so each new scan index costs two cycles.
  assign order_rd_en = state_q == FEED_TOKENS && beat_valid && !order_pending_q &&
      (!current_known_q || current_index_q != entry_scan_index);
  assign order_rd_addr = entry_scan_index;

  assign entry_ready_to_emit = beat_valid && (state_q == FEED_MARKS ||
      (entries_total_q > entry_q && (state_q == FEED_TRIMS ||
      (current_known_q && !order_pending_q && current_index_q == entry_scan_index))));

  // MAP-PAGE MARKS
  // A map-page mark is handed on as a mark of each LPN of its page in turn, and its entry stays
  // at the head of the buffer until the last one.
  logic [MM_MAP_INDEX_W-1:0] page_index_q;
  logic page_mark;
  logic page_last;
  logic page_in_map;
  lpn_t page_lpn;

  assign page_mark = (state_q == FEED_TRIMS || (state_q == FEED_MARKS && mark_entry_ok)) &&
      unc_payload.map &&
      journal_kind_e'(entry_bits[119:116]) inside {JR_UNC, JR_MAP_LOST};
  assign page_in_map = 32'(unc_payload.id) < 32'(MAP_PAGES);
  assign page_lpn = lpn_t'({unc_payload.id[MM_MPN_W-1:0], page_index_q});
  assign page_last = !page_in_map || (state_q != FEED_MARKS && !item_in_pass) ||
      page_index_q == '1 ||
      32'(page_lpn) + 32'd1 >= 32'(LOGICAL_PAGES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_index_q <= '0;
    end else if (entry_take) begin
      page_index_q <= '0;
    end else if (entry_ready_to_emit && page_mark && (!emit_valid || out_in_ready)) begin
      page_index_q <= page_index_q + 1'b1;
    end
  end

  always_comb begin
    item_mpn = mm_lpn_mpn(lpn_t'(entry_token.id));
    if (state_q == FEED_TRIMS || state_q == FEED_MARKS) begin
      if (journal_kind_e'(entry_bits[119:116]) == JR_TRIM) begin
        item_mpn = mm_lpn_mpn(trim_payload.lpn);
      end else if (unc_payload.map) begin
        item_mpn = mpn_t'(unc_payload.id);
      end else begin
        item_mpn = mm_lpn_mpn(lpn_t'(unc_payload.id));
      end
    end
  end

  always_comb begin
    emit_item  = '0;
    emit_valid = 1'b0;
    if (state_q == FEED_TRIMS || state_q == FEED_MARKS) begin
      unique case (journal_kind_e'(entry_bits[119:116]))
        JR_TRIM: begin
          emit_valid = 1'b1;
          emit_item.trim = 1'b1;
          emit_item.lpn = trim_payload.lpn;
          emit_item.version = trim_payload.version;
        end
        // A lost map page is a mark of every LPN of its page, as an uncorrectable map fill is
        JR_UNC, JR_MAP_LOST: begin
          emit_valid = !unc_payload.map || (page_in_map && 32'(page_lpn) < 32'(LOGICAL_PAGES));
          emit_item.trim = 1'b1;
          emit_item.mark = 1'b1;
          emit_item.page = unc_payload.map;
          emit_item.lpn = unc_payload.map ? page_lpn : lpn_t'(unc_payload.id);
          emit_item.version = unc_payload.version;
        end
        default: begin
          emit_valid = 1'b0;
        end
      endcase
    end else begin
      // A token left in a superblock erased in the replay is never applied. Its LPN was moved
      // out before the erase, and a swap to it would add a count that no later swap takes back.
      emit_valid = entry_status == FS_OK && entry_token.kind == TOKEN_DATA && !current_erased_q;
      emit_item.lpn = lpn_t'(entry_token.id);
      emit_item.version = entry_token.version;
      emit_item.slot = ppa_t'((32'(current_sb_q) << SLOT_BITS) | 32'(entry_slot));
    end
    emit_valid = emit_valid && (state_q == FEED_MARKS ? mark_entry_ok : item_in_pass);
  end

  assign entry_take = entry_ready_to_emit && (!emit_valid || out_in_ready) &&
      (!page_mark || page_last);
  assign beat_pop = entry_take && (state_q == FEED_MARKS || entry_half ||
      entry_q + 1'b1 == entries_total_q);
  assign mark_entry_take = state_q == FEED_MARKS && entry_take;

  mm_skid #(
      .WIDTH($bits(rebuild_swap_item_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_ready_to_emit && emit_valid),
      .in_ready (out_in_ready),
      .in_data  (emit_item),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      current_known_q <= 1'b0;
      order_pending_q <= 1'b0;
      reserved_q <= '0;
      beats_requested_q <= '0;
    end else begin
      order_pending_q <= order_rd_en;
      if (!streaming) begin
        entry_q <= '0;
        current_known_q <= 1'b0;
        beats_requested_q <= '0;
      end else begin
        if (entry_take) begin
          entry_q <= entry_q + 1'b1;
        end
        if (order_pending_q) begin
          current_known_q <= 1'b1;
        end
        if (ar_take) begin
          beats_requested_q <= beats_requested_q + BEAT_W'(burst);
        end
      end
      reserved_q <= reserved_q + (ar_take ? (state_q == FEED_MARKS ? BUFFER_W'(1) : BUFFER_W'(burst)) :
          '0) - BUFFER_W'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (order_pending_q) begin
      {current_erased_q, current_sb_q} <= order_rd_data;
    end
    if (order_rd_en) begin
      current_index_q <= entry_scan_index;
    end
  end

  // SEQUENCE
  logic stream_finished;
  logic marks_finished;

  assign stream_finished = entry_q >= entries_total_q && beats_requested_q == beats_total_q &&
      reserved_q == '0 && !item_valid;
  assign marks_finished = (mark_stop_q || mark_taken_q == journal_records) && !mark_offered_q &&
      reserved_q == '0 && !item_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FEED_IDLE;
    end else begin
      unique case (state_q)
        FEED_IDLE, FEED_DONE: begin
          if (start) state_q <= FEED_TABLE;
        end
        FEED_TABLE: begin
          if (table_finished) state_q <= FEED_TOKENS;
        end
        FEED_TOKENS: begin
          if (stream_finished) state_q <= window_last ? FEED_WAIT : FEED_TOKENS_NEXT;
        end
        FEED_TOKENS_NEXT: begin
          if (contexts_idle) state_q <= FEED_TOKENS;
        end
        FEED_WAIT: begin
          if (trims_start) state_q <= FEED_TRIMS;
        end
        FEED_TRIMS: begin
          if (stream_finished) state_q <= window_last ? FEED_MARKS_WAIT : FEED_TRIMS_NEXT;
        end
        // The marks of the map fills of this rebuild follow every trim, and are read only once
        // every trim has finished, because the mark of a fill is acknowledged before the lookup
        // that caused it is answered.
        FEED_MARKS_WAIT: begin
          if (contexts_idle) state_q <= FEED_MARKS;
        end
        FEED_MARKS: begin
          if (marks_finished) state_q <= FEED_DONE;
        end
        FEED_TRIMS_NEXT: begin
          if (contexts_idle) state_q <= FEED_TRIMS;
        end
        default: begin
          state_q <= FEED_IDLE;
        end
      endcase
    end
  end

  // Stream bounds, set as each stream starts
  always_ff @(posedge clk) begin
    if (state_q == FEED_TABLE && table_finished) begin
      stream_base_q   <= table_base;
      entries_total_q <= (BEAT_W + 1)'(32'(scanned_q) << SLOT_BITS);
      beats_total_q   <= BEAT_W'(32'(scanned_q) << (SLOT_BITS - 1));
    end else if (state_q == FEED_WAIT && trims_start) begin
      stream_base_q   <= rebuild_base;
      entries_total_q <= (BEAT_W + 1)'(trim_count);
      beats_total_q   <= BEAT_W'((32'(trim_count) + 1) >> 1);
    end
  end

  assign tokens_done = state_q == FEED_WAIT || state_q == FEED_TRIMS ||
      state_q == FEED_TRIMS_NEXT || state_q == FEED_MARKS_WAIT || state_q == FEED_MARKS ||
      state_q == FEED_DONE;
  assign trims_done = state_q == FEED_DONE;

endmodule
