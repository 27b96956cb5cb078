// Runs the steps of the rebuild after a power cut and holds the block while it runs.
module mm_rebuild
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned CACHE_SLOTS = MM_CACHE_SLOTS,
    parameter int unsigned BEATS = 128  // journal beats read ahead
) (
    input logic clk,
    input logic rst_n,

    // Only the enable, the journal, the set bits of the map cache and the directory and
    // block-table bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MM_DRAM_ADDR_W-1:0] rebuild_base,  // 4 KiB aligned

    input  logic            csr_rebuild_start,
    output logic            rebuild_csr_busy,
    output logic            rebuild_csr_done,
    output rebuild_result_t rebuild_csr_result,
    output logic            rebuild_busy,
    output logic            rebuild_ckpt_lent,           // client 6 writes belong to the rebuild
    output logic            rebuild_mshr_hold,           // no write-back may start
    output logic            rebuild_mshr_writeback,
    input  logic            mshr_rebuild_writeback_done,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    input  dram_r_t dram_rebuild_r,
    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid,
    input  dram_b_t dram_rebuild_b,

    output logic             rebuild_sched_read_valid,
    input  logic             rebuild_sched_read_ready,
    output flash_read_t      rebuild_sched_read,
    input  logic             sched_rebuild_read_done_valid,
    input  flash_read_done_t sched_rebuild_read_done,
    output logic             rebuild_xlt_req_valid,
    input  logic             rebuild_xlt_req_ready,
    output xlt_req_t         rebuild_xlt_req,
    input  logic             xlt_rebuild_rsp_valid,
    input  xlt_rsp_t         xlt_rebuild_rsp,

    output logic rebuild_gtd_format,
    input  logic gtd_rebuild_format_done,
    output logic rebuild_blk_format,
    input  logic blk_rebuild_format_done,

    input  logic        blk_rebuild_sb_read_valid,
    input  sb_t         blk_rebuild_sb_read,
    output rebuild_sb_t rebuild_blk_sb_state,
    output logic        rebuild_blk_sb_erased,      // every block read erased, with the state

    output logic rebuild_blk_load,
    input  logic blk_rebuild_load_done,

    output logic          rebuild_ckpt_head_set,
    output rebuild_head_t rebuild_ckpt_head,

    output logic     rebuild_xlt_version_set,
    output version_t rebuild_xlt_version,

    output logic rebuild_xlt_wb_versions,
    output logic rebuild_sched_table
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
  localparam int unsigned BLK_SLOTS = (SUPERBLOCKS * DIES * PLANES * 8 + 4095) / 4096;
  localparam int unsigned SLOT_BITS = $clog2(PAGES_PER_BLOCK * DIES * PLANES * 4);
  localparam int unsigned SB_ADDR_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1;
  localparam int unsigned COUNT_W = $clog2(SUPERBLOCKS + 1);
  localparam int unsigned MAP_COUNT_W = SB_ADDR_W + SLOT_BITS;
  localparam int unsigned FRAMES_SIZE = 1 << 20;  // read frames ahead of the token table
  localparam int unsigned ROUNDED_W = MM_JOURNAL_SIZE_W - 12 + 1;
  localparam int unsigned SET_W = mm_log2(CACHE_SLOTS / MM_CACHE_WAYS);

  // DRAM ids of the steps
  localparam int unsigned APPLY_READ_ID = MM_REBUILD_READ_ID;
  localparam int unsigned MAPS_READ_ID = MM_REBUILD_READ_ID + 1;
  localparam int unsigned STREAM_READ_ID = MM_REBUILD_READ_ID + 2;
  localparam int unsigned FETCH_READ_ID = MM_REBUILD_READ_ID + 3;
  localparam int unsigned COUNT_READ_ID = MM_REBUILD_READ_ID + 4;
  localparam int unsigned COPY_READ_ID = MM_REBUILD_READ_ID + 5;
  localparam int unsigned PROBE_READ_ID = MM_REBUILD_READ_ID + 6;
  localparam int unsigned APPLY_WRITE_ID = 0;
  localparam int unsigned SCAN_WRITE_ID = 1;
  localparam int unsigned MAPS_WRITE_ID = 2;
  localparam int unsigned COUNT_WRITE_ID = 3;
  localparam int unsigned COPY_WRITE_ID = 4;
  localparam int unsigned IMAGE_WRITE_ID = 5;

  // The journal side reads with id 0, and every other reader must be told apart from it and from
  // the rest by its answer id alone
  if (APPLY_READ_ID == 0 || PROBE_READ_ID >= (1 << MM_DRAM_LID_W)) begin : g_read_ids
    $error(
        "rebuild read ids %0d to %0d do not fit beside the journal id 0",
        APPLY_READ_ID,
        PROBE_READ_ID
    );
  end

  typedef enum logic [3:0] {
    REBUILD_IDLE     = 4'd0,
    REBUILD_START    = 4'd1,
    REBUILD_REPLAY   = 4'd2,   // image load and journal replay
    REBUILD_SCAN     = 4'd3,   // token scan
    REBUILD_MAPS     = 4'd4,   // map-page tokens into the directory
    REBUILD_COPY     = 4'd5,   // directory copy for the swaps
    REBUILD_HANDOVER = 4'd6,   // journal head and version counter
    REBUILD_COUNT    = 4'd7,   // recount of the valid counts
    REBUILD_LOAD     = 4'd8,   // load of mm_blk
    REBUILD_SWAP     = 4'd9,   // token and trim swaps
    REBUILD_DONE     = 4'd10,
    REBUILD_CLEAN    = 4'd11   // write-back of every dirty map page
  } rebuild_state_e;

  rebuild_state_e state_q;
  logic start_taken;
  logic done_q;
  rebuild_result_t result_q;

  // Journal side
  logic journal_start;
  logic journal_busy;
  logic journal_done;
  rebuild_result_t journal_result;
  logic replay_valid;
  logic replay_ready;
  rebuild_event_t replay_event;
  logic replay_root;
  ppa_t replay_image;
  pblock_t [MM_IMAGE_TABLE_SLOTS-1:0] replay_table_block;
  rebuild_head_t journal_head;
  logic scan_valid;
  logic scan_ready;
  sb_t scan_sb;
  logic journal_ar_valid;
  logic journal_ar_ready;
  dram_a_t journal_ar;
  logic journal_r_valid;

  // Applier
  // verilator lint_off UNUSEDSIGNAL
  logic apply_cleared;  // watched inside the applier
  // verilator lint_on UNUSEDSIGNAL
  journal_seq_t trim_count;
  logic apply_idle;
  logic apply_event_valid;
  logic apply_event_ready;
  logic apply_ar_valid;
  logic apply_ar_ready;
  dram_a_t apply_ar;
  logic apply_r_valid;
  logic apply_aw_valid;
  dram_a_t apply_aw;
  logic apply_w_valid;
  dram_w_t apply_w;
  logic apply_b_valid;
  logic apply_sb_read_valid;
  sb_t apply_sb_read;
  logic apply_swap_sb_erased;

  // Formats and image
  logic format_needed_q;
  logic format_started_q;
  logic gtd_formatted_q;
  logic blk_formatted_q;
  logic formatted;
  logic image_named;
  logic image_start_q;
  logic image_started_q;
  logic image_busy;
  logic image_error;
  logic image_table_lost;
  logic image_loaded;
  logic events_allowed;
  logic replay_finished;
  logic image_read_valid;
  flash_read_t image_read;
  logic image_aw_valid;
  dram_a_t image_aw;
  logic image_w_valid;
  dram_w_t image_w;
  logic replay_aw_valid;
  dram_a_t replay_aw;
  logic replay_w_valid;
  dram_w_t replay_w;
  logic image_kept;
  sb_t image_sb;
  rebuild_head_t journal_found_head;  // the journal side leaves the image fields at 0

  // Token scan
  logic scan_start_q;
  logic scan_busy;
  // verilator lint_off UNUSEDSIGNAL
  logic [COUNT_W-1:0] scan_count;  // the swaps count the scanned superblocks again
  // verilator lint_on UNUSEDSIGNAL
  logic [MM_DRAM_ADDR_W-1:0] map_base;
  logic [MAP_COUNT_W-1:0] map_count;
  version_t scan_version_max;
  logic scan_state_read_valid;
  sb_t scan_state_read;
  logic scan_read_valid;
  flash_read_t scan_read;
  logic scan_aw_valid;
  dram_a_t scan_aw;
  logic scan_w_valid;
  dram_w_t scan_w;
  logic scan_b_valid;
  logic index_read_valid;
  sb_t index_read;
  logic index_scanned;
  logic [SB_ADDR_W-1:0] index;

  // Map-page tokens
  logic maps_start_q;
  logic maps_busy;
  logic maps_dropped;
  logic maps_read_valid;
  flash_read_t maps_read;
  logic maps_ar_valid;
  dram_a_t maps_ar;
  logic maps_r_valid;
  logic maps_aw_valid;
  dram_a_t maps_aw;
  logic maps_w_valid;
  dram_w_t maps_w;
  logic maps_b_valid;

  // Directory copy
  logic copy_start_q;
  logic copy_busy;
  logic [MM_DRAM_ADDR_W-1:0] copy_base_q;
  logic copy_ar_valid;
  dram_a_t copy_ar;
  logic copy_aw_valid;
  dram_a_t copy_aw;
  logic copy_w_valid;
  dram_w_t copy_w;

  // Swaps
  logic swap_start_q;
  logic swap_busy;
  logic swap_dropped;
  // verilator lint_off UNUSEDSIGNAL
  logic swap_done;  // the sequence follows the busy output
  // verilator lint_on UNUSEDSIGNAL
  logic swap_sb_read_valid;
  sb_t swap_sb_read;
  logic swap_xlt_req_valid;
  xlt_req_t swap_xlt_req;
  logic swap_read_valid;
  flash_read_t swap_read;
  logic swap_ar_valid;
  dram_a_t swap_ar;

  // Probe of the superblocks that nothing names
  logic probe_busy;
  logic probe_state_read_valid;
  sb_t probe_state_read;
  logic probe_read_valid;
  flash_read_t probe_read;

  // Recount
  logic count_start_q;
  logic count_busy;
  // verilator lint_off UNUSEDSIGNAL
  logic count_done;  // the sequence follows the busy output
  logic count_facts_done;
  logic count_sb_read_valid;
  sb_t count_sb_read;
  // verilator lint_on UNUSEDSIGNAL
  logic count_xlt_req_valid;
  xlt_req_t count_xlt_req;
  logic count_ar_valid;
  logic count_ar_ready;
  dram_a_t count_ar;
  logic probe_ar_valid;
  logic probe_ar_ready;
  dram_a_t probe_ar;
  logic count_aw_valid;
  dram_a_t count_aw;
  logic count_w_valid;
  dram_w_t count_w;

  // Region
  logic [ROUNDED_W-1:0] journal_frames_q;
  logic [MM_DRAM_ADDR_W-1:0] frames_base_q;
  logic [MM_DRAM_ADDR_W-1:0] token_base_q;
  frame_t scratch;

  // Load and versions
  logic load_start_q;
  logic replay_version_valid_q;
  version_t replay_version_q;
  version_t replay_max_q;
  version_t seen_max_q;
  version_t next_version_q;
  version_t start_stamp_q;  // last version stamped before the start record
  logic start_seen_q;

  // SEQUENCE
  // A start is ignored while a rebuild runs or commands are enabled. An inconsistent journal
  // ends the rebuild after the replay, with nothing replayed and no step after it.
  assign start_taken = csr_rebuild_start && !cfg.enable &&
      (state_q == REBUILD_IDLE || state_q == REBUILD_DONE);
  assign formatted = gtd_formatted_q && blk_formatted_q;
  assign image_loaded = image_started_q && !image_start_q && !image_busy;
  assign replay_finished = !journal_busy && journal_done && apply_idle &&
      (!(format_needed_q || journal_result.empty) || formatted) &&
      (!image_started_q || image_loaded);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REBUILD_IDLE;
    end else begin
      unique case (state_q)
        REBUILD_IDLE, REBUILD_DONE: begin
          if (start_taken) begin
            state_q <= REBUILD_START;
          end
        end
        REBUILD_START: begin
          state_q <= REBUILD_REPLAY;
        end
        REBUILD_REPLAY: begin
          if (replay_finished) begin
            state_q <= journal_result.error ? REBUILD_DONE : REBUILD_SCAN;
          end
        end
        REBUILD_SCAN: begin
          if (!scan_start_q && !scan_busy) begin
            state_q <= REBUILD_COPY;
          end
        end
        REBUILD_COPY: begin
          if (!copy_start_q && !copy_busy) begin
            state_q <= REBUILD_MAPS;
          end
        end
        REBUILD_MAPS: begin
          if (!maps_start_q && !maps_busy) begin
            state_q <= REBUILD_HANDOVER;
          end
        end
        REBUILD_HANDOVER: begin
          state_q <= REBUILD_COUNT;
        end
        REBUILD_COUNT: begin
          if (!count_start_q && !count_busy && !probe_busy) begin
            state_q <= REBUILD_LOAD;
          end
        end
        REBUILD_LOAD: begin
          if (blk_rebuild_load_done) begin
            state_q <= REBUILD_SWAP;
          end
        end
        REBUILD_SWAP: begin
          if (!swap_start_q && !swap_busy) begin
            state_q <= REBUILD_CLEAN;
          end
        end
        REBUILD_CLEAN: begin
          if (mshr_rebuild_writeback_done) begin
            state_q <= REBUILD_DONE;
          end
        end
        default: begin
          state_q <= REBUILD_IDLE;
        end
      endcase
    end
  end

  assign journal_start = state_q == REBUILD_START;

  // Each step is started by a pulse in its first cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_start_q  <= 1'b0;
      maps_start_q  <= 1'b0;
      copy_start_q  <= 1'b0;
      swap_start_q  <= 1'b0;
      count_start_q <= 1'b0;
      load_start_q  <= 1'b0;
    end else begin
      scan_start_q  <= state_q == REBUILD_REPLAY && replay_finished && !journal_result.error;
      copy_start_q  <= state_q == REBUILD_SCAN && !scan_start_q && !scan_busy;
      maps_start_q  <= state_q == REBUILD_COPY && !copy_start_q && !copy_busy;
      count_start_q <= state_q == REBUILD_HANDOVER;
      load_start_q  <= state_q == REBUILD_COUNT && !count_start_q && !count_busy && !probe_busy;
      swap_start_q  <= state_q == REBUILD_LOAD && blk_rebuild_load_done;
    end
  end

  // FORMATS
  // A replay without a root or from a root that names no image, and a journal with no
  // acknowledged record, start from a formatted directory and block table. No event is applied
  // before both formats are answered.
  assign image_named = replay_image != MM_PPA_UNMAPPED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_needed_q  <= 1'b0;
      format_started_q <= 1'b0;
      gtd_formatted_q  <= 1'b0;
      blk_formatted_q  <= 1'b0;
    end else if (start_taken) begin
      format_needed_q  <= 1'b0;
      format_started_q <= 1'b0;
      gtd_formatted_q  <= 1'b0;
      blk_formatted_q  <= 1'b0;
    end else if (state_q == REBUILD_REPLAY) begin
      if ((replay_valid && (!replay_root || !image_named)) ||
          (!journal_busy && journal_done && journal_result.empty)) begin
        format_needed_q <= 1'b1;
      end
      if (format_needed_q) begin
        format_started_q <= 1'b1;
      end
      if (gtd_rebuild_format_done) begin
        gtd_formatted_q <= 1'b1;
      end
      if (blk_rebuild_format_done) begin
        blk_formatted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_gtd_format <= 1'b0;
      rebuild_blk_format <= 1'b0;
    end else begin
      rebuild_gtd_format <= state_q == REBUILD_REPLAY && format_needed_q && !format_started_q;
      rebuild_blk_format <= state_q == REBUILD_REPLAY && format_needed_q && !format_started_q;
    end
  end

  // IMAGE LOAD
  // The image is loaded once the journal side has found a root that names one, and no event is
  // applied before every slot has been answered. The first event is the start record of that
  // root, which gives the checkpoint number of the image tokens.
  // verilator lint_off UNUSEDSIGNAL
  journal_start_t replay_start;  // only the number is used here
  // verilator lint_on UNUSEDSIGNAL

  assign replay_start = journal_start_t'(replay_event.payload[$bits(journal_start_t)-1:0]);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_start_q   <= 1'b0;
      image_started_q <= 1'b0;
    end else if (start_taken) begin
      image_start_q   <= 1'b0;
      image_started_q <= 1'b0;
    end else begin
      image_start_q <= state_q == REBUILD_REPLAY && replay_valid && replay_root && image_named &&
          !image_started_q && !image_start_q;
      if (image_start_q) begin
        image_started_q <= 1'b1;
      end
    end
  end

  mm_rebuild_image #(
      .DIR_SLOTS    (DIR_SLOTS),
      .BLK_SLOTS    (BLK_SLOTS),
      .BLOCKS_PER_SB(DIES * PLANES),
      .WRITE_ID     (IMAGE_WRITE_ID)
  ) u_image (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (cfg.dir_base),
      .blk_base             (cfg.blk_base),
      .start                (image_start_q),
      .image                (replay_image),
      .image_sb             (image_sb),
      .number               (replay_start.number),
      .table_block          (replay_table_block),
      .busy                 (image_busy),
      .error                (image_error),
      .table_lost           (image_table_lost),
      .read_valid           (image_read_valid),
      .read_ready           (rebuild_sched_read_ready && state_q == REBUILD_REPLAY),
      .read                 (image_read),
      .done_valid           (sched_rebuild_read_done_valid && state_q == REBUILD_REPLAY),
      .done                 (sched_rebuild_read_done),
      .rebuild_dram_aw_valid(image_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready && state_q == REBUILD_REPLAY),
      .rebuild_dram_aw      (image_aw),
      .rebuild_dram_w_valid (image_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready && state_q == REBUILD_REPLAY),
      .rebuild_dram_w       (image_w),
      .dram_rebuild_b_valid (dram_rebuild_b_valid),
      .dram_rebuild_b       (dram_rebuild_b)
  );

  // The fills of lost image slots are written before the applier takes its first event
  assign replay_aw_valid = image_busy ? image_aw_valid : apply_aw_valid;
  assign replay_aw = image_busy ? image_aw : apply_aw;
  assign replay_w_valid = image_busy ? image_w_valid : apply_w_valid;
  assign replay_w = image_busy ? image_w : apply_w;

  // The superblock of the image stays out of the pool until the next root names another image
  assign image_kept = replay_root && image_named;
  assign image_sb = sb_t'(replay_image >> SLOT_BITS);

  always_comb begin
    journal_head = journal_found_head;
    journal_head.image_valid = image_kept;
    journal_head.image_sb = image_kept ? image_sb : '0;
  end

  assign events_allowed = state_q == REBUILD_REPLAY &&
      ((replay_root && image_named) ? image_loaded : formatted);
  assign apply_event_valid = replay_valid && events_allowed;
  assign replay_ready = apply_event_ready && events_allowed;

  // JOURNAL SIDE
  mm_rebuild_journal #(
      .BEATS(BEATS)
  ) u_journal (
      .clk                  (clk),
      .rst_n                (rst_n),
      .journal_base         (cfg.journal_base),
      .journal_size         (cfg.journal_size),
      .start                (journal_start),
      .busy                 (journal_busy),
      .done                 (journal_done),
      .result               (journal_result),
      .replay_valid         (replay_valid),
      .replay_ready         (replay_ready),
      .replay_event         (replay_event),
      .replay_root          (replay_root),
      .replay_image         (replay_image),
      .replay_table_block   (replay_table_block),
      .head                 (journal_found_head),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .rebuild_dram_ar_valid(journal_ar_valid),
      .rebuild_dram_ar_ready(journal_ar_ready),
      .rebuild_dram_ar      (journal_ar),
      .dram_rebuild_r_valid (journal_r_valid),
      .dram_rebuild_r       (dram_rebuild_r)
  );

  // REPLAY APPLIER
  mm_rebuild_apply #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_apply (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (cfg.dir_base),
      .blk_base             (cfg.blk_base),
      .rebuild_base         (rebuild_base),
      .clear                (journal_start),
      .cleared              (apply_cleared),
      .image_valid          (image_kept),
      .image_sb             (image_sb),
      .idle                 (apply_idle),
      .trim_count           (trim_count),
      .event_valid          (apply_event_valid),
      .event_ready          (apply_event_ready),
      .event_in             (replay_event),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .sb_read_valid        (apply_sb_read_valid),
      .sb_read              (apply_sb_read),
      .sb_state             (rebuild_blk_sb_state),
      .sb_erased            (apply_swap_sb_erased),
      .rebuild_dram_ar_valid(apply_ar_valid),
      .rebuild_dram_ar_ready(apply_ar_ready),
      .rebuild_dram_ar      (apply_ar),
      .dram_rebuild_r_valid (apply_r_valid),
      .dram_rebuild_r       (dram_rebuild_r),
      .rebuild_dram_aw_valid(apply_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready && state_q == REBUILD_REPLAY && !image_busy),
      .rebuild_dram_aw      (apply_aw),
      .rebuild_dram_w_valid (apply_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready && state_q == REBUILD_REPLAY && !image_busy),
      .rebuild_dram_w       (apply_w),
      .dram_rebuild_b_valid (apply_b_valid),
      .dram_rebuild_b       (dram_rebuild_b)
  );

  // REBUILD REGION
  // The read frames follow the trim list at the next 4 KiB boundary, and the token table
  // follows them. The settings do not change while a rebuild runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      journal_frames_q <= '0;
      frames_base_q <= '0;
      token_base_q <= '0;
    end else begin
      journal_frames_q <= ROUNDED_W'(cfg.journal_size[MM_JOURNAL_SIZE_W-1:12]) +
          ROUNDED_W'(cfg.journal_size[11:0] != '0);
      frames_base_q <= rebuild_base + (MM_DRAM_ADDR_W'(journal_frames_q) << 12);
      token_base_q <= frames_base_q + MM_DRAM_ADDR_W'(FRAMES_SIZE);
    end
  end

  assign scratch = frames_base_q[MM_DRAM_ADDR_W-1:12];

  // The directory copy follows the map-token list at the next 4 KiB boundary. The list is
  // complete when the scan ends, and the copy writes nothing before its first read returns.
  // The chosen copies of the map-page step follow the directory copy at the next 4 KiB boundary.
  localparam int unsigned CHOSEN_OFFSET = ((MAP_PAGES * 4 + 4095) / 4096) * 4096;

  logic [MM_DRAM_ADDR_W-1:0] list_end_q;
  logic [MM_DRAM_ADDR_W-1:0] chosen_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_end_q <= '0;
      copy_base_q <= '0;
      chosen_base_q <= '0;
    end else begin
      list_end_q <= map_base + (MM_DRAM_ADDR_W'(map_count) << 4);
      copy_base_q <= {
        list_end_q[MM_DRAM_ADDR_W-1:12] + (MM_DRAM_ADDR_W - 12)'(list_end_q[11:0] != '0), 12'h000
      };
      chosen_base_q <= copy_base_q + MM_DRAM_ADDR_W'(CHOSEN_OFFSET);
    end
  end

  // TOKEN SCAN
  mm_rebuild_scan #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS)
  ) u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .token_base           (token_base_q),
      .scratch              (scratch),
      .start                (scan_start_q),
      .busy                 (scan_busy),
      .scanned              (scan_count),
      .map_base             (map_base),
      .maps                 (map_count),
      .version_max          (scan_version_max),
      .state_read_valid     (scan_state_read_valid),
      .state_read           (scan_state_read),
      .state                (rebuild_blk_sb_state),
      .index_read_valid     (index_read_valid),
      .index_read           (index_read),
      .index_scanned        (index_scanned),
      .index                (index),
      .read_valid           (scan_read_valid),
      .read_ready           (rebuild_sched_read_ready && state_q == REBUILD_SCAN),
      .read                 (scan_read),
      .done_valid           (sched_rebuild_read_done_valid && state_q == REBUILD_SCAN),
      .done                 (sched_rebuild_read_done),
      .rebuild_dram_aw_valid(scan_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready && state_q == REBUILD_SCAN),
      .rebuild_dram_aw      (scan_aw),
      .rebuild_dram_w_valid (scan_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready && state_q == REBUILD_SCAN),
      .rebuild_dram_w       (scan_w),
      .dram_rebuild_b_valid (scan_b_valid)
  );

  // MAP-PAGE TOKENS
  mm_rebuild_maps #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES)
  ) u_maps (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (cfg.dir_base),
      .chosen_base          (chosen_base_q),
      .token_base           (token_base_q),
      .map_base             (map_base),
      .maps                 (map_count),
      .scratch              (scratch),
      .start                (maps_start_q),
      .busy                 (maps_busy),
      .dropped              (maps_dropped),
      .index_read_valid     (index_read_valid),
      .index_read           (index_read),
      .index_scanned        (index_scanned),
      .index                (index),
      .read_valid           (maps_read_valid),
      .read_ready           (rebuild_sched_read_ready && state_q == REBUILD_MAPS),
      .read                 (maps_read),
      .done_valid           (sched_rebuild_read_done_valid && state_q == REBUILD_MAPS),
      .done                 (sched_rebuild_read_done),
      .rebuild_dram_ar_valid(maps_ar_valid),
      .rebuild_dram_ar_ready(rebuild_dram_ar_ready && state_q == REBUILD_MAPS),
      .rebuild_dram_ar      (maps_ar),
      .dram_rebuild_r_valid (maps_r_valid),
      .dram_rebuild_r       (dram_rebuild_r),
      .rebuild_dram_aw_valid(maps_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready && state_q == REBUILD_MAPS),
      .rebuild_dram_aw      (maps_aw),
      .rebuild_dram_w_valid (maps_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready && state_q == REBUILD_MAPS),
      .rebuild_dram_w       (maps_w),
      .dram_rebuild_b_valid (maps_b_valid)
  );

  // TOKEN AND TRIM SWAPS
  // DIRECTORY COPY
  // The swaps judge each page against the copy that the replay names. A copy written after it
  // without a directory record, by a rebuild or by a write-back that the cut left unrecorded, can
  // hold only part of the swaps, so the copy of the directory is taken before the map-page step.
  mm_rebuild_copy #(
      .MAP_PAGES(MAP_PAGES),
      .READ_ID  (COPY_READ_ID),
      .WRITE_ID (COPY_WRITE_ID)
  ) u_copy (
      .clk                  (clk),
      .rst_n                (rst_n),
      .source_base          (cfg.dir_base),
      .copy_base            (copy_base_q),
      .start                (copy_start_q),
      .busy                 (copy_busy),
      .rebuild_dram_ar_valid(copy_ar_valid),
      .rebuild_dram_ar_ready(rebuild_dram_ar_ready && state_q == REBUILD_COPY),
      .rebuild_dram_ar      (copy_ar),
      .dram_rebuild_r_valid (dram_rebuild_r_valid),
      .dram_rebuild_r       (dram_rebuild_r),
      .rebuild_dram_aw_valid(copy_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready && state_q == REBUILD_COPY),
      .rebuild_dram_aw      (copy_aw),
      .rebuild_dram_w_valid (copy_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready && state_q == REBUILD_COPY),
      .rebuild_dram_w       (copy_w),
      .dram_rebuild_b_valid (dram_rebuild_b_valid),
      .dram_rebuild_b       (dram_rebuild_b)
  );

  // One map page of each set in use per pass
  logic [4:0] swap_window_bits;

  assign swap_window_bits = 32'(cfg.cache_set_bits) < SET_W ? cfg.cache_set_bits : 5'(SET_W);

  mm_rebuild_swap #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .STREAM_ID      (STREAM_READ_ID),
      .FETCH_ID       (FETCH_READ_ID)
  ) u_swap (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .dir_base                     (copy_base_q),
      .chosen_base                  (chosen_base_q),
      .rebuild_base                 (rebuild_base),
      .journal_base                 (cfg.journal_base),
      .journal_size                 (cfg.journal_size),
      .head_slot                    (journal_head.slot),
      .head_seq                     (journal_head.seq),
      .trim_count                   (trim_count),
      .window_bits                  (swap_window_bits),
      .start_stamp                  (start_stamp_q),
      .start                        (swap_start_q),
      .busy                         (swap_busy),
      .done                         (swap_done),
      .dropped                      (swap_dropped),
      .sb_read_valid                (swap_sb_read_valid),
      .sb_read                      (swap_sb_read),
      .sb_state                     (rebuild_blk_sb_state),
      .sb_erased                    (apply_swap_sb_erased),
      .rebuild_xlt_req_valid        (swap_xlt_req_valid),
      .rebuild_xlt_req_ready        (rebuild_xlt_req_ready && state_q == REBUILD_SWAP),
      .rebuild_xlt_req              (swap_xlt_req),
      .xlt_rebuild_rsp_valid        (xlt_rebuild_rsp_valid && state_q == REBUILD_SWAP),
      .xlt_rebuild_rsp              (xlt_rebuild_rsp),
      .rebuild_sched_read_valid     (swap_read_valid),
      .rebuild_sched_read_ready     (rebuild_sched_read_ready && state_q == REBUILD_SWAP),
      .rebuild_sched_read           (swap_read),
      .sched_rebuild_read_done_valid(sched_rebuild_read_done_valid && state_q == REBUILD_SWAP),
      .sched_rebuild_read_done      (sched_rebuild_read_done),
      .rebuild_dram_ar_valid        (swap_ar_valid),
      .rebuild_dram_ar_ready        (rebuild_dram_ar_ready && state_q == REBUILD_SWAP),
      .rebuild_dram_ar              (swap_ar),
      .dram_rebuild_r_valid         (dram_rebuild_r_valid && state_q == REBUILD_SWAP),
      .dram_rebuild_r               (dram_rebuild_r)
  );

  // RECOUNT
  mm_rebuild_count #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .READ_ID        (COUNT_READ_ID),
      .WRITE_ID       (COUNT_WRITE_ID)
  ) u_count (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (cfg.dir_base),
      .blk_base             (cfg.blk_base),
      .token_base           (token_base_q),
      .start                (count_start_q),
      .busy                 (count_busy),
      .done                 (count_done),
      .facts_done           (count_facts_done),
      .sb_read_valid        (count_sb_read_valid),
      .sb_read              (count_sb_read),
      .sb_state             (rebuild_blk_sb_state),
      .sb_erased            (apply_swap_sb_erased),
      .rebuild_xlt_req_valid(count_xlt_req_valid),
      .rebuild_xlt_req_ready(rebuild_xlt_req_ready && state_q == REBUILD_COUNT),
      .rebuild_xlt_req      (count_xlt_req),
      .xlt_rebuild_rsp_valid(xlt_rebuild_rsp_valid && state_q == REBUILD_COUNT),
      .xlt_rebuild_rsp      (xlt_rebuild_rsp),
      .rebuild_dram_ar_valid(count_ar_valid),
      .rebuild_dram_ar_ready(count_ar_ready),
      .rebuild_dram_ar      (count_ar),
      .dram_rebuild_r_valid (dram_rebuild_r_valid && state_q == REBUILD_COUNT),
      .dram_rebuild_r       (dram_rebuild_r),
      .rebuild_dram_aw_valid(count_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready && state_q == REBUILD_COUNT),
      .rebuild_dram_aw      (count_aw),
      .rebuild_dram_w_valid (count_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready && state_q == REBUILD_COUNT),
      .rebuild_dram_w       (count_w),
      .dram_rebuild_b_valid (dram_rebuild_b_valid && state_q == REBUILD_COUNT),
      .dram_rebuild_b       (dram_rebuild_b)
  );

  // The probe reads flash while the recount works through the lookups and DRAM. It starts once
  // the recount has read the superblock states, since both use the read port of the applier.
  mm_rebuild_probe #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .READ_ID        (PROBE_READ_ID)
  ) u_probe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scratch              (scratch),
      .blk_base             (cfg.blk_base),
      .start                (count_facts_done),
      .busy                 (probe_busy),
      .state_read_valid     (probe_state_read_valid),
      .state_read           (probe_state_read),
      .state                (rebuild_blk_sb_state),
      .read_valid           (probe_read_valid),
      .read_ready           (rebuild_sched_read_ready && state_q == REBUILD_COUNT),
      .read                 (probe_read),
      .done_valid           (sched_rebuild_read_done_valid && state_q == REBUILD_COUNT),
      .done                 (sched_rebuild_read_done),
      .erased_read_valid    (blk_rebuild_sb_read_valid),
      .erased_read          (blk_rebuild_sb_read),
      .erased               (rebuild_blk_sb_erased),
      .rebuild_dram_ar_valid(probe_ar_valid),
      .rebuild_dram_ar_ready(probe_ar_ready),
      .rebuild_dram_ar      (probe_ar),
      .dram_rebuild_r_valid (dram_rebuild_r_valid && state_q == REBUILD_COUNT),
      .dram_rebuild_r       (dram_rebuild_r)
  );

  // SHARED PORTS
  mm_rebuild_ports #(
      .APPLY_READ_ID (APPLY_READ_ID),
      .MAPS_READ_ID  (MAPS_READ_ID),
      .APPLY_WRITE_ID(APPLY_WRITE_ID),
      .SCAN_WRITE_ID (SCAN_WRITE_ID),
      .MAPS_WRITE_ID (MAPS_WRITE_ID)
  ) u_ports (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .step_replay              (state_q == REBUILD_REPLAY),
      .step_scan                (state_q == REBUILD_SCAN),
      .step_maps                (state_q == REBUILD_MAPS),
      .step_copy                (state_q == REBUILD_COPY),
      .step_swap                (state_q == REBUILD_SWAP),
      .step_count               (state_q == REBUILD_COUNT),
      .swap_xlt_req_valid       (swap_xlt_req_valid),
      .swap_xlt_req             (swap_xlt_req),
      .count_xlt_req_valid      (count_xlt_req_valid),
      .count_xlt_req            (count_xlt_req),
      .rebuild_xlt_req_valid    (rebuild_xlt_req_valid),
      .rebuild_xlt_req          (rebuild_xlt_req),
      .image_read_valid         (image_read_valid),
      .image_read               (image_read),
      .scan_read_valid          (scan_read_valid),
      .scan_read                (scan_read),
      .maps_read_valid          (maps_read_valid),
      .maps_read                (maps_read),
      .swap_read_valid          (swap_read_valid),
      .swap_read                (swap_read),
      .probe_read_valid         (probe_read_valid),
      .probe_read               (probe_read),
      .rebuild_sched_read_valid (rebuild_sched_read_valid),
      .rebuild_sched_read       (rebuild_sched_read),
      .journal_ar_valid         (journal_ar_valid),
      .journal_ar_ready         (journal_ar_ready),
      .journal_ar               (journal_ar),
      .apply_ar_valid           (apply_ar_valid),
      .apply_ar_ready           (apply_ar_ready),
      .apply_ar                 (apply_ar),
      .maps_ar_valid            (maps_ar_valid),
      .maps_ar                  (maps_ar),
      .copy_ar_valid            (copy_ar_valid),
      .copy_ar                  (copy_ar),
      .swap_ar_valid            (swap_ar_valid),
      .swap_ar                  (swap_ar),
      .count_ar_valid           (count_ar_valid),
      .count_ar_ready           (count_ar_ready),
      .count_ar                 (count_ar),
      .probe_ar_valid           (probe_ar_valid),
      .probe_ar_ready           (probe_ar_ready),
      .probe_ar                 (probe_ar),
      .rebuild_dram_ar_valid    (rebuild_dram_ar_valid),
      .rebuild_dram_ar_ready    (rebuild_dram_ar_ready),
      .rebuild_dram_ar          (rebuild_dram_ar),
      .dram_rebuild_r_valid     (dram_rebuild_r_valid),
      .dram_rebuild_r_id        (dram_rebuild_r.id),
      .journal_r_valid          (journal_r_valid),
      .apply_r_valid            (apply_r_valid),
      .maps_r_valid             (maps_r_valid),
      .scan_aw_valid            (scan_aw_valid),
      .scan_aw                  (scan_aw),
      .scan_w_valid             (scan_w_valid),
      .scan_w                   (scan_w),
      .maps_aw_valid            (maps_aw_valid),
      .maps_aw                  (maps_aw),
      .maps_w_valid             (maps_w_valid),
      .maps_w                   (maps_w),
      .copy_aw_valid            (copy_aw_valid),
      .copy_aw                  (copy_aw),
      .copy_w_valid             (copy_w_valid),
      .copy_w                   (copy_w),
      .count_aw_valid           (count_aw_valid),
      .count_aw                 (count_aw),
      .count_w_valid            (count_w_valid),
      .count_w                  (count_w),
      .apply_aw_valid           (replay_aw_valid),
      .apply_aw                 (replay_aw),
      .apply_w_valid            (replay_w_valid),
      .apply_w                  (replay_w),
      .rebuild_dram_aw_valid    (rebuild_dram_aw_valid),
      .rebuild_dram_aw          (rebuild_dram_aw),
      .rebuild_dram_w_valid     (rebuild_dram_w_valid),
      .rebuild_dram_w           (rebuild_dram_w),
      .dram_rebuild_b_valid     (dram_rebuild_b_valid),
      .dram_rebuild_b_id        (dram_rebuild_b.id),
      .apply_b_valid            (apply_b_valid),
      .scan_b_valid             (scan_b_valid),
      .maps_b_valid             (maps_b_valid),
      .scan_state_read_valid    (scan_state_read_valid),
      .scan_state_read          (scan_state_read),
      .swap_sb_read_valid       (swap_sb_read_valid),
      .swap_sb_read             (swap_sb_read),
      .count_sb_read_valid      (count_sb_read_valid),
      .count_sb_read            (count_sb_read),
      .probe_state_read_valid   (probe_state_read_valid),
      .probe_state_read         (probe_state_read),
      .blk_rebuild_sb_read_valid(blk_rebuild_sb_read_valid),
      .blk_rebuild_sb_read      (blk_rebuild_sb_read),
      .apply_sb_read_valid      (apply_sb_read_valid),
      .apply_sb_read            (apply_sb_read)
  );

  // HIGHEST VERSION
  // The start record carries the version counter, trims and marks the version the map gave them,
  // and a lost map page the last version stamped. The counter is set one above these and every token and stamp the scan read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_version_valid_q <= 1'b0;
      replay_version_q <= '0;
      replay_max_q <= '0;
      seen_max_q <= '0;
      next_version_q <= '0;
    end else if (start_taken) begin
      replay_version_valid_q <= 1'b0;
      replay_max_q <= '0;
    end else begin
      replay_version_valid_q <= apply_event_valid && apply_event_ready &&
          (replay_event.kind == JR_TRIM || replay_event.kind == JR_UNC ||
           replay_event.kind == JR_MAP_LOST || replay_event.kind == JR_CKPT_START);
      replay_version_q <= (replay_event.kind == JR_CKPT_START) ?
          replay_event.payload[35+:MM_VERSION_W] : replay_event.payload[MM_VERSION_W-1:0];
      if (replay_version_valid_q && replay_version_q > replay_max_q) begin
        replay_max_q <= replay_version_q;
      end
      seen_max_q <= (replay_max_q > scan_version_max) ? replay_max_q : scan_version_max;
      next_version_q <= seen_max_q + version_t'(1);
    end
  end

  // STAMP OF THE START RECORD
  // The map that the image and the replay give holds every write stamped before the start record
  // of the root, so the swaps judge a page without a readable copy against that point.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_stamp_q <= '0;
      start_seen_q  <= 1'b0;
    end else if (start_taken) begin
      start_stamp_q <= '0;
      start_seen_q  <= 1'b0;
    end else if (apply_event_valid && apply_event_ready && !start_seen_q) begin
      start_seen_q <= 1'b1;
      if (replay_root && replay_event.kind == JR_CKPT_START) begin
        start_stamp_q <= replay_event.payload[35+:MM_VERSION_W] - version_t'(1);
      end
    end
  end

  // LOAD AND HAND-OVER
  assign rebuild_blk_load = load_start_q;
  assign rebuild_ckpt_head_set = state_q == REBUILD_HANDOVER;
  assign rebuild_ckpt_head = journal_head;
  assign rebuild_xlt_version_set = state_q == REBUILD_HANDOVER;
  assign rebuild_xlt_version = next_version_q;

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      result_q <= '0;
    end else if (start_taken) begin
      done_q <= 1'b0;
    end else if (state_q == REBUILD_REPLAY && replay_finished) begin
      result_q <= journal_result;
      result_q.image_error <= image_started_q && image_error;
      result_q.table_lost <= image_started_q && image_table_lost;
      done_q <= journal_result.error;
    end else if (state_q == REBUILD_CLEAN && mshr_rebuild_writeback_done) begin
      done_q <= 1'b1;
    end else if (maps_dropped || swap_dropped) begin
      result_q.token_dropped <= 1'b1;
    end
  end

  assign rebuild_busy = state_q != REBUILD_IDLE && state_q != REBUILD_DONE;

  // LENT PATHS
  // mm_ckpt takes its DRAM writes back at the hand-over, so that the records of the map fills and
  // write-backs after it reach the journal. Write-backs wait for the load of mm_blk, because a map
  // program takes its superblock from the pool, and the recount must see a directory that no
  // write-back changes.
  assign rebuild_ckpt_lent = state_q == REBUILD_START || state_q == REBUILD_REPLAY ||
      state_q == REBUILD_SCAN || state_q == REBUILD_MAPS || state_q == REBUILD_COPY;
  assign rebuild_mshr_hold = rebuild_busy && state_q != REBUILD_SWAP && state_q != REBUILD_CLEAN;

  // CLEAN MAP CACHE
  // The write-backs of the rebuild take no journal slot, so the first checkpoint after it finds no
  // dirty page to write back with records of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_mshr_writeback <= 1'b0;
    end else begin
      rebuild_mshr_writeback <= state_q == REBUILD_SWAP && !swap_start_q && !swap_busy;
    end
  end

  // The remap bitmap of mm_blk is stale until its load, so every block lookup reads the block
  // table in DRAM. Image reads find the entries of their superblock in the slots that the image
  // load writes first, and later reads find the rebuilt table.
  assign rebuild_sched_table = state_q == REBUILD_REPLAY || state_q == REBUILD_SCAN ||
      state_q == REBUILD_MAPS ||
      state_q == REBUILD_COPY || state_q == REBUILD_HANDOVER || state_q == REBUILD_COUNT ||
      state_q == REBUILD_LOAD;
  assign rebuild_xlt_wb_versions = rebuild_busy;
  assign rebuild_csr_busy = rebuild_busy;
  assign rebuild_csr_done = done_q;
  assign rebuild_csr_result = result_q;

endmodule
