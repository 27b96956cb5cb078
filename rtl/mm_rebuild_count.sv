// Recount of the block valid counts from the rebuilt map, one window of blocks per pass.
module mm_rebuild_count
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned WINDOW = 65536,  // block counters held on chip
    parameter int unsigned LOOKUPS = MM_XLT_CREDITS_GC,  // lookups in flight
    parameter int unsigned READ_ID = 68,
    parameter int unsigned WRITE_ID = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] dir_base,
    input logic [MM_DRAM_ADDR_W-1:0] blk_base,
    input logic [MM_DRAM_ADDR_W-1:0] token_base,

    input  logic start,
    output logic busy,
    output logic done,
    output logic facts_done,  // the superblock states are read, and the probe may take the port

    output logic        sb_read_valid,
    output sb_t         sb_read,
    input  rebuild_sb_t sb_state,
    input  logic        sb_erased,

    output logic     rebuild_xlt_req_valid,
    input  logic     rebuild_xlt_req_ready,
    output xlt_req_t rebuild_xlt_req,
    input  logic     xlt_rebuild_rsp_valid,
    // Only the entry of a lookup answer, the id and data of a read beat and the id of a write
    // answer are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  xlt_rsp_t xlt_rebuild_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_b_t dram_rebuild_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned BLOCKS = SUPERBLOCKS * DIES * PLANES;
  localparam int unsigned WINDOW_BLOCKS = (WINDOW < BLOCKS) ? WINDOW : BLOCKS;
  localparam int unsigned WINDOW_W = mm_log2(WINDOW_BLOCKS);
  localparam int unsigned PASSES = BLOCKS / WINDOW_BLOCKS;
  localparam int unsigned PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam int unsigned LINE_ENTRIES = MM_DRAM_DATA_W / 64;
  localparam int unsigned WORDS = WINDOW_BLOCKS / LINE_ENTRIES;
  localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned LANE_W = $clog2(LINE_ENTRIES);
  localparam int unsigned COUNT_W = 11;  // valid field, bits 63:53 of an entry
  localparam int unsigned COUNT_LSB = 53;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned DIR_PER_BEAT = MM_DRAM_DATA_W / MM_ENTRY_W;
  localparam int unsigned DIR_BEATS = (MAP_PAGES + DIR_PER_BEAT - 1) / DIR_PER_BEAT;
  localparam int unsigned BURST = 16;  // beats, one 512-byte block
  localparam int unsigned BUFFER = 16;  // beats read ahead
  localparam int unsigned BUFFER_W = $clog2(BUFFER + 1);
  localparam int unsigned LOOKUP_W = $clog2(LOOKUPS + 1);
  localparam int unsigned WRITES_MAX = 64;  // block-table writes in flight
  localparam int unsigned WRITES_W = $clog2(WRITES_MAX + 2);
  localparam int unsigned CLEAR_W = WORD_W + 1;
  localparam int unsigned SLOT_BITS = MM_SLOT_W + PLANE_W + DIE_W + PAGE_W;  // slot in superblock
  localparam int unsigned SB_INDEX_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1;
  localparam int unsigned QUEUE_W = (LOOKUPS > 1) ? $clog2(LOOKUPS) : 1;
  localparam int unsigned QUEUE = 1 << QUEUE_W;  // checked entries, one per lookup credit
  localparam int unsigned TOKEN_READS = 16;  // token-table reads in flight
  localparam int unsigned TOKEN_READS_W = $clog2(TOKEN_READS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef count_t [LINE_ENTRIES-1:0] counter_word_t;

  typedef enum logic [2:0] {
    COUNT_IDLE      = 3'd0,
    COUNT_CLEAR     = 3'd1,
    COUNT_DIRECTORY = 3'd2,
    COUNT_LOOKUP    = 3'd3,
    COUNT_DRAIN     = 3'd4,
    COUNT_WRITE     = 3'd5,
    COUNT_DONE      = 3'd6,
    COUNT_FACTS     = 3'd7
  } count_state_e;

  typedef struct packed {
    logic [QUEUE_W-1:0] entry;
    logic [MM_DRAM_ADDR_W-1:0] offset;
  } token_read_t;

  typedef struct packed {
    logic [WORD_W-1:0] word;
    logic [LANE_W-1:0] lane;
    logic [2:0] amount;
  } increment_t;

  // Open outputs of the buffers, whose room is reserved before each read
  // verilator lint_off UNUSEDSIGNAL
  logic dir_fifo_in_ready;  // watched by the checker
  logic [BUFFER_W-1:0] dir_fifo_count;
  logic dir_fifo_almost_full;
  logic line_fifo_in_ready;  // watched by the checker
  logic [BUFFER_W-1:0] line_fifo_count;
  logic line_fifo_almost_full;
  logic token_fifo_in_ready;  // watched by the checker
  logic [$clog2(LOOKUPS+1)-1:0] token_fifo_count;
  logic token_fifo_almost_full;
  logic tag_valid;
  logic tag_in_ready;  // watched by the checker
  logic [TOKEN_READS_W-1:0] tag_count;
  logic tag_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  count_state_e state_q;
  logic beat_back;
  logic write_back;

  // Other steps share the port, so only answers with this unit's ids count
  assign beat_back  = dram_rebuild_r_valid && dram_rebuild_r.id == MM_DRAM_LID_W'(READ_ID);
  assign write_back = dram_rebuild_b_valid && dram_rebuild_b.id == MM_DRAM_LID_W'(WRITE_ID);

  logic [PASS_W-1:0] pass_q;
  logic [CLEAR_W-1:0] clear_q;
  logic state_clear;
  logic state_directory;
  logic state_lookup;
  logic state_write;
  logic state_facts;

  assign state_facts = state_q == COUNT_FACTS;
  assign state_clear = state_q == COUNT_CLEAR;
  assign state_directory = state_q == COUNT_DIRECTORY;
  assign state_lookup = state_q == COUNT_LOOKUP;
  assign state_write = state_q == COUNT_WRITE;

  // DIRECTORY READS
  logic [$clog2(DIR_BEATS+1)-1:0] dir_requested_q;
  logic [$clog2(DIR_BEATS+1)-1:0] dir_taken_q;
  logic [BUFFER_W-1:0] dir_reserved_q;  // beats requested and not yet unpacked
  logic [7:0] dir_burst;
  logic dir_ar_valid;
  logic dir_ar_take;
  logic dir_fifo_valid;
  logic dir_fifo_ready;
  logic [MM_DRAM_DATA_W-1:0] dir_fifo_data;
  logic [$clog2(DIR_PER_BEAT)-1:0] dir_index_q;
  logic [$clog2(MAP_PAGES+1)-1:0] dir_page_q;
  logic dir_entry_valid;
  entry_t dir_entry;
  logic dir_beat_done;

  always_comb begin
    logic [31:0] left;
    logic [31:0] to_block;
    left = 32'(DIR_BEATS) - 32'(dir_requested_q);
    to_block = 32'(BURST) - (32'(dir_requested_q) % 32'(BURST));
    dir_burst = 8'((left < to_block) ? left : to_block);
  end

  assign dir_ar_valid = state_directory && 32'(dir_requested_q) < 32'(DIR_BEATS) &&
      32'(dir_reserved_q) + 32'(dir_burst) <= 32'(BUFFER);

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BUFFER)
  ) u_dir_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_back && state_directory),
      .in_ready   (dir_fifo_in_ready),
      .in_data    (dram_rebuild_r.data),
      .out_valid  (dir_fifo_valid),
      .out_ready  (dir_fifo_ready),
      .out_data   (dir_fifo_data),
      .count      (dir_fifo_count),
      .almost_full(dir_fifo_almost_full)
  );

  assign dir_entry = dir_fifo_data[dir_index_q*MM_ENTRY_W+:MM_ENTRY_W];
  assign dir_entry_valid = dir_fifo_valid && 32'(dir_page_q) < 32'(MAP_PAGES);
  assign dir_beat_done = dir_fifo_valid && 32'(dir_index_q) == DIR_PER_BEAT - 1;
  assign dir_fifo_ready = dir_beat_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_requested_q <= '0;
      dir_taken_q <= '0;
      dir_reserved_q <= '0;
      dir_index_q <= '0;
      dir_page_q <= '0;
    end else if (!state_directory) begin
      dir_requested_q <= '0;
      dir_taken_q <= '0;
      dir_reserved_q <= '0;
      dir_index_q <= '0;
      dir_page_q <= '0;
    end else begin
      if (dir_ar_take) begin
        dir_requested_q <= dir_requested_q + ($bits(dir_requested_q))'(dir_burst);
      end
      dir_reserved_q <= dir_reserved_q + (dir_ar_take ? BUFFER_W'(dir_burst) : '0) -
          BUFFER_W'(dir_beat_done);
      if (dir_fifo_valid) begin
        dir_index_q <= dir_index_q + 1'b1;
        dir_page_q  <= dir_page_q + ($bits(dir_page_q))'(32'(dir_page_q) < 32'(MAP_PAGES));
      end
      if (dir_beat_done) begin
        dir_taken_q <= dir_taken_q + 1'b1;
      end
    end
  end

  // SUPERBLOCK FACTS
  // The erased and reused marks and the scan index of every superblock are read from the applier
  // once, before the probe takes its read port.
  logic [SB_INDEX_W:0] walk_sb_q;
  logic [SB_INDEX_W:0] walk_scanned_q;
  logic walk_answer_q;
  logic [SB_INDEX_W-1:0] walk_answer_sb_q;
  logic walk_finished;
  logic facts_rd_en;
  logic [SB_INDEX_W-1:0] facts_rd_addr;
  // A reused superblock is always scanned, so the scan bit is not read
  // verilator lint_off UNUSEDSIGNAL
  rebuild_sb_facts_t facts_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  assign sb_read_valid = state_facts && 32'(walk_sb_q) < SUPERBLOCKS;
  assign sb_read = sb_t'(walk_sb_q);
  assign walk_finished = 32'(walk_sb_q) == SUPERBLOCKS && !walk_answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sb_q <= '0;
      walk_scanned_q <= '0;
      walk_answer_q <= 1'b0;
    end else begin
      walk_answer_q <= sb_read_valid;
      if (!state_facts) begin
        walk_sb_q <= '0;
        walk_scanned_q <= '0;
      end else begin
        if (sb_read_valid) walk_sb_q <= walk_sb_q + 1'b1;
        if (walk_answer_q && sb_state.scan) walk_scanned_q <= walk_scanned_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sb_read_valid) walk_answer_sb_q <= SB_INDEX_W'(walk_sb_q);
  end

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(rebuild_sb_facts_t))
  ) u_facts (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (facts_rd_en),
      .rd_addr(facts_rd_addr),
      .rd_data(facts_rd_data),
      .wr_en  (walk_answer_q),
      .wr_addr(walk_answer_sb_q),
      .wr_data(mm_rebuild_facts(sb_state, sb_erased, sb_t'(walk_scanned_q)))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      facts_done <= 1'b0;
    end else begin
      facts_done <= state_facts && walk_finished;
    end
  end

  // LOOKUPS
  // A lookup holds its credit until its entry has been counted or dropped.
  logic [MM_LPN_W:0] lookup_lpn_q;
  logic [LOOKUP_W-1:0] lookup_flight_q;
  logic lookup_take;
  logic lookup_back;
  logic lookup_all_sent;
  logic [2:0] lookup_retired;

  assign lookup_all_sent = 32'(lookup_lpn_q) >= LOGICAL_PAGES;
  assign rebuild_xlt_req_valid = state_lookup && !lookup_all_sent && 32'(lookup_flight_q) < LOOKUPS;
  assign lookup_take = rebuild_xlt_req_valid && rebuild_xlt_req_ready;
  assign lookup_back = state_lookup && xlt_rebuild_rsp_valid && xlt_rebuild_rsp.op == XOP_LOOKUP;

  always_comb begin
    rebuild_xlt_req = '0;
    rebuild_xlt_req.op = XOP_LOOKUP;
    rebuild_xlt_req.src = REQ_GC;
    rebuild_xlt_req.lpn = lpn_t'(lookup_lpn_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_lpn_q <= '0;
      lookup_flight_q <= '0;
    end else begin
      if (!state_lookup) begin
        lookup_lpn_q <= '0;
      end else if (lookup_take) begin
        lookup_lpn_q <= lookup_lpn_q + 1'b1;
      end
      lookup_flight_q <= lookup_flight_q + LOOKUP_W'(lookup_take) - LOOKUP_W'(lookup_retired);
    end
  end

  // ENTRY CHECKS
  // An answer is registered, and an entry of this pass reads the facts of its superblock. An entry
  // in a superblock erased in the replay is dropped. One in a superblock opened again after its
  // erase counts only when the token-table entry of its slot holds a token of its LPN, because a
  // map-page copy from before the erase can still name the slot, or when the slot cannot be read
  // and the superblock was closed again. The entries leave a queue in lookup order, each once its
  // token is known.
  logic answer_valid_q;
  ppa_t answer_ppa_q;
  lpn_t answer_lpn_q;
  logic answer_in_pass;
  logic check_valid_q;
  ppa_t check_ppa_q;
  lpn_t check_lpn_q;
  logic check_drop;
  logic check_needs_token;

  function automatic logic in_pass(ppa_t ppa, logic [PASS_W-1:0] pass);
    logic [31:0] superblock;
    logic [31:0] block;
    superblock = 32'(ppa) >> (MM_SLOT_W + PLANE_W + DIE_W + PAGE_W);
    block = (superblock << (DIE_W + PLANE_W)) |
        ((32'(ppa) >> MM_SLOT_W) & ((32'd1 << (DIE_W + PLANE_W)) - 1));
    return superblock < SUPERBLOCKS && (PASSES == 1 || PASS_W'(block >> WINDOW_W) == pass);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      check_valid_q  <= 1'b0;
    end else begin
      answer_valid_q <= lookup_back && mm_entry_is_ppa(xlt_rebuild_rsp.entry);
      check_valid_q  <= answer_in_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_back) begin
      answer_ppa_q <= xlt_rebuild_rsp.entry.value;
      answer_lpn_q <= xlt_rebuild_rsp.lpn;
    end
    if (answer_in_pass) begin
      check_ppa_q <= answer_ppa_q;
      check_lpn_q <= answer_lpn_q;
    end
  end

  assign answer_in_pass = answer_valid_q && in_pass(answer_ppa_q, pass_q);
  assign facts_rd_en = answer_in_pass;
  assign facts_rd_addr = SB_INDEX_W'(32'(answer_ppa_q) >> SLOT_BITS);
  assign check_drop = check_valid_q && facts_rd_data.erased;
  assign check_needs_token = check_valid_q && facts_rd_data.reused;

  // Queue of checked entries
  logic [QUEUE_W:0] queue_head_q;
  logic [QUEUE_W:0] queue_tail_q;
  ppa_t queue_ppa_q[QUEUE];
  lpn_t queue_lpn_q[QUEUE];
  logic [QUEUE-1:0] queue_wait_q;  // token not back yet
  logic [QUEUE-1:0] queue_counts_q;
  logic [QUEUE-1:0] queue_closed_q;  // the reused superblock was closed again
  logic queue_push;
  logic queue_pop;
  logic [QUEUE_W-1:0] head_entry;
  logic [QUEUE_W-1:0] tail_entry;

  assign head_entry = QUEUE_W'(queue_head_q);
  assign tail_entry = QUEUE_W'(queue_tail_q);
  assign queue_push = check_valid_q && !check_drop;
  assign queue_pop = queue_head_q != queue_tail_q && !queue_wait_q[head_entry];

  assign lookup_retired = 3'(lookup_back && !mm_entry_is_ppa(xlt_rebuild_rsp.entry)) +
      3'(answer_valid_q && !answer_in_pass) + 3'(check_drop) + 3'(queue_pop);

  // Token reads
  logic token_fifo_valid;
  logic token_fifo_ready;
  token_read_t token_fifo_data;
  token_read_t token_request;
  logic token_ar_valid_q;
  logic [MM_DRAM_ADDR_W-1:0] token_ar_addr_q;
  logic token_ar_take;
  logic [TOKEN_READS_W-1:0] token_reads_q;
  logic token_back;
  logic [QUEUE_W-1:0] token_entry;
  // Bits 127:84 of a token-table entry are zero
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] token_half;
  // verilator lint_on UNUSEDSIGNAL
  logic token_counts;

  assign token_request = '{
          entry: tail_entry,
          offset: MM_DRAM_ADDR_W'({facts_rd_data.index, check_ppa_q[SLOT_BITS-1:1], 5'd0})
      };

  mm_fifo #(
      .WIDTH($bits(token_read_t)),
      .DEPTH(LOOKUPS)
  ) u_token_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (check_needs_token),
      .in_ready   (token_fifo_in_ready),
      .in_data    (token_request),
      .out_valid  (token_fifo_valid),
      .out_ready  (token_fifo_ready),
      .out_data   (token_fifo_data),
      .count      (token_fifo_count),
      .almost_full(token_fifo_almost_full)
  );

  assign token_fifo_ready = token_fifo_valid && (!token_ar_valid_q || token_ar_take) &&
      32'(token_reads_q) < TOKEN_READS;
  assign token_ar_take = token_ar_valid_q && rebuild_dram_ar_ready;
  assign token_back = beat_back && state_lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_ar_valid_q <= 1'b0;
      token_reads_q <= '0;
    end else begin
      if (token_fifo_ready) begin
        token_ar_valid_q <= 1'b1;
      end else if (token_ar_take) begin
        token_ar_valid_q <= 1'b0;
      end
      token_reads_q <= token_reads_q + TOKEN_READS_W'(token_fifo_ready) -
          TOKEN_READS_W'(token_back);
    end
  end

  always_ff @(posedge clk) begin
    if (token_fifo_ready) begin
      token_ar_addr_q <= token_base + token_fifo_data.offset;
    end
  end

  // Reads of the one id return in order, so a tag queue names the entry of each answer
  mm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(TOKEN_READS)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (token_fifo_ready),
      .in_ready   (tag_in_ready),
      .in_data    (token_fifo_data.entry),
      .out_valid  (tag_valid),
      .out_ready  (token_back),
      .out_data   (token_entry),
      .count      (tag_count),
      .almost_full(tag_almost_full)
  );

  assign token_half = queue_ppa_q[token_entry][0] ? dram_rebuild_r.data[255:128] :
      dram_rebuild_r.data[127:0];
  assign token_counts = !mm_rebuild_uncounted(
      '{scanned: 1'b1, erased: 1'b0, reused: 1'b1, closed: queue_closed_q[token_entry], index: '0},
      fs_status_e'(token_half[$bits(token_t)+:3]),
      token_t'(token_half[$bits(token_t)-1:0]),
      queue_lpn_q[token_entry]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_wait_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
        queue_wait_q[tail_entry] <= check_needs_token;
      end
      if (token_back) begin
        queue_wait_q[token_entry] <= 1'b0;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_ppa_q[tail_entry] <= check_ppa_q;
      queue_lpn_q[tail_entry] <= check_lpn_q;
      queue_counts_q[tail_entry] <= !check_needs_token;
      queue_closed_q[tail_entry] <= facts_rd_data.closed;
    end
    if (token_back) begin
      queue_counts_q[token_entry] <= token_counts;
    end
  end

  // INCREMENTS
  // A response is registered before its window check. Every RAM input is driven straight from a
  // register, because the address and data nets fan out to all the macros, and the word read is
  // registered before the add. A read of the word being written returns the old word, so the three
  // writes that the read missed are forwarded, the newest first.
  logic source_valid_q;
  ppa_t source_ppa_q;
  logic [2:0] source_amount_q;
  logic read_valid_q;
  increment_t read_q;
  logic fetch_valid_q;
  increment_t fetch_q;
  logic add_valid_q;
  increment_t add_q;
  counter_word_t add_read_data_q;  // counter word as read from the RAM
  increment_t source_increment;
  logic source_counts;
  logic write_valid_q;  // counter RAM write port
  logic [WORD_W-1:0] write_word_q;
  counter_word_t write_data_q;
  logic [1:0] past_valid_q;  // writes of the two cycles before
  logic [1:0][WORD_W-1:0] past_word_q;
  counter_word_t [1:0] past_data_q;
  counter_word_t counter_read_data;
  counter_word_t counter_base;
  counter_word_t counter_sum;
  logic increments_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_valid_q <= 1'b0;
    end else begin
      source_valid_q <= (queue_pop && queue_counts_q[head_entry]) ||
          (state_directory && dir_entry_valid && mm_entry_is_ppa(dir_entry));
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      source_ppa_q <= queue_ppa_q[head_entry];
      source_amount_q <= 3'd1;
    end else if (state_directory && dir_entry_valid) begin
      source_ppa_q <= dir_entry.value;
      source_amount_q <= 3'd4;
    end
  end

  // A PPA counts in the pass whose window holds its block, and a superblock past the table counts
  // nowhere.
  always_comb begin
    logic [31:0] superblock;
    logic [31:0] block;
    superblock = 32'(source_ppa_q) >> (MM_SLOT_W + PLANE_W + DIE_W + PAGE_W);
    block = (superblock << (DIE_W + PLANE_W)) |
        ((32'(source_ppa_q) >> MM_SLOT_W) & ((32'd1 << (DIE_W + PLANE_W)) - 1));
    source_increment.word = WORD_W'(block >> LANE_W);
    source_increment.lane = LANE_W'(block);
    source_increment.amount = source_amount_q;
    source_counts = source_valid_q && superblock < SUPERBLOCKS &&
        (PASSES == 1 || PASS_W'(block >> WINDOW_W) == pass_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      fetch_valid_q <= 1'b0;
      add_valid_q   <= 1'b0;
      past_valid_q  <= '0;
    end else begin
      read_valid_q  <= source_counts;
      fetch_valid_q <= read_valid_q;
      add_valid_q   <= fetch_valid_q;
      past_valid_q  <= {past_valid_q[0], write_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (source_counts) begin
      read_q <= source_increment;
    end
    if (read_valid_q) begin
      fetch_q <= read_q;
    end
    if (fetch_valid_q) begin
      add_q <= fetch_q;
      add_read_data_q <= counter_read_data;
    end
    if (write_valid_q) begin
      past_word_q[0] <= write_word_q;
      past_data_q[0] <= write_data_q;
    end
    if (past_valid_q[0]) begin
      past_word_q[1] <= past_word_q[0];
      past_data_q[1] <= past_data_q[0];
    end
  end

  always_comb begin
    if (write_valid_q && write_word_q == add_q.word) begin
      counter_base = write_data_q;
    end else if (past_valid_q[0] && past_word_q[0] == add_q.word) begin
      counter_base = past_data_q[0];
    end else if (past_valid_q[1] && past_word_q[1] == add_q.word) begin
      counter_base = past_data_q[1];
    end else begin
      counter_base = add_read_data_q;
    end
    counter_sum = counter_base;
    counter_sum[add_q.lane] = counter_base[add_q.lane] + COUNT_W'(add_q.amount);
  end

  assign increments_empty = !source_valid_q && !read_valid_q && !fetch_valid_q && !add_valid_q &&
      !write_valid_q;

  // BLOCK-TABLE LINES
  // Each line of the window is read, takes the counts of its four blocks and is written back.
  // The counter word is read the cycle after the line leaves the buffer and cleared when its counts
  // are merged, ready for the next pass.
  logic [WORD_W:0] line_requested_q;
  logic [BUFFER_W-1:0] line_reserved_q;
  logic line_ar_valid;
  logic line_ar_take;
  logic line_fifo_valid;
  logic line_fifo_ready;
  logic line_pop;
  logic [MM_DRAM_DATA_W-1:0] line_fifo_data;
  logic [WORD_W:0] line_popped_q;
  logic merge_valid_q;
  logic merge_read_q;  // counter word read in this cycle
  logic merge_fresh_q;  // counts arrive from the counter RAM in this cycle
  logic [WORD_W-1:0] merge_word_q;
  logic [MM_DRAM_DATA_W-1:0] merge_line_q;
  logic aw_pending_q;
  logic w_pending_q;
  logic [MM_DRAM_ADDR_W-1:0] write_address_q;
  logic [MM_DRAM_DATA_W-1:0] write_line_q;
  logic [WRITES_W-1:0] writes_open_q;
  logic write_free;
  logic merge_leave;

  assign line_ar_valid = state_write && 32'(line_requested_q) < WORDS &&
      32'(line_reserved_q) < BUFFER && 32'(writes_open_q) < WRITES_MAX;

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BUFFER)
  ) u_line_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_back && state_write),
      .in_ready   (line_fifo_in_ready),
      .in_data    (dram_rebuild_r.data),
      .out_valid  (line_fifo_valid),
      .out_ready  (line_fifo_ready),
      .out_data   (line_fifo_data),
      .count      (line_fifo_count),
      .almost_full(line_fifo_almost_full)
  );

  assign write_free = !aw_pending_q && !w_pending_q;
  assign merge_leave = merge_valid_q && !merge_read_q && !merge_fresh_q && write_free;
  assign line_fifo_ready = !merge_valid_q || merge_leave;
  assign line_pop = line_fifo_valid && line_fifo_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_requested_q <= '0;
      line_reserved_q <= '0;
      line_popped_q <= '0;
      merge_valid_q <= 1'b0;
      merge_read_q <= 1'b0;
      merge_fresh_q <= 1'b0;
      aw_pending_q <= 1'b0;
      w_pending_q <= 1'b0;
      writes_open_q <= '0;
    end else begin
      if (!state_write) begin
        line_requested_q <= '0;
        line_popped_q <= '0;
      end else begin
        if (line_ar_take) begin
          line_requested_q <= line_requested_q + 1'b1;
        end
        if (line_pop) begin
          line_popped_q <= line_popped_q + 1'b1;
        end
      end
      line_reserved_q <= line_reserved_q + BUFFER_W'(line_ar_take) - BUFFER_W'(line_pop);
      if (line_pop) begin
        merge_valid_q <= 1'b1;
      end else if (merge_leave) begin
        merge_valid_q <= 1'b0;
      end
      merge_read_q  <= line_pop;
      merge_fresh_q <= merge_read_q;
      if (merge_leave) begin
        aw_pending_q <= 1'b1;
        w_pending_q  <= 1'b1;
      end else begin
        if (rebuild_dram_aw_ready) aw_pending_q <= 1'b0;
        if (rebuild_dram_w_ready) w_pending_q <= 1'b0;
      end
      writes_open_q <= writes_open_q + WRITES_W'(rebuild_dram_aw_valid && rebuild_dram_aw_ready) -
          WRITES_W'(write_back);
    end
  end

  always_ff @(posedge clk) begin
    if (line_pop) begin
      merge_word_q <= WORD_W'(line_popped_q);
      merge_line_q <= line_fifo_data;
    end else if (merge_fresh_q) begin
      for (int lane = 0; lane < LINE_ENTRIES; lane++) begin
        merge_line_q[lane*64+COUNT_LSB+:COUNT_W] <= counter_read_data[lane];
      end
    end
    if (merge_leave) begin
      write_address_q <= blk_base + MM_DRAM_ADDR_W'({pass_q, merge_word_q, 5'd0});
      write_line_q <= merge_line_q;
    end
  end

  assign rebuild_dram_aw_valid = aw_pending_q;
  assign rebuild_dram_aw = '{id: MM_DRAM_LID_W'(WRITE_ID), addr: write_address_q, len: 8'd0};
  assign rebuild_dram_w_valid = w_pending_q;
  assign rebuild_dram_w = '{data: write_line_q, strb: '1, last: 1'b1};

  // COUNTER RAM
  // Read by the increments and by the line merge, written by the clear, the increments and the
  // merge. The phases never overlap. Every write goes through the write port registers, so the
  // clear and the merge writes land one cycle after their step.
  logic counter_rd_en_q;
  logic [WORD_W-1:0] counter_rd_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_rd_en_q <= 1'b0;
    end else begin
      counter_rd_en_q <= state_write ? line_pop : source_counts;
    end
  end

  always_ff @(posedge clk) begin
    if (state_write && line_pop) begin
      counter_rd_addr_q <= WORD_W'(line_popped_q);
    end else if (!state_write && source_counts) begin
      counter_rd_addr_q <= source_increment.word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (state_clear) begin
      write_valid_q <= 1'b1;
    end else if (state_write) begin
      write_valid_q <= merge_fresh_q;
    end else begin
      write_valid_q <= add_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_clear) begin
      write_word_q <= WORD_W'(clear_q);
      write_data_q <= '0;
    end else if (state_write && merge_fresh_q) begin
      write_word_q <= merge_word_q;
      write_data_q <= '0;
    end else if (add_valid_q) begin
      write_word_q <= add_q.word;
      write_data_q <= counter_sum;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(LINE_ENTRIES * COUNT_W)
  ) u_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (counter_rd_en_q),
      .rd_addr(counter_rd_addr_q),
      .rd_data(counter_read_data),
      .wr_en  (write_valid_q),
      .wr_addr(write_word_q),
      .wr_data(write_data_q)
  );

  // READ PORT
  // Token reads, directory bursts and line reads belong to different phases and share the one id.
  assign rebuild_dram_ar_valid = dir_ar_valid || line_ar_valid || token_ar_valid_q;
  assign dir_ar_take = dir_ar_valid && rebuild_dram_ar_ready;
  assign line_ar_take = line_ar_valid && rebuild_dram_ar_ready;

  always_comb begin
    rebuild_dram_ar = '0;
    rebuild_dram_ar.id = MM_DRAM_LID_W'(READ_ID);
    if (state_directory) begin
      rebuild_dram_ar.addr = dir_base + MM_DRAM_ADDR_W'(32'(dir_requested_q) * 32);
      rebuild_dram_ar.len  = dir_burst - 8'd1;
    end else if (state_lookup) begin
      rebuild_dram_ar.addr = token_ar_addr_q;
    end else begin
      rebuild_dram_ar.addr = blk_base + MM_DRAM_ADDR_W'({pass_q, WORD_W'(line_requested_q), 5'd0});
    end
  end

  // SEQUENCE
  logic write_finished;

  assign write_finished = 32'(line_popped_q) == WORDS && !merge_valid_q && write_free &&
      writes_open_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COUNT_IDLE;
      pass_q  <= '0;
      clear_q <= '0;
    end else begin
      unique case (state_q)
        COUNT_IDLE, COUNT_DONE: begin
          if (start) begin
            state_q <= COUNT_FACTS;
            pass_q  <= '0;
            clear_q <= '0;
          end
        end
        COUNT_FACTS: begin
          if (walk_finished) begin
            state_q <= COUNT_CLEAR;
          end
        end
        COUNT_CLEAR: begin
          clear_q <= clear_q + 1'b1;
          if (32'(clear_q) == WORDS - 1) begin
            state_q <= COUNT_LOOKUP;
          end
        end
        // The directory is read after the lookups, because a map fill that reads uncorrectable
        // during them swaps its entry to the lost-page marker
        COUNT_LOOKUP: begin
          if (lookup_all_sent && lookup_flight_q == '0 && !lookup_back) begin
            state_q <= COUNT_DIRECTORY;
          end
        end
        COUNT_DIRECTORY: begin
          if (32'(dir_taken_q) == DIR_BEATS) begin
            state_q <= COUNT_DRAIN;
          end
        end
        COUNT_DRAIN: begin
          if (increments_empty) begin
            state_q <= COUNT_WRITE;
          end
        end
        COUNT_WRITE: begin
          if (write_finished) begin
            if (32'(pass_q) == PASSES - 1) begin
              state_q <= COUNT_DONE;
            end else begin
              state_q <= COUNT_LOOKUP;
              pass_q  <= pass_q + 1'b1;
            end
          end
        end
        default: begin
          state_q <= COUNT_IDLE;
        end
      endcase
    end
  end

  assign busy = state_q != COUNT_IDLE && state_q != COUNT_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= state_write && write_finished && 32'(pass_q) == PASSES - 1;
    end
  end

endmodule
