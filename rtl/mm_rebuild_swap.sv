// Token and trim swaps of the rebuild, judged against the map and applied through mm_xlt.
module mm_rebuild_swap
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned CONTEXTS = 32,  // swaps in progress at once
    parameter int unsigned STREAM_ID = 66,
    parameter int unsigned FETCH_ID = 67,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] dir_base,
    input logic [MM_DRAM_ADDR_W-1:0] chosen_base,  // copy that the map-page step chose, per page
    input logic [MM_DRAM_ADDR_W-1:0] rebuild_base,
    input logic [MM_DRAM_ADDR_W-1:0] journal_base,
    input logic [MM_JOURNAL_SIZE_W-1:0] journal_size,
    input journal_seq_t head_slot,  // slot and sequence number of the first record after the head
    input journal_seq_t head_seq,
    input journal_seq_t trim_count,
    input logic [4:0] window_bits,  // map pages of one pass, as a power of two
    input version_t start_stamp,  // last version stamped before the start record

    input  logic start,
    output logic busy,
    output logic done,
    output logic dropped, // a token named an LPN past the map

    output logic        sb_read_valid,
    output sb_t         sb_read,
    input  rebuild_sb_t sb_state,
    input  logic        sb_erased,

    output logic     rebuild_xlt_req_valid,
    input  logic     rebuild_xlt_req_ready,
    output xlt_req_t rebuild_xlt_req,
    input  logic     xlt_rebuild_rsp_valid,
    // The operation, requester, LPN, version, epoch and fence of an answer are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  xlt_rsp_t xlt_rebuild_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic             rebuild_sched_read_valid,
    input  logic             rebuild_sched_read_ready,
    output flash_read_t      rebuild_sched_read,
    input  logic             sched_rebuild_read_done_valid,
    input  flash_read_done_t sched_rebuild_read_done,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    input  dram_r_t dram_rebuild_r
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned SLOT_BITS = MM_SLOT_W + PLANE_W + DIE_W + PAGE_W;  // slot in superblock
  localparam logic [MM_DRAM_ADDR_W-1:0] TABLE_OFFSET = MM_DRAM_ADDR_W'(1 << 20);

  typedef enum logic [3:0] {
    SWAP_FREE        = 4'd0,
    SWAP_LOOKUP      = 4'd1,
    SWAP_LOOKUP_WAIT = 4'd2,
    SWAP_DIR         = 4'd3,
    SWAP_FACTS       = 4'd4,
    SWAP_FACTS_WAIT  = 4'd5,
    SWAP_TABLE       = 4'd6,
    SWAP_FLASH       = 4'd7,
    SWAP_FETCH_WAIT  = 4'd8,
    SWAP_JUDGE       = 4'd9,
    SWAP_JUDGE_WAIT  = 4'd10,
    SWAP_TRIM_JUDGE  = 4'd11,
    SWAP_CAS         = 4'd12,
    SWAP_CAS_WAIT    = 4'd13,
    SWAP_CHOSEN      = 4'd14   // stamp of the copy that the map-page step chose
  } swap_state_e;

  typedef enum logic [1:0] {
    FOUND_TOKEN  = 2'd0,
    FOUND_UNREAD = 2'd1,  // uncorrectable
    FOUND_ERASED = 2'd2
  } found_e;

  // SEQUENCE
  typedef enum logic [2:0] {
    STEP_IDLE   = 3'd0,
    STEP_TOKENS = 3'd1,
    STEP_TRIMS  = 3'd2,
    STEP_DONE   = 3'd3
  } step_e;

  step_e step_q;
  logic all_free;
  logic tokens_done;
  logic trims_done;
  logic trims_start;
  logic [MM_DRAM_ADDR_W-1:0] table_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
    end else begin
      unique case (step_q)
        STEP_IDLE, STEP_DONE: begin
          if (start) step_q <= STEP_TOKENS;
        end
        STEP_TOKENS: begin
          if (trims_start) step_q <= STEP_TRIMS;
        end
        STEP_TRIMS: begin
          if (trims_done && all_free) step_q <= STEP_DONE;
        end
        default: begin
          step_q <= STEP_IDLE;
        end
      endcase
    end
  end

  // Step 6 starts once every token swap has finished, so a trim is judged after every token.
  assign trims_start = step_q == STEP_TOKENS && tokens_done && all_free;
  assign busy = step_q == STEP_TOKENS || step_q == STEP_TRIMS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= step_q == STEP_TRIMS && trims_done && all_free;
    end
  end

  // The read frames follow the trim list at the next 4 KiB boundary, and the token table starts
  // 1 MiB after them
  logic [MM_DRAM_ADDR_W-1:0] frames_base_q;
  frame_t frame_q;

  always_ff @(posedge clk) begin
    if (start) begin
      frames_base_q <= rebuild_base + ((MM_DRAM_ADDR_W'(journal_size) + MM_DRAM_ADDR_W'(4095)) &
                                       ~MM_DRAM_ADDR_W'(4095));
    end
    if (step_q == STEP_TOKENS) begin
      table_base_q <= frames_base_q + TABLE_OFFSET;
      frame_q <= frame_t'(frames_base_q >> 12);
    end
  end

  // FEED
  logic item_valid;
  logic item_ready;
  rebuild_swap_item_t item;
  logic facts_query_valid;
  sb_t facts_query_sb;
  rebuild_sb_facts_t facts_answer;
  logic stream_ar_valid;
  logic stream_ar_ready;
  dram_a_t stream_ar;

  mm_rebuild_feed #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .READ_ID        (STREAM_ID)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .rebuild_base(rebuild_base),
      .table_base(table_base_q),
      .trim_count(trim_count),
      .journal_base(journal_base),
      .journal_records(journal_seq_t'(journal_size >> 4)),
      .marks_slot(head_slot),
      .marks_seq(head_seq),
      .window_bits(window_bits),
      .contexts_idle(all_free),
      .start(start && !busy),
      .tokens_done(tokens_done),
      .trims_start(trims_start),
      .trims_done(trims_done),
      .sb_read_valid(sb_read_valid),
      .sb_read(sb_read),
      .sb_state(sb_state),
      .sb_erased(sb_erased),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item(item),
      .query_valid(facts_query_valid),
      .query_sb(facts_query_sb),
      .query_facts(facts_answer),
      .rebuild_dram_ar_valid(stream_ar_valid),
      .rebuild_dram_ar_ready(stream_ar_ready),
      .rebuild_dram_ar(stream_ar),
      .dram_rebuild_r_valid(dram_rebuild_r_valid && dram_rebuild_r.id == MM_DRAM_LID_W'(STREAM_ID)),
      .dram_rebuild_r(dram_rebuild_r)
  );

  // CONTEXTS
  swap_state_e state_q[CONTEXTS];
  rebuild_swap_item_t item_q[CONTEXTS];
  entry_t entry_q[CONTEXTS];
  version_t stamp_q[CONTEXTS];
  logic stamp_known_q[CONTEXTS];
  logic for_stamp_q[CONTEXTS];  // the fetch in progress reads the directory copy's token
  logic for_chosen_q[CONTEXTS];  // the fetch in progress reads the chosen copy's token
  version_t chosen_q;  // trims run in context 0 alone
  ppa_t fetch_ppa_q[CONTEXTS];
  logic target_ok_q[CONTEXTS];
  token_t target_q[CONTEXTS];
  sb_t facts_index_q[CONTEXTS];
  logic reused_q[CONTEXTS];  // the slot lies in a superblock erased and opened again
  logic closed_q[CONTEXTS];  // and closed again before the cut
  logic uncounted_q[CONTEXTS];  // the recount left the entry's slot out

  logic [CONTEXTS-1:0] wants_xlt;
  logic [CONTEXTS-1:0] wants_fetch;
  logic [CONTEXTS-1:0] wants_facts;
  logic [CONTEXTS-1:0] wants_flash;
  logic [CONTEXTS-1:0] wants_judge;
  logic [CONTEXTS-1:0] is_free;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      wants_xlt[c] = state_q[c] == SWAP_LOOKUP || state_q[c] == SWAP_CAS;
      wants_fetch[c] = state_q[c] == SWAP_DIR || state_q[c] == SWAP_TABLE ||
          state_q[c] == SWAP_CHOSEN;
      wants_facts[c] = state_q[c] == SWAP_FACTS;
      wants_flash[c] = state_q[c] == SWAP_FLASH;
      wants_judge[c] = state_q[c] == SWAP_JUDGE;
      is_free[c] = state_q[c] == SWAP_FREE;
    end
  end

  assign all_free = &is_free;

  // LOAD
  // Tokens go to any free context. Trims go one at a time, so that they apply in journal order.
  logic load_any;
  // verilator lint_off UNUSEDSIGNAL
  logic [CONTEXT_W-1:0] load_index;
  // verilator lint_on UNUSEDSIGNAL
  logic [CONTEXTS-1:0] load_onehot;
  logic load;

  mm_prio_enc #(
      .WIDTH(CONTEXTS)
  ) u_load_pick (
      .request(is_free),
      .valid  (load_any),
      .index  (load_index),
      .onehot (load_onehot)
  );

  // A token whose LPN lies past the map is taken and dropped, since a lookup of it would
  // reach past the map in mm_xlt. Only a damaged token can carry such an id.
  logic item_past_map;

  assign item_past_map = !item.trim && item.lpn >= lpn_t'(LOGICAL_PAGES);
  assign item_ready = (busy && item_past_map) || (step_q == STEP_TOKENS && load_any) ||
      (step_q == STEP_TRIMS && all_free);
  assign load = item_valid && item_ready && !item_past_map;
  assign dropped = item_valid && item_ready && item_past_map;

  // TRANSLATION REQUESTS
  logic xlt_grant_valid;
  logic [CONTEXT_W-1:0] xlt_grant_index;
  logic [CONTEXTS-1:0] xlt_grant;
  logic xlt_free;
  logic xlt_take;
  logic xlt_valid_q;
  xlt_req_t xlt_req_q;

  assign xlt_free = !xlt_valid_q || rebuild_xlt_req_ready;
  assign xlt_take = xlt_grant_valid && xlt_free;

  mm_rr_arb #(
      .REQUESTERS(CONTEXTS)
  ) u_xlt_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wants_xlt),
      .accept     (xlt_take),
      .grant_valid(xlt_grant_valid),
      .grant      (xlt_grant),
      .grant_index(xlt_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_valid_q <= 1'b0;
    end else if (xlt_free) begin
      xlt_valid_q <= xlt_grant_valid;
    end
  end

  // A trim writes unmapped and a mark the uncorrectable value. A token writes its own slot.
  always_ff @(posedge clk) begin
    if (xlt_take) begin
      xlt_req_q.op <= state_q[xlt_grant_index] == SWAP_CAS ? XOP_CAS : XOP_LOOKUP;
      xlt_req_q.src <= REQ_GC;
      xlt_req_q.ctx <= ctx_t'(xlt_grant_index);
      xlt_req_q.lpn <= item_q[xlt_grant_index].lpn;
      xlt_req_q.expected <= entry_q[xlt_grant_index];
      xlt_req_q.uncounted <= state_q[xlt_grant_index] == SWAP_CAS &&
          mm_entry_is_ppa(entry_q[xlt_grant_index]) && uncounted_q[xlt_grant_index];
      if (!item_q[xlt_grant_index].trim) begin
        xlt_req_q.value <= '{wb: 1'b0, value: item_q[xlt_grant_index].slot};
      end else if (item_q[xlt_grant_index].mark) begin
        xlt_req_q.value <= MM_ENTRY_UNC;
      end else begin
        xlt_req_q.value <= MM_ENTRY_UNMAPPED;
      end
    end
  end

  assign rebuild_xlt_req_valid = xlt_valid_q;
  assign rebuild_xlt_req = xlt_req_q;

  // READS
  // Per context, the offset and word of its random read, and the slot of its flash read
  logic fetch_directory[CONTEXTS];
  logic fetch_chosen[CONTEXTS];
  logic [MM_DRAM_ADDR_W-1:0] fetch_offset[CONTEXTS];
  logic [2:0] fetch_lane[CONTEXTS];
  logic [CONTEXTS-1:0] fetch_grant;
  logic fetch_take;
  logic fetch_back;
  logic [CONTEXT_W-1:0] fetch_ctx;
  logic fetch_directory_back;
  logic [31:0] fetch_word;
  fs_status_e fetch_status;
  token_t fetch_token;
  logic [CONTEXTS-1:0] flash_grant;
  logic flash_take;
  found_e fetch_found;
  found_e flash_found;

  // A token-table entry lies at its scan index and slot, and a directory word in the beat of
  // its eight
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      fetch_directory[c] = state_q[c] == SWAP_DIR;
      fetch_chosen[c] = state_q[c] == SWAP_CHOSEN;
      if (fetch_directory[c]) begin
        fetch_offset[c] = MM_DRAM_ADDR_W'({mm_lpn_mpn(item_q[c].lpn) >> 3, 5'd0});
        fetch_lane[c]   = 3'(mm_lpn_mpn(item_q[c].lpn));
      end else if (fetch_chosen[c]) begin
        fetch_offset[c] = MM_DRAM_ADDR_W'({mm_lpn_mpn(item_q[c].lpn) >> 1, 5'd0});
        fetch_lane[c]   = 3'(mm_lpn_mpn(item_q[c].lpn) & mpn_t'(1));
      end else begin
        fetch_offset[c] = MM_DRAM_ADDR_W'({facts_index_q[c], fetch_ppa_q[c][SLOT_BITS-1:1], 5'd0});
        fetch_lane[c]   = {2'b00, fetch_ppa_q[c][0]};
      end
    end
  end

  mm_rebuild_fetch #(
      .CONTEXTS(CONTEXTS),
      .FETCH_ID(FETCH_ID)
  ) u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dir_base                (dir_base),
      .chosen_base             (chosen_base),
      .table_base              (table_base_q),
      .frame                   (frame_q),
      .wants_fetch             (wants_fetch),
      .fetch_directory         (fetch_directory),
      .fetch_chosen            (fetch_chosen),
      .fetch_offset            (fetch_offset),
      .fetch_lane              (fetch_lane),
      .fetch_take              (fetch_take),
      .fetch_grant             (fetch_grant),
      .fetch_back              (fetch_back),
      .fetch_ctx               (fetch_ctx),
      .fetch_directory_back    (fetch_directory_back),
      .fetch_word              (fetch_word),
      .fetch_status            (fetch_status),
      .fetch_token             (fetch_token),
      .wants_flash             (wants_flash),
      .flash_ppa               (fetch_ppa_q),
      .flash_take              (flash_take),
      .flash_grant             (flash_grant),
      .rebuild_sched_read_valid(rebuild_sched_read_valid),
      .rebuild_sched_read_ready(rebuild_sched_read_ready),
      .rebuild_sched_read      (rebuild_sched_read),
      .stream_ar_valid         (stream_ar_valid),
      .stream_ar_ready         (stream_ar_ready),
      .stream_ar               (stream_ar),
      .rebuild_dram_ar_valid   (rebuild_dram_ar_valid),
      .rebuild_dram_ar_ready   (rebuild_dram_ar_ready),
      .rebuild_dram_ar         (rebuild_dram_ar),
      .dram_rebuild_r_valid    (dram_rebuild_r_valid),
      .dram_rebuild_r          (dram_rebuild_r)
  );

  // An erased page gives status 4, and any other failed read leaves the slot unreadable
  function automatic found_e found_of(fs_status_e status);
    unique case (status)
      FS_OK: return FOUND_TOKEN;
      FS_ERASED: return FOUND_ERASED;
      default: return FOUND_UNREAD;
    endcase
  endfunction

  assign fetch_found = found_of(fetch_status);
  assign flash_found = found_of(sched_rebuild_read_done.status);

  // FACTS
  // The query is registered, the feed's RAM answers one cycle later.
  logic facts_grant_valid;
  logic [CONTEXT_W-1:0] facts_grant_index;
  logic [CONTEXTS-1:0] facts_grant;
  logic facts_answer_q;
  logic [CONTEXT_W-1:0] facts_ctx_q;
  logic [CONTEXT_W-1:0] facts_answer_ctx_q;
  sb_t facts_sb_q;

  mm_rr_arb #(
      .REQUESTERS(CONTEXTS)
  ) u_facts_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wants_facts),
      .accept     (facts_grant_valid),
      .grant_valid(facts_grant_valid),
      .grant      (facts_grant),
      .grant_index(facts_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      facts_query_valid <= 1'b0;
      facts_answer_q <= 1'b0;
    end else begin
      facts_query_valid <= facts_grant_valid;
      facts_answer_q <= facts_query_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (facts_grant_valid) begin
      facts_ctx_q <= facts_grant_index;
      facts_sb_q  <= sb_t'(32'(fetch_ppa_q[facts_grant_index]) >> SLOT_BITS);
    end
    if (facts_query_valid) begin
      facts_answer_ctx_q <= facts_ctx_q;
    end
  end

  assign facts_query_sb = facts_sb_q;

  // JUDGE
  logic judge_grant_valid;
  logic [CONTEXT_W-1:0] judge_grant_index;
  logic [CONTEXTS-1:0] judge_grant;
  logic judge_free;
  logic judge_take;
  logic judge_valid_q;
  rebuild_judge_t judge_q;
  logic judge_ready;
  logic verdict_valid;
  // Only the context and the verdict are used, since the context keeps the entry and the slot
  // verilator lint_off UNUSEDSIGNAL
  rebuild_verdict_t verdict;
  // verilator lint_on UNUSEDSIGNAL

  assign judge_free = !judge_valid_q || judge_ready;
  assign judge_take = judge_grant_valid && judge_free;

  mm_rr_arb #(
      .REQUESTERS(CONTEXTS)
  ) u_judge_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wants_judge),
      .accept     (judge_take),
      .grant_valid(judge_grant_valid),
      .grant      (judge_grant),
      .grant_index(judge_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_q <= 1'b0;
    end else if (judge_free) begin
      judge_valid_q <= judge_take;
    end
  end

  // The trim input stays unused, since the trims are applied after every token. An entry that
  // holds a write-buffer index lets every token of its LPN in, because the copy can hold the
  // index of a write at or below its stamp whose slot was freed after the copy was taken.
  always_ff @(posedge clk) begin
    if (judge_take) begin
      judge_q <= '0;
      judge_q.ctx <= ctx_t'(judge_grant_index);
      judge_q.slot <= item_q[judge_grant_index].slot;
      judge_q.token <= '{
          kind: TOKEN_DATA,
          id: item_q[judge_grant_index].lpn,
          version: item_q[judge_grant_index].version
      };
      judge_q.entry <= entry_q[judge_grant_index];
      judge_q.target_ok <= target_ok_q[judge_grant_index];
      judge_q.target <= target_q[judge_grant_index];
      judge_q.stamp <= entry_q[judge_grant_index].wb ? '0 : stamp_q[judge_grant_index];
    end
  end

  mm_rebuild_token u_token (
      .clk          (clk),
      .rst_n        (rst_n),
      .judge_valid  (judge_valid_q),
      .judge_ready  (judge_ready),
      .judge        (judge_q),
      .verdict_valid(verdict_valid),
      .verdict_ready(1'b1),
      .verdict      (verdict)
  );

  // CONTEXT STATE
  logic [CONTEXT_W-1:0] xlt_answer_ctx;
  logic [CONTEXT_W-1:0] flash_answer_ctx;
  logic [CONTEXT_W-1:0] verdict_ctx;
  token_t erased_target;

  assign xlt_answer_ctx = CONTEXT_W'(xlt_rebuild_rsp.ctx);
  assign flash_answer_ctx = CONTEXT_W'(sched_rebuild_read_done.ctx);
  assign verdict_ctx = CONTEXT_W'(verdict.ctx);

  // An erased slot, or one in a superblock erased in the replay, is taken as a slot of another
  // LPN, which a pad token stands for (DR-20).
  assign erased_target = '{kind: TOKEN_PAD, id: '0, version: '0};

  swap_state_e state_d[CONTEXTS];
  rebuild_swap_item_t item_d[CONTEXTS];
  entry_t entry_d[CONTEXTS];
  version_t stamp_d[CONTEXTS];
  logic stamp_known_d[CONTEXTS];
  logic for_stamp_d[CONTEXTS];
  logic for_chosen_d[CONTEXTS];
  version_t chosen_d;
  logic chosen_en;
  logic trim_stamp_found;

  // STAMP OF THE LAST TRIM
  // Trims run in context 0 alone, and the stamp depends on the map page only, so a trim of the
  // page of the trim before takes that stamp again without a directory read. A map-page mark is
  // 4,096 trims of one page.
  logic stamp_page_valid_q;
  mpn_t stamp_page_q;
  logic stamp_reuse;

  assign stamp_reuse = step_q == STEP_TRIMS && stamp_page_valid_q && mm_lpn_mpn(
      item.lpn
  ) == stamp_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_page_valid_q <= 1'b0;
      stamp_page_q <= '0;
    end else if (step_q != STEP_TRIMS) begin
      stamp_page_valid_q <= 1'b0;
    end else if (trim_stamp_found) begin
      stamp_page_valid_q <= 1'b1;
      stamp_page_q <= mm_lpn_mpn(item_q[0].lpn);
    end
  end
  ppa_t fetch_ppa_d[CONTEXTS];
  logic target_ok_d[CONTEXTS];
  token_t target_d[CONTEXTS];
  sb_t facts_index_d[CONTEXTS];
  logic reused_d[CONTEXTS];
  logic closed_d[CONTEXTS];
  logic uncounted_d[CONTEXTS];
  logic item_en[CONTEXTS];
  logic entry_en[CONTEXTS];
  logic stamp_en[CONTEXTS];
  logic fetch_ppa_en[CONTEXTS];
  logic target_en[CONTEXTS];
  logic facts_index_en[CONTEXTS];

  // A trim or mark wins over an entry without a PPA, and over a slot whose token is not a newer
  // write of its LPN. The token of a slot outside the scanned set is read from flash. An entry
  // that already holds the value of the trim or mark is left alone, because a swap would dirty
  // its map page for nothing.
  // The slot and the trim flag of the item are not needed here
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic trim_wins(rebuild_swap_item_t trim, entry_t entry, logic target_ok,
                                     token_t target, version_t chosen);
    logic moot;
    logic newer_write;
    moot = entry == (trim.mark ? MM_ENTRY_UNC : MM_ENTRY_UNMAPPED);
    // A scanned slot whose token cannot be read holds a write at or below the stamp of the copy
    // that the map-page step chose, since swaps only bring in slots that read. It keeps the entry
    // unless the trim is newer than that copy. A map-page mark carries the last version stamped
    // before it, so a write of that version came first and loses.
    newer_write = mm_entry_is_ppa(entry) &&
        (target_ok ? (target.kind == TOKEN_DATA && target.id == trim.lpn && (
                      trim.page ? target.version > trim.version : target.version >= trim.version)) :
         (trim.page ? chosen > trim.version : chosen >= trim.version));
    return !moot && !newer_write;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    chosen_d = chosen_q;
    chosen_en = 1'b0;
    trim_stamp_found = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      logic entry_known;  // the entry has just arrived and picks the next step
      logic stamp_found;  // the stamp has just been found and picks the next step
      logic target_found;  // the token of the entry's slot has just been found
      entry_t arrived_entry;
      logic directory_back;
      logic token_back;
      version_t chosen_stamp;
      found_e found;
      fs_status_e found_status;
      rebuild_sb_facts_t slot_facts;
      token_t found_token;

      state_d[c] = state_q[c];
      item_d[c] = item_q[c];
      entry_d[c] = entry_q[c];
      stamp_d[c] = stamp_q[c];
      stamp_known_d[c] = stamp_known_q[c];
      for_stamp_d[c] = for_stamp_q[c];
      for_chosen_d[c] = for_chosen_q[c];
      fetch_ppa_d[c] = fetch_ppa_q[c];
      target_ok_d[c] = target_ok_q[c];
      target_d[c] = target_q[c];
      facts_index_d[c] = facts_index_q[c];
      reused_d[c] = reused_q[c];
      closed_d[c] = closed_q[c];
      uncounted_d[c] = uncounted_q[c];
      item_en[c] = 1'b0;
      entry_en[c] = 1'b0;
      stamp_en[c] = 1'b0;
      fetch_ppa_en[c] = 1'b0;
      target_en[c] = 1'b0;
      facts_index_en[c] = 1'b0;
      entry_known = 1'b0;
      stamp_found = 1'b0;
      target_found = 1'b0;
      arrived_entry = xlt_rebuild_rsp.entry;
      chosen_stamp = '0;
      slot_facts = '0;

      directory_back = state_q[c] == SWAP_FETCH_WAIT && fetch_back && fetch_ctx == CONTEXT_W'(c)
          && fetch_directory_back;
      token_back = state_q[c] == SWAP_FETCH_WAIT && ((fetch_back && fetch_ctx == CONTEXT_W'(c) &&
          !fetch_directory_back) || (sched_rebuild_read_done_valid &&
          flash_answer_ctx == CONTEXT_W'(c)));
      found = (fetch_back && fetch_ctx == CONTEXT_W'(c)) ? fetch_found : flash_found;
      found_token = (fetch_back && fetch_ctx == CONTEXT_W'(c)) ? fetch_token :
          sched_rebuild_read_done.token;
      found_status = (fetch_back && fetch_ctx == CONTEXT_W'(c)) ? fetch_status :
          sched_rebuild_read_done.status;

      unique case (state_q[c])
        SWAP_FREE: begin
          if (load && (step_q == STEP_TRIMS ? c == 0 : load_onehot[c])) begin
            item_d[c] = item;
            item_en[c] = 1'b1;
            stamp_known_d[c] = 1'b0;
            for_stamp_d[c] = 1'b0;
            for_chosen_d[c] = 1'b0;
            // A trim needs the stamp first, since only a trim newer than it is applied
            if (item.trim && stamp_reuse) begin
              stamp_known_d[c] = 1'b1;
              state_d[c] = (item.version > stamp_q[c] ||
                            (item.page && item.version == stamp_q[c])) ? SWAP_LOOKUP : SWAP_FREE;
            end else begin
              state_d[c] = item.trim ? SWAP_DIR : SWAP_LOOKUP;
            end
          end
        end
        SWAP_LOOKUP: begin
          if (xlt_take && xlt_grant[c]) state_d[c] = SWAP_LOOKUP_WAIT;
        end
        SWAP_LOOKUP_WAIT, SWAP_CAS_WAIT: begin
          if (xlt_rebuild_rsp_valid && xlt_answer_ctx == CONTEXT_W'(c)) begin
            if (state_q[c] == SWAP_CAS_WAIT && xlt_rebuild_rsp.cas_ok) begin
              state_d[c] = SWAP_FREE;
            end else begin
              // A lost swap is judged again against the entry that beat it
              entry_d[c]  = arrived_entry;
              entry_en[c] = 1'b1;
              entry_known = 1'b1;
            end
          end
        end
        SWAP_DIR, SWAP_TABLE, SWAP_CHOSEN: begin
          if (fetch_take && fetch_grant[c]) state_d[c] = SWAP_FETCH_WAIT;
        end
        SWAP_FACTS: begin
          if (facts_grant_valid && facts_grant[c]) state_d[c] = SWAP_FACTS_WAIT;
        end
        SWAP_FACTS_WAIT: begin
          if (facts_answer_q && facts_answer_ctx_q == CONTEXT_W'(c)) begin
            facts_index_d[c]  = facts_answer.index;
            reused_d[c]       = facts_answer.reused;
            closed_d[c]       = facts_answer.closed;
            facts_index_en[c] = 1'b1;
            if (facts_answer.erased) begin
              if (for_stamp_q[c]) begin
                stamp_d[c]  = start_stamp;
                stamp_en[c] = 1'b1;
                stamp_found = 1'b1;
              end else begin
                target_ok_d[c] = 1'b1;
                target_en[c] = 1'b1;
                target_d[c] = erased_target;
                target_found = 1'b1;
                uncounted_d[c] = 1'b1;
              end
            end else if (facts_answer.scanned || for_stamp_q[c]) begin
              state_d[c] = facts_answer.scanned ? SWAP_TABLE : SWAP_FLASH;
            end else if (item_q[c].trim ||
                         (stamp_known_q[c] && item_q[c].version > stamp_q[c])) begin
              // A slot outside the scan was programmed before the start record, so its write is
              // no newer than the stamp, and a trim or token above the stamp wins without a read
              target_ok_d[c] = 1'b1;
              target_en[c] = 1'b1;
              target_d[c] = erased_target;
              target_found = 1'b1;
              uncounted_d[c] = 1'b0;
            end else if (!stamp_known_q[c]) begin
              state_d[c] = SWAP_DIR;
            end else begin
              state_d[c] = SWAP_FLASH;
            end
          end
        end
        SWAP_FLASH: begin
          if (flash_take && flash_grant[c]) state_d[c] = SWAP_FETCH_WAIT;
        end
        SWAP_FETCH_WAIT: begin
          if (directory_back) begin
            // A page that the replay leaves unmapped changed only after the start record, so it
            // takes stamp 0. A lost page, and a copy that cannot be read as a map-page copy, take
            // the stamp of the start record.
            if (fetch_word[31] == 1'b0 && mm_entry_is_ppa(entry_t'(fetch_word))) begin
              fetch_ppa_d[c] = ppa_t'(fetch_word);
              fetch_ppa_en[c] = 1'b1;
              for_stamp_d[c] = 1'b1;
              state_d[c] = SWAP_FACTS;
            end else begin
              stamp_d[c]  = entry_t'(fetch_word) == MM_ENTRY_UNC ? start_stamp : '0;
              stamp_en[c] = 1'b1;
              stamp_found = 1'b1;
            end
          end else if (token_back && for_chosen_q[c]) begin
            // A zero entry means that the step kept the copy the replay names. A token newer than
            // the chosen copy is judged as over a slot of another LPN.
            chosen_stamp = (found == FOUND_TOKEN && found_token.kind == TOKEN_MAP &&
                            found_token.id == lpn_t'(mm_lpn_mpn(item_q[c].lpn))) ?
                found_token.version : stamp_q[c];
            for_chosen_d[c] = 1'b0;
            if (item_q[c].trim) begin
              chosen_d   = chosen_stamp;
              chosen_en  = 1'b1;
              state_d[c] = SWAP_TRIM_JUDGE;
            end else begin
              if (item_q[c].version > chosen_stamp) begin
                target_ok_d[c] = 1'b1;
                target_en[c] = 1'b1;
                target_d[c] = erased_target;
              end
              state_d[c] = SWAP_JUDGE;
            end
          end else if (token_back) begin
            if (for_stamp_q[c]) begin
              stamp_d[c] = (found == FOUND_TOKEN && found_token.kind == TOKEN_MAP) ?
                  found_token.version : start_stamp;
              stamp_en[c] = 1'b1;
              stamp_found = 1'b1;
            end else begin
              // An unreadable slot of a superblock erased in the replay and opened again, and
              // still open at the cut, is taken as a slot of another LPN (DR-20). A map-page copy
              // can name it only from the fill before the erase, because a program that the cut
              // stopped never had its swap.
              slot_facts = '{
                  scanned: 1'b1,
                  erased: 1'b0,
                  reused: reused_q[c],
                  closed: closed_q[c],
                  index: '0
              };
              target_ok_d[c] = found != FOUND_UNREAD ||
                  mm_rebuild_reused_other(slot_facts, found_status);
              target_en[c] = 1'b1;
              target_d[c] = found == FOUND_TOKEN ? found_token : erased_target;
              target_found = 1'b1;
              uncounted_d[c] = mm_rebuild_uncounted(slot_facts, found_status, found_token,
                                                    item_q[c].lpn);
            end
          end
        end
        SWAP_JUDGE: begin
          if (judge_take && judge_grant[c]) state_d[c] = SWAP_JUDGE_WAIT;
        end
        SWAP_JUDGE_WAIT: begin
          if (verdict_valid && verdict_ctx == CONTEXT_W'(c)) begin
            state_d[c] = verdict.verdict == VERDICT_KEEP ? SWAP_FREE : SWAP_CAS;
          end
        end
        SWAP_TRIM_JUDGE: begin
          state_d[c] = trim_wins(item_q[c], entry_q[c], target_ok_q[c], target_q[c], chosen_q) ?
              SWAP_CAS : SWAP_FREE;
        end
        SWAP_CAS: begin
          if (xlt_take && xlt_grant[c]) state_d[c] = SWAP_CAS_WAIT;
        end
        default: begin
          state_d[c] = SWAP_FREE;
        end
      endcase

      // NEXT STEP
      // An entry with a PPA needs the token of its slot, and one without needs the stamp of the
      // map-page copy. A trim goes on only while it is newer than that stamp, and a map-page mark
      // also when it equals it.
      if (entry_known) begin
        if (mm_entry_is_ppa(arrived_entry)) begin
          fetch_ppa_d[c] = arrived_entry.value;
          fetch_ppa_en[c] = 1'b1;
          for_stamp_d[c] = 1'b0;
          state_d[c] = SWAP_FACTS;
        end else if (!stamp_known_q[c] && !arrived_entry.wb) begin
          state_d[c] = SWAP_DIR;
        end else begin
          state_d[c] = item_q[c].trim ? SWAP_TRIM_JUDGE : SWAP_JUDGE;
        end
      end
      if (stamp_found) begin
        stamp_known_d[c] = 1'b1;
        for_stamp_d[c]   = 1'b0;
        if (item_q[c].trim) trim_stamp_found = 1'b1;
        if (item_q[c].trim) begin
          state_d[c] = (item_q[c].version > stamp_d[c] ||
                        (item_q[c].page && item_q[c].version == stamp_d[c])) ? SWAP_LOOKUP :
              SWAP_FREE;
        end else if (mm_entry_is_ppa(entry_q[c])) begin
          // A token whose entry names a slot outside the scan asks for the stamp first
          fetch_ppa_d[c] = entry_q[c].value;
          fetch_ppa_en[c] = 1'b1;
          state_d[c] = SWAP_FACTS;
        end else begin
          state_d[c] = SWAP_JUDGE;
        end
      end
      // An unreadable slot needs the stamp of the chosen copy, and a token asks for the stamp of
      // the replayed copy first, for a page whose chosen entry is zero
      if (target_found) begin
        if (target_ok_d[c]) begin
          state_d[c] = item_q[c].trim ? SWAP_TRIM_JUDGE : SWAP_JUDGE;
        end else if (!stamp_known_q[c]) begin
          state_d[c] = SWAP_DIR;
        end else begin
          for_chosen_d[c] = 1'b1;
          state_d[c] = SWAP_CHOSEN;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        state_q[c] <= SWAP_FREE;
        stamp_known_q[c] <= 1'b0;
        for_stamp_q[c] <= 1'b0;
        for_chosen_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        state_q[c] <= state_d[c];
        stamp_known_q[c] <= stamp_known_d[c];
        for_stamp_q[c] <= for_stamp_d[c];
        for_chosen_q[c] <= for_chosen_d[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (item_en[c]) item_q[c] <= item_d[c];
      if (entry_en[c]) entry_q[c] <= entry_d[c];
      if (stamp_en[c]) stamp_q[c] <= stamp_d[c];
      if (fetch_ppa_en[c]) fetch_ppa_q[c] <= fetch_ppa_d[c];
      if (target_en[c]) begin
        target_ok_q[c] <= target_ok_d[c];
        target_q[c] <= target_d[c];
      end
      if (facts_index_en[c]) begin
        facts_index_q[c] <= facts_index_d[c];
        reused_q[c] <= reused_d[c];
        closed_q[c] <= closed_d[c];
      end
      if (target_en[c]) uncounted_q[c] <= uncounted_d[c];
    end
    if (chosen_en) chosen_q <= chosen_d;
  end

endmodule
